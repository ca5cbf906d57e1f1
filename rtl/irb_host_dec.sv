// Decode jobs of one ring from dispatch to the end of their output
//
// A dispatched decode job goes to irb_harq on the ring's context and takes the HARQ lock of its process. We start
// irb_core on the same context at dispatch, so the core plans the job while its samples load, and give the core
// its go once irb_harq reports the samples in. A job that fails in its sample stage never gets a go, and irb_host
// aborts it in the core instead. Two small FIFOs keep the window index of every job that had its go, because the
// core and the output writer report their results in go order. A job whose deadline is reached before its go ends
// there, a stream job only once its last beat is in. Its go is dropped, and its sample stage runs to its end.
module irb_host_dec
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // Dispatch from the job window
    input logic                             i_disp,
    input job_idx_t                         i_disp_idx,
    input desc_t                            i_disp_desc,
    input logic      [HARQ_PROCS-1:0][31:0] i_harq_base,
    input code_par_t [     SLOTS-1:0]       i_slot_par,

    output logic                  o_free,
    output logic [HARQ_PROCS-1:0] o_lock,
    output logic                  o_ctx_busy,

    // Events for the window, with the index they belong to
    output logic     o_harq_done,
    output logic     o_harq_done_go,
    output logic     o_harq_done_passed,
    output job_idx_t o_harq_idx,
    output logic     o_passed,
    output logic     o_passed_abort,
    output logic     o_go,
    output logic     o_core_stat,
    output job_idx_t o_core_idx,
    output logic     o_out_done,
    output job_idx_t o_out_idx,

    // irb_harq
    output logic             o_harq_valid,
    input  logic             i_harq_ready,
    output slot_t            o_harq_slot,
    output code_par_t        o_harq_par,
    output logic      [15:0] o_harq_s,
    output logic      [15:0] o_harq_pn,
    output logic      [ 1:0] o_harq_rv,
    output logic      [15:0] o_harq_e,
    output iter_t            o_harq_max_iter,
    output logic             o_harq_src_stream,
    output logic      [31:0] o_harq_src_addr,
    output logic      [31:0] o_harq_src_len,
    output logic             o_harq_harq_en,
    output logic             o_harq_harq_combine,
    output logic      [31:0] o_harq_harq_base,
    output proc_t            o_harq_proc,
    output mod_e             o_harq_mod,
    input  logic             i_harq_go_valid,
    input  logic             i_harq_done_valid,
    input  logic             i_last_beat,

    // irb_core
    output logic                o_core_start_valid,
    input  logic                i_core_start_ready,
    output slot_t               o_core_start_slot,
    output mod_e                o_core_start_mod,
    output code_par_t           o_core_start_par,
    output iter_t               o_core_start_max_iter,
    output ts_t                 o_core_start_deadline,
    output logic      [COL_W:0] o_core_start_info,
    output logic                o_core_go_valid,
    input  logic                i_core_stat_valid,

    // Output writer
    output logic            o_out_valid,
    input  logic            i_out_ready,
    output logic            o_out_dst_stream,
    output logic     [31:0] o_out_dst_addr,
    output dma_len_t        o_out_len,
    output logic     [ 7:0] o_out_tag,
    input  logic            i_out_done_valid
);

  localparam int unsigned DEC_CNT_W = DEC_FIFO_W + 1;

  logic harq_busy_r;
  logic harq_valid_r;
  job_idx_t harq_idx_r;
  logic harq_lock_en_r;
  proc_t harq_lock_proc_r;
  logic [HARQ_PROCS-1:0] lock_r;
  logic go_seen_r;
  logic due_r;
  logic beat_late_r;
  logic go_late_r;
  logic passed_r;
  logic last_in_r;

  logic go_pend_r;
  logic start_valid_r;
  logic started_r;
  logic core_go_r;
  logic out_valid_r;
  job_idx_t [DEC_FIFO_DEPTH-1:0] core_fifo_r;
  logic [DEC_FIFO_W-1:0] core_wr_r;
  logic [DEC_FIFO_W-1:0] core_rd_r;
  logic [DEC_CNT_W-1:0] core_cnt_r;
  job_idx_t [DEC_FIFO_DEPTH-1:0] out_fifo_r;
  logic [DEC_FIFO_W-1:0] out_wr_r;
  logic [DEC_FIFO_W-1:0] out_rd_r;
  logic [DEC_CNT_W-1:0] out_cnt_r;

  // Each job register keeps the whole descriptor, and its engine takes only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t harq_desc_r;
  desc_t out_desc_r;
  /* verilator lint_on UNUSEDSIGNAL */
  code_par_t harq_par_r;
  logic [31:0] harq_base_r;
  logic [COL_W:0] start_info_r;
  dma_len_t disp_len_r;
  dma_len_t out_len_r;

  logic start_take;
  logic start_cancel;
  logic job_passed;
  logic go_kept;
  logic sample_fail;
  logic go_issue;
  logic abort_issue;

  // The core takes a start and a go only in a cycle before the job's deadline. A job the core has started is
  // aborted there like one that failed in its sample stage. A stream job is left to irb_harq until its last beat
  // is in, because irb_harq ends it with MISSING_PACKET before that.
  assign job_passed = (start_valid_r || started_r) && due_r && (!harq_desc_r.src_stream || last_in_r);
  assign start_take = start_valid_r && !job_passed && i_core_start_ready;
  assign go_kept = i_harq_go_valid && !passed_r && !job_passed;

  // A job that ends in irb_harq without a go failed in its sample stage. If the core has not yet taken its
  // start, we withdraw the start. Otherwise irb_host aborts the job in the core, from the same events.
  assign sample_fail = i_harq_done_valid && !go_seen_r && !i_harq_go_valid;
  assign start_cancel = sample_fail && start_valid_r && !start_take;
  assign abort_issue = sample_fail && (started_r || start_take);

  // The core sees the go a cycle after its issue, so the go is held back from the cycle before the
  // job's deadline, and the job ends at the deadline instead
  assign go_issue = go_pend_r && (started_r || start_take) && !job_passed && !go_late_r && !out_valid_r &&
      (core_cnt_r != DEC_CNT_W'(DEC_FIFO_DEPTH)) && (out_cnt_r != DEC_CNT_W'(DEC_FIFO_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      harq_busy_r <= 1'b0;
      harq_valid_r <= 1'b0;
      harq_lock_en_r <= 1'b0;
      lock_r <= '0;
      go_seen_r <= 1'b0;
      passed_r <= 1'b0;
      last_in_r <= 1'b0;
      go_pend_r <= 1'b0;
      start_valid_r <= 1'b0;
      started_r <= 1'b0;
      core_go_r <= 1'b0;
      out_valid_r <= 1'b0;
      core_wr_r <= '0;
      core_rd_r <= '0;
      core_cnt_r <= '0;
      out_wr_r <= '0;
      out_rd_r <= '0;
      out_cnt_r <= '0;
    end else begin
      // Sample side and the HARQ process lock
      if (harq_valid_r && i_harq_ready) begin
        harq_valid_r <= 1'b0;
      end
      if (i_disp) begin
        harq_busy_r <= 1'b1;
        harq_valid_r <= 1'b1;
        harq_lock_en_r <= i_disp_desc.harq_en;
        go_seen_r <= 1'b0;
        passed_r <= 1'b0;
        last_in_r <= 1'b0;
        if (i_disp_desc.harq_en) begin
          lock_r[i_disp_desc.harq_proc] <= 1'b1;
        end
      end else if (i_harq_done_valid) begin
        harq_busy_r <= 1'b0;
        harq_lock_en_r <= 1'b0;
        if (harq_lock_en_r) begin
          lock_r[harq_lock_proc_r] <= 1'b0;
        end
      end
      if (i_harq_go_valid) begin
        go_seen_r <= 1'b1;
      end
      if (job_passed) begin
        passed_r <= 1'b1;
      end

      // A last beat before irb_harq has taken the job is the rest of an earlier job's packet. From D + 2
      // irb_harq has ended the job's intake with MISSING_PACKET, so a later last beat leaves the job to it.
      if (i_last_beat && harq_busy_r && !harq_valid_r && !beat_late_r) begin
        last_in_r <= 1'b1;
      end

      // Core start at dispatch, go after the samples, abort after a failed sample stage
      if (i_disp) begin
        start_valid_r <= 1'b1;
      end else if (start_take || start_cancel || job_passed) begin
        start_valid_r <= 1'b0;
      end
      started_r <= (started_r || start_take) && !go_issue && !abort_issue && !job_passed;
      if (go_kept) begin
        go_pend_r <= 1'b1;
      end else if (go_issue || job_passed) begin
        go_pend_r <= 1'b0;
      end
      core_go_r <= go_issue;
      if (go_issue) begin
        out_valid_r <= 1'b1;
      end else if (i_out_ready) begin
        out_valid_r <= 1'b0;
      end

      // Jobs in the core and in the output writer, in go order
      if (go_issue) begin
        core_wr_r <= core_wr_r + 1'b1;
        out_wr_r  <= out_wr_r + 1'b1;
      end
      if (i_core_stat_valid) begin
        core_rd_r <= core_rd_r + 1'b1;
      end
      if (i_out_done_valid) begin
        out_rd_r <= out_rd_r + 1'b1;
      end
      core_cnt_r <= core_cnt_r + DEC_CNT_W'(go_issue) - DEC_CNT_W'(i_core_stat_valid);
      out_cnt_r  <= out_cnt_r + DEC_CNT_W'(go_issue) - DEC_CNT_W'(i_out_done_valid);
    end
  end

  // Payloads, all taken at dispatch
  logic      [  COL_W:0] start_info;
  logic      [COL_W+3:0] out_bits;
  logic      [COL_W+3:0] out_bytes;
  code_par_t             disp_par;

  assign disp_par = i_slot_par[i_disp_desc.slot];
  assign start_info = disp_par.k - i_disp_desc.s[COL_W:0];
  assign out_bits = (disp_par.field == FIELD_GF256) ?
      {start_info, 3'b000} : ({start_info, 2'b00} + {1'b0, start_info, 1'b0});
  assign out_bytes = (out_bits + (COL_W + 4)'(7)) >> 3;

  // The go's late flag reads the job register alone, to keep the dispatch off its adder, so in the cycle after a
  // dispatch it still holds the previous job's value. No go is pending in that cycle, so it is not read then.
  // It equals ts_due_next(d, now + 1) but is formed from d - now - 1 to avoid an increment ahead of the adder.
  // d - now - 2 is not positive exactly when d - now - 1 is 0 or 1, or negative but not the most negative value.
  function automatic logic due_after_next(ts_t d, ts_t now);
    ts_t diff;
    diff = d + ~now;
    return (d != '0) && ((diff[TS_W-1:1] == '0) || (diff[TS_W-1] && (diff[TS_W-2:0] != '0)));
  endfunction

  // Deadline reached, counter past D + 1 as irb_harq's intake sees it, and deadline reached by the next cycle
  always_ff @(posedge i_clk) begin
    if (i_disp) begin
      due_r <= ts_due_next(i_disp_desc.deadline, i_now);
      beat_late_r <= (i_disp_desc.deadline != '0) && ts_later(i_now, i_disp_desc.deadline);
    end else begin
      due_r <= ts_due_next(harq_desc_r.deadline, i_now);
      beat_late_r <= (harq_desc_r.deadline != '0) && ts_later(i_now, harq_desc_r.deadline);
    end
    go_late_r <= due_after_next(harq_desc_r.deadline, i_now);
  end

  always_ff @(posedge i_clk) begin
    if (i_disp) begin
      harq_idx_r <= i_disp_idx;
      harq_desc_r <= i_disp_desc;
      harq_par_r <= disp_par;
      harq_base_r <= i_harq_base[i_disp_desc.harq_proc];
      harq_lock_proc_r <= i_disp_desc.harq_proc;
      start_info_r <= start_info;
      disp_len_r <= DMA_LEN_W'(out_bytes);
    end
    if (go_issue) begin
      out_desc_r <= harq_desc_r;
      out_len_r <= disp_len_r;
      core_fifo_r[core_wr_r] <= harq_idx_r;
      out_fifo_r[out_wr_r] <= harq_idx_r;
    end
  end

  assign o_free = !harq_busy_r && !go_pend_r && !start_valid_r && !started_r && !core_go_r;
  assign o_lock = lock_r;
  assign o_ctx_busy = start_valid_r;

  assign o_harq_done = i_harq_done_valid;
  assign o_harq_done_go = go_seen_r || i_harq_go_valid;
  assign o_harq_done_passed = passed_r || job_passed;
  assign o_harq_idx = harq_idx_r;
  assign o_passed = job_passed;
  assign o_passed_abort = job_passed && started_r;
  assign o_go = go_kept;
  assign o_core_stat = i_core_stat_valid;
  assign o_core_idx = core_fifo_r[core_rd_r];
  assign o_out_done = i_out_done_valid;
  assign o_out_idx = out_fifo_r[out_rd_r];

  assign o_harq_valid = harq_valid_r;
  assign o_harq_slot = harq_desc_r.slot;
  assign o_harq_par = harq_par_r;
  assign o_harq_s = harq_desc_r.s;
  assign o_harq_pn = harq_desc_r.pn;
  assign o_harq_rv = harq_desc_r.rv;
  assign o_harq_e = harq_desc_r.e;
  assign o_harq_max_iter = harq_desc_r.max_iter;
  assign o_harq_src_stream = harq_desc_r.src_stream;
  assign o_harq_src_addr = harq_desc_r.src_addr;
  assign o_harq_src_len = harq_desc_r.src_len;
  assign o_harq_harq_en = harq_desc_r.harq_en;
  assign o_harq_harq_combine = harq_desc_r.harq_combine;
  assign o_harq_harq_base = harq_base_r;
  assign o_harq_proc = harq_desc_r.harq_proc;
  assign o_harq_mod = harq_desc_r.modulation;

  assign o_core_start_valid = start_valid_r && !job_passed;
  assign o_core_start_slot = harq_desc_r.slot;
  assign o_core_start_mod = harq_desc_r.modulation;
  assign o_core_start_par = harq_par_r;
  assign o_core_start_max_iter = harq_desc_r.max_iter;
  assign o_core_start_deadline = harq_desc_r.deadline;
  assign o_core_start_info = start_info_r;
  assign o_core_go_valid = core_go_r;

  assign o_out_valid = out_valid_r;
  assign o_out_dst_stream = out_desc_r.dst_stream;
  assign o_out_dst_addr = out_desc_r.dst_addr;
  assign o_out_len = out_len_r;
  assign o_out_tag = out_desc_r.tag;

`ifndef SYNTHESIS
  a_harq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_harq_valid && !i_harq_ready |=> o_harq_valid && $stable(
      o_harq_src_addr
  ));

  // A start is withdrawn only for a job that has failed in its sample stage or reached its deadline
  a_start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_start_valid && !i_core_start_ready && !start_cancel |=>
      (o_core_start_valid || job_passed) && $stable(
      o_core_start_deadline
  ));

  // A job is dispatched only before its deadline, and the start it offers ends before a go can follow
  logic disp_due;
  assign disp_due = ts_due_next(i_disp_desc.deadline, i_now - 1'b1);

  a_dispatch_before_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_disp && !i_disp_desc.src_stream |-> !disp_due);

  a_late_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_late_r == ts_due_next(
      $past(harq_desc_r.deadline), $past(i_now) + 1'b1
  ));

  a_no_go_after_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp |=> !go_pend_r);

  // The core's go comes before the job's deadline
  a_core_go_before_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_go_r |-> !due_r);

  a_passed_no_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r |-> !go_pend_r && !started_r && !core_go_r);

  a_fail_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sample_fail |-> start_valid_r || started_r || passed_r);

  a_go_or_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(go_issue && abort_issue));

  a_go_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      core_go_r |-> !started_r && !start_valid_r);

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_dst_addr
  ));

  a_disp_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp |-> o_free);

  a_lock_free_at_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_disp && i_disp_desc.harq_en |-> !lock_r[i_disp_desc.harq_proc]);

  a_done_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_harq_done_valid || i_harq_go_valid) |-> harq_busy_r);

  a_go_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_harq_go_valid |-> !go_pend_r && !go_seen_r);

  // irb_harq gives a stream job its go only after the packet's TLAST
  a_stream_go_after_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) core_go_r && harq_desc_r.src_stream |-> last_in_r);

  a_fifo_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_core_stat_valid |-> core_cnt_r != '0) and (i_out_done_valid |-> out_cnt_r != '0));
`endif

endmodule
