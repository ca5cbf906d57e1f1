// Proof bench of the pending-load rule for the stream samples of the urgent ring
//
// The urgent ring's job window, its first dispatch stage and the stream matcher are wired as irb_host_ring and
// irb_host wire them, and the second dispatch stage is modelled as the ring's: it dispatches a live candidate
// whenever it likes, to irb_harq for a decode job with a valid slot. The environment fetches, fills, reports
// progress and retires as the window proof's does, hands out numbers from a counter and keeps the pending loads
// as the pick proofs do, and drives the input stream freely. We check that the beats of a packet pass to irb_harq
// only while no pending load of its owner's bank with a smaller number is unfinished, for as long as the owner's
// window entry still holds the job.
module irb_fv_stream
  import irb_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,
    input logic i_fatal,

    input logic        s_axis_tvalid,
    input logic [63:0] s_axis_tdata,
    input logic        s_axis_tlast,
    input logic [ 7:0] s_axis_tid,
    input logic        i_strm_ready,
    input logic        i_match_ready,
    input logic        i_ctx_busy,

    input logic  i_alloc,
    input seq_t  i_alloc_seq,
    input logic  i_fill,
    input logic  i_fill_read_err,
    input desc_t i_fill_desc,

    input logic     i_disp_go,
    input logic     i_harq_done,
    input logic     i_harq_go,
    input logic     i_harq_passed,
    input job_idx_t i_harq_idx,
    input logic     i_core_stat,
    input job_idx_t i_core_idx,
    input logic     i_out_done,
    input job_idx_t i_out_idx,
    input logic     i_head_pop,

    input logic [JOBS-1:0] i_other_live,
    input logic [JOBS-1:0] i_other_known,
    input logic [JOBS-1:0] i_other_bank,
    input seq_t [JOBS-1:0] i_other_seq,
    input logic            i_other_log_valid,
    input seq_t            i_other_log_seq,

    input logic  [LOADS_MAX-1:0] i_pl_valid,
    input logic  [LOADS_MAX-1:0] i_pl_done,
    input slot_t [LOADS_MAX-1:0] i_pl_slot,
    input seq_t  [LOADS_MAX-1:0] i_pl_seq,

    input logic [SLOTS-1:0] i_slot_valid,
    input logic [      1:0] i_advance
);

  // Numbers in use stay within a quarter of the number space behind the counter
  localparam seq_t SPAN = seq_t'(1 << (SEQ_W - 2));
  localparam int unsigned CNT_W = JOB_W + 1;

  // Encoding of PKT_OWNED in irb_host_stream, which the frontend cannot reach by name
  localparam logic [1:0] PKT_OWNED = 2'd1;

  logic started = 1'b0;
  logic check;

  always_ff @(posedge i_clk) started <= 1'b1;
  assign check = started && i_rst_n;

  // Window
  logic [JOBS-1:0] valid;
  logic [JOBS-1:0] filled;
  logic [JOBS-1:0] checked;
  logic [JOBS-1:0] disp;
  logic [JOBS-1:0] done;
  logic [JOBS-1:0] sent;
  logic [JOBS-1:0] announced;
  logic [JOBS-1:0] stream;
  logic [JOBS-1:0] queued;
  logic [JOBS-1:0] expired;
  logic [JOBS-1:0] passed;
  desc_t [JOBS-1:0] desc;
  ring_idx_t [JOBS-1:0] index;
  seq_t [JOBS-1:0] seq;
  load_id_t [JOBS-1:0] load_id;
  job_idx_t alloc_ptr;
  job_idx_t fill_ptr;
  job_idx_t head_ptr;
  logic full;
  logic empty;
  logic queue_full;
  logic queue_busy;

  // Dispatch
  logic cand_valid;
  job_idx_t cand_idx;
  desc_t cand_desc;
  logic cand_live;
  logic disp_fire;
  logic disp_harq;
  logic disp_slot_err;

  // Stream
  logic tready;
  logic strm_valid;
  logic [63:0] strm_data;
  logic strm_last;
  logic strm_hold_last;
  logic match;
  job_idx_t match_idx;
  logic [JOBS-1:0] missing;
  logic owner_valid;
  job_idx_t owner_idx;
  logic owner_fwd;
  logic owner_dead;
  logic match_allow;
  logic drop;
  logic busy;
  logic wait_queue;
  logic [JOBS-1:0][7:0] queued_tag;

  irb_host_window #(
      .URGENT(1'b1)
  ) u_window (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (i_now),
      .i_alloc          (i_alloc),
      .i_alloc_index    ('0),
      .i_alloc_seq      (i_alloc_seq),
      .i_alloc_announced(1'b0),
      .i_alloc_load_id  ('0),
      .i_fill           (i_fill),
      .i_fill_err       (i_fill_read_err || i_fill_desc.job_type != JOB_DECODE),
      .i_fill_desc      (i_fill_desc),
      .i_disp           (disp_fire),
      .i_disp_harq      (disp_harq),
      .i_disp_slot_err  (disp_slot_err),
      .i_disp_idx       (cand_idx),
      .i_load_done      (1'b0),
      .i_load_idx       ('0),
      .i_enc_done       (1'b0),
      .i_enc_idx        ('0),
      .i_harq_done      (i_harq_done),
      .i_harq_go        (i_harq_go),
      .i_harq_passed    (i_harq_passed),
      .i_harq_idx       (i_harq_idx),
      .i_core_stat      (i_core_stat),
      .i_core_idx       (i_core_idx),
      .i_out_done       (i_out_done),
      .i_out_idx        (i_out_idx),
      .i_match          (match),
      .i_match_idx      (match_idx),
      .i_missing        (missing),
      .i_head_pop       (i_head_pop),
      .o_valid          (valid),
      .o_filled         (filled),
      .o_checked        (checked),
      .o_disp           (disp),
      .o_done           (done),
      .o_sent           (sent),
      .o_announced      (announced),
      .o_stream         (stream),
      .o_queued         (queued),
      .o_expired        (expired),
      .o_passed         (passed),
      .o_desc           (desc),
      .o_index          (index),
      .o_seq            (seq),
      .o_load_id        (load_id),
      .o_alloc_ptr      (alloc_ptr),
      .o_fill_ptr       (fill_ptr),
      .o_head_ptr       (head_ptr),
      .o_full           (full),
      .o_empty          (empty),
      .o_queue_full     (queue_full),
      .o_queue_busy     (queue_busy)
  );

  irb_host_pick #(
      .URGENT(1'b1)
  ) u_pick (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_head_ptr       (head_ptr),
      .i_valid          (valid),
      .i_filled         (filled),
      .i_checked        (checked),
      .i_disp           (disp),
      .i_done           (done),
      .i_stream         (stream),
      .i_ending         (expired | passed),
      .i_desc           (desc),
      .i_seq            (seq),
      .i_other_live     (i_other_live),
      .i_other_known    (i_other_known),
      .i_other_bank     (i_other_bank),
      .i_other_seq      (i_other_seq),
      .i_other_log_valid(i_other_log_valid),
      .i_other_log_seq  (i_other_log_seq),
      .i_pl_valid       (i_pl_valid),
      .i_pl_done        (i_pl_done),
      .i_pl_slot        (i_pl_slot),
      .i_pl_seq         (i_pl_seq),
      .i_owner_valid    (owner_valid),
      .i_owner_idx      (owner_idx),
      .i_disp_fire      (disp_fire),
      .o_cand_valid     (cand_valid),
      .o_cand_idx       (cand_idx),
      .o_cand_desc      (cand_desc)
  );

  // Second dispatch stage of the urgent ring, with irb_harq taking a job whenever i_disp_go is high
  assign cand_live = cand_valid && !i_fatal && !expired[cand_idx] && !passed[cand_idx];
  assign disp_slot_err = cand_live && (cand_desc.job_type != JOB_LOAD) && !i_slot_valid[cand_desc.slot];
  assign disp_harq = cand_live && !disp_slot_err && (cand_desc.job_type == JOB_DECODE) && i_disp_go;
  assign disp_fire = disp_slot_err || disp_harq;

  // Stream queue wiring of irb_host_ring
  always_comb begin
    for (int i = 0; i < JOBS; i++) queued_tag[i] = desc[i].tag;
  end

  assign match_allow = (|queued) && i_match_ready;
  assign owner_fwd   = sent[owner_idx];
  assign owner_dead  = done[owner_idx] && !sent[owner_idx];

  irb_host_stream u_stream (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fatal         (i_fatal),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tid      (s_axis_tid),
      .o_strm_valid    (strm_valid),
      .i_strm_ready    (i_strm_ready),
      .o_strm_data     (strm_data),
      .o_strm_last     (strm_last),
      .o_strm_hold_last(strm_hold_last),
      .i_queued        (queued),
      .i_queued_tag    (queued_tag),
      .i_head_ptr      (head_ptr),
      .i_match_allow   (match_allow),
      .o_match         (match),
      .o_match_idx     (match_idx),
      .o_missing       (missing),
      .o_owner_valid   (owner_valid),
      .o_owner_idx     (owner_idx),
      .i_owner_fwd     (owner_fwd),
      .i_owner_dead    (owner_dead),
      .i_ctx_busy      (i_ctx_busy),
      .o_drop          (drop),
      .o_busy          (busy),
      .o_wait          (wait_queue)
  );

  // Number counter and the previous cycle's loads
  seq_t next_r = seq_t'(1);
  seq_t next_prev_r;
  logic [LOADS_MAX-1:0] pl_valid_prev_r;
  logic [LOADS_MAX-1:0] pl_done_prev_r;
  slot_t [LOADS_MAX-1:0] pl_slot_prev_r;
  seq_t [LOADS_MAX-1:0] pl_seq_prev_r;
  logic seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) next_r <= seq_t'(1);
    else next_r <= next_r + seq_t'(i_advance);
    seen_r <= 1'b1;
    next_prev_r <= next_r;
    pl_valid_prev_r <= i_pl_valid;
    pl_done_prev_r <= i_pl_done;
    pl_slot_prev_r <= i_pl_slot;
    pl_seq_prev_r <= i_pl_seq;
  end

  function automatic logic recent(seq_t number, seq_t next);
    seq_t behind;
    behind = next - number;
    return behind != '0 && behind <= SPAN;
  endfunction

  function automatic logic fresh(seq_t number, seq_t next_before, seq_t next);
    return !seq_before(number, next_before) && seq_before(number, next);
  endfunction

  // Environment: the fetch allocates while the window has room and fills in request order, every job takes a
  // number already handed out, retirement pops a filled head that is done, and a new pending load takes a new
  // number
  always_comb begin
    if (!started) assume (!i_rst_n);
    if (!i_rst_n) assume (i_pl_valid == '0);
    if (i_alloc) assume (!full && recent(i_alloc_seq, next_r));
    if (i_fill) assume (valid[fill_ptr] && !filled[fill_ptr]);
    if (i_head_pop) assume (valid[head_ptr] && filled[head_ptr] && done[head_ptr]);
  end

  for (genvar i = 0; i < JOBS; i++) begin : g_entry
    always_comb begin
      if (valid[i]) assume (recent(seq[i], next_r));
    end
  end

  for (genvar k = 0; k < LOADS_MAX; k++) begin : g_load
    always_comb begin
      if (i_pl_valid[k]) assume (recent(i_pl_seq[k], next_r));
      if (check && seen_r) begin
        if (pl_valid_prev_r[k] && i_pl_valid[k]) begin
          assume (i_pl_slot[k] == pl_slot_prev_r[k] && i_pl_seq[k] == pl_seq_prev_r[k]);
          assume (!pl_done_prev_r[k] || i_pl_done[k]);
        end
        if (pl_valid_prev_r[k] && !i_pl_valid[k]) assume (pl_done_prev_r[k]);
        if (!pl_valid_prev_r[k] && i_pl_valid[k]) begin
          assume (!i_pl_done[k] && fresh(i_pl_seq[k], next_prev_r, next_r));
        end
      end
    end
  end

  // Owner's entry taken by a new job since the match
  logic owner_moved_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || match) owner_moved_r <= 1'b0;
    else if (i_alloc && alloc_ptr == owner_idx) owner_moved_r <= 1'b1;
  end

  // Pending loads of an entry's bank numbered below it
  logic [JOBS-1:0] clear;

  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      clear[i] = 1'b1;
      for (int k = 0; k < LOADS_MAX; k++) begin
        if (i_pl_valid[k] && !i_pl_done[k] && i_pl_slot[k][BANK_BIT] == desc[i].slot[BANK_BIT] &&
            seq_before(
                i_pl_seq[k], seq[i]
            )) begin
          clear[i] = 1'b0;
        end
      end
    end
  end

  // Helper invariants for the induction: the window's pointers and count, the first stage's registered rule and
  // candidate, every entry sent to irb_harq being a filled decode job with no pending load ahead of it, and a
  // packet whose owner was dispatched keeping the owner's entry marked sent until a new job takes it
  job_idx_t [JOBS-1:0] age;

  always_comb begin
    for (int i = 0; i < JOBS; i++) age[i] = job_idx_t'(i) - head_ptr;
  end

  always_comb begin
    if (check) begin
      h_count : assert (u_window.cnt_r <= CNT_W'(JOBS));
      h_alloc_ptr : assert (alloc_ptr == head_ptr + job_idx_t'(u_window.cnt_r));
      h_cand_entry : assert (!cand_valid || (valid[cand_idx] && filled[cand_idx]));
      h_cand_desc :
      assert (!cand_valid || (cand_desc.job_type == desc[cand_idx].job_type &&
          cand_desc.slot == desc[cand_idx].slot));
      h_cand_clear : assert (!cand_valid || cand_desc.job_type == JOB_LOAD || clear[cand_idx]);
      h_owned_code : assert (!owner_valid || u_stream.state_r == PKT_OWNED);
      h_owner_sent :
      assert (!(u_stream.state_r == PKT_OWNED && u_stream.owner_sent_r && !owner_moved_r) ||
          sent[owner_idx]);
    end
  end

  for (genvar i = 0; i < JOBS; i++) begin : g_help
    always_comb begin
      if (check) begin
        h_valid : assert (valid[i] == ({1'b0, age[i]} < u_window.cnt_r));
        if (valid[i] && sent[i]) begin
          h_sent : assert (filled[i] && desc[i].job_type == JOB_DECODE && clear[i]);
        end
        if (seen_r && valid[i] && checked[i] && !u_pick.blocked_r[i] && desc[i].job_type != JOB_LOAD) begin
          h_let_through : assert (clear[i]);
        end
      end
    end
  end

  // Beats are offered to irb_harq only for an owner with no pending load of its bank ahead of it
  always_comb begin
    if (check) begin
      a_stream_load :
      assert (!(strm_valid && valid[owner_idx] && !owner_moved_r) || clear[owner_idx]);
    end
  end

`ifdef FV_OWNER
  // A packet's beats reach irb_harq only after its own job has gone there, and from then on through TLAST,
  // whatever becomes of the job and its window entry, and a stream job is dispatched only with its own packet.
  // irb_harq takes the rest of the packet of a job that ends early, and takes no new job until TLAST is in.
  logic owned;
  logic owner_job_sent_r;

  assign owned = u_stream.state_r == PKT_OWNED;

  // irb_harq, the core and the output writer report only on jobs sent to irb_harq, and irb_harq gives a job's
  // go, if any, before the end of its sample stage
  always_comb begin
    if (i_harq_done || i_harq_go || i_harq_passed) assume (valid[i_harq_idx] && sent[i_harq_idx]);
    if (i_harq_go) assume (!u_window.harq_r[i_harq_idx]);
    if (i_core_stat) assume (valid[i_core_idx] && sent[i_core_idx]);
    if (i_out_done) assume (valid[i_out_idx] && sent[i_out_idx]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !owned) owner_job_sent_r <= 1'b0;
    else if (valid[owner_idx] && sent[owner_idx] && !owner_moved_r) owner_job_sent_r <= 1'b1;
  end

  // Helper invariants: a packet's owner stays in its entry until its dispatch, and the matcher and the bench
  // agree on that dispatch
  always_comb begin
    if (check) begin
      h_owner_matched : assert (!(owned && !owner_moved_r) || u_window.packet_r[owner_idx]);
      h_owner_waiting :
      assert (!(owned && !u_stream.owner_sent_r) || (valid[owner_idx] && !owner_moved_r));
      h_owner_job_sent : assert (owner_job_sent_r == u_stream.owner_sent_r);
      h_cand_stream : assert (!cand_valid || cand_desc.src_stream == desc[cand_idx].src_stream);
      h_cand_owner :
      assert (!(cand_valid && cand_desc.src_stream) || (owner_valid && owner_idx == cand_idx));
    end
  end

  for (genvar i = 0; i < JOBS; i++) begin : g_owner_help
    always_comb begin
      if (check && valid[i] && sent[i]) begin
        h_sent_dispatched : assert (disp[i] && !queued[i]);
      end
    end
  end

  always_comb begin
    if (check) begin
      a_owner_job_sent :
      assert (!strm_valid || owner_job_sent_r || (sent[owner_idx] && !owner_moved_r));
      a_owner_rest_passed :
      assert (!(owned && owner_job_sent_r && !i_fatal) || (strm_valid == s_axis_tvalid && tready == i_strm_ready));
      a_owner_dispatch :
      assert (!(disp_fire && cand_desc.src_stream) || (owner_valid && owner_idx == cand_idx && !owner_moved_r));
    end
  end
`endif

  logic unused;
  assign unused = ^{tready, strm_data, strm_last, strm_hold_last, drop, busy, wait_queue, announced,
                    index, load_id, empty, queue_full, queue_busy, s_axis_tdata};

endmodule
