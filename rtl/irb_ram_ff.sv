// Flip-flop RAM with one write port and one combinational read port
module irb_ram_ff #(
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
  end

  assign o_rd_data = mem[i_rd_addr];

`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_clk) !i_wr_en || 32'(i_wr_addr) < DEPTH);
`endif

endmodule
