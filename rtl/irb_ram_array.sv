// Single-port storage array with one cycle of read latency.
// Arrays over RAM_FF_BITS_MAX bits (4,096 in the shipped builds) are tiled from ASAP7 fakeram
// macros, the rest are flip-flops.
// We pick the macro whose tiling covers the array with the least area, counting the
// 2 um placement halo around each macro, so a few large macros beat many small ones.
module irb_ram_array
  import irb_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int unsigned FF_BITS_MAX = irb_cfg_pkg::RAM_FF_BITS_MAX;

  if (DEPTH * WIDTH <= FF_BITS_MAX) begin : g_ff
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) mem[i_addr] <= i_wr_data;
      if (i_en && !i_we) rd_data_r <= mem[i_addr];
    end

    assign o_rd_data = rd_data_r;
  end else begin : g_macro
    localparam int unsigned KIND = best_macro(RAM_SRAM, DEPTH, WIDTH);
    localparam int unsigned TILE_DEPTH = macro_depth(RAM_SRAM, KIND);
    localparam int unsigned TILE_WIDTH = macro_width(RAM_SRAM, KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;
    localparam int unsigned SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [PAD_W-1:0] wr_data_pad;
    logic [PAD_W-1:0] rd_data_pad[ROWS];
    logic [SEL_W-1:0] row_sel;
    logic [SEL_W-1:0] row_sel_r;
    logic [TILE_ADDR_W-1:0] tile_addr;

    assign wr_data_pad = PAD_W'(i_wr_data);

    if (ROWS > 1) begin : g_rows
      assign tile_addr = i_addr[TILE_ADDR_W-1:0];
      assign row_sel   = i_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_row
      assign tile_addr = TILE_ADDR_W'(i_addr);
      assign row_sel   = '0;
    end

    // Depth rows of width tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      logic row_en;

      assign row_en = i_en && (row_sel == SEL_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_tile
        irb_ram_macro_tile #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk    (i_clk),
            .i_en     (row_en),
            .i_we     (i_we),
            .i_addr   (tile_addr),
            .i_wr_data(wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .o_rd_data(rd_data_pad[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) row_sel_r <= row_sel;
    end

    logic [PAD_W-1:0] rd_data_sel;

    assign rd_data_sel = rd_data_pad[row_sel_r];
    assign o_rd_data   = rd_data_sel[WIDTH-1:0];

    if (PAD_W > WIDTH) begin : g_pad
      // The padding bits of the last tile column are never read.
      logic [PAD_W-WIDTH-1:0] unused_pad;

      assign unused_pad = rd_data_sel[PAD_W-1:WIDTH];
    end
  end

endmodule
