// Column map requests for columns 0 to N - 1 in order, with the answers queued for the client
module irb_col_fetch
  import irb_pkg::*;
  import irb_rm_pkg::pos_t;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sweep over columns 0 to N - 1
    input logic  i_clear,
    input logic  i_run,
    input slot_t i_slot,
    input pos_t  i_n,

    // Column map port of irb_code
    output logic  o_col_req,
    input  logic  i_col_ack,
    output slot_t o_col_slot,
    output col_t  o_col_col,
    input  bank_t i_col_bank,
    input  addr_t i_col_addr,

    // Queue head, one column per pop in column order
    output logic  o_empty,
    output bank_t o_head_bank,
    output addr_t o_head_addr,
    input  logic  i_pop
);

  localparam int unsigned COL_LAT = 2;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    bank_t bank;
    addr_t addr;
  } place_t;

  pos_t req_idx_r;
  logic [COL_LAT-1:0] ack_r;
  logic [CNT_W-1:0] count;
  logic full;
  logic credit;
  place_t resp;
  place_t head;

  // Requests, each with room for its answer
  assign credit = 32'(count) + 32'($countones(ack_r)) < DEPTH;
  assign o_col_req = i_rst_n && i_run && req_idx_r != i_n && credit;
  assign o_col_slot = i_slot;
  assign o_col_col = col_t'(req_idx_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ack_r <= '0;
    else ack_r <= {ack_r[COL_LAT-2:0], o_col_req && i_col_ack};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) req_idx_r <= '0;
    else if (o_col_req && i_col_ack) req_idx_r <= req_idx_r + 1'b1;
  end

  // Answer queue
  assign resp.bank = i_col_bank;
  assign resp.addr = i_col_addr;

  irb_dma_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(place_t))
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ack_r[COL_LAT-1]),
      .i_data (resp),
      .i_pop  (i_pop),
      .o_data (head),
      .o_empty(o_empty),
      .o_full (full),
      .o_count(count)
  );

  assign o_head_bank = head.bank;
  assign o_head_addr = head.addr;

`ifndef SYNTHESIS
  a_col_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_req && !i_col_ack |=> o_col_req && $stable(
      o_col_col
  ));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r[COL_LAT-1] |-> !full);

  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
`endif

endmodule
