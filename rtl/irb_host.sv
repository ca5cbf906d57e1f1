// Host interface: registers, the bulk and urgent rings, the input stream, retirement and interrupt
//
// Software posts descriptors to the bulk and urgent rings and rings their doorbells. One irb_host_ring per ring
// fetches, holds and dispatches its jobs, the bulk ring on context 0 and the urgent ring on context 1, and the two
// share irb_harq, the core start and the output writer with the urgent ring served first. irb_host_stream matches
// input packets to the urgent ring's stream jobs, and irb_host_retire writes each ring's records in ring order.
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
    input logic      [SLOTS-1:0]                i_slot_valid,
    input code_par_t [SLOTS-1:0]                i_slot_par,
    input chan_par_t [SLOTS-1:0][CHAN_PARS-1:0] i_slot_chan,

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
    input  logic                  i_harq_go_valid,
    input  ctx_t                  i_harq_go_ctx,
    input  logic                  i_harq_done_valid,
    output logic                  o_harq_done_ready,
    input  ctx_t                  i_harq_done_ctx,
    input  logic      [      7:0] i_harq_done_error,
    input  logic      [      7:0] i_harq_done_detail,
    output logic      [CTX_N-1:0] o_harq_expire,

    // Decoder core
    output logic                      o_core_start_valid,
    input  logic      [    CTX_N-1:0] i_core_start_ready,
    output ctx_t                      o_core_start_ctx,
    output slot_t                     o_core_start_slot,
    output code_par_t                 o_core_start_par,
    output iter_t                     o_core_start_max_iter,
    output ts_t                       o_core_start_deadline,
    output logic      [      COL_W:0] o_core_start_info,
    output chan_par_t [CHAN_PARS-1:0] o_core_start_chan_par,
    output logic                      o_core_go_valid,
    output ctx_t                      o_core_go_ctx,
    output logic                      o_core_abort_valid,
    output ctx_t                      o_core_abort_ctx,
    input  logic                      i_core_stat_valid,
    output logic                      o_core_stat_ready,
    input  ctx_t                      i_core_stat_ctx,
    input  logic                      i_core_stat_converged,
    input  iter_t                     i_core_stat_iter,
    input  logic                      i_core_stat_deadline_cut,
    input  logic      [ WEIGHT_W-1:0] i_core_stat_weight,
    input  logic      [   ROWS_W-1:0] i_core_stat_rows,
    input  ts_t                       i_core_stat_start_ts,
    input  ts_t                       i_core_stat_stop_ts,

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

  localparam ctx_t CTX_BULK = 1'b0;
  localparam ctx_t CTX_URGENT = 1'b1;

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
  logic irq;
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
  // Rings
  // ------------------------------------------------------------------

  // Per ring: 0 bulk, 1 urgent
  logic [1:0][JOBS-1:0] live;
  logic [1:0][JOBS-1:0] known;
  logic [1:0][JOBS-1:0] bank;
  seq_t [1:0][JOBS-1:0] seq;
  logic [1:0] log_valid;
  seq_t [1:0] log_seq;
  logic [1:0][HARQ_PROCS-1:0] lock;
  logic [1:0] ctx_busy;
  logic [1:0] head_valid;
  job_view_t [1:0] head;
  logic [1:0] head_pop;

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

  logic [1:0] start_valid;
  logic [1:0] start_ready;
  slot_t [1:0] start_slot;
  code_par_t [1:0] start_par;
  iter_t [1:0] start_max_iter;
  ts_t [1:0] start_deadline;
  logic [1:0][COL_W:0] start_info;
  chan_par_t [1:0][CHAN_PARS-1:0] start_chan_par;
  logic [1:0] core_go;
  logic [1:0] passed_abort;

  logic [1:0] out_valid;
  logic [1:0] out_ready;
  logic [1:0] out_dst_stream;
  logic [1:0][31:0] out_dst_addr;
  dma_len_t [1:0] out_len;
  logic [1:0][7:0] out_tag;

  // Urgent ring only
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

  // Ring ports that differ between the rings. The bulk ring alone posts loads and encode jobs and the urgent
  // ring alone owns stream jobs, so each ring's unused inputs are tied off here.
  logic [1:0][31:0] ring_base;
  ring_size_t [1:0] ring_size;
  ring_idx_t [1:0] ring_tail;
  logic [1:0] ring_cfg;
  logic [1:0] ring_db_valid;
  ring_idx_t [1:0] ring_db_end;
  ring_idx_t [1:0] ring_head;
  logic [1:0] ring_db_log_full;
  logic [1:0] ring_busy;
  logic [1:0] desc_req_valid;
  logic [1:0] desc_req_ready;
  dma_req_t [1:0] desc_req;
  logic [1:0] desc_rsp_valid;
  logic [1:0] desc_rsp_ready;
  dma_rd_beat_t [1:0] desc_rsp;
  logic [1:0] fetch_hit;
  load_id_t [1:0] fetch_id;
  logic [1:0] fetch_fire;
  ring_idx_t [1:0] fetch_idx;
  logic [1:0][LOADS_MAX-1:0] done_set;
  logic bulk_harq_disp;
  logic urg_harq_disp;
  logic [1:0][JOBS-1:0] ring_queued;
  logic [1:0][JOBS-1:0][7:0] ring_queued_tag;
  job_idx_t [1:0] ring_head_ptr;
  logic [1:0] ring_match_allow;
  logic [1:0] ring_match;
  job_idx_t [1:0] ring_match_idx;
  logic [1:0][JOBS-1:0] ring_missing;
  logic [1:0] ring_owner_valid;
  job_idx_t [1:0] ring_owner_idx;
  logic [1:0] ring_owner_fwd;
  logic [1:0] ring_owner_dead;
  logic [1:0] load_valid;
  logic [1:0] load_ready;
  slot_t [1:0] load_slot;
  logic [1:0][31:0] load_addr;
  logic [1:0][31:0] load_len;
  logic [1:0] load_done_valid;
  slot_t [1:0] load_done_slot;
  logic [1:0][7:0] load_done_error;
  logic [1:0][7:0] load_done_detail;
  ts_t [1:0] load_done_start_ts;
  ts_t [1:0] load_done_stop_ts;
  logic [1:0] enc_valid;
  logic [1:0] enc_ready;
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
  logic [1:0] enc_done_valid;
  logic [1:0][7:0] enc_done_error;
  logic [1:0][7:0] enc_done_detail;
  ts_t [1:0] enc_done_start_ts;
  ts_t [1:0] enc_done_stop_ts;
  ts_t [1:0] enc_done_end_ts;

  assign ring_base = {urg_base, bulk_base};
  assign ring_size = {urg_size, bulk_size};
  assign ring_tail = {urg_tail, bulk_tail};
  assign ring_cfg = {urg_cfg, bulk_cfg};
  assign ring_db_valid = {udb_valid, db_valid};
  assign ring_db_end = {udb_end, db_end};
  assign bulk_head = ring_head[0];
  assign urg_head = ring_head[1];
  assign db_log_full = ring_db_log_full[0];
  assign udb_log_full = ring_db_log_full[1];
  assign bulk_busy = ring_busy[0];
  assign urg_busy = ring_busy[1];

  // Descriptor reads on DMA read ports 0 and 4
  assign desc_req_ready = {i_urg_req_ready, i_desc_req_ready};
  assign desc_rsp_valid = {i_urg_rsp_valid, i_desc_rsp_valid};
  assign desc_rsp = {i_urg_rsp, i_desc_rsp};
  assign o_desc_req_valid = desc_req_valid[0];
  assign o_desc_req = desc_req[0];
  assign o_desc_rsp_ready = desc_rsp_ready[0];
  assign o_urg_req_valid = desc_req_valid[1];
  assign o_urg_req = desc_req[1];
  assign o_urg_rsp_ready = desc_rsp_ready[1];

  // Pending loads are announced by bulk fetches only
  assign fetch_hit = {1'b0, pl_fetch_hit};
  assign fetch_id = {load_id_t'(0), pl_fetch_id};
  assign bulk_fetch_fire = fetch_fire[0];
  assign bulk_fetch_idx = fetch_idx[0];
  assign pl_done_set = done_set[0];

  // Stream jobs
  assign ring_match = {match, 1'b0};
  assign ring_match_idx = {match_idx, job_idx_t'(0)};
  assign ring_missing = {missing, {JOBS{1'b0}}};
  assign ring_owner_valid = {owner_valid, 1'b0};
  assign ring_owner_idx = {owner_idx, job_idx_t'(0)};
  assign queued = ring_queued[1];
  assign queued_tag = ring_queued_tag[1];
  assign urg_head_ptr = ring_head_ptr[1];
  assign match_allow = ring_match_allow[1];
  assign owner_fwd = ring_owner_fwd[1];
  assign owner_dead = ring_owner_dead[1];

  // Loads and encode jobs
  assign load_ready = {1'b0, i_load_ready};
  assign load_done_valid = {1'b0, i_load_done_valid};
  assign load_done_slot = {slot_t'(0), i_load_done_slot};
  assign load_done_error = {8'd0, i_load_done_error};
  assign load_done_detail = {8'd0, i_load_done_detail};
  assign load_done_start_ts = {ts_t'(0), i_load_done_start_ts};
  assign load_done_stop_ts = {ts_t'(0), i_load_done_stop_ts};
  assign o_load_valid = load_valid[0];
  assign o_load_slot = load_slot[0];
  assign o_load_addr = load_addr[0];
  assign o_load_len = load_len[0];

  assign enc_ready = {1'b0, i_enc_ready};
  assign enc_done_valid = {1'b0, i_enc_done_valid};
  assign enc_done_error = {8'd0, i_enc_done_error};
  assign enc_done_detail = {8'd0, i_enc_done_detail};
  assign enc_done_start_ts = {ts_t'(0), i_enc_done_start_ts};
  assign enc_done_stop_ts = {ts_t'(0), i_enc_done_stop_ts};
  assign enc_done_end_ts = {ts_t'(0), i_enc_done_end_ts};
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
        .i_now                   (o_now),
        .i_ctrl_en               (ctrl_en),
        .i_fatal                 (fatal),
        .i_base                  (ring_base[r]),
        .i_size                  (ring_size[r]),
        .i_tail                  (ring_tail[r]),
        .i_cfg                   (ring_cfg[r]),
        .i_harq_base             (harq_base),
        .i_db_valid              (ring_db_valid[r]),
        .i_db_end                (ring_db_end[r]),
        .i_db_seq                (db_seq),
        .o_head_index            (ring_head[r]),
        .o_db_log_full           (ring_db_log_full[r]),
        .o_busy                  (ring_busy[r]),
        .o_desc_req_valid        (desc_req_valid[r]),
        .i_desc_req_ready        (desc_req_ready[r]),
        .o_desc_req              (desc_req[r]),
        .i_desc_rsp_valid        (desc_rsp_valid[r]),
        .o_desc_rsp_ready        (desc_rsp_ready[r]),
        .i_desc_rsp              (desc_rsp[r]),
        .i_pl_valid              (pl_valid),
        .i_pl_done               (pl_done),
        .i_pl_slot               (pl_slot),
        .i_pl_seq                (pl_seq),
        .i_pl_fetch_hit          (fetch_hit[r]),
        .i_pl_fetch_id           (fetch_id[r]),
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
        .i_match                 (ring_match[r]),
        .i_match_idx             (ring_match_idx[r]),
        .i_missing               (ring_missing[r]),
        .i_owner_valid           (ring_owner_valid[r]),
        .i_owner_idx             (ring_owner_idx[r]),
        .o_owner_fwd             (ring_owner_fwd[r]),
        .o_owner_dead            (ring_owner_dead[r]),
        .i_slot_valid            (i_slot_valid),
        .i_slot_par              (i_slot_par),
        .i_slot_chan             (i_slot_chan),
        .o_load_valid            (load_valid[r]),
        .i_load_ready            (load_ready[r]),
        .o_load_slot             (load_slot[r]),
        .o_load_addr             (load_addr[r]),
        .o_load_len              (load_len[r]),
        .i_load_done_valid       (load_done_valid[r]),
        .i_load_done_slot        (load_done_slot[r]),
        .i_load_done_error       (load_done_error[r]),
        .i_load_done_detail      (load_done_detail[r]),
        .i_load_done_start_ts    (load_done_start_ts[r]),
        .i_load_done_stop_ts     (load_done_stop_ts[r]),
        .o_enc_valid             (enc_valid[r]),
        .i_enc_ready             (enc_ready[r]),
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
        .i_enc_done_valid        (enc_done_valid[r]),
        .i_enc_done_error        (enc_done_error[r]),
        .i_enc_done_detail       (enc_done_detail[r]),
        .i_enc_done_start_ts     (enc_done_start_ts[r]),
        .i_enc_done_stop_ts      (enc_done_stop_ts[r]),
        .i_enc_done_end_ts       (enc_done_end_ts[r]),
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
        .i_harq_go_valid         (harq_go[r]),
        .i_harq_done_valid       (harq_done[r]),
        .i_harq_done_error       (i_harq_done_error),
        .i_harq_done_detail      (i_harq_done_detail),
        .o_core_start_valid      (start_valid[r]),
        .i_core_start_ready      (start_ready[r]),
        .o_core_start_slot       (start_slot[r]),
        .o_core_start_par        (start_par[r]),
        .o_core_start_max_iter   (start_max_iter[r]),
        .o_core_start_deadline   (start_deadline[r]),
        .o_core_start_info       (start_info[r]),
        .o_core_start_chan_par   (start_chan_par[r]),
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
        .o_head_valid            (head_valid[r]),
        .o_head                  (head[r]),
        .i_head_pop              (head_pop[r])
    );
  end

  // Outputs that only the other ring drives
  logic unused;
  assign unused = ^{
          s_axil_awprot,
          s_axil_arprot,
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

  // Core start: a ring that offers a start keeps it until taken, and the urgent one is served first
  logic start_sel;
  assign start_sel = start_valid[1];
  assign start_ready[1] = i_core_start_ready[CTX_URGENT];
  assign start_ready[0] = i_core_start_ready[CTX_BULK] && !start_valid[1];

  assign o_core_start_valid = |start_valid;
  assign o_core_start_ctx = start_sel ? CTX_URGENT : CTX_BULK;
  assign o_core_start_slot = start_slot[start_sel];
  assign o_core_start_par = start_par[start_sel];
  assign o_core_start_max_iter = start_max_iter[start_sel];
  assign o_core_start_deadline = start_deadline[start_sel];
  assign o_core_start_info = start_info[start_sel];
  assign o_core_start_chan_par = start_chan_par[start_sel];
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
            ts_later(o_now, start_deadline[r]);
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
      .i_ctx_busy      (ctx_busy[1]),
      .o_drop          (drop),
      .o_busy          (stream_busy),
      .o_wait          (stream_wait)
  );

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
      .o_irq      (irq)
  );

  assign o_irq = irq && i_rst_n;

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !s_axis_tready && !o_irq);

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

  a_records_in_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_pop |-> head_valid[ret_sel]);
`endif

endmodule
