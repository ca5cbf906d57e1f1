// One submission ring: its fetch, job window, dispatch and results
//
// Fetched descriptors enter irb_host_window in ring order, each with its doorbell's sequence number. A
// two-stage dispatcher hands entries to irb_code, irb_enc or irb_harq. The bulk ring takes the oldest entry that
// is ready, and the urgent ring the oldest one that no pending load holds, which must be a decode job and, for a
// stream job, must own the packet on the input stream. Engine results are written back into the window, and
// retirement takes the head entry once it is done.
module irb_host_ring
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
#(
    parameter logic URGENT = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // Configuration and doorbells
    input logic                              i_ctrl_en,
    input logic                              i_fatal,
    input logic       [          31:0]       i_base,
    input ring_size_t                        i_size,
    input ring_idx_t                         i_tail,
    input logic                              i_cfg,
    input logic       [HARQ_PROCS-1:0][31:0] i_harq_base,
    input logic                              i_db_valid,
    input ring_idx_t                         i_db_end,
    input seq_t                              i_db_seq,

    output ring_idx_t o_head_index,
    output logic      o_db_log_full,
    output logic      o_busy,

    // Descriptor read client
    output logic         o_desc_req_valid,
    input  logic         i_desc_req_ready,
    output dma_req_t     o_desc_req,
    input  logic         i_desc_rsp_valid,
    output logic         o_desc_rsp_ready,
    input  dma_rd_beat_t i_desc_rsp,

    // Pending loads
    input  logic      [LOADS_MAX-1:0] i_pl_valid,
    input  logic      [LOADS_MAX-1:0] i_pl_done,
    input  slot_t     [LOADS_MAX-1:0] i_pl_slot,
    input  seq_t      [LOADS_MAX-1:0] i_pl_seq,
    input  logic                      i_pl_fetch_hit,
    input  load_id_t                  i_pl_fetch_id,
    output logic                      o_fetch_fire,
    output ring_idx_t                 o_fetch_idx,
    output logic      [LOADS_MAX-1:0] o_pl_done_set,

    // Jobs of this ring as the other ring's loads see them, and the other ring's
    output logic [JOBS-1:0] o_live,
    output logic [JOBS-1:0] o_known,
    output logic [JOBS-1:0] o_bank,
    output seq_t [JOBS-1:0] o_seq,
    output logic            o_log_valid,
    output seq_t            o_log_seq,
    input  logic [JOBS-1:0] i_other_live,
    input  logic [JOBS-1:0] i_other_known,
    input  logic [JOBS-1:0] i_other_bank,
    input  seq_t [JOBS-1:0] i_other_seq,
    input  logic            i_other_log_valid,
    input  seq_t            i_other_log_seq,

    // Job port of irb_harq, shared with the other ring
    input  logic                  i_harq_hold,
    output logic                  o_harq_disp,
    output logic [HARQ_PROCS-1:0] o_lock,
    input  logic [HARQ_PROCS-1:0] i_other_lock,
    output logic                  o_ctx_busy,

    // Stream queue
    output logic     [JOBS-1:0]      o_queued,
    output logic     [JOBS-1:0][7:0] o_queued_tag,
    output job_idx_t                 o_head_ptr,
    output logic                     o_match_allow,
    input  logic                     i_match,
    input  job_idx_t                 i_match_idx,
    input  logic     [JOBS-1:0]      i_missing,
    input  logic                     i_owner_valid,
    input  job_idx_t                 i_owner_idx,
    output logic                     o_owner_fwd,
    output logic                     o_owner_dead,
    input  logic                     i_last_beat,

    // Code table slots
    input logic      [SLOTS-1:0] i_slot_valid,
    input code_par_t [SLOTS-1:0] i_slot_par,

    // Load jobs
    output logic         o_load_valid,
    input  logic         i_load_ready,
    output slot_t        o_load_slot,
    output logic  [31:0] o_load_addr,
    output logic  [31:0] o_load_len,
    input  logic         i_load_done_valid,
    input  slot_t        i_load_done_slot,
    input  logic  [ 7:0] i_load_done_error,
    input  logic  [ 7:0] i_load_done_detail,
    input  ts_t          i_load_done_start_ts,
    input  ts_t          i_load_done_stop_ts,

    // Encode jobs
    output logic             o_enc_valid,
    input  logic             i_enc_ready,
    output slot_t            o_enc_slot,
    output code_par_t        o_enc_par,
    output logic      [15:0] o_enc_s,
    output logic      [15:0] o_enc_pn,
    output logic      [ 1:0] o_enc_rv,
    output logic      [15:0] o_enc_e,
    output logic             o_enc_dst_stream,
    output logic      [31:0] o_enc_src_addr,
    output logic      [31:0] o_enc_src_len,
    output logic      [31:0] o_enc_dst_addr,
    input  logic             i_enc_done_valid,
    input  logic      [ 7:0] i_enc_done_error,
    input  logic      [ 7:0] i_enc_done_detail,
    input  ts_t              i_enc_done_start_ts,
    input  ts_t              i_enc_done_stop_ts,
    input  ts_t              i_enc_done_end_ts,

    // Decode jobs, sample side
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
    output logic             o_harq_passed,
    output logic      [31:0] o_harq_src_addr,
    output logic      [31:0] o_harq_src_len,
    output logic             o_harq_harq_en,
    output logic             o_harq_harq_combine,
    output logic      [31:0] o_harq_harq_base,
    output proc_t            o_harq_proc,
    output mod_e             o_harq_mod,
    input  logic             i_harq_go_valid,
    input  logic             i_harq_done_valid,
    input  logic      [ 7:0] i_harq_done_error,
    input  logic      [ 7:0] i_harq_done_detail,

    // Decoder core
    output logic                     o_core_start_valid,
    input  logic                     i_core_start_ready,
    output slot_t                    o_core_start_slot,
    output mod_e                     o_core_start_mod,
    output code_par_t                o_core_start_par,
    output iter_t                    o_core_start_max_iter,
    output ts_t                      o_core_start_deadline,
    output logic      [     COL_W:0] o_core_start_info,
    output logic                     o_core_go_valid,
    output logic                     o_core_abort,
    input  logic                     i_core_stat_valid,
    input  logic                     i_core_stat_converged,
    input  iter_t                    i_core_stat_iter,
    input  logic                     i_core_stat_deadline_cut,
    input  logic      [WEIGHT_W-1:0] i_core_stat_weight,
    input  logic      [  ROWS_W-1:0] i_core_stat_rows,
    input  ts_t                      i_core_stat_start_ts,
    input  ts_t                      i_core_stat_stop_ts,

    // Output writer
    output logic            o_out_valid,
    input  logic            i_out_ready,
    output logic            o_out_dst_stream,
    output logic     [31:0] o_out_dst_addr,
    output dma_len_t        o_out_len,
    output logic     [ 7:0] o_out_tag,
    input  logic            i_out_done_valid,
    input  logic            i_out_done_err,
    input  ts_t             i_out_done_end_ts,

    // Retirement
    output logic      o_head_valid,
    output job_view_t o_head,
    input  logic      i_head_pop
);

  // Job window
  logic [JOBS-1:0] ent_valid;
  logic [JOBS-1:0] ent_filled;
  logic [JOBS-1:0] ent_checked;
  logic [JOBS-1:0] ent_disp;
  logic [JOBS-1:0] ent_done;
  logic [JOBS-1:0] ent_sent;
  logic [JOBS-1:0] ent_announced;
  logic [JOBS-1:0] ent_stream;
  logic [JOBS-1:0] ent_expired;
  logic [JOBS-1:0] ent_passed;
  desc_t [JOBS-1:0] ent_desc;
  ring_idx_t [JOBS-1:0] ent_index;
  seq_t [JOBS-1:0] ent_seq;
  load_id_t [JOBS-1:0] ent_load_id;
  job_idx_t alloc_ptr;
  job_idx_t fill_ptr;
  job_idx_t head_ptr;
  logic window_full;
  logic window_empty;

  // Dispatch
  logic cand_valid;
  job_idx_t cand_idx;
  desc_t cand_desc;

  // Load and encode engines
  logic load_busy;
  job_idx_t load_idx;
  logic enc_busy;
  job_idx_t enc_idx;

  // ------------------------------------------------------------------
  // Fetch
  // ------------------------------------------------------------------

  logic fetch_enable;
  logic fetch_fire;
  ring_idx_t fetch_idx;
  seq_t fetch_seq;
  logic rsp_last;
  logic fill_err;
  desc_t fill_desc;
  logic all_fetched;
  logic fetch_busy;
  logic queue_full;
  logic queue_busy;

  irb_host_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (fetch_enable),
      .i_base       (i_base),
      .i_size       (i_size),
      .i_tail       (i_tail),
      .i_cfg        (i_cfg),
      .i_db_valid   (i_db_valid),
      .i_db_end     (i_db_end),
      .i_db_seq     (i_db_seq),
      .o_req_valid  (o_desc_req_valid),
      .i_req_ready  (i_desc_req_ready),
      .o_req        (o_desc_req),
      .i_rsp_valid  (i_desc_rsp_valid),
      .o_rsp_ready  (o_desc_rsp_ready),
      .i_rsp        (i_desc_rsp),
      .o_fire       (fetch_fire),
      .o_fire_idx   (fetch_idx),
      .o_fire_seq   (fetch_seq),
      .o_fill       (rsp_last),
      .o_fill_err   (fill_err),
      .o_fill_desc  (fill_desc),
      .o_head       (o_head_index),
      .o_log_full   (o_db_log_full),
      .o_log_valid  (o_log_valid),
      .o_log_seq    (o_log_seq),
      .o_all_fetched(all_fetched),
      .o_busy       (fetch_busy)
  );

  assign fetch_enable = i_ctrl_en && !i_fatal && !window_full && !(URGENT && queue_busy);
  assign o_fetch_fire = fetch_fire;
  assign o_fetch_idx  = fetch_idx;

  // Checks made on the descriptor alone
  logic [7:0] fill_error;
  logic [7:0] fill_detail;
  logic fill_host_err;

  always_comb begin
    fill_error  = ERR_NONE;
    fill_detail = '0;
    if (fill_err) begin
      fill_error  = ERR_READ;
      fill_detail = DETAIL_READ_DESC;
    end else if ((fill_desc.job_type == JOB_NONE) || (fill_desc.job_type > JOB_LOAD) ||
                 (URGENT && (fill_desc.job_type != JOB_DECODE))) begin
      fill_error  = ERR_JOB_TYPE;
      fill_detail = 8'(fill_desc.job_type);
    end else if (ent_announced[fill_ptr] && (fill_desc.job_type != JOB_LOAD)) begin
      fill_error  = ERR_LOAD_DOORBELL;
      fill_detail = DETAIL_LOAD_NOT_LOAD;
    end else if (ent_announced[fill_ptr] && (fill_desc.slot != i_pl_slot[ent_load_id[fill_ptr]])) begin
      fill_error  = ERR_LOAD_DOORBELL;
      fill_detail = DETAIL_LOAD_OTHER_SLOT;
    end else if (!ent_announced[fill_ptr] && (fill_desc.job_type == JOB_LOAD)) begin
      fill_error  = ERR_LOAD_DOORBELL;
      fill_detail = DETAIL_LOAD_BY_TAIL;
    end
  end

  assign fill_host_err = (fill_error != ERR_NONE);

  // ------------------------------------------------------------------
  // Window
  // ------------------------------------------------------------------

  logic load_done;
  logic enc_done;
  logic harq_done;
  logic harq_done_go;
  logic harq_done_passed;
  logic loaded_passed;
  job_idx_t harq_idx;
  logic harq_go;
  logic core_stat;
  job_idx_t core_head;
  logic out_done;
  job_idx_t out_head;
  logic disp_fire;
  logic disp_slot_err;
  logic disp_harq;

  irb_host_window #(
      .URGENT(URGENT)
  ) u_window (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (i_now),
      .i_alloc          (fetch_fire),
      .i_alloc_index    (fetch_idx),
      .i_alloc_seq      (fetch_seq),
      .i_alloc_announced(!URGENT && i_pl_fetch_hit),
      .i_alloc_load_id  (i_pl_fetch_id),
      .i_fill           (rsp_last),
      .i_fill_err       (fill_host_err),
      .i_fill_desc      (fill_desc),
      .i_disp           (disp_fire),
      .i_disp_harq      (disp_harq),
      .i_disp_slot_err  (disp_slot_err),
      .i_disp_idx       (cand_idx),
      .i_load_done      (load_done),
      .i_load_idx       (load_idx),
      .i_enc_done       (enc_done),
      .i_enc_idx        (enc_idx),
      .i_harq_done      (harq_done),
      .i_harq_go        (harq_go),
      .i_harq_passed    (loaded_passed),
      .i_harq_idx       (harq_idx),
      .i_core_stat      (core_stat),
      .i_core_idx       (core_head),
      .i_out_done       (out_done),
      .i_out_idx        (out_head),
      .i_match          (i_match),
      .i_match_idx      (i_match_idx),
      .i_missing        (i_missing),
      .i_head_pop       (i_head_pop),
      .o_valid          (ent_valid),
      .o_filled         (ent_filled),
      .o_checked        (ent_checked),
      .o_disp           (ent_disp),
      .o_done           (ent_done),
      .o_sent           (ent_sent),
      .o_announced      (ent_announced),
      .o_stream         (ent_stream),
      .o_queued         (o_queued),
      .o_expired        (ent_expired),
      .o_passed         (ent_passed),
      .o_desc           (ent_desc),
      .o_index          (ent_index),
      .o_seq            (ent_seq),
      .o_load_id        (ent_load_id),
      .o_alloc_ptr      (alloc_ptr),
      .o_fill_ptr       (fill_ptr),
      .o_head_ptr       (head_ptr),
      .o_full           (window_full),
      .o_empty          (window_empty),
      .o_queue_full     (queue_full),
      .o_queue_busy     (queue_busy)
  );

  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      o_live[i] = ent_valid[i] && !ent_done[i];
      o_known[i] = ent_filled[i];
      o_bank[i] = ent_desc[i].slot[BANK_BIT];
      o_seq[i] = ent_seq[i];
      o_queued_tag[i] = ent_desc[i].tag;
    end
  end

  // ------------------------------------------------------------------
  // Dispatch, stage 1: the oldest entry, or the oldest not held on the bulk ring
  // ------------------------------------------------------------------

  irb_host_pick #(
      .URGENT(URGENT)
  ) u_pick (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_head_ptr       (head_ptr),
      .i_valid          (ent_valid),
      .i_filled         (ent_filled),
      .i_checked        (ent_checked),
      .i_disp           (ent_disp),
      .i_done           (ent_done),
      .i_stream         (ent_stream),
      .i_ending         (ent_expired | ent_passed),
      .i_desc           (ent_desc),
      .i_seq            (ent_seq),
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
      .i_owner_valid    (i_owner_valid),
      .i_owner_idx      (i_owner_idx),
      .i_disp_fire      (disp_fire),
      .o_cand_valid     (cand_valid),
      .o_cand_idx       (cand_idx),
      .o_cand_desc      (cand_desc)
  );

  // ------------------------------------------------------------------
  // Dispatch, stage 2: engine checks
  // ------------------------------------------------------------------

  logic cand_slot_bad;
  logic cand_live;
  logic disp_load;
  logic disp_enc;
  logic harq_free;
  logic [HARQ_PROCS-1:0] lock;

  assign cand_slot_bad = (cand_desc.job_type != JOB_LOAD) && !i_slot_valid[cand_desc.slot];
  assign cand_live = cand_valid && !i_fatal && !ent_expired[cand_idx] && !ent_passed[cand_idx];
  assign lock = o_lock | i_other_lock;

  always_comb begin
    disp_slot_err = 1'b0;
    disp_load = 1'b0;
    disp_enc = 1'b0;
    disp_harq = 1'b0;
    if (cand_live) begin
      if (cand_slot_bad) begin
        disp_slot_err = 1'b1;
      end else begin
        unique case (cand_desc.job_type)
          JOB_LOAD: disp_load = !load_busy;
          JOB_ENCODE: disp_enc = !enc_busy;
          JOB_DECODE:
          disp_harq = harq_free && !i_harq_hold && !(cand_desc.harq_en && lock[cand_desc.harq_proc]);
          default: ;
        endcase
      end
    end
  end

  assign disp_fire = disp_slot_err || disp_load || disp_enc || disp_harq;
  assign o_harq_disp = disp_harq;

  // ------------------------------------------------------------------
  // Load and encode engines
  // ------------------------------------------------------------------

  assign load_done = i_load_done_valid;
  assign enc_done = i_enc_done_valid;

  irb_host_engine u_engine (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_disp_load     (disp_load),
      .i_disp_enc      (disp_enc),
      .i_disp_idx      (cand_idx),
      .i_disp_desc     (cand_desc),
      .i_slot_par      (i_slot_par),
      .o_load_busy     (load_busy),
      .o_load_idx      (load_idx),
      .i_load_done     (load_done),
      .i_load_done_slot(i_load_done_slot),
      .o_enc_busy      (enc_busy),
      .o_enc_idx       (enc_idx),
      .i_enc_done      (enc_done),
      .o_load_valid    (o_load_valid),
      .i_load_ready    (i_load_ready),
      .o_load_slot     (o_load_slot),
      .o_load_addr     (o_load_addr),
      .o_load_len      (o_load_len),
      .o_enc_valid     (o_enc_valid),
      .i_enc_ready     (i_enc_ready),
      .o_enc_slot      (o_enc_slot),
      .o_enc_par       (o_enc_par),
      .o_enc_s         (o_enc_s),
      .o_enc_pn        (o_enc_pn),
      .o_enc_rv        (o_enc_rv),
      .o_enc_e         (o_enc_e),
      .o_enc_dst_stream(o_enc_dst_stream),
      .o_enc_src_addr  (o_enc_src_addr),
      .o_enc_src_len   (o_enc_src_len),
      .o_enc_dst_addr  (o_enc_dst_addr)
  );

  // ------------------------------------------------------------------
  // Decode jobs
  // ------------------------------------------------------------------

  irb_host_dec u_dec (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_now                (i_now),
      .i_disp               (disp_harq),
      .i_disp_idx           (cand_idx),
      .i_disp_desc          (cand_desc),
      .i_harq_base          (i_harq_base),
      .i_slot_par           (i_slot_par),
      .o_free               (harq_free),
      .o_lock               (o_lock),
      .o_ctx_busy           (o_ctx_busy),
      .o_harq_done          (harq_done),
      .o_harq_done_go       (harq_done_go),
      .o_harq_done_passed   (harq_done_passed),
      .o_harq_idx           (harq_idx),
      .o_passed             (loaded_passed),
      .o_passed_abort       (o_core_abort),
      .o_go                 (harq_go),
      .o_core_stat          (core_stat),
      .o_core_idx           (core_head),
      .o_out_done           (out_done),
      .o_out_idx            (out_head),
      .o_harq_valid         (o_harq_valid),
      .i_harq_ready         (i_harq_ready),
      .o_harq_slot          (o_harq_slot),
      .o_harq_par           (o_harq_par),
      .o_harq_s             (o_harq_s),
      .o_harq_pn            (o_harq_pn),
      .o_harq_rv            (o_harq_rv),
      .o_harq_e             (o_harq_e),
      .o_harq_max_iter      (o_harq_max_iter),
      .o_harq_src_stream    (o_harq_src_stream),
      .o_harq_src_addr      (o_harq_src_addr),
      .o_harq_src_len       (o_harq_src_len),
      .o_harq_harq_en       (o_harq_harq_en),
      .o_harq_harq_combine  (o_harq_harq_combine),
      .o_harq_harq_base     (o_harq_harq_base),
      .o_harq_proc          (o_harq_proc),
      .o_harq_mod           (o_harq_mod),
      .i_harq_go_valid      (i_harq_go_valid),
      .i_harq_done_valid    (i_harq_done_valid),
      .i_last_beat          (i_last_beat),
      .o_core_start_valid   (o_core_start_valid),
      .i_core_start_ready   (i_core_start_ready),
      .o_core_start_slot    (o_core_start_slot),
      .o_core_start_mod     (o_core_start_mod),
      .o_core_start_par     (o_core_start_par),
      .o_core_start_max_iter(o_core_start_max_iter),
      .o_core_start_deadline(o_core_start_deadline),
      .o_core_start_info    (o_core_start_info),
      .o_core_go_valid      (o_core_go_valid),
      .i_core_stat_valid    (i_core_stat_valid),
      .o_out_valid          (o_out_valid),
      .i_out_ready          (i_out_ready),
      .o_out_dst_stream     (o_out_dst_stream),
      .o_out_dst_addr       (o_out_dst_addr),
      .o_out_len            (o_out_len),
      .o_out_tag            (o_out_tag),
      .i_out_done_valid     (i_out_done_valid)
  );

  assign o_harq_passed = harq_done_passed;

  // ------------------------------------------------------------------
  // Stream queue
  // ------------------------------------------------------------------

  logic desc_in_flight;

  assign o_head_ptr = head_ptr;
  assign desc_in_flight = fetch_busy || (|(ent_valid & ~ent_filled));
  assign o_match_allow = (|o_queued) &&
      (all_fetched || queue_full || window_full || (!i_ctrl_en && !desc_in_flight));
  assign o_owner_fwd = ent_sent[i_owner_idx];
  assign o_owner_dead = ent_done[i_owner_idx] && !ent_sent[i_owner_idx];

  // Pending loads that end here
  logic [JOBS-1:0] ent_missing;

  assign ent_missing = i_missing | ent_expired;

  always_comb begin
    o_pl_done_set = '0;
    if (load_done) begin
      o_pl_done_set[ent_load_id[load_idx]] = 1'b1;
    end
    if (rsp_last && ent_announced[fill_ptr] && fill_host_err) begin
      o_pl_done_set[ent_load_id[fill_ptr]] = 1'b1;
    end
  end

  // Results
  result_t head_res;
  logic head_out_err;

  irb_host_result u_result (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_now              (i_now),
      .i_alloc            (fetch_fire),
      .i_alloc_idx        (alloc_ptr),
      .i_fill_err         (rsp_last && fill_host_err),
      .i_fill_idx         (fill_ptr),
      .i_fill_error       (fill_error),
      .i_fill_detail      (fill_detail),
      .i_missing          (ent_missing),
      .i_missing_later    (i_missing),
      .i_passed           (ent_passed),
      .i_slot_err         (disp_slot_err),
      .i_slot_err_idx     (cand_idx),
      .i_slot_err_slot    (cand_desc.slot),
      .i_load_done        (load_done),
      .i_load_idx         (load_idx),
      .i_load_error       (i_load_done_error),
      .i_load_detail      (i_load_done_detail),
      .i_load_start_ts    (i_load_done_start_ts),
      .i_load_stop_ts     (i_load_done_stop_ts),
      .i_enc_done         (enc_done),
      .i_enc_idx          (enc_idx),
      .i_enc_error        (i_enc_done_error),
      .i_enc_detail       (i_enc_done_detail),
      .i_enc_start_ts     (i_enc_done_start_ts),
      .i_enc_stop_ts      (i_enc_done_stop_ts),
      .i_enc_end_ts       (i_enc_done_end_ts),
      .i_harq_done        (harq_done),
      .i_harq_idx         (harq_idx),
      .i_harq_go          (harq_done_go),
      .i_harq_passed      (harq_done_passed),
      .i_loaded_passed    (loaded_passed),
      .i_harq_error       (i_harq_done_error),
      .i_harq_detail      (i_harq_done_detail),
      .i_core_stat        (core_stat),
      .i_core_idx         (core_head),
      .i_core_converged   (i_core_stat_converged),
      .i_core_deadline_cut(i_core_stat_deadline_cut),
      .i_core_iter        (i_core_stat_iter),
      .i_core_weight      (i_core_stat_weight),
      .i_core_rows        (i_core_stat_rows),
      .i_core_start_ts    (i_core_stat_start_ts),
      .i_core_stop_ts     (i_core_stat_stop_ts),
      .i_out_done         (out_done),
      .i_out_idx          (out_head),
      .i_out_err          (i_out_done_err),
      .i_out_end_ts       (i_out_done_end_ts),
      .i_rd_idx           (head_ptr),
      .o_result           (head_res),
      .o_out_err          (head_out_err)
  );

  // Head of the window for retirement
  assign o_head_valid = ent_valid[head_ptr] && ent_filled[head_ptr] && ent_done[head_ptr];
  assign o_head = '{
          desc: ent_desc[head_ptr],
          index: ent_index[head_ptr],
          seq: ent_seq[head_ptr],
          urgent: URGENT,
          announced: ent_announced[head_ptr],
          out_err: head_out_err,
          result: head_res
      };

  assign o_busy = !window_empty || fetch_busy;

`ifndef SYNTHESIS
  a_cfg_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg |-> !o_busy);

  a_pop_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);

  a_harq_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) disp_harq |-> !i_harq_hold);

  a_match_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_match |-> o_queued[i_match_idx]);

  a_missing_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_missing & ~o_queued) == '0);

  if (URGENT) begin : g_urgent_checks
    a_decode_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !disp_load && !disp_enc);

    a_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(o_queued) <= STREAM_QUEUE);

    a_stream_owner_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        disp_fire && cand_desc.src_stream |-> i_owner_valid && (i_owner_idx == cand_idx));

    // Stream beats pass to irb_harq only for an owner with no pending load of its bank numbered below it
    logic owner_load_ahead;

    always_comb begin
      owner_load_ahead = 1'b0;
      for (int k = 0; k < LOADS_MAX; k++) begin
        if (i_pl_valid[k] && !i_pl_done[k] &&
            (i_pl_slot[k][BANK_BIT] == ent_desc[i_owner_idx].slot[BANK_BIT]) &&
            seq_before(
                i_pl_seq[k], ent_seq[i_owner_idx]
            )) begin
          owner_load_ahead = 1'b1;
        end
      end
    end

    a_stream_after_loads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_owner_valid && o_owner_fwd && ent_valid[i_owner_idx] |-> !owner_load_ahead);
  end
`endif

endmodule
