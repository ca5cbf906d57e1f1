// Sample bytes of one job from memory beats or from the input stream, cut into symbols
module irb_harq_src
  import irb_pkg::*;
  import irb_dma_pkg::*;
#(
    parameter int unsigned PKT_BEATS_W = 18,
    localparam int unsigned STRM_W = 64
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_clear,
    input field_e i_field,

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

    // Symbols
    output logic                           o_valid,
    input  logic                           i_take,
    output logic [SYM_W-1:0][SAMPLE_W-1:0] o_samples
);

  localparam int unsigned STRM_BYTES = STRM_W / 8;

  logic [PKT_BEATS_W-1:0] idx_r;
  logic done_r;
  logic last_seen_r;
  logic beat;
  logic take;
  logic is_last;
  logic at_end;

  logic gear_in_valid;
  logic gear_in_ready;
  logic [DMA_DATA_W-1:0] gear_in_data;
  logic [DMA_CNT_W-1:0] gear_in_units;
  logic [MBITS_GF256*SAMPLE_W-1:0] gear_out;
  int unsigned mbits;

  assign mbits = mbits_of(i_field);

  // Stream beats, the last one held back while asked
  assign at_end = idx_r == i_beats - 1'b1;
  assign is_last = at_end || i_strm_last;
  assign o_strm_ready = i_rst_n && ((i_run && i_stream && !done_r && gear_in_ready &&
      !(i_strm_hold_last && is_last)) || (i_skip && !last_seen_r));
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
  assign o_last_seen = last_seen_r;
  assign o_early_last = take && i_strm_last && !at_end;
  assign o_missing_last = take && !i_strm_last && at_end;

  // Width conversion
  assign o_mem_ready = gear_in_ready;
  assign gear_in_valid = i_stream ? take : i_mem_valid;
  assign gear_in_data = i_stream ? DMA_DATA_W'(i_strm_data) : i_mem_data;
  assign gear_in_units = i_stream ? DMA_CNT_W'(STRM_BYTES) : i_mem_bytes;

  irb_gearbox #(
      .UNIT_W   (SAMPLE_W),
      .IN_UNITS (DMA_BYTES),
      .OUT_UNITS(MBITS_GF256)
  ) u_gear (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_in_valid  (gear_in_valid),
      .o_in_ready  (gear_in_ready),
      .i_in_data   (gear_in_data),
      .i_in_units  (gear_in_units),
      .i_take_units(4'(mbits)),
      .o_out_valid (o_valid),
      .i_out_take  (i_take),
      .o_out_data  (gear_out)
  );

  always_comb begin
    for (int i = 0; i < SYM_W; i++) begin
      o_samples[i] = (i < mbits) ? gear_out[SAMPLE_W*i+:SAMPLE_W] : '0;
    end
  end

`ifndef SYNTHESIS
  a_no_stream_beat_from_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_stream |-> !o_strm_ready);

  a_mem_only_from_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_valid |-> !i_stream);
`endif

endmodule
