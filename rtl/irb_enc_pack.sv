// Encoded symbols packed LSB first into 128-bit beats for the write queue
module irb_enc_pack
  import irb_pkg::*;
  import irb_dma_pkg::*;
#(
    parameter  int unsigned OUT_DEPTH = 4,
    localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_clear,
    input logic [3:0] i_mbits,
    input logic       i_sym_valid,
    input sym_t       i_sym,
    input logic       i_flush,

    output logic [OUT_CNT_W-1:0] o_count,
    output logic                 o_idle,

    // Beats to the write queue
    output logic                  o_wr_data_valid,
    input  logic                  i_wr_data_ready,
    output logic [DMA_DATA_W-1:0] o_wr_data
);

  localparam int unsigned ACC_W = DMA_DATA_W + MBITS_GF256;
  localparam int unsigned FILL_W = $clog2(ACC_W + 1);

  logic [ACC_W-1:0] acc_r;
  logic [FILL_W-1:0] fill_r;
  logic [ACC_W-1:0] acc_nxt;
  logic [FILL_W-1:0] fill_nxt;
  logic beat_push;
  logic [DMA_DATA_W-1:0] beat_data;
  logic out_empty;
  logic out_full;
  logic out_pop;

  // Append a symbol, and push a beat once 128 bits are in
  always_comb begin
    acc_nxt   = acc_r;
    fill_nxt  = fill_r;
    beat_push = 1'b0;
    beat_data = acc_r[DMA_DATA_W-1:0];
    if (i_sym_valid) begin
      acc_nxt   = acc_r | (ACC_W'(i_sym) << fill_r);
      fill_nxt  = fill_r + FILL_W'(i_mbits);
      beat_data = acc_nxt[DMA_DATA_W-1:0];
      if (fill_nxt >= FILL_W'(DMA_DATA_W)) begin
        beat_push = 1'b1;
        acc_nxt   = acc_nxt >> DMA_DATA_W;
        fill_nxt  = fill_nxt - FILL_W'(DMA_DATA_W);
      end
    end else if (i_flush && fill_r != '0 && !out_full) begin
      beat_push = 1'b1;
      acc_nxt   = '0;
      fill_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      acc_r  <= '0;
      fill_r <= '0;
    end else begin
      acc_r  <= acc_nxt;
      fill_r <= fill_nxt;
    end
  end

  irb_dma_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(DMA_DATA_W)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (beat_push),
      .i_data (beat_data),
      .i_pop  (out_pop),
      .o_data (o_wr_data),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_count(o_count)
  );

  assign o_wr_data_valid = i_rst_n && !out_empty;
  assign out_pop = o_wr_data_valid && i_wr_data_ready;
  assign o_idle = (fill_r == '0) && out_empty;

`ifndef SYNTHESIS
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> !out_full);
`endif

endmodule
