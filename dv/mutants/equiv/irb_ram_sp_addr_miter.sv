// Two copies of irb_ram_sp at the size of irb_code's column RAM, with the same inputs except the
// write address, which may differ while the write enable is low. Their read data and state must
// stay equal, which is what lets the loader's miter compare o_colmap_wr_col only with o_colmap_wr.
module irb_ram_sp_addr_miter
  import irb_pkg::*;
#(
    parameter int unsigned DEPTH = N_MAX,
    parameter int unsigned WIDTH = $bits(bank_t) + $bits(addr_t),
    // Zero lets the addresses differ under a write too, for the control run
    parameter bit ADDR_RULE = 1'b1,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_rd_en,
    input logic [ADDR_W-1:0] i_rd_addr,
    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr_a,
    input logic [ADDR_W-1:0] i_wr_addr_b,
    input logic [ WIDTH-1:0] i_wr_data
);

  logic [WIDTH-1:0] rd_data_a;
  logic [WIDTH-1:0] rd_data_b;

  irb_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_a (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(rd_data_a),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr_a),
      .i_wr_data(i_wr_data)
  );

  irb_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_b (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(rd_data_b),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr_b),
      .i_wr_data(i_wr_data)
  );

  // Registers and array of the two copies
  logic state_same;

  always_comb begin
    state_same = u_a.wbuf_valid_r == u_b.wbuf_valid_r;
    state_same &= u_a.wbuf_addr_r == u_b.wbuf_addr_r;
    state_same &= u_a.wbuf_data_r == u_b.wbuf_data_r;
    state_same &= u_a.rd_en_r == u_b.rd_en_r;
    state_same &= u_a.fwd_hit_r == u_b.fwd_hit_r;
    state_same &= u_a.fwd_data_r == u_b.fwd_data_r;
    state_same &= u_a.rd_data_r == u_b.rd_data_r;
    state_same &= u_a.u_array.g_ff.mem == u_b.u_array.g_ff.mem;
    state_same &= u_a.u_array.g_ff.rd_data_r == u_b.u_array.g_ff.rd_data_r;
  end

  // The initial value is for the solver only
  logic power_up_r = 1'b1;

  always_ff @(posedge i_clk) power_up_r <= 1'b0;

  // Same power-up state, reset first, and addresses in range as irb_ram_sp asserts them
  always_comb begin
    if (power_up_r) assume (!i_rst_n && state_same);
    if (ADDR_RULE && i_wr_en) assume (i_wr_addr_a == i_wr_addr_b);
    if (i_rd_en) assume (32'(i_rd_addr) < DEPTH);
    if (i_wr_en) assume (32'(i_wr_addr_a) < DEPTH && 32'(i_wr_addr_b) < DEPTH);
  end

  always_comb begin
    assert (rd_data_a == rd_data_b);
    if (ADDR_RULE) assert (state_same);
  end

endmodule
