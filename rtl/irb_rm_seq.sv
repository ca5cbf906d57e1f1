// Column of each transmitted symbol in the rate-matching circular buffer
// The buffer is the K - S sent information columns followed by parity columns K to N - Pn - 1.
// We walk a position through it from the redundancy version's start and map each position to its
// column, so the encoder and the de-rate-matcher share one definition.
module irb_rm_seq
  import irb_pkg::*;
  import irb_rm_pkg::rm_col_of;
  import irb_rm_pkg::rm_ncb_of;
  import irb_rm_pkg::rm_next_of;
  import irb_rm_pkg::rm_start_of;
#(
    localparam int unsigned POS_W = COL_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job constants, loaded by i_init
    input logic             i_init,
    input logic [POS_W-1:0] i_k,
    input logic [POS_W-1:0] i_m,
    input logic [POS_W-1:0] i_s,
    input logic [POS_W-1:0] i_pn,
    input logic [      1:0] i_rv,

    // Sequence, ready two cycles after i_init
    output logic             o_ready,
    input  logic             i_step,
    output col_t             o_col,
    output logic [POS_W-1:0] o_ncb
);

  typedef logic [POS_W-1:0] pos_t;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_START,
    SEQ_RUN
  } seq_state_e;

  seq_state_e state_r;
  seq_state_e state_nxt;

  pos_t info_r;
  pos_t skip_r;
  pos_t ncb_r;
  logic [1:0] rv_r;
  pos_t pos_r;
  pos_t pos_nxt;
  col_t col_r;
  col_t col_nxt;

  always_comb begin
    state_nxt = state_r;
    pos_nxt   = pos_r;
    unique case (state_r)
      SEQ_IDLE: ;
      SEQ_START: begin
        pos_nxt   = rm_start_of(ncb_r, rv_r);
        state_nxt = SEQ_RUN;
      end
      SEQ_RUN: begin
        if (i_step) pos_nxt = rm_next_of(pos_r, ncb_r);
      end
      default:  state_nxt = SEQ_IDLE;
    endcase
    if (i_init) state_nxt = SEQ_START;
    col_nxt = rm_col_of(pos_nxt, info_r, skip_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= SEQ_IDLE;
    else state_r <= state_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_init) begin
      info_r <= i_k - i_s;
      skip_r <= i_s;
      ncb_r  <= rm_ncb_of(i_k, i_m, i_s, i_pn);
      rv_r   <= i_rv;
    end
  end

  // Every job loads the position in SEQ_START, but we reset it anyway. Left unreset, it stays X
  // through every start in a gate-level simulation, because the synthesized next-state logic does
  // not mask the old position.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
      col_r <= '0;
    end else begin
      pos_r <= pos_nxt;
      col_r <= col_nxt;
    end
  end

  assign o_ready = state_r == SEQ_RUN && !i_init;
  assign o_col   = col_r;
  assign o_ncb   = ncb_r;

`ifndef SYNTHESIS
  a_step_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> o_ready);

  a_init_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init |-> 32'(i_k) + 32'(i_m) > 32'(i_s) + 32'(i_pn));

  a_pos_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == SEQ_RUN |-> pos_r < ncb_r);
`endif

endmodule
