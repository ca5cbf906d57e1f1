// Job window of one submission ring
//
// An entry is allocated when its descriptor is requested and filled at the last response beat, both in ring
// order, and retirement frees the head entry. Between the two we record each step of the job (dispatch,
// engine results, the HARQ stage, core status and output) and derive from them whether the job is done, is
// waiting for its stream packet or has reached its deadline.
module irb_host_window
  import irb_pkg::*;
  import irb_host_pkg::*;
#(
    parameter logic URGENT = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // Allocation and fill
    input logic      i_alloc,
    input ring_idx_t i_alloc_index,
    input seq_t      i_alloc_seq,
    input logic      i_alloc_announced,
    input load_id_t  i_alloc_load_id,
    input logic      i_fill,
    input logic      i_fill_err,
    input desc_t     i_fill_desc,

    // Job progress
    input logic                i_disp,
    input logic                i_disp_harq,
    input logic                i_disp_slot_err,
    input job_idx_t            i_disp_idx,
    input logic                i_load_done,
    input job_idx_t            i_load_idx,
    input logic                i_enc_done,
    input job_idx_t            i_enc_idx,
    input logic                i_harq_done,
    input logic                i_harq_go,
    input logic                i_harq_passed,
    input job_idx_t            i_harq_idx,
    input logic                i_core_stat,
    input job_idx_t            i_core_idx,
    input logic                i_out_done,
    input job_idx_t            i_out_idx,
    input logic                i_match,
    input job_idx_t            i_match_idx,
    input logic     [JOBS-1:0] i_missing,
    input logic                i_head_pop,

    // Window
    output logic      [JOBS-1:0] o_valid,
    output logic      [JOBS-1:0] o_filled,
    output logic      [JOBS-1:0] o_checked,
    output logic      [JOBS-1:0] o_disp,
    output logic      [JOBS-1:0] o_done,
    output logic      [JOBS-1:0] o_sent,
    output logic      [JOBS-1:0] o_announced,
    output logic      [JOBS-1:0] o_stream,
    output logic      [JOBS-1:0] o_queued,
    output logic      [JOBS-1:0] o_expired,
    output logic      [JOBS-1:0] o_passed,
    output desc_t     [JOBS-1:0] o_desc,
    output ring_idx_t [JOBS-1:0] o_index,
    output seq_t      [JOBS-1:0] o_seq,
    output load_id_t  [JOBS-1:0] o_load_id,
    output job_idx_t             o_alloc_ptr,
    output job_idx_t             o_fill_ptr,
    output job_idx_t             o_head_ptr,
    output logic                 o_full,
    output logic                 o_empty,
    output logic                 o_queue_full,
    output logic                 o_queue_busy
);

  localparam int unsigned JOB_CNT_W = JOB_W + 1;
  localparam int unsigned QUEUE_CNT_W = JOB_W + 2;

  logic [JOBS-1:0] valid_r;
  logic [JOBS-1:0] filled_r;
  logic [JOBS-1:0] checked_r;
  logic [JOBS-1:0] disp_r;
  logic [JOBS-1:0] done_r;
  logic [JOBS-1:0] announced_r;
  logic [JOBS-1:0] sent_r;
  logic [JOBS-1:0] packet_r;
  logic [JOBS-1:0] harq_r;
  logic [JOBS-1:0] go_r;
  logic [JOBS-1:0] late_r;
  logic [JOBS-1:0] core_r;
  logic [JOBS-1:0] out_r;
  logic [JOBS-1:0] expired_r;
  logic [JOBS-1:0] due_r;
  load_id_t [JOBS-1:0] load_id_r;
  desc_t [JOBS-1:0] desc_r;
  ring_idx_t [JOBS-1:0] index_r;
  seq_t [JOBS-1:0] seq_r;
  job_idx_t alloc_ptr_r;
  job_idx_t fill_ptr_r;
  job_idx_t head_ptr_r;
  logic [JOB_CNT_W-1:0] cnt_r;

  // Job state
  logic [JOBS-1:0] done;
  logic [JOBS-1:0] stream;
  logic [JOBS-1:0] deadline;
  logic [JOBS-1:0] expired;
  logic [JOBS-1:0] waiting;
  logic [JOBS-1:0] passed;
  logic [JOBS-1:0] queued;

  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      done[i] = done_r[i] || ((desc_r[i].job_type == JOB_DECODE) && harq_r[i] &&
          (!go_r[i] || late_r[i] || (core_r[i] && out_r[i])));
      stream[i] = URGENT && desc_r[i].src_stream;
      queued[i] = valid_r[i] && filled_r[i] && !done[i] && stream[i] && !packet_r[i];

      // A stream job whose packet has not reached irb_harq ends at its deadline. The compare is registered,
      // and the entry is checked again when the result is used.
      deadline[i] = valid_r[i] && filled_r[i] && stream[i] && (desc_r[i].deadline != '0) &&
          ts_later(i_now, desc_r[i].deadline);
      expired[i] = expired_r[i] && valid_r[i] && !done[i] && !sent_r[i];

      // Any other decode job ends in the cycle its deadline is reached, if it has not been dispatched by then
      waiting[i] = valid_r[i] && checked_r[i] && !done[i] && !disp_r[i] &&
          (desc_r[i].job_type == JOB_DECODE) && !stream[i];
      passed[i] = waiting[i] && due_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expired_r <= '0;
    end else begin
      expired_r <= deadline;
    end
    for (int i = 0; i < JOBS; i++) begin
      due_r[i] <= ts_due_next(desc_r[i].deadline, i_now);
    end
  end

  // Stream jobs in the window and descriptors in flight, which become stream jobs on the urgent ring
  logic [QUEUE_CNT_W-1:0] queue_count;
  logic [QUEUE_CNT_W-1:0] queue_load;

  always_comb begin
    queue_count = '0;
    queue_load  = '0;
    for (int i = 0; i < JOBS; i++) begin
      queue_count = queue_count + QUEUE_CNT_W'(queued[i]);
      queue_load  = queue_load + QUEUE_CNT_W'(queued[i]) + QUEUE_CNT_W'(valid_r[i] && !filled_r[i]);
    end
  end

  assign o_queue_full = (queue_count == QUEUE_CNT_W'(STREAM_QUEUE));
  assign o_queue_busy = (queue_load >= QUEUE_CNT_W'(STREAM_QUEUE));

  // Updates
  logic [JOBS-1:0] missing;

  assign missing = i_missing | expired;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      filled_r <= '0;
      checked_r <= '0;
      disp_r <= '0;
      done_r <= '0;
      sent_r <= '0;
      packet_r <= '0;
      harq_r <= '0;
      go_r <= '0;
      late_r <= '0;
      core_r <= '0;
      out_r <= '0;
      announced_r <= '0;
      alloc_ptr_r <= '0;
      fill_ptr_r <= '0;
      head_ptr_r <= '0;
      cnt_r <= '0;
    end else begin
      checked_r <= valid_r & filled_r;

      // Allocate at the request
      if (i_alloc) begin
        valid_r[alloc_ptr_r] <= 1'b1;
        filled_r[alloc_ptr_r] <= 1'b0;
        checked_r[alloc_ptr_r] <= 1'b0;
        disp_r[alloc_ptr_r] <= 1'b0;
        done_r[alloc_ptr_r] <= 1'b0;
        sent_r[alloc_ptr_r] <= 1'b0;
        packet_r[alloc_ptr_r] <= 1'b0;
        harq_r[alloc_ptr_r] <= 1'b0;
        go_r[alloc_ptr_r] <= 1'b0;
        late_r[alloc_ptr_r] <= 1'b0;
        core_r[alloc_ptr_r] <= 1'b0;
        out_r[alloc_ptr_r] <= 1'b0;
        announced_r[alloc_ptr_r] <= i_alloc_announced;
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end

      // Fill at the last beat
      if (i_fill) begin
        filled_r[fill_ptr_r] <= 1'b1;
        done_r[fill_ptr_r] <= i_fill_err;
        fill_ptr_r <= fill_ptr_r + 1'b1;
      end

      if (i_disp) begin
        disp_r[i_disp_idx] <= 1'b1;
      end
      if (i_disp_harq) begin
        sent_r[i_disp_idx] <= 1'b1;
      end
      if (i_disp_slot_err) begin
        done_r[i_disp_idx] <= 1'b1;
      end
      if (i_load_done) begin
        done_r[i_load_idx] <= 1'b1;
      end
      if (i_enc_done) begin
        done_r[i_enc_idx] <= 1'b1;
      end
      if (i_harq_done) begin
        harq_r[i_harq_idx] <= 1'b1;
      end
      if (i_harq_go) begin
        go_r[i_harq_idx] <= 1'b1;
      end
      if (i_harq_passed) begin
        late_r[i_harq_idx] <= 1'b1;
      end
      if (i_core_stat) begin
        core_r[i_core_idx] <= 1'b1;
      end
      if (i_out_done) begin
        out_r[i_out_idx] <= 1'b1;
      end

      // Stream jobs leave the queue at their packet or end without one
      if (i_match) begin
        packet_r[i_match_idx] <= 1'b1;
      end
      for (int i = 0; i < JOBS; i++) begin
        if (missing[i] || passed[i]) begin
          done_r[i] <= 1'b1;
        end
      end

      if (i_head_pop) begin
        valid_r[head_ptr_r] <= 1'b0;
        head_ptr_r <= head_ptr_r + 1'b1;
      end
      cnt_r <= cnt_r + JOB_CNT_W'(i_alloc) - JOB_CNT_W'(i_head_pop);
    end
  end

  // Payload
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      load_id_r[alloc_ptr_r] <= i_alloc_load_id;
      index_r[alloc_ptr_r] <= i_alloc_index;
      seq_r[alloc_ptr_r] <= i_alloc_seq;
    end
    if (i_fill) begin
      desc_r[fill_ptr_r] <= i_fill_desc;
    end
  end

  assign o_valid = valid_r;
  assign o_filled = filled_r;
  assign o_checked = checked_r;
  assign o_disp = disp_r;
  assign o_done = done;
  assign o_sent = sent_r;
  assign o_announced = announced_r;
  assign o_stream = stream;
  assign o_queued = queued;
  assign o_expired = expired;
  assign o_passed = passed;
  assign o_desc = desc_r;
  assign o_index = index_r;
  assign o_seq = seq_r;
  assign o_load_id = load_id_r;
  assign o_alloc_ptr = alloc_ptr_r;
  assign o_fill_ptr = fill_ptr_r;
  assign o_head_ptr = head_ptr_r;
  assign o_full = (cnt_r == JOB_CNT_W'(JOBS));
  assign o_empty = (cnt_r == '0);

`ifndef SYNTHESIS
  a_fill_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill |-> valid_r[fill_ptr_r] && !filled_r[fill_ptr_r]);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !o_full);
`endif

endmodule
