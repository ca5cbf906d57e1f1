// Information syndrome of every row, in host row order, kept as the staircase coefficients
module irb_enc_parity
  import irb_pkg::*;
  import irb_rm_pkg::pos_t;
#(
    localparam int unsigned ROWS_W = ROW_W + 1
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input field_e i_field,

    // Job
    input logic               i_clear,
    input slot_t              i_slot,
    input pos_t               i_k,
    input pos_t               i_info,
    input logic  [ROWS_W-1:0] i_m,
    input logic               i_synd_run,

    // Information symbols as they are unpacked
    input logic  i_wr_en,
    input bank_t i_wr_bank,
    input addr_t i_wr_addr,
    input sym_t  i_wr_sym,

    // Row records
    output logic                  o_row_req,
    input  logic                  i_row_ack,
    output slot_t                 o_row_slot,
    output row_idx_t              o_row_pos,
    input  logic                  i_row_rvalid,
    input  row_t                  i_row_row,
    input  col_t     [DC_MAX-1:0] i_row_cols,
    output logic                  o_done,

    // a_r and b_r by natural row
    input  row_idx_t i_rd_row,
    output sym_t     o_rd_a,
    output sym_t     o_rd_b
);

  typedef logic [ROWS_W-1:0] rows_t;

  rows_t row_req_idx_r;
  logic synd_valid;
  row_idx_t synd_row;
  sym_t coef_a;
  sym_t coef_b;
  rows_t synd_done_r;

  // Row records, in host order
  assign o_row_req  = i_rst_n && i_synd_run && row_req_idx_r != i_m;
  assign o_row_slot = i_slot;
  assign o_row_pos  = row_idx_t'(row_req_idx_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) row_req_idx_r <= '0;
    else if (o_row_req && i_row_ack) row_req_idx_r <= row_req_idx_r + 1'b1;
  end

  irb_enc_synd u_synd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_field    (i_field),
      .i_k        (i_k),
      .i_info     (i_info),
      .i_wr_en    (i_wr_en),
      .i_wr_bank  (i_wr_bank),
      .i_wr_addr  (i_wr_addr),
      .i_wr_sym   (i_wr_sym),
      .i_row_valid(i_row_rvalid && i_synd_run),
      .i_row      (i_row_row),
      .i_cols     (i_row_cols),
      .o_valid    (synd_valid),
      .o_row      (synd_row),
      .o_a        (coef_a),
      .o_b        (coef_b)
  );

  irb_ram_ff #(
      .DEPTH(M_MAX),
      .WIDTH(2 * SYM_W)
  ) u_coef (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n && synd_valid),
      .i_wr_addr(synd_row),
      .i_wr_data({coef_a, coef_b}),
      .i_rd_addr(i_rd_row),
      .o_rd_data({o_rd_a, o_rd_b})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) synd_done_r <= '0;
    else if (synd_valid) synd_done_r <= synd_done_r + 1'b1;
  end

  assign o_done = synd_done_r == i_m;

`ifndef SYNTHESIS
  a_row_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_req && !i_row_ack |=> o_row_req && $stable(
      o_row_pos
  ));

  a_rows_only_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_rvalid |-> i_synd_run);
`endif

endmodule
