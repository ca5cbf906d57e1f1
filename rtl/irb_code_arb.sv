// Sharing of irb_code's column map and pass-row ports between their clients
module irb_code_arb
  import irb_pkg::*;
#(
    localparam int unsigned CLIENTS     = 2,
    localparam int unsigned OWNER_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Column map clients: 0 irb_harq, 1 irb_enc
    input  logic  [CLIENTS-1:0] i_col_req,
    output logic  [CLIENTS-1:0] o_col_ack,
    input  slot_t [CLIENTS-1:0] i_col_slot,
    input  col_t  [CLIENTS-1:0] i_col_col,

    // Column map port of irb_code
    output logic  o_col_req,
    output slot_t o_col_slot,
    output col_t  o_col_col,

    // Row clients: 0 syndrome pass, 1 irb_enc
    input  logic     [CLIENTS-1:0] i_row_req,
    output logic     [CLIENTS-1:0] o_row_ack,
    input  slot_t    [CLIENTS-1:0] i_row_slot,
    input  row_idx_t [CLIENTS-1:0] i_row_pos,
    output logic     [CLIENTS-1:0] o_row_rvalid,

    // Pass-row port of irb_code
    output logic     o_pass_req,
    input  logic     i_pass_ack,
    output slot_t    o_pass_slot,
    output row_idx_t o_pass_pos,
    input  logic     i_pass_rvalid
);

  localparam int unsigned CLIENT_W = $clog2(CLIENTS);

  // Column map: HARQ first
  logic [CLIENT_W-1:0] col_pick;

  always_comb begin
    col_pick = '0;
    for (int c = CLIENTS - 1; c >= 0; c--) begin
      if (i_col_req[c]) col_pick = CLIENT_W'(c);
    end
  end

  assign o_col_req  = i_rst_n && |i_col_req;
  assign o_col_slot = i_col_slot[col_pick];
  assign o_col_col  = i_col_col[col_pick];

  always_comb begin
    o_col_ack = '0;
    if (o_col_req) o_col_ack[col_pick] = 1'b1;
  end

  // Pass rows: the syndrome pass first, since it holds back a decode job's status
  logic [CLIENT_W-1:0] row_pick;

  always_comb begin
    row_pick = '0;
    for (int c = CLIENTS - 1; c >= 0; c--) begin
      if (i_row_req[c]) row_pick = CLIENT_W'(c);
    end
  end

  assign o_pass_req  = i_rst_n && |i_row_req;
  assign o_pass_slot = i_row_slot[row_pick];
  assign o_pass_pos  = i_row_pos[row_pick];

  always_comb begin
    o_row_ack = '0;
    if (o_pass_req && i_pass_ack) o_row_ack[row_pick] = 1'b1;
  end

  // Response owners. irb_code answers in ack order, and a row waits at most in its hold and its
  // read, so no more than two acks are unanswered.
  localparam int unsigned OWNER_PTR_W = $clog2(OWNER_DEPTH);

  typedef logic [OWNER_PTR_W-1:0] owner_ptr_t;
  typedef logic [OWNER_PTR_W:0] owner_cnt_t;

  logic       [OWNER_DEPTH-1:0][CLIENT_W-1:0] owner_r;
  owner_ptr_t                                 owner_rd_r;
  owner_ptr_t                                 owner_wr_r;
  owner_cnt_t                                 owner_cnt_r;
  logic                                       owner_push;

  assign owner_push = o_pass_req && i_pass_ack;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_rd_r  <= '0;
      owner_wr_r  <= '0;
      owner_cnt_r <= '0;
    end else begin
      if (owner_push) owner_wr_r <= owner_wr_r + 1'b1;
      if (i_pass_rvalid) owner_rd_r <= owner_rd_r + 1'b1;
      owner_cnt_r <= owner_cnt_r + owner_cnt_t'(owner_push) - owner_cnt_t'(i_pass_rvalid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (owner_push) owner_r[owner_wr_r] <= row_pick;
  end

  always_comb begin
    o_row_rvalid = '0;
    if (i_pass_rvalid) o_row_rvalid[owner_r[owner_rd_r]] = 1'b1;
  end

`ifndef SYNTHESIS
  // Every response belongs to an earlier ack, and the owners never overflow
  a_owner_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_rvalid |-> owner_cnt_r != '0);
  a_owner_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owner_push && !i_pass_rvalid |-> owner_cnt_r < owner_cnt_t'(OWNER_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_col_ack));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_row_ack));

  // Every row client holds its request until its own ack, though the port may switch clients
  for (genvar c = 0; c < CLIENTS; c++) begin : g_row_held
    a_row_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_row_req[c] && !o_row_ack[c] |=> i_row_req[c] && $stable(
        i_row_slot[c]
    ) && $stable(
        i_row_pos[c]
    ));
  end
`endif

endmodule
