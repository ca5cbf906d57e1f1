// Input stream packets matched to the queued stream jobs of the urgent ring
//
// We look at the first beat of a packet with TREADY low and compare its TID with the tags of the queued jobs,
// oldest first. A match makes that job the packet's owner and ends every queued job ahead of it, and no match
// drops the packet through TLAST. The owner's beats pass to irb_harq once the job has been dispatched there, and
// from then on through TLAST, whatever becomes of the job, because irb_harq takes the rest of the packet of a job
// that ends early. A packet whose owner ended before its dispatch is consumed here without counting a drop.
module irb_host_stream
  import irb_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fatal,

    // Input stream
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,
    input  logic [63:0] s_axis_tdata,
    input  logic        s_axis_tlast,
    input  logic [ 7:0] s_axis_tid,

    // Hand-off to irb_harq
    output logic        o_strm_valid,
    input  logic        i_strm_ready,
    output logic [63:0] o_strm_data,
    output logic        o_strm_last,
    output logic        o_strm_hold_last,

    // Stream queue of the urgent ring
    input  logic     [JOBS-1:0]      i_queued,
    input  logic     [JOBS-1:0][7:0] i_queued_tag,
    input  job_idx_t                 i_head_ptr,
    input  logic                     i_match_allow,
    output logic                     o_match,
    output job_idx_t                 o_match_idx,
    output logic     [JOBS-1:0]      o_missing,
    output logic                     o_owner_valid,
    output job_idx_t                 o_owner_idx,
    input  logic                     i_owner_fwd,
    input  logic                     i_owner_dead,
    input  logic                     i_ctx_busy,

    output logic o_drop,
    output logic o_busy,
    output logic o_wait
);

  typedef enum logic [1:0] {
    PKT_IDLE,
    PKT_OWNED,
    PKT_SKIP,
    PKT_DROP
  } pkt_state_e;

  pkt_state_e state_r;
  job_idx_t owner_r;
  logic owner_sent_r;

  // Match at the first beat
  logic found;
  job_idx_t found_idx;
  job_idx_t found_age;
  logic decide;

  always_comb begin
    found = 1'b0;
    found_idx = i_head_ptr;
    found_age = '0;
    for (int k = JOBS - 1; k >= 0; k--) begin
      if (i_queued[i_head_ptr+job_idx_t'(k)] && (i_queued_tag[i_head_ptr+job_idx_t'(k)] == s_axis_tid)) begin
        found = 1'b1;
        found_idx = i_head_ptr + job_idx_t'(k);
        found_age = job_idx_t'(k);
      end
    end
    for (int i = 0; i < JOBS; i++) begin
      o_missing[i] = decide && found && i_queued[i] && ((job_idx_t'(i) - i_head_ptr) < found_age);
    end
  end

  assign decide = !i_fatal && (state_r == PKT_IDLE) && s_axis_tvalid && i_match_allow;
  assign o_match = decide && found;
  assign o_match_idx = found_idx;
  assign o_drop = decide && !found;

  // Packet state
  logic beat;
  logic pass;

  assign pass = (state_r == PKT_OWNED) && (i_owner_fwd || owner_sent_r);
  assign s_axis_tready = !i_fatal &&
      (pass ? i_strm_ready : ((state_r == PKT_SKIP) || (state_r == PKT_DROP)));
  assign beat = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PKT_IDLE;
    end else begin
      unique case (state_r)
        PKT_IDLE: begin
          if (o_match) begin
            state_r <= PKT_OWNED;
          end else if (o_drop) begin
            state_r <= PKT_DROP;
          end
        end
        PKT_OWNED: begin
          if (beat && s_axis_tlast) begin
            state_r <= PKT_IDLE;
          end else if (i_owner_dead && !owner_sent_r) begin
            state_r <= PKT_SKIP;
          end
        end
        PKT_SKIP, PKT_DROP: begin
          if (beat && s_axis_tlast) begin
            state_r <= PKT_IDLE;
          end
        end
        default: state_r <= PKT_IDLE;
      endcase
    end
  end

  // Owner dispatched
  // The owner's job can end and retire before TLAST, and its window entry can then take a new job. We keep the
  // dispatch here, so the rest of the packet still goes to irb_harq and the entry's new job never sees this
  // packet as its own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_sent_r <= 1'b0;
    end else if (state_r != PKT_OWNED) begin
      owner_sent_r <= 1'b0;
    end else if (i_owner_fwd) begin
      owner_sent_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_match) begin
      owner_r <= found_idx;
    end
  end

  assign o_owner_valid = (state_r == PKT_OWNED) && !owner_sent_r;
  assign o_owner_idx = owner_r;

  // The owner's last beat waits until context 1 of the core can take a new job
  assign o_strm_valid = pass && s_axis_tvalid && !i_fatal;
  assign o_strm_data = s_axis_tdata;
  assign o_strm_last = s_axis_tlast;
  assign o_strm_hold_last = i_ctx_busy;

  assign o_busy = (state_r != PKT_IDLE);
  assign o_wait = |i_queued;

`ifndef SYNTHESIS
  a_tready_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s_axis_tready |-> (state_r != PKT_IDLE));

  a_pass_when_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_strm_valid && i_strm_ready |-> beat);

  a_tid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tid
  ));

  a_owner_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == PKT_OWNED) && !(beat && s_axis_tlast) |=> $stable(
      owner_r
  ));

  a_match_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_match |=> !o_match);
`endif

endmodule
