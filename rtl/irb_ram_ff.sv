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

  // An array over 4,096 bits is split by depth into sections of at most 4,096 bits.
  // A combinational read port cannot map onto a macro, and the flow refuses larger
  // inferred memories, so we keep the flip-flops and only bound each array's size.
  localparam int unsigned SECTION_BITS_MAX = 4096;
  localparam int unsigned SECTION_DEPTH_MAX = (WIDTH >= SECTION_BITS_MAX) ? 1 : 2 ** $clog2(
      (SECTION_BITS_MAX / WIDTH) + 1
  ) / 2;
  localparam int unsigned SECTION_DEPTH = (DEPTH <= SECTION_DEPTH_MAX) ? DEPTH : SECTION_DEPTH_MAX;
  localparam int unsigned SECTIONS = (DEPTH + SECTION_DEPTH - 1) / SECTION_DEPTH;

  if (SECTIONS == 1) begin : g_single
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
    end

    assign o_rd_data = mem[i_rd_addr];
  end else begin : g_sections
    localparam int unsigned OFFSET_W = (SECTION_DEPTH > 1) ? $clog2(SECTION_DEPTH) : 1;
    localparam int unsigned SELECT_W = ADDR_W - $clog2(SECTION_DEPTH);

    logic [WIDTH-1:0] section_rd_data[SECTIONS];
    logic [SELECT_W-1:0] rd_select;
    logic [SELECT_W-1:0] wr_select;
    logic [OFFSET_W-1:0] rd_offset;
    logic [OFFSET_W-1:0] wr_offset;

    assign rd_select = i_rd_addr[ADDR_W-1-:SELECT_W];
    assign wr_select = i_wr_addr[ADDR_W-1-:SELECT_W];

    if (SECTION_DEPTH > 1) begin : g_offset
      assign rd_offset = i_rd_addr[OFFSET_W-1:0];
      assign wr_offset = i_wr_addr[OFFSET_W-1:0];
    end else begin : g_no_offset
      assign rd_offset = '0;
      assign wr_offset = '0;
    end

    for (genvar s = 0; s < SECTIONS; s++) begin : g_section
      logic [WIDTH-1:0] mem[SECTION_DEPTH];

      always_ff @(posedge i_clk) begin
        if (i_wr_en && wr_select == SELECT_W'(s)) mem[wr_offset] <= i_wr_data;
      end

      assign section_rd_data[s] = mem[rd_offset];
    end

    assign o_rd_data = section_rd_data[rd_select];
  end

`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_clk) !i_wr_en || 32'(i_wr_addr) < DEPTH);
`endif

endmodule
