// Host interface: registers, the bulk and urgent rings, the input stream, retirement and interrupt
//
// Software posts descriptors to the bulk and urgent rings and rings their doorbells. irb_host_rings fetches,
// holds and dispatches the jobs of both rings, the bulk ring on context 0 and the urgent ring on context 1, and
// shares irb_harq, the core start and the output writer between them. irb_host_stream matches input packets to
// the urgent ring's stream jobs, and irb_host_retire writes each ring's records in ring order.
module irb_host
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output ts_t  o_now,
    output logic o_irq,

    // AXI4-Lite register port
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [REG_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    // Input stream and its hand-off to irb_harq
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,
    input  logic [63:0] s_axis_tdata,
    input  logic        s_axis_tlast,
    input  logic [ 7:0] s_axis_tid,
    output logic        o_strm_valid,
    input  logic        i_strm_ready,
    output logic [63:0] o_strm_data,
    output logic        o_strm_last,
    output logic        o_strm_hold_last,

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

    // DMA write port 2, completion records
    output logic                      o_cpl_req_valid,
    input  logic                      i_cpl_req_ready,
    output dma_req_t                  o_cpl_req,
    output logic                      o_cpl_data_valid,
    input  logic                      i_cpl_data_ready,
    output logic     [DMA_DATA_W-1:0] o_cpl_data,
    input  logic                      i_cpl_done,
    input  logic                      i_cpl_done_err,

    // DMA events
    input logic i_dma_rd_err_burst,
    input logic i_dma_wr_err_burst,
    input logic i_dma_busy,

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
    output logic                       o_harq_valid,
    input  logic                       i_harq_ready,
    output ctx_t                       o_harq_ctx,
    output slot_t                      o_harq_slot,
    output code_par_t                  o_harq_par,
    output logic      [          15:0] o_harq_s,
    output logic      [          15:0] o_harq_pn,
    output logic      [           1:0] o_harq_rv,
    output logic      [          15:0] o_harq_e,
    output iter_t                      o_harq_max_iter,
    output logic                       o_harq_src_stream,
    output logic      [          31:0] o_harq_src_addr,
    output logic      [          31:0] o_harq_src_len,
    output logic                       o_harq_harq_en,
    output logic                       o_harq_harq_combine,
    output logic      [          31:0] o_harq_harq_base,
    output proc_t                      o_harq_proc,
    output mod_e                       o_harq_mod,
    output logic      [HARQ_PROCS-1:0] o_harq_base_wr,
    input  logic                       i_harq_go_valid,
    input  ctx_t                       i_harq_go_ctx,
    input  logic                       i_harq_done_valid,
    output logic                       o_harq_done_ready,
    input  ctx_t                       i_harq_done_ctx,
    input  logic      [           7:0] i_harq_done_error,
    input  logic      [           7:0] i_harq_done_detail,
    output logic      [     CTX_N-1:0] o_harq_expire,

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
    input  ts_t             i_out_done_end_ts,
    input  logic            i_out_busy
);

  // Register file outputs
  logic ctrl_en;
  logic [31:0] bulk_base;
  ring_size_t bulk_size;
  ring_idx_t bulk_tail;
  logic [31:0] urg_base;
  ring_size_t urg_size;
  ring_idx_t urg_tail;
  logic [31:0] cpl_base;
  ring_size_t cpl_size;
  ring_idx_t cpl_head;
  logic [15:0] irq_thresh;
  logic [31:0] irq_timer;
  logic [HARQ_PROCS-1:0][31:0] harq_base;
  logic bulk_cfg;
  logic urg_cfg;
  logic cpl_cfg;
  logic db_valid;
  ring_idx_t db_end;
  seq_t db_seq;
  logic db_load;
  slot_t db_slot;
  ring_idx_t db_index;
  logic udb_valid;
  ring_idx_t udb_end;
  logic irq_ack;
  logic [15:0] irq_ack_count;

  // Ring, stream and retirement state
  ring_idx_t bulk_head;
  ring_idx_t urg_head;
  logic db_log_full;
  logic udb_log_full;
  logic [LOAD_CNT_W-1:0] loads;
  logic bulk_busy;
  logic urg_busy;
  logic stream_busy;
  logic stream_wait;
  logic drop;
  ring_idx_t cpl_tail;
  logic cpl_full;
  logic fatal;
  logic retire_busy;
  logic record;
  logic cpl_write_err;
  logic job_err;
  logic cut;
  logic [15:0] irq_count;
  logic busy;
  logic [SLOTS-1:0] slot_gf256;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_gf256[i] = (i_slot_par[i].field == FIELD_GF256);
    end
  end

  assign busy = bulk_busy || urg_busy || stream_busy || retire_busy || i_dma_busy || i_out_busy;

  irb_host_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .o_now          (o_now),
      .o_ctrl_en      (ctrl_en),
      .o_bulk_base    (bulk_base),
      .o_bulk_size    (bulk_size),
      .o_bulk_tail    (bulk_tail),
      .o_urg_base     (urg_base),
      .o_urg_size     (urg_size),
      .o_urg_tail     (urg_tail),
      .o_cpl_base     (cpl_base),
      .o_cpl_size     (cpl_size),
      .o_cpl_head     (cpl_head),
      .o_irq_thresh   (irq_thresh),
      .o_irq_timer    (irq_timer),
      .o_harq_base    (harq_base),
      .o_harq_base_wr (o_harq_base_wr),
      .o_bulk_cfg     (bulk_cfg),
      .o_urg_cfg      (urg_cfg),
      .o_cpl_cfg      (cpl_cfg),
      .o_db_valid     (db_valid),
      .o_db_end       (db_end),
      .o_db_seq       (db_seq),
      .o_db_load      (db_load),
      .o_db_slot      (db_slot),
      .o_db_index     (db_index),
      .o_udb_valid    (udb_valid),
      .o_udb_end      (udb_end),
      .o_irq_ack      (irq_ack),
      .o_irq_ack_count(irq_ack_count),
      .i_bulk_head    (bulk_head),
      .i_db_log_full  (db_log_full),
      .i_urg_head     (urg_head),
      .i_udb_log_full (udb_log_full),
      .i_stream_wait  (stream_wait),
      .i_loads        (loads),
      .i_cpl_tail     (cpl_tail),
      .i_busy         (busy),
      .i_fatal        (fatal),
      .i_cpl_full     (cpl_full),
      .i_slot_valid   (i_slot_valid),
      .i_slot_gf256   (slot_gf256),
      .i_irq_count    (irq_count),
      .i_cpl_write_err(cpl_write_err),
      .i_job_err      (job_err),
      .i_cut          (cut),
      .i_rd_err       (i_dma_rd_err_burst),
      .i_wr_err       (i_dma_wr_err_burst),
      .i_drop         (drop)
  );

  // ------------------------------------------------------------------
  // Pending loads
  // ------------------------------------------------------------------

  logic [LOADS_MAX-1:0] pl_valid;
  logic [LOADS_MAX-1:0] pl_done;
  slot_t [LOADS_MAX-1:0] pl_slot;
  seq_t [LOADS_MAX-1:0] pl_seq;
  logic pl_fetch_hit;
  load_id_t pl_fetch_id;
  logic bulk_fetch_fire;
  ring_idx_t bulk_fetch_idx;
  logic [LOADS_MAX-1:0] pl_done_set;
  logic load_retired;

  irb_host_loads u_loads (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (bulk_cfg),
      .i_db_load   (db_valid && db_load),
      .i_db_slot   (db_slot),
      .i_db_index  (db_index),
      .i_db_seq    (db_seq),
      .i_fetch_fire(bulk_fetch_fire),
      .i_fetch_idx (bulk_fetch_idx),
      .o_fetch_hit (pl_fetch_hit),
      .o_fetch_id  (pl_fetch_id),
      .i_done_set  (pl_done_set),
      .i_retired   (load_retired),
      .o_valid     (pl_valid),
      .o_done      (pl_done),
      .o_slot      (pl_slot),
      .o_seq       (pl_seq),
      .o_count     (loads)
  );

  // ------------------------------------------------------------------
  // Rings and shared engines
  // ------------------------------------------------------------------

  logic [JOBS-1:0] queued;
  logic [JOBS-1:0][7:0] queued_tag;
  job_idx_t urg_head_ptr;
  logic match_allow;
  logic match;
  job_idx_t match_idx;
  logic [JOBS-1:0] missing;
  logic owner_valid;
  job_idx_t owner_idx;
  logic owner_fwd;
  logic owner_dead;
  logic last_beat;
  logic urg_ctx_busy;
  logic [1:0] head_valid;
  job_view_t [1:0] head;
  logic [1:0] head_pop;

  irb_host_rings u_rings (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_now                   (o_now),
      .i_ctrl_en               (ctrl_en),
      .i_fatal                 (fatal),
      .i_bulk_base             (bulk_base),
      .i_bulk_size             (bulk_size),
      .i_bulk_tail             (bulk_tail),
      .i_bulk_cfg              (bulk_cfg),
      .i_urg_base              (urg_base),
      .i_urg_size              (urg_size),
      .i_urg_tail              (urg_tail),
      .i_urg_cfg               (urg_cfg),
      .i_harq_base             (harq_base),
      .i_db_valid              (db_valid),
      .i_db_end                (db_end),
      .i_db_seq                (db_seq),
      .i_udb_valid             (udb_valid),
      .i_udb_end               (udb_end),
      .o_bulk_head             (bulk_head),
      .o_urg_head              (urg_head),
      .o_db_log_full           (db_log_full),
      .o_udb_log_full          (udb_log_full),
      .o_bulk_busy             (bulk_busy),
      .o_urg_busy              (urg_busy),
      .i_pl_valid              (pl_valid),
      .i_pl_done               (pl_done),
      .i_pl_slot               (pl_slot),
      .i_pl_seq                (pl_seq),
      .i_pl_fetch_hit          (pl_fetch_hit),
      .i_pl_fetch_id           (pl_fetch_id),
      .o_fetch_fire            (bulk_fetch_fire),
      .o_fetch_idx             (bulk_fetch_idx),
      .o_pl_done_set           (pl_done_set),
      .o_queued                (queued),
      .o_queued_tag            (queued_tag),
      .o_urg_head_ptr          (urg_head_ptr),
      .o_match_allow           (match_allow),
      .i_match                 (match),
      .i_match_idx             (match_idx),
      .i_missing               (missing),
      .i_owner_valid           (owner_valid),
      .i_owner_idx             (owner_idx),
      .o_owner_fwd             (owner_fwd),
      .o_owner_dead            (owner_dead),
      .i_last_beat             (last_beat),
      .o_urg_ctx_busy          (urg_ctx_busy),
      .o_head_valid            (head_valid),
      .o_head                  (head),
      .i_head_pop              (head_pop),
      .o_desc_req_valid        (o_desc_req_valid),
      .i_desc_req_ready        (i_desc_req_ready),
      .o_desc_req              (o_desc_req),
      .i_desc_rsp_valid        (i_desc_rsp_valid),
      .o_desc_rsp_ready        (o_desc_rsp_ready),
      .i_desc_rsp              (i_desc_rsp),
      .o_urg_req_valid         (o_urg_req_valid),
      .i_urg_req_ready         (i_urg_req_ready),
      .o_urg_req               (o_urg_req),
      .i_urg_rsp_valid         (i_urg_rsp_valid),
      .o_urg_rsp_ready         (o_urg_rsp_ready),
      .i_urg_rsp               (i_urg_rsp),
      .i_slot_valid            (i_slot_valid),
      .i_slot_par              (i_slot_par),
      .o_load_valid            (o_load_valid),
      .i_load_ready            (i_load_ready),
      .o_load_slot             (o_load_slot),
      .o_load_addr             (o_load_addr),
      .o_load_len              (o_load_len),
      .i_load_done_valid       (i_load_done_valid),
      .o_load_done_ready       (o_load_done_ready),
      .i_load_done_slot        (i_load_done_slot),
      .i_load_done_error       (i_load_done_error),
      .i_load_done_detail      (i_load_done_detail),
      .i_load_done_start_ts    (i_load_done_start_ts),
      .i_load_done_stop_ts     (i_load_done_stop_ts),
      .o_enc_valid             (o_enc_valid),
      .i_enc_ready             (i_enc_ready),
      .o_enc_slot              (o_enc_slot),
      .o_enc_par               (o_enc_par),
      .o_enc_s                 (o_enc_s),
      .o_enc_pn                (o_enc_pn),
      .o_enc_rv                (o_enc_rv),
      .o_enc_e                 (o_enc_e),
      .o_enc_dst_stream        (o_enc_dst_stream),
      .o_enc_src_addr          (o_enc_src_addr),
      .o_enc_src_len           (o_enc_src_len),
      .o_enc_dst_addr          (o_enc_dst_addr),
      .i_enc_done_valid        (i_enc_done_valid),
      .o_enc_done_ready        (o_enc_done_ready),
      .i_enc_done_error        (i_enc_done_error),
      .i_enc_done_detail       (i_enc_done_detail),
      .i_enc_done_start_ts     (i_enc_done_start_ts),
      .i_enc_done_stop_ts      (i_enc_done_stop_ts),
      .i_enc_done_end_ts       (i_enc_done_end_ts),
      .o_harq_valid            (o_harq_valid),
      .i_harq_ready            (i_harq_ready),
      .o_harq_ctx              (o_harq_ctx),
      .o_harq_slot             (o_harq_slot),
      .o_harq_par              (o_harq_par),
      .o_harq_s                (o_harq_s),
      .o_harq_pn               (o_harq_pn),
      .o_harq_rv               (o_harq_rv),
      .o_harq_e                (o_harq_e),
      .o_harq_max_iter         (o_harq_max_iter),
      .o_harq_src_stream       (o_harq_src_stream),
      .o_harq_src_addr         (o_harq_src_addr),
      .o_harq_src_len          (o_harq_src_len),
      .o_harq_harq_en          (o_harq_harq_en),
      .o_harq_harq_combine     (o_harq_harq_combine),
      .o_harq_harq_base        (o_harq_harq_base),
      .o_harq_proc             (o_harq_proc),
      .o_harq_mod              (o_harq_mod),
      .i_harq_go_valid         (i_harq_go_valid),
      .i_harq_go_ctx           (i_harq_go_ctx),
      .i_harq_done_valid       (i_harq_done_valid),
      .o_harq_done_ready       (o_harq_done_ready),
      .i_harq_done_ctx         (i_harq_done_ctx),
      .i_harq_done_error       (i_harq_done_error),
      .i_harq_done_detail      (i_harq_done_detail),
      .o_harq_expire           (o_harq_expire),
      .o_core_start_valid      (o_core_start_valid),
      .i_core_start_ready      (i_core_start_ready),
      .o_core_start_ctx        (o_core_start_ctx),
      .o_core_start_slot       (o_core_start_slot),
      .o_core_start_mod        (o_core_start_mod),
      .o_core_start_par        (o_core_start_par),
      .o_core_start_max_iter   (o_core_start_max_iter),
      .o_core_start_deadline   (o_core_start_deadline),
      .o_core_start_info       (o_core_start_info),
      .o_core_go_valid         (o_core_go_valid),
      .o_core_go_ctx           (o_core_go_ctx),
      .o_core_abort_valid      (o_core_abort_valid),
      .o_core_abort_ctx        (o_core_abort_ctx),
      .i_core_stat_valid       (i_core_stat_valid),
      .o_core_stat_ready       (o_core_stat_ready),
      .i_core_stat_ctx         (i_core_stat_ctx),
      .i_core_stat_converged   (i_core_stat_converged),
      .i_core_stat_iter        (i_core_stat_iter),
      .i_core_stat_deadline_cut(i_core_stat_deadline_cut),
      .i_core_stat_weight      (i_core_stat_weight),
      .i_core_stat_rows        (i_core_stat_rows),
      .i_core_stat_start_ts    (i_core_stat_start_ts),
      .i_core_stat_stop_ts     (i_core_stat_stop_ts),
      .o_out_valid             (o_out_valid),
      .i_out_ready             (i_out_ready),
      .o_out_ctx               (o_out_ctx),
      .o_out_dst_stream        (o_out_dst_stream),
      .o_out_dst_addr          (o_out_dst_addr),
      .o_out_len               (o_out_len),
      .o_out_tag               (o_out_tag),
      .i_out_done_valid        (i_out_done_valid),
      .o_out_done_ready        (o_out_done_ready),
      .i_out_done_ctx          (i_out_done_ctx),
      .i_out_done_err          (i_out_done_err),
      .i_out_done_end_ts       (i_out_done_end_ts)
  );

  // ------------------------------------------------------------------
  // Input stream
  // ------------------------------------------------------------------

  irb_host_stream u_stream (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fatal         (fatal),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tid      (s_axis_tid),
      .o_strm_valid    (o_strm_valid),
      .i_strm_ready    (i_strm_ready),
      .o_strm_data     (o_strm_data),
      .o_strm_last     (o_strm_last),
      .o_strm_hold_last(o_strm_hold_last),
      .i_queued        (queued),
      .i_queued_tag    (queued_tag),
      .i_head_ptr      (urg_head_ptr),
      .i_match_allow   (match_allow),
      .o_match         (match),
      .o_match_idx     (match_idx),
      .o_missing       (missing),
      .o_owner_valid   (owner_valid),
      .o_owner_idx     (owner_idx),
      .i_owner_fwd     (owner_fwd),
      .i_owner_dead    (owner_dead),
      .i_ctx_busy      (urg_ctx_busy),
      .o_drop          (drop),
      .o_busy          (stream_busy),
      .o_wait          (stream_wait)
  );

  // A packet's last beat taken by irb_harq
  assign last_beat = o_strm_valid && i_strm_ready && o_strm_last;

  // ------------------------------------------------------------------
  // Retirement, urgent record first when both are ready
  // ------------------------------------------------------------------

  logic ret_valid;
  logic ret_sel;
  job_view_t ret_head;
  logic ret_pop;

  assign ret_sel = head_valid[1];
  assign ret_valid = |head_valid;
  assign ret_head = head[ret_sel];
  assign head_pop[1] = ret_pop && ret_sel;
  assign head_pop[0] = ret_pop && !ret_sel;

  irb_host_retire u_retire (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cpl_base      (cpl_base),
      .i_cpl_size      (cpl_size),
      .i_cpl_head      (cpl_head),
      .i_cpl_cfg       (cpl_cfg),
      .i_head_valid    (ret_valid),
      .i_head          (ret_head),
      .o_head_pop      (ret_pop),
      .o_load_retired  (load_retired),
      .o_cpl_req_valid (o_cpl_req_valid),
      .i_cpl_req_ready (i_cpl_req_ready),
      .o_cpl_req       (o_cpl_req),
      .o_cpl_data_valid(o_cpl_data_valid),
      .i_cpl_data_ready(i_cpl_data_ready),
      .o_cpl_data      (o_cpl_data),
      .i_cpl_done      (i_cpl_done),
      .i_cpl_done_err  (i_cpl_done_err),
      .o_cpl_tail      (cpl_tail),
      .o_cpl_full      (cpl_full),
      .o_fatal         (fatal),
      .o_busy          (retire_busy),
      .o_record        (record),
      .o_cpl_write_err (cpl_write_err),
      .o_job_err       (job_err),
      .o_cut           (cut)
  );

  irb_host_irq u_irq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_record   (record),
      .i_ack      (irq_ack),
      .i_ack_count(irq_ack_count),
      .i_thresh   (irq_thresh),
      .i_timer    (irq_timer),
      .i_fatal    (fatal),
      .o_count    (irq_count),
      .o_irq      (o_irq)
  );

  // Protection bits are not used
  logic unused;
  assign unused = ^{s_axil_awprot, s_axil_arprot};

`ifndef SYNTHESIS
  a_records_in_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_pop |-> head_valid[ret_sel]);
`endif

endmodule
