// Column map sweep of one job, queued for the initial writes and kept for the sample pass
module irb_harq_map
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

    // Queue head, popped in column order into the kept map
    output logic o_empty,
    input  logic i_pop,
    input  col_t i_pop_col,

    // Kept map
    input  col_t  i_rd_col,
    output bank_t o_rd_bank,
    output addr_t o_rd_addr
);

  typedef struct packed {
    bank_t bank;
    addr_t addr;
  } place_t;

  place_t head;
  place_t kept;

  irb_col_fetch u_fetch (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_run      (i_run),
      .i_slot     (i_slot),
      .i_n        (i_n),
      .o_col_req  (o_col_req),
      .i_col_ack  (i_col_ack),
      .o_col_slot (o_col_slot),
      .o_col_col  (o_col_col),
      .i_col_bank (i_col_bank),
      .i_col_addr (i_col_addr),
      .o_empty    (o_empty),
      .o_head_bank(head.bank),
      .o_head_addr(head.addr),
      .i_pop      (i_pop)
  );

  irb_ram_ff #(
      .DEPTH(N_MAX),
      .WIDTH($bits(place_t))
  ) u_place (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n && i_pop),
      .i_wr_addr(i_pop_col),
      .i_wr_data(head),
      .i_rd_addr(i_rd_col),
      .o_rd_data(kept)
  );

  assign o_rd_bank = kept.bank;
  assign o_rd_addr = kept.addr;

`ifndef SYNTHESIS
  a_pop_col_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> 32'(i_pop_col) < N_MAX);
`endif

endmodule
