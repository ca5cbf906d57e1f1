// Output packer for the information symbols of a finished job
// The packet is every information symbol's m bits back to back, so a beat is a fixed slice of the
// decision store's first columns. We send one beat per cycle while the output is ready and zero the
// bits after the last information symbol.
module irb_dec_pack
  import irb_pkg::*;
#(
    parameter int unsigned OUT_W = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // Packet start
    input  logic             i_start_valid,
    output logic             o_idle,
    input  ctx_t             i_start_ctx,
    input  field_e           i_start_field,
    input  logic   [COL_W:0] i_start_info,

    // Decisions of the job being packed, by column
    input sym_t [N_MAX-1:0] i_dec,

    // Packed information symbols
    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [OUT_W-1:0] o_out_data,
    output logic             o_out_last,
    output ctx_t             o_out_ctx,

    // Last beat sent
    output logic o_done_valid
);

  localparam int unsigned STREAM_W = N_MAX * SYM_W;
  localparam int unsigned BEATS_MAX = (STREAM_W + OUT_W - 1) / OUT_W;
  localparam int unsigned BEAT_W = $clog2(BEATS_MAX + 1);
  localparam int unsigned BITS_W = $clog2(STREAM_W + 1) + 1;
  localparam int unsigned STREAM_PAD = BEATS_MAX * OUT_W;

  typedef enum logic {
    PACK_IDLE,
    PACK_RUN
  } pack_state_e;

  pack_state_e                  state_r;
  ctx_t                         ctx_r;
  field_e                       field_r;
  logic        [    BEAT_W-1:0] beat_r;
  logic        [    BITS_W-1:0] left_r;
  logic        [    BITS_W-1:0] bits;
  logic        [STREAM_PAD-1:0] stream;
  logic        [     OUT_W-1:0] data;
  logic                         last;
  logic                         fire;
  logic                         out_free;

  // Information bits of the job, info * m by shifts
  always_comb begin
    logic [BITS_W-1:0] info;
    info = BITS_W'(i_start_info);
    if (i_start_field == FIELD_GF256) bits = info << 3;
    else bits = (info << 2) + (info << 1);
  end

  // Beat slice
  always_comb begin
    stream = '0;
    for (int j = 0; j < N_MAX; j++) begin
      if (field_r == FIELD_GF256) begin
        stream[j*MBITS_GF256+:MBITS_GF256] = MBITS_GF256'(i_dec[j]);
      end else begin
        stream[j*MBITS_GF64+:MBITS_GF64] = i_dec[j][MBITS_GF64-1:0];
      end
    end
    data = stream[beat_r*OUT_W+:OUT_W];
    for (int b = 0; b < OUT_W; b++) begin
      if (BITS_W'(b) >= left_r) data[b] = 1'b0;
    end
    last = left_r <= BITS_W'(OUT_W);
  end

  assign out_free = !o_out_valid || i_out_ready;
  assign fire     = state_r == PACK_RUN && out_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= PACK_IDLE;
      beat_r      <= '0;
      left_r      <= '0;
      o_out_valid <= 1'b0;
    end else begin
      if (out_free) o_out_valid <= fire;
      case (state_r)
        PACK_IDLE: begin
          if (i_start_valid) begin
            state_r <= PACK_RUN;
            beat_r  <= '0;
            left_r  <= bits;
          end
        end
        PACK_RUN: begin
          if (fire) begin
            beat_r <= beat_r + 1'b1;
            left_r <= left_r - BITS_W'(OUT_W);
            if (last) state_r <= PACK_IDLE;
          end
        end
        default: state_r <= PACK_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == PACK_IDLE && i_start_valid) begin
      ctx_r   <= i_start_ctx;
      field_r <= i_start_field;
    end
    if (fire) begin
      o_out_data <= data;
      o_out_last <= last;
      o_out_ctx  <= ctx_r;
    end
  end

  assign o_idle       = state_r == PACK_IDLE;
  assign o_done_valid = fire && last;

`ifndef SYNTHESIS
  // Starts only when idle, with at least one information symbol
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> o_idle);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> i_start_info != '0);

  // Output handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_data
  ) && $stable(
      o_out_last
  ) && $stable(
      o_out_ctx
  ));
`endif

endmodule
