// Sample bytes of one job from memory beats or from the input stream, cut into symbols
// A byte buffer takes a whole memory or stream beat per cycle and hands out up to SMP_LANES symbols of
// D bytes each, so a 128-bit beat of GF(64) BPSK samples (two and two thirds symbols) never waits. A
// beat of QAM samples carries more symbols than that, and the buffer then holds the next beat back.
module irb_harq_src
  import irb_pkg::*;
  import irb_dma_pkg::*;
#(
    parameter int unsigned PKT_BEATS_W = 18,
    localparam int unsigned STRM_W = 64,
    localparam int unsigned BUF_UNITS = DMA_BYTES + SMP_LANES * MBITS_GF256,
    localparam int unsigned CNT_W = $clog2(BUF_UNITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic [DIM_W-1:0] i_dims,

    // Job phase
    input logic                   i_run,
    input logic                   i_skip,
    input logic                   i_stream,
    input logic [PKT_BEATS_W-1:0] i_beats,

    // Input stream
    input  logic              i_strm_valid,
    output logic              o_strm_ready,
    input  logic [STRM_W-1:0] i_strm_data,
    input  logic              i_strm_last,
    input  logic              i_strm_hold_last,

    // Packet state
    output logic o_done,
    output logic o_last_seen,
    output logic o_early_last,
    output logic o_missing_last,

    // Memory beats
    input  logic                  i_mem_valid,
    output logic                  o_mem_ready,
    input  logic [DMA_DATA_W-1:0] i_mem_data,
    input  logic [ DMA_CNT_W-1:0] i_mem_bytes,

    // Symbols, lane 0 first
    output logic [     CNT_W-1:0]                          o_held,
    output logic [SMP_LANE_W-1:0]                          o_avail,
    input  logic [SMP_LANE_W-1:0]                          i_take,
    output logic [ SMP_LANES-1:0][SYM_W-1:0][SAMPLE_W-1:0] o_samples
);

  localparam int unsigned STRM_BYTES = STRM_W / 8;
  localparam int unsigned BUF_W = BUF_UNITS * SAMPLE_W;
  localparam int unsigned FILL_MAX = BUF_UNITS - DMA_BYTES;

  typedef logic [BUF_W-1:0] buf_t;
  typedef logic [CNT_W-1:0] cnt_t;

  logic [PKT_BEATS_W-1:0] idx_r;
  logic [PKT_BEATS_W-1:0] last_idx_r;
  logic done_r;
  logic last_seen_r;
  logic beat;
  logic take;
  logic is_last;
  logic at_end;

  buf_t buf_r;
  buf_t buf_nxt;
  cnt_t count_r;
  cnt_t count_nxt;
  cnt_t sym_bytes;
  cnt_t take_bytes;
  cnt_t left;
  buf_t kept;
  buf_t kept_mask;
  buf_t in_mask;
  buf_t incoming;
  logic in_ready;
  logic in_valid;
  logic [DMA_DATA_W-1:0] in_data;
  logic [DMA_CNT_W-1:0] in_bytes;
  int unsigned dims;

  assign dims = 32'(i_dims);
  assign sym_bytes = cnt_t'(i_dims);

  // Stream beats, the last one held back while asked
  // The index of the packet's last beat is set at the job's clear, so the ready does not wait for the
  // job's beat count to be formed from E.
  always_ff @(posedge i_clk) begin
    if (i_clear) last_idx_r <= i_beats - 1'b1;
  end

  assign at_end = idx_r == last_idx_r;
  assign is_last = at_end || i_strm_last;
  assign o_strm_ready = (i_run && i_stream && !done_r && in_ready &&
      !(i_strm_hold_last && is_last)) || (i_skip && !last_seen_r);
  assign beat = i_strm_valid && o_strm_ready;
  assign take = beat && i_run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_r      <= 1'b0;
      last_seen_r <= 1'b0;
      idx_r       <= '0;
    end else if (beat) begin
      idx_r <= idx_r + 1'b1;
      if (i_strm_last) last_seen_r <= 1'b1;
      if (is_last) done_r <= 1'b1;
    end
  end

  assign o_done = done_r;
  assign o_held = count_r;
  assign o_last_seen = last_seen_r;
  assign o_early_last = take && i_strm_last && !at_end;
  assign o_missing_last = take && !i_strm_last && at_end;

  // Byte buffer
  // A beat is let in only while a whole beat fits without any symbol taken, so the ready never waits
  // for the engine's take in the same cycle.
  assign in_ready = count_r <= cnt_t'(FILL_MAX);
  assign o_mem_ready = in_ready;
  assign in_valid = i_stream ? take : i_mem_valid;
  assign in_data = i_stream ? DMA_DATA_W'(i_strm_data) : i_mem_data;
  assign in_bytes = i_stream ? DMA_CNT_W'(STRM_BYTES) : i_mem_bytes;

  always_comb begin
    o_avail = '0;
    for (int j = 1; j <= SMP_LANES; j++) begin
      if (count_r >= cnt_t'(j) * sym_bytes) o_avail = SMP_LANE_W'(j);
    end
  end

  // Shift out the symbols taken, then append the new beat behind what is left
  always_comb begin
    take_bytes = '0;
    for (int j = 1; j <= SMP_LANES; j++) begin
      if (i_take == SMP_LANE_W'(j)) take_bytes = cnt_t'(j) * sym_bytes;
    end
    left = count_r - take_bytes;
    kept = buf_r >> (take_bytes * SAMPLE_W);
    kept_mask = '0;
    in_mask = '0;
    for (int u = 0; u < BUF_UNITS; u++) begin
      if (cnt_t'(u) < left) kept_mask[u*SAMPLE_W+:SAMPLE_W] = '1;
    end
    for (int u = 0; u < DMA_BYTES; u++) begin
      if (DMA_CNT_W'(u) < in_bytes) in_mask[u*SAMPLE_W+:SAMPLE_W] = '1;
    end
    incoming  = (buf_t'(in_data) & in_mask) << (left * SAMPLE_W);

    buf_nxt   = kept & kept_mask;
    count_nxt = left;
    if (in_valid && in_ready) begin
      buf_nxt |= incoming;
      count_nxt = left + cnt_t'(in_bytes);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) count_r <= '0;
    else count_r <= count_nxt;
  end

  always_ff @(posedge i_clk) begin
    buf_r <= buf_nxt;
  end

  // Symbol j starts at byte j D
  always_comb begin
    for (int j = 0; j < SMP_LANES; j++) begin
      for (int i = 0; i < SYM_W; i++) begin
        o_samples[j][i] = (i < dims) ? buf_r[SAMPLE_W*(j*dims+i)+:SAMPLE_W] : '0;
      end
    end
  end

`ifndef SYNTHESIS
  a_last_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run || i_skip |-> last_idx_r == i_beats - 1'b1);

  a_take_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take <= o_avail);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_nxt) <= BUF_UNITS);

  a_no_stream_beat_from_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_stream |-> !o_strm_ready);

  a_mem_only_from_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_valid |-> !i_stream);
`endif

endmodule
