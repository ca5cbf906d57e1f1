// Columns of the next SMP_LANES transmitted symbols in the rate-matching circular buffer
// We keep the position of the next symbol and, in registers, the columns of it and the positions after
// it, so a step of up to SMP_LANES symbols only selects among windows computed from the held position.
// The run is how many leading columns of the window lie in distinct accumulator banks, which is how many
// symbols the engine may add in one cycle. It also stops a window at a column that comes round again
// when the buffer is shorter than the window.
module irb_harq_walk
  import irb_pkg::*;
  import irb_rm_pkg::pos_t;
  import irb_rm_pkg::rm_col_of;
  import irb_rm_pkg::rm_ncb_of;
  import irb_rm_pkg::rm_next_of;
  import irb_rm_pkg::rm_start_of;
#(
    parameter int unsigned ACC_BANK_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job constants, loaded by i_init
    input logic       i_init,
    input pos_t       i_k,
    input pos_t       i_m,
    input pos_t       i_s,
    input pos_t       i_pn,
    input logic [1:0] i_rv,

    // Window, ready three cycles after i_init
    output logic                  o_ready,
    input  logic [SMP_LANE_W-1:0] i_step,
    output col_t [ SMP_LANES-1:0] o_cols,
    output logic [SMP_LANE_W-1:0] o_run
);

  localparam int unsigned SPAN = 2 * SMP_LANES;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_START,
    WALK_SETUP,
    WALK_RUN
  } walk_state_e;

  walk_state_e state_r;
  walk_state_e state_nxt;

  pos_t info_r;
  pos_t skip_r;
  pos_t ncb_r;
  logic [1:0] rv_r;
  pos_t pos_r;
  col_t [SMP_LANES-1:0] cols_r;
  logic [SMP_LANE_W-1:0] run_r;

  // Positions and columns ahead of the held position
  pos_t [SPAN-1:0] ahead;
  col_t [SPAN-1:0] ahead_col;

  assign ahead[0] = pos_r;

  for (genvar j = 1; j < SPAN; j++) begin : g_ahead
    assign ahead[j] = rm_next_of(ahead[j-1], ncb_r);
  end

  always_comb begin
    for (int j = 0; j < SPAN; j++) ahead_col[j] = rm_col_of(ahead[j], info_r, skip_r);
  end

  // Run of the window that starts j places ahead
  logic [SMP_LANES:0][SMP_LANE_W-1:0] run_at;

  always_comb begin
    for (int j = 0; j <= SMP_LANES; j++) begin
      logic stop;
      stop = 1'b0;
      run_at[j] = SMP_LANE_W'(1);
      for (int l = 1; l < SMP_LANES; l++) begin
        for (int e = 0; e < l; e++) begin
          if (ahead_col[j+l][ACC_BANK_W-1:0] == ahead_col[j+e][ACC_BANK_W-1:0]) stop = 1'b1;
        end
        if (!stop) run_at[j] = SMP_LANE_W'(l + 1);
      end
    end
  end

  // Step
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      WALK_IDLE:  ;
      WALK_START: state_nxt = WALK_SETUP;
      WALK_SETUP: state_nxt = WALK_RUN;
      WALK_RUN:   ;
      default:    state_nxt = WALK_IDLE;
    endcase
    if (i_init) state_nxt = WALK_START;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= WALK_IDLE;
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

  // Every job loads the position in WALK_START, but we reset the walk anyway, because the
  // synthesized next-state logic does not mask the old position and a netlist would keep it X
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r  <= '0;
      cols_r <= '0;
      run_r  <= '0;
    end else begin
      if (state_r == WALK_START) pos_r <= rm_start_of(ncb_r, rv_r);
      else pos_r <= ahead[i_step];
      for (int l = 0; l < SMP_LANES; l++) cols_r[l] <= ahead_col[32'(i_step)+l];
      run_r <= run_at[i_step];
    end
  end

  // The ready ignores i_init, so the engine's checks at init do not reach its sample buffer through the
  // step. The engine inits only in its check state and steps only in its sample pass, never both at once.
  assign o_ready = state_r == WALK_RUN;
  assign o_cols  = cols_r;
  assign o_run   = run_r;

`ifndef SYNTHESIS
  a_step_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step != '0 |-> o_ready && i_step <= o_run);

  a_no_step_at_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> i_step == '0);

  a_init_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init |-> 32'(i_k) + 32'(i_m) > 32'(i_s) + 32'(i_pn));

  a_pos_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == WALK_RUN |-> pos_r < ncb_r);
`endif

endmodule
