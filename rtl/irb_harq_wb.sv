// HARQ write-back: running records packed into beats for one context's DMA write client
// Records arrive one column per cycle in column order. GF(64) records are 64 bits, so two columns
// share a beat and an odd last column goes out alone. GF(256) records take a beat each.
module irb_harq_wb
  import irb_pkg::*;
  import irb_dma_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned POS_W = COL_W + 1,
    localparam int unsigned REC_W = SYM_W * SUM_W + COUNT_W,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input field_e i_field,

    // Job constants
    input logic     [     31:0] i_base,
    input dma_len_t             i_len,
    input logic     [POS_W-1:0] i_n,

    // Records in
    input logic             i_start,
    input logic             i_valid,
    input col_t             i_col,
    input logic [REC_W-1:0] i_rec,

    output logic [CNT_W-1:0] o_count,
    output logic             o_idle,

    // DMA write client
    output logic                      o_wr_req_valid,
    input  logic                      i_wr_req_ready,
    output dma_req_t                  o_wr_req,
    output logic                      o_wr_data_valid,
    input  logic                      i_wr_data_ready,
    output logic     [DMA_DATA_W-1:0] o_wr_data
);

  localparam int unsigned REC64_W = 64;
  localparam int unsigned COUNT_AT_GF64 = 60;
  localparam int unsigned COUNT_AT_GF256 = 80;

  typedef struct packed {
    sum_t [SYM_W-1:0] sums;
    count_t count;
  } rec_t;

  rec_t rec;
  logic [DMA_DATA_W-1:0] rec_word;
  logic [REC64_W-1:0] low_r;
  logic push;
  logic [DMA_DATA_W-1:0] beat;
  logic empty;
  logic full;
  logic pop;
  logic [DMA_DATA_W-1:0] head;
  logic req_pending_r;

  assign rec = rec_t'(i_rec);

  // Records, little-endian
  always_comb begin
    rec_word = '0;
    if (i_field == FIELD_GF256) begin
      for (int i = 0; i < SYM_W; i++) rec_word[SUM_W*i+:SUM_W] = rec.sums[i];
      rec_word[COUNT_AT_GF256+:COUNT_W] = rec.count;
    end else begin
      for (int i = 0; i < MBITS_GF64; i++) rec_word[SUM_W*i+:SUM_W] = rec.sums[i];
      rec_word[COUNT_AT_GF64+:COUNT_W] = rec.count;
    end
  end

  // Two records per beat for GF(64)
  always_comb begin
    push = 1'b0;
    beat = rec_word;
    if (i_valid) begin
      if (i_field == FIELD_GF256) begin
        push = 1'b1;
      end else if (i_col[0]) begin
        push = 1'b1;
        beat = {rec_word[REC64_W-1:0], low_r};
      end else if (POS_W'(i_col) == i_n - 1'b1) begin
        push = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && !i_col[0]) low_r <= rec_word[REC64_W-1:0];
  end

  irb_dma_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(DMA_DATA_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (beat),
      .i_pop  (pop),
      .o_data (head),
      .o_empty(empty),
      .o_full (full),
      .o_count(o_count)
  );

  assign pop = !empty && i_wr_data_ready;

  // Request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_pending_r <= 1'b0;
    else if (i_start) req_pending_r <= 1'b1;
    else if (i_wr_req_ready) req_pending_r <= 1'b0;
  end

  assign o_wr_req_valid = req_pending_r;
  assign o_wr_req.addr = i_base;
  assign o_wr_req.len = i_len;
  assign o_wr_req.tag = '0;
  assign o_wr_data_valid = !empty;
  assign o_wr_data = head;

  assign o_idle = empty && !req_pending_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !full);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));
`endif

endmodule
