// Two-port RAM with one read and one write every cycle and a read latency of two cycles.
// Arrays whose tiling of ASAP7 register-file macros takes less area than flip-flops are
// built from those macros, tiled in depth and width, and the rest from irb_ram_ff.
// A read in the cycle of a write to the same address returns the old word, so a caller
// that needs the new one forwards it itself.
module irb_ram_1r1w
  import irb_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // We count a flip-flop bit at 0.5 um^2 with its share of the write enables and the read
  // multiplexer, in the units of the macro areas.
  localparam int unsigned FF_BIT_AREA = 50;

  localparam int unsigned KIND = best_macro(RAM_REGFILE, DEPTH, WIDTH);
  localparam int unsigned MACRO_AREA = tiled_area(RAM_REGFILE, KIND, DEPTH, WIDTH);
  localparam bit USE_MACRO = MACRO_AREA < DEPTH * WIDTH * FF_BIT_AREA;

  if (!USE_MACRO) begin : g_ff
    logic [WIDTH-1:0] array_rd_data;
    logic [WIDTH-1:0] rd_data_r;
    logic [WIDTH-1:0] rd_data_rr;

    irb_ram_ff #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_array (
        .i_clk    (i_clk),
        .i_wr_en  (i_wr_en),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_data),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(array_rd_data)
    );

    // Read before the write lands, like the macros, and hold until the next read returns
    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_data_r <= array_rd_data;
      rd_data_rr <= rd_data_r;
    end

    assign o_rd_data = rd_data_rr;
  end else begin : g_macro
    localparam int unsigned TILE_DEPTH = macro_depth(RAM_REGFILE, KIND);
    localparam int unsigned TILE_WIDTH = macro_width(RAM_REGFILE, KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;
    localparam int unsigned SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [      PAD_W-1:0] wr_data_pad;
    logic [      PAD_W-1:0] rd_data_pad  [ROWS];
    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [      SEL_W-1:0] rd_row;
    logic [      SEL_W-1:0] wr_row;
    logic [      SEL_W-1:0] rd_row_r;
    logic [      PAD_W-1:0] rd_data_sel;
    logic [      WIDTH-1:0] rd_data_rr;
    logic                   rd_en_r;

    assign wr_data_pad = PAD_W'(i_wr_data);

    if (ROWS > 1) begin : g_rows
      assign rd_tile_addr = i_rd_addr[TILE_ADDR_W-1:0];
      assign wr_tile_addr = i_wr_addr[TILE_ADDR_W-1:0];
      assign rd_row = i_rd_addr[ADDR_W-1:TILE_ADDR_W];
      assign wr_row = i_wr_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_row
      assign rd_tile_addr = TILE_ADDR_W'(i_rd_addr);
      assign wr_tile_addr = TILE_ADDR_W'(i_wr_addr);
      assign rd_row = '0;
      assign wr_row = '0;
    end

    // Depth rows of width tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = i_rd_en && (rd_row == SEL_W'(r));
      assign row_wr_en = i_wr_en && (wr_row == SEL_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_tile
        logic [TILE_WIDTH-1:0] tile_wr_data;
        logic [TILE_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign rd_data_pad[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rd_data;

        if (KIND == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wclk     (i_clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ('1)
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wclk     (i_clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wclk     (i_clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ('1)
          );
        end
      end
    end

    // Row select, and an output register that holds until the next read returns
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) rd_en_r <= 1'b0;
      else rd_en_r <= i_rd_en;
      if (i_rd_en) rd_row_r <= rd_row;
    end

    assign rd_data_sel = rd_data_pad[rd_row_r];

    always_ff @(posedge i_clk) begin
      if (rd_en_r) rd_data_rr <= rd_data_sel[WIDTH-1:0];
    end

    assign o_rd_data = rd_data_rr;

    if (PAD_W > WIDTH) begin : g_pad
      // The padding bits of the last tile column are never read.
      logic [PAD_W-WIDTH-1:0] unused_pad;

      assign unused_pad = rd_data_sel[PAD_W-1:WIDTH];
    end
  end

`ifndef SYNTHESIS
  a_rd_en_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_rd_en))
  else $error("irb_ram_1r1w: unknown read enable");

  a_wr_en_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_wr_en))
  else $error("irb_ram_1r1w: unknown write enable");

  a_rd_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !$isunknown(
      i_rd_addr
  ) && 32'(i_rd_addr) < DEPTH)
  else $error("irb_ram_1r1w: read address %0d out of range", i_rd_addr);

  a_wr_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !$isunknown(
      i_wr_addr
  ) && 32'(i_wr_addr) < DEPTH)
  else $error("irb_ram_1r1w: write address %0d out of range", i_wr_addr);
`endif

endmodule
