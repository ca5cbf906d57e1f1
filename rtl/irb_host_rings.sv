// Both submission rings and the engines they share
//
// The bulk ring runs on context 0 and the urgent ring on context 1, each in its own irb_host_ring. They share
// irb_harq's job port, the core start and the output writer, and the urgent ring is served first at each. We
// also raise the core abort of a job that ended before its go, and the expiry of a job in irb_harq.
module irb_host_rings
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // Registers and doorbells
    input  logic                              i_ctrl_en,
    input  logic                              i_fatal,
    input  logic       [          31:0]       i_bulk_base,
    input  ring_size_t                        i_bulk_size,
    input  ring_idx_t                         i_bulk_tail,
    input  logic                              i_bulk_cfg,
    input  logic       [          31:0]       i_urg_base,
    input  ring_size_t                        i_urg_size,
    input  ring_idx_t                         i_urg_tail,
    input  logic                              i_urg_cfg,
    input  logic       [HARQ_PROCS-1:0][31:0] i_harq_base,
    input  logic                              i_db_valid,
    input  ring_idx_t                         i_db_end,
    input  seq_t                              i_db_seq,
    input  logic                              i_udb_valid,
    input  ring_idx_t                         i_udb_end,
    output ring_idx_t                         o_bulk_head,
    output ring_idx_t                         o_urg_head,
    output logic                              o_db_log_full,
    output logic                              o_udb_log_full,
    output logic                              o_bulk_busy,
    output logic                              o_urg_busy,

    // Pending loads, announced by bulk fetches
    input  logic      [LOADS_MAX-1:0] i_pl_valid,
    input  logic      [LOADS_MAX-1:0] i_pl_done,
    input  slot_t     [LOADS_MAX-1:0] i_pl_slot,
    input  seq_t      [LOADS_MAX-1:0] i_pl_seq,
    input  logic                      i_pl_fetch_hit,
    input  load_id_t                  i_pl_fetch_id,
    output logic                      o_fetch_fire,
    output ring_idx_t                 o_fetch_idx,
    output logic      [LOADS_MAX-1:0] o_pl_done_set,

    // Stream jobs of the urgent ring
    output logic     [JOBS-1:0]      o_queued,
    output logic     [JOBS-1:0][7:0] o_queued_tag,
    output job_idx_t                 o_urg_head_ptr,
    output logic                     o_match_allow,
    input  logic                     i_match,
    input  job_idx_t                 i_match_idx,
    input  logic     [JOBS-1:0]      i_missing,
    input  logic                     i_owner_valid,
    input  job_idx_t                 i_owner_idx,
    output logic                     o_owner_fwd,
    output logic                     o_owner_dead,
    input  logic                     i_last_beat,
    output logic                     o_urg_ctx_busy,

    // Retirement, 0 bulk, 1 urgent
    output logic      [1:0] o_head_valid,
    output job_view_t [1:0] o_head,
    input  logic      [1:0] i_head_pop,

    // DMA read port 0, bulk descriptors
    output logic         o_desc_req_valid,
    input  logic         i_desc_req_ready,
    output dma_req_t     o_desc_req,
    input  logic         i_desc_rsp_valid,
    output logic         o_desc_rsp_ready,
    input  dma_rd_beat_t i_desc_rsp,

    // DMA read port 4, urgent descriptors
    output logic         o_urg_req_valid,
    input  logic         i_urg_req_ready,
    output dma_req_t     o_urg_req,
    input  logic         i_urg_rsp_valid,
    output logic         o_urg_rsp_ready,
    input  dma_rd_beat_t i_urg_rsp,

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
    output logic         o_load_done_ready,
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
    output logic             o_enc_done_ready,
    input  logic      [ 7:0] i_enc_done_error,
    input  logic      [ 7:0] i_enc_done_detail,
    input  ts_t              i_enc_done_start_ts,
    input  ts_t              i_enc_done_stop_ts,
    input  ts_t              i_enc_done_end_ts,

    // Decode jobs, sample side
    output logic                  o_harq_valid,
    input  logic                  i_harq_ready,
    output ctx_t                  o_harq_ctx,
    output slot_t                 o_harq_slot,
    output code_par_t             o_harq_par,
    output logic      [     15:0] o_harq_s,
    output logic      [     15:0] o_harq_pn,
    output logic      [      1:0] o_harq_rv,
    output logic      [     15:0] o_harq_e,
    output iter_t                 o_harq_max_iter,
    output logic                  o_harq_src_stream,
    output logic      [     31:0] o_harq_src_addr,
    output logic      [     31:0] o_harq_src_len,
    output logic                  o_harq_harq_en,
    output logic                  o_harq_harq_combine,
    output logic      [     31:0] o_harq_harq_base,
    output proc_t                 o_harq_proc,
    output mod_e                  o_harq_mod,
    input  logic                  i_harq_go_valid,
    input  ctx_t                  i_harq_go_ctx,
    input  logic                  i_harq_done_valid,
    output logic                  o_harq_done_ready,
    input  ctx_t                  i_harq_done_ctx,
    input  logic      [      7:0] i_harq_done_error,
    input  logic      [      7:0] i_harq_done_detail,
    output logic      [CTX_N-1:0] o_harq_expire,

    // Decoder core
    output logic                     o_core_start_valid,
    input  logic      [   CTX_N-1:0] i_core_start_ready,
    output ctx_t                     o_core_start_ctx,
    output slot_t                    o_core_start_slot,
    output mod_e                     o_core_start_mod,
    output code_par_t                o_core_start_par,
    output iter_t                    o_core_start_max_iter,
    output ts_t                      o_core_start_deadline,
    output logic      [     COL_W:0] o_core_start_info,
    output logic                     o_core_go_valid,
    output ctx_t                     o_core_go_ctx,
    output logic                     o_core_abort_valid,
    output ctx_t                     o_core_abort_ctx,
    input  logic                     i_core_stat_valid,
    output logic                     o_core_stat_ready,
    input  ctx_t                     i_core_stat_ctx,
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
    output ctx_t            o_out_ctx,
    output logic            o_out_dst_stream,
    output logic     [31:0] o_out_dst_addr,
    output dma_len_t        o_out_len,
    output logic     [ 7:0] o_out_tag,
    input  logic            i_out_done_valid,
    output logic            o_out_done_ready,
    input  ctx_t            i_out_done_ctx,
    input  logic            i_out_done_err,
    input  ts_t             i_out_done_end_ts
);

  localparam ctx_t CTX_BULK = 1'b0;
  localparam ctx_t CTX_URGENT = 1'b1;

  // Per ring: 0 bulk, 1 urgent
  logic [1:0][JOBS-1:0] live;
  logic [1:0][JOBS-1:0] known;
  logic [1:0][JOBS-1:0] bank;
  seq_t [1:0][JOBS-1:0] seq;
  logic [1:0] log_valid;
  seq_t [1:0] log_seq;
  logic [1:0][HARQ_PROCS-1:0] lock;
  logic [1:0] ctx_busy;

  logic [1:0] harq_valid;
  slot_t [1:0] harq_slot;
  code_par_t [1:0] harq_par;
  logic [1:0][15:0] harq_s;
  logic [1:0][15:0] harq_pn;
  logic [1:0][1:0] harq_rv;
  logic [1:0][15:0] harq_e;
  iter_t [1:0] harq_max_iter;
  logic [1:0] harq_src_stream;
  logic [1:0] harq_passed;
  logic [1:0][31:0] harq_src_addr;
  logic [1:0][31:0] harq_src_len;
  logic [1:0] harq_harq_en;
  logic [1:0] harq_harq_combine;
  logic [1:0][31:0] harq_harq_base;
  proc_t [1:0] harq_proc;
  mod_e [1:0] harq_mod;

  logic [1:0] start_valid;
  logic [1:0] start_ready;
  slot_t [1:0] start_slot;
  mod_e [1:0] start_mod;
  code_par_t [1:0] start_par;
  iter_t [1:0] start_max_iter;
  ts_t [1:0] start_deadline;
  logic [1:0][COL_W:0] start_info;
  logic [1:0] core_go;
  logic [1:0] passed_abort;

  logic [1:0] out_valid;
  logic [1:0] out_ready;
  logic [1:0] out_dst_stream;
  logic [1:0][31:0] out_dst_addr;
  dma_len_t [1:0] out_len;
  logic [1:0][7:0] out_tag;

  // Ring outputs. The bulk ring alone posts loads and encode jobs and the urgent ring alone owns stream jobs, so
  // each ring's inputs for the other kind are tied off at the instance.
  ring_idx_t [1:0] ring_head;
  logic [1:0] ring_db_log_full;
  logic [1:0] ring_busy;
  logic [1:0] desc_req_valid;
  dma_req_t [1:0] desc_req;
  logic [1:0] desc_rsp_ready;
  logic [1:0] fetch_fire;
  ring_idx_t [1:0] fetch_idx;
  logic [1:0][LOADS_MAX-1:0] done_set;
  logic bulk_harq_disp;
  logic urg_harq_disp;
  logic [1:0][JOBS-1:0] ring_queued;
  logic [1:0][JOBS-1:0][7:0] ring_queued_tag;
  job_idx_t [1:0] ring_head_ptr;
  logic [1:0] ring_match_allow;
  logic [1:0] ring_owner_fwd;
  logic [1:0] ring_owner_dead;
  logic [1:0] load_valid;
  slot_t [1:0] load_slot;
  logic [1:0][31:0] load_addr;
  logic [1:0][31:0] load_len;
  logic [1:0] enc_valid;
  slot_t [1:0] enc_slot;
  code_par_t [1:0] enc_par;
  logic [1:0][15:0] enc_s;
  logic [1:0][15:0] enc_pn;
  logic [1:0][1:0] enc_rv;
  logic [1:0][15:0] enc_e;
  logic [1:0] enc_dst_stream;
  logic [1:0][31:0] enc_src_addr;
  logic [1:0][31:0] enc_src_len;
  logic [1:0][31:0] enc_dst_addr;

  assign o_bulk_head = ring_head[0];
  assign o_urg_head = ring_head[1];
  assign o_db_log_full = ring_db_log_full[0];
  assign o_udb_log_full = ring_db_log_full[1];
  assign o_bulk_busy = ring_busy[0];
  assign o_urg_busy = ring_busy[1];

  // Descriptor reads on DMA read ports 0 and 4
  assign o_desc_req_valid = desc_req_valid[0];
  assign o_desc_req = desc_req[0];
  assign o_desc_rsp_ready = desc_rsp_ready[0];
  assign o_urg_req_valid = desc_req_valid[1];
  assign o_urg_req = desc_req[1];
  assign o_urg_rsp_ready = desc_rsp_ready[1];

  // Pending loads are announced by bulk fetches only
  assign o_fetch_fire = fetch_fire[0];
  assign o_fetch_idx = fetch_idx[0];
  assign o_pl_done_set = done_set[0];

  // Stream jobs
  assign o_queued = ring_queued[1];
  assign o_queued_tag = ring_queued_tag[1];
  assign o_urg_head_ptr = ring_head_ptr[1];
  assign o_match_allow = ring_match_allow[1];
  assign o_owner_fwd = ring_owner_fwd[1];
  assign o_owner_dead = ring_owner_dead[1];

  // Loads and encode jobs
  assign o_load_valid = load_valid[0];
  assign o_load_slot = load_slot[0];
  assign o_load_addr = load_addr[0];
  assign o_load_len = load_len[0];

  assign o_enc_valid = enc_valid[0];
  assign o_enc_slot = enc_slot[0];
  assign o_enc_par = enc_par[0];
  assign o_enc_s = enc_s[0];
  assign o_enc_pn = enc_pn[0];
  assign o_enc_rv = enc_rv[0];
  assign o_enc_e = enc_e[0];
  assign o_enc_dst_stream = enc_dst_stream[0];
  assign o_enc_src_addr = enc_src_addr[0];
  assign o_enc_src_len = enc_src_len[0];
  assign o_enc_dst_addr = enc_dst_addr[0];

  // Routing by context
  logic [1:0] harq_go;
  logic [1:0] harq_done;
  logic [1:0] core_stat;
  logic [1:0] out_done;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      harq_go[r]   = i_harq_go_valid && (i_harq_go_ctx == ctx_t'(r));
      harq_done[r] = i_harq_done_valid && (i_harq_done_ctx == ctx_t'(r));
      core_stat[r] = i_core_stat_valid && (i_core_stat_ctx == ctx_t'(r));
      out_done[r]  = i_out_done_valid && (i_out_done_ctx == ctx_t'(r));
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_ring
    logic harq_hold;
    logic harq_disp;

    // irb_harq takes one job at a time from either ring, urgent first. The hold and the dispatch are kept
    // per ring, because the urgent dispatch holds the bulk offer in the same cycle.
    if (r == 0) begin : g_bulk
      assign harq_hold = harq_valid[1] || urg_harq_disp;
      assign bulk_harq_disp = harq_disp;
    end else begin : g_urgent
      assign harq_hold = harq_valid[0];
      assign urg_harq_disp = harq_disp;
    end

    irb_host_ring #(
        .URGENT(r == 1)
    ) u_ring (
        .i_clk                   (i_clk),
        .i_rst_n                 (i_rst_n),
        .i_now                   (i_now),
        .i_ctrl_en               (i_ctrl_en),
        .i_fatal                 (i_fatal),
        .i_base                  (r == 0 ? i_bulk_base : i_urg_base),
        .i_size                  (r == 0 ? i_bulk_size : i_urg_size),
        .i_tail                  (r == 0 ? i_bulk_tail : i_urg_tail),
        .i_cfg                   (r == 0 ? i_bulk_cfg : i_urg_cfg),
        .i_harq_base             (i_harq_base),
        .i_db_valid              (r == 0 ? i_db_valid : i_udb_valid),
        .i_db_end                (r == 0 ? i_db_end : i_udb_end),
        .i_db_seq                (i_db_seq),
        .o_head_index            (ring_head[r]),
        .o_db_log_full           (ring_db_log_full[r]),
        .o_busy                  (ring_busy[r]),
        .o_desc_req_valid        (desc_req_valid[r]),
        .i_desc_req_ready        (r == 0 ? i_desc_req_ready : i_urg_req_ready),
        .o_desc_req              (desc_req[r]),
        .i_desc_rsp_valid        (r == 0 ? i_desc_rsp_valid : i_urg_rsp_valid),
        .o_desc_rsp_ready        (desc_rsp_ready[r]),
        .i_desc_rsp              (r == 0 ? i_desc_rsp : i_urg_rsp),
        .i_pl_valid              (i_pl_valid),
        .i_pl_done               (i_pl_done),
        .i_pl_slot               (i_pl_slot),
        .i_pl_seq                (i_pl_seq),
        .i_pl_fetch_hit          (r == 0 && i_pl_fetch_hit),
        .i_pl_fetch_id           (r == 0 ? i_pl_fetch_id : '0),
        .o_fetch_fire            (fetch_fire[r]),
        .o_fetch_idx             (fetch_idx[r]),
        .o_pl_done_set           (done_set[r]),
        .o_live                  (live[r]),
        .o_known                 (known[r]),
        .o_bank                  (bank[r]),
        .o_seq                   (seq[r]),
        .o_log_valid             (log_valid[r]),
        .o_log_seq               (log_seq[r]),
        .i_other_live            (live[1-r]),
        .i_other_known           (known[1-r]),
        .i_other_bank            (bank[1-r]),
        .i_other_seq             (seq[1-r]),
        .i_other_log_valid       (log_valid[1-r]),
        .i_other_log_seq         (log_seq[1-r]),
        .i_harq_hold             (harq_hold),
        .o_harq_disp             (harq_disp),
        .o_lock                  (lock[r]),
        .i_other_lock            (lock[1-r]),
        .o_ctx_busy              (ctx_busy[r]),
        .o_queued                (ring_queued[r]),
        .o_queued_tag            (ring_queued_tag[r]),
        .o_head_ptr              (ring_head_ptr[r]),
        .o_match_allow           (ring_match_allow[r]),
        .i_match                 (r == 1 && i_match),
        .i_match_idx             (r == 1 ? i_match_idx : '0),
        .i_missing               (r == 1 ? i_missing : '0),
        .i_owner_valid           (r == 1 && i_owner_valid),
        .i_owner_idx             (r == 1 ? i_owner_idx : '0),
        .o_owner_fwd             (ring_owner_fwd[r]),
        .o_owner_dead            (ring_owner_dead[r]),
        .i_last_beat             (r == 1 && i_last_beat),
        .i_slot_valid            (i_slot_valid),
        .i_slot_par              (i_slot_par),
        .o_load_valid            (load_valid[r]),
        .i_load_ready            (r == 0 && i_load_ready),
        .o_load_slot             (load_slot[r]),
        .o_load_addr             (load_addr[r]),
        .o_load_len              (load_len[r]),
        .i_load_done_valid       (r == 0 && i_load_done_valid),
        .i_load_done_slot        (r == 0 ? i_load_done_slot : '0),
        .i_load_done_error       (r == 0 ? i_load_done_error : '0),
        .i_load_done_detail      (r == 0 ? i_load_done_detail : '0),
        .i_load_done_start_ts    (r == 0 ? i_load_done_start_ts : '0),
        .i_load_done_stop_ts     (r == 0 ? i_load_done_stop_ts : '0),
        .o_enc_valid             (enc_valid[r]),
        .i_enc_ready             (r == 0 && i_enc_ready),
        .o_enc_slot              (enc_slot[r]),
        .o_enc_par               (enc_par[r]),
        .o_enc_s                 (enc_s[r]),
        .o_enc_pn                (enc_pn[r]),
        .o_enc_rv                (enc_rv[r]),
        .o_enc_e                 (enc_e[r]),
        .o_enc_dst_stream        (enc_dst_stream[r]),
        .o_enc_src_addr          (enc_src_addr[r]),
        .o_enc_src_len           (enc_src_len[r]),
        .o_enc_dst_addr          (enc_dst_addr[r]),
        .i_enc_done_valid        (r == 0 && i_enc_done_valid),
        .i_enc_done_error        (r == 0 ? i_enc_done_error : '0),
        .i_enc_done_detail       (r == 0 ? i_enc_done_detail : '0),
        .i_enc_done_start_ts     (r == 0 ? i_enc_done_start_ts : '0),
        .i_enc_done_stop_ts      (r == 0 ? i_enc_done_stop_ts : '0),
        .i_enc_done_end_ts       (r == 0 ? i_enc_done_end_ts : '0),
        .o_harq_valid            (harq_valid[r]),
        .i_harq_ready            (i_harq_ready),
        .o_harq_slot             (harq_slot[r]),
        .o_harq_par              (harq_par[r]),
        .o_harq_s                (harq_s[r]),
        .o_harq_pn               (harq_pn[r]),
        .o_harq_rv               (harq_rv[r]),
        .o_harq_e                (harq_e[r]),
        .o_harq_max_iter         (harq_max_iter[r]),
        .o_harq_src_stream       (harq_src_stream[r]),
        .o_harq_passed           (harq_passed[r]),
        .o_harq_src_addr         (harq_src_addr[r]),
        .o_harq_src_len          (harq_src_len[r]),
        .o_harq_harq_en          (harq_harq_en[r]),
        .o_harq_harq_combine     (harq_harq_combine[r]),
        .o_harq_harq_base        (harq_harq_base[r]),
        .o_harq_proc             (harq_proc[r]),
        .o_harq_mod              (harq_mod[r]),
        .i_harq_go_valid         (harq_go[r]),
        .i_harq_done_valid       (harq_done[r]),
        .i_harq_done_error       (i_harq_done_error),
        .i_harq_done_detail      (i_harq_done_detail),
        .o_core_start_valid      (start_valid[r]),
        .i_core_start_ready      (start_ready[r]),
        .o_core_start_slot       (start_slot[r]),
        .o_core_start_mod        (start_mod[r]),
        .o_core_start_par        (start_par[r]),
        .o_core_start_max_iter   (start_max_iter[r]),
        .o_core_start_deadline   (start_deadline[r]),
        .o_core_start_info       (start_info[r]),
        .o_core_go_valid         (core_go[r]),
        .o_core_abort            (passed_abort[r]),
        .i_core_stat_valid       (core_stat[r]),
        .i_core_stat_converged   (i_core_stat_converged),
        .i_core_stat_iter        (i_core_stat_iter),
        .i_core_stat_deadline_cut(i_core_stat_deadline_cut),
        .i_core_stat_weight      (i_core_stat_weight),
        .i_core_stat_rows        (i_core_stat_rows),
        .i_core_stat_start_ts    (i_core_stat_start_ts),
        .i_core_stat_stop_ts     (i_core_stat_stop_ts),
        .o_out_valid             (out_valid[r]),
        .i_out_ready             (out_ready[r]),
        .o_out_dst_stream        (out_dst_stream[r]),
        .o_out_dst_addr          (out_dst_addr[r]),
        .o_out_len               (out_len[r]),
        .o_out_tag               (out_tag[r]),
        .i_out_done_valid        (out_done[r]),
        .i_out_done_err          (i_out_done_err),
        .i_out_done_end_ts       (i_out_done_end_ts),
        .o_head_valid            (o_head_valid[r]),
        .o_head                  (o_head[r]),
        .i_head_pop              (i_head_pop[r])
    );
  end

  // Outputs that only the other ring drives
  logic unused;
  assign unused = ^{
          ctx_busy[0],
          bulk_harq_disp,
          fetch_fire[1],
          fetch_idx[1],
          done_set[1],
          ring_queued[0],
          ring_queued_tag[0],
          ring_head_ptr[0],
          ring_match_allow[0],
          ring_owner_fwd[0],
          ring_owner_dead[0],
          load_valid[1],
          load_slot[1],
          load_addr[1],
          load_len[1],
          enc_valid[1],
          enc_slot[1],
          enc_par[1],
          enc_s[1],
          enc_pn[1],
          enc_rv[1],
          enc_e[1],
          enc_dst_stream[1],
          enc_src_addr[1],
          enc_src_len[1],
          enc_dst_addr[1]
      };

  assign o_load_done_ready = 1'b1;
  assign o_enc_done_ready = 1'b1;
  assign o_harq_done_ready = 1'b1;
  assign o_core_stat_ready = 1'b1;
  assign o_out_done_ready = 1'b1;

  // ------------------------------------------------------------------
  // Shared engines, urgent first
  // ------------------------------------------------------------------

  // irb_harq has an engine per context behind one job port, so the rings take turns to offer a job
  logic harq_sel;
  assign harq_sel = harq_valid[1];

  assign o_harq_valid = |harq_valid;
  assign o_harq_ctx = harq_sel ? CTX_URGENT : CTX_BULK;
  assign o_harq_slot = harq_slot[harq_sel];
  assign o_harq_par = harq_par[harq_sel];
  assign o_harq_s = harq_s[harq_sel];
  assign o_harq_pn = harq_pn[harq_sel];
  assign o_harq_rv = harq_rv[harq_sel];
  assign o_harq_e = harq_e[harq_sel];
  assign o_harq_max_iter = harq_max_iter[harq_sel];
  assign o_harq_src_stream = harq_src_stream[harq_sel];
  assign o_harq_src_addr = harq_src_addr[harq_sel];
  assign o_harq_src_len = harq_src_len[harq_sel];
  assign o_harq_harq_en = harq_harq_en[harq_sel];
  assign o_harq_harq_combine = harq_harq_combine[harq_sel];
  assign o_harq_harq_base = harq_harq_base[harq_sel];
  assign o_harq_proc = harq_proc[harq_sel];
  assign o_harq_mod = harq_mod[harq_sel];

  // Core start: a ring that offers a start keeps it until taken, and the urgent one is served first
  logic start_sel;
  assign start_sel = start_valid[1];
  assign start_ready[1] = i_core_start_ready[CTX_URGENT];
  assign start_ready[0] = i_core_start_ready[CTX_BULK] && !start_valid[1];

  assign o_core_start_valid = |start_valid;
  assign o_core_start_ctx = start_sel ? CTX_URGENT : CTX_BULK;
  assign o_core_start_slot = start_slot[start_sel];
  assign o_core_start_mod = start_mod[start_sel];
  assign o_core_start_par = start_par[start_sel];
  assign o_core_start_max_iter = start_max_iter[start_sel];
  assign o_core_start_deadline = start_deadline[start_sel];
  assign o_core_start_info = start_info[start_sel];
  assign o_core_go_valid = |core_go;
  assign o_core_go_ctx = core_go[1] ? CTX_URGENT : CTX_BULK;

  // Abort of a job that ended in irb_harq without a go, or reached its deadline before its go, after the core
  // took its start. A start that is still offered then is withdrawn by the ring instead. Both rings can abort
  // in one cycle at a deadline, so each abort waits in its own flag and the urgent one leaves first.
  logic [1:0] core_started_r;
  logic [1:0] harq_go_seen_r;
  logic [1:0] core_abort_r;
  logic [1:0] start_take;
  logic [1:0] sample_fail;
  logic [1:0] abort_sent;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      start_take[r]  = start_valid[r] && start_ready[r];
      sample_fail[r] = harq_done[r] && !harq_go_seen_r[r] && !harq_go[r];
    end
    abort_sent[1] = core_abort_r[1];
    abort_sent[0] = core_abort_r[0] && !core_abort_r[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_started_r <= '0;
      harq_go_seen_r <= '0;
      core_abort_r   <= '0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        core_abort_r[r] <= (core_abort_r[r] && !abort_sent[r]) || passed_abort[r] ||
            (sample_fail[r] && (core_started_r[r] || start_take[r]));
        if (start_take[r]) begin
          core_started_r[r] <= !sample_fail[r];
        end else if (core_go[r] || sample_fail[r] || passed_abort[r]) begin
          core_started_r[r] <= 1'b0;
        end
        if (harq_go[r]) begin
          harq_go_seen_r[r] <= 1'b1;
        end else if (harq_done[r]) begin
          harq_go_seen_r[r] <= 1'b0;
        end
      end
    end
  end

  assign o_core_abort_valid = |abort_sent;
  assign o_core_abort_ctx   = abort_sent[1] ? CTX_URGENT : CTX_BULK;

  // A stream job whose deadline passes before its last beat is in ends in irb_harq, and so does the sample stage
  // of a memory job that the ring ends with DEADLINE_PASSED before its go. The ring's core start holds the
  // descriptor of the job in irb_harq from its dispatch on.
  logic [1:0] harq_expire_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      harq_expire_r <= '0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        harq_expire_r[r] <= harq_src_stream[r] && (start_deadline[r] != '0) &&
            ts_later(i_now, start_deadline[r]);
      end
    end
  end

  assign o_harq_expire = harq_expire_r | harq_passed;

  // Output writer
  logic out_sel;
  assign out_sel = out_valid[1];
  assign out_ready[1] = i_out_ready;
  assign out_ready[0] = i_out_ready && !out_valid[1];

  assign o_out_valid = |out_valid;
  assign o_out_ctx = out_sel ? CTX_URGENT : CTX_BULK;
  assign o_out_dst_stream = out_dst_stream[out_sel];
  assign o_out_dst_addr = out_dst_addr[out_sel];
  assign o_out_len = out_len[out_sel];
  assign o_out_tag = out_tag[out_sel];

  assign o_urg_ctx_busy = ctx_busy[1];

`ifndef SYNTHESIS
  a_one_harq_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(harq_valid[0] && harq_valid[1]));

  a_one_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(core_go[0] && core_go[1]));

  a_abort_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (passed_abort & ~core_started_r) == '0);

  a_abort_not_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (core_abort_r & core_go) == '0);

  a_urgent_start_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_valid[1] |-> !start_ready[0]);

`endif

endmodule
