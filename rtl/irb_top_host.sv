// Host side of the top level, with irb_host and the encoder, HARQ and output engines it hands jobs to
module irb_top_host
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
#(
    localparam int unsigned REG_AW = 12,
    localparam int unsigned REG_DW = 32,
    localparam int unsigned STRM_W = 64,
    localparam int unsigned STRM_ID_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    output ts_t  o_now,
    output logic o_irq,

    // Register port
    input  logic              s_axil_awvalid,
    output logic              s_axil_awready,
    input  logic [REG_AW-1:0] s_axil_awaddr,
    input  logic [       2:0] s_axil_awprot,
    input  logic              s_axil_wvalid,
    output logic              s_axil_wready,
    input  logic [REG_DW-1:0] s_axil_wdata,
    input  logic [       3:0] s_axil_wstrb,
    output logic              s_axil_bvalid,
    input  logic              s_axil_bready,
    output logic [       1:0] s_axil_bresp,
    input  logic              s_axil_arvalid,
    output logic              s_axil_arready,
    input  logic [REG_AW-1:0] s_axil_araddr,
    input  logic [       2:0] s_axil_arprot,
    output logic              s_axil_rvalid,
    input  logic              s_axil_rready,
    output logic [REG_DW-1:0] s_axil_rdata,
    output logic [       1:0] s_axil_rresp,

    // Input stream
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [   STRM_W-1:0] s_axis_tdata,
    input  logic                 s_axis_tlast,
    input  logic [STRM_ID_W-1:0] s_axis_tid,

    // Output stream
    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [   STRM_W-1:0] m_axis_tdata,
    output logic                 m_axis_tlast,
    output logic [STRM_ID_W-1:0] m_axis_tid,

    // Descriptor and completion clients of the memory port
    output logic         o_desc_req_valid,
    input  logic         i_desc_req_ready,
    output dma_req_t     o_desc_req,
    input  logic         i_desc_rsp_valid,
    output logic         o_desc_rsp_ready,
    input  dma_rd_beat_t i_desc_rsp,
    output logic         o_urg_req_valid,
    input  logic         i_urg_req_ready,
    output dma_req_t     o_urg_req,
    input  logic         i_urg_rsp_valid,
    output logic         o_urg_rsp_ready,
    input  dma_rd_beat_t i_urg_rsp,
    output logic         o_cpl_req_valid,
    input  logic         i_cpl_req_ready,
    output dma_req_t     o_cpl_req,
    output logic         o_cpl_data_valid,
    input  logic         i_cpl_data_ready,
    output dma_data_t    o_cpl_data,
    input  logic         i_cpl_done,
    input  logic         i_cpl_done_err,
    input  logic         i_dma_rd_err_burst,
    input  logic         i_dma_wr_err_burst,
    input  logic         i_dma_busy,

    // Code table slots and loads
    input  logic      [SLOTS-1:0] i_slot_valid,
    input  code_par_t [SLOTS-1:0] i_slot_par,
    output logic                  o_load_valid,
    input  logic                  i_load_ready,
    output slot_t                 o_load_slot,
    output logic      [     31:0] o_load_addr,
    output logic      [     31:0] o_load_len,
    input  logic                  i_load_done_valid,
    output logic                  o_load_done_ready,
    input  slot_t                 i_load_done_slot,
    input  logic      [      7:0] i_load_done_error,
    input  logic      [      7:0] i_load_done_detail,
    input  ts_t                   i_load_done_start_ts,
    input  ts_t                   i_load_done_stop_ts,

    // Code table reads of the encoder and HARQ
    output logic                  o_enc_row_req,
    input  logic                  i_enc_row_ack,
    output slot_t                 o_enc_row_slot,
    output row_idx_t              o_enc_row_pos,
    input  logic                  i_enc_row_rvalid,
    input  row_t                  i_pass_row,
    input  col_t     [DC_MAX-1:0] i_pass_cols,
    output logic     [       1:0] o_col_req,
    input  logic     [       1:0] i_col_ack,
    output slot_t    [       1:0] o_col_slot,
    output col_t     [       1:0] o_col_col,
    input  bank_t                 i_col_bank,
    input  addr_t                 i_col_addr,

    // Encoder clients of the memory port
    output logic         o_enc_rd_req_valid,
    input  logic         i_enc_rd_req_ready,
    output dma_req_t     o_enc_rd_req,
    input  logic         i_enc_rd_rsp_valid,
    output logic         o_enc_rd_rsp_ready,
    input  dma_rd_beat_t i_enc_rd_rsp,
    output logic         o_enc_wr_req_valid,
    input  logic         i_enc_wr_req_ready,
    output dma_req_t     o_enc_wr_req,
    output logic         o_enc_wr_data_valid,
    input  logic         i_enc_wr_data_ready,
    output dma_data_t    o_enc_wr_data,
    input  logic         i_enc_wr_done,
    input  logic         i_enc_wr_done_err,

    // HARQ clients of the memory port, per context
    output logic         [CTX_N-1:0] o_harq_rd_req_valid,
    input  logic         [CTX_N-1:0] i_harq_rd_req_ready,
    output dma_req_t     [CTX_N-1:0] o_harq_rd_req,
    input  logic         [CTX_N-1:0] i_harq_rd_rsp_valid,
    output logic         [CTX_N-1:0] o_harq_rd_rsp_ready,
    input  dma_rd_beat_t [CTX_N-1:0] i_harq_rd_rsp,
    output logic         [CTX_N-1:0] o_harq_wr_req_valid,
    input  logic         [CTX_N-1:0] i_harq_wr_req_ready,
    output dma_req_t     [CTX_N-1:0] o_harq_wr_req,
    output logic         [CTX_N-1:0] o_harq_wr_data_valid,
    input  logic         [CTX_N-1:0] i_harq_wr_data_ready,
    output dma_data_t    [CTX_N-1:0] o_harq_wr_data,
    input  logic         [CTX_N-1:0] i_harq_wr_done,
    input  logic         [CTX_N-1:0] i_harq_wr_done_err,

    // Output clients of the memory port, per context
    output logic      [CTX_N-1:0] o_out_wr_req_valid,
    input  logic      [CTX_N-1:0] i_out_wr_req_ready,
    output dma_req_t  [CTX_N-1:0] o_out_wr_req,
    output logic      [CTX_N-1:0] o_out_wr_data_valid,
    input  logic      [CTX_N-1:0] i_out_wr_data_ready,
    output dma_data_t [CTX_N-1:0] o_out_wr_data,
    input  logic      [CTX_N-1:0] i_out_wr_done,
    input  logic      [CTX_N-1:0] i_out_wr_done_err,

    // Core start, go, abort and status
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

    // Core samples and hard decisions
    output logic         [SMP_LANES-1:0] o_smp_valid,
    input  logic                         i_smp_ready,
    output ctx_t                         o_smp_ctx,
    output bank_t        [SMP_LANES-1:0] o_smp_bank,
    output addr_t        [SMP_LANES-1:0] o_smp_addr,
    output sym_samples_t [SMP_LANES-1:0] o_smp_data,
    output logic         [SMP_LANES-1:0] o_init_valid,
    input  logic         [    CTX_N-1:0] i_init_ready,
    output ctx_t                         o_init_ctx,
    output col_t         [SMP_LANES-1:0] o_init_col,
    output sym_t         [SMP_LANES-1:0] o_init_sym,

    // Core output beats
    input  logic      i_beat_valid,
    output logic      o_beat_ready,
    input  dma_data_t i_beat_data,
    input  logic      i_beat_last,
    input  ctx_t      i_beat_ctx
);

  // Client indices of the code table column port
  localparam int unsigned COL_HARQ = 0;
  localparam int unsigned COL_ENC = 1;

  // Encode jobs
  logic                       enc_valid;
  logic                       enc_ready;
  slot_t                      enc_slot;
  code_par_t                  enc_par;
  logic      [          15:0] enc_s;
  logic      [          15:0] enc_pn;
  logic      [           1:0] enc_rv;
  logic      [          15:0] enc_e;
  logic                       enc_dst_stream;
  logic      [          31:0] enc_src_addr;
  logic      [          31:0] enc_src_len;
  logic      [          31:0] enc_dst_addr;
  logic                       enc_done_valid;
  logic                       enc_done_ready;
  logic      [           7:0] enc_done_error;
  logic      [           7:0] enc_done_detail;
  ts_t                        enc_done_start_ts;
  ts_t                        enc_done_stop_ts;
  ts_t                        enc_done_end_ts;
  logic                       enc_busy;

  // Decode jobs, sample side
  logic                       harq_valid;
  logic                       harq_ready;
  ctx_t                       harq_ctx;
  slot_t                      harq_slot;
  code_par_t                  harq_par;
  logic      [          15:0] harq_s;
  logic      [          15:0] harq_pn;
  logic      [           1:0] harq_rv;
  logic      [          15:0] harq_e;
  iter_t                      harq_max_iter;
  logic                       harq_src_stream;
  logic      [          31:0] harq_src_addr;
  logic      [          31:0] harq_src_len;
  logic                       harq_harq_en;
  logic                       harq_harq_combine;
  logic      [          31:0] harq_harq_base;
  proc_t                      harq_proc;
  mod_e                       harq_mod;
  logic      [HARQ_PROCS-1:0] harq_base_wr;
  logic                       harq_go_valid;
  ctx_t                       harq_go_ctx;
  logic                       harq_done_valid;
  logic                       harq_done_ready;
  ctx_t                       harq_done_ctx;
  logic      [           7:0] harq_done_error;
  logic      [           7:0] harq_done_detail;
  logic      [     CTX_N-1:0] harq_expire;
  logic                       harq_busy;

  // Input stream hand-off
  logic                       strm_valid;
  logic                       strm_ready;
  logic      [    STRM_W-1:0] strm_data;
  logic                       strm_last;
  logic                       strm_hold_last;

  // Output jobs
  logic                       out_valid;
  logic                       out_ready;
  ctx_t                       out_ctx;
  logic                       out_dst_stream;
  logic      [          31:0] out_dst_addr;
  dma_len_t                   out_len;
  logic      [           7:0] out_tag;
  logic                       out_done_valid;
  logic                       out_done_ready;
  ctx_t                       out_done_ctx;
  logic                       out_done_err;
  ts_t                        out_done_end_ts;
  logic                       out_busy;

  // Host ports, held low while the reset is low. The gates sit here rather than in irb_host, where the
  // reset's fanout tree would come between the reset pin and every port.
  logic                       host_irq;
  logic                       host_awready;
  logic                       host_wready;
  logic                       host_bvalid;
  logic                       host_arready;
  logic                       host_rvalid;
  logic                       host_tready;

  assign o_irq = host_irq && i_rst_n;
  assign s_axil_awready = host_awready && i_rst_n;
  assign s_axil_wready = host_wready && i_rst_n;
  assign s_axil_bvalid = host_bvalid && i_rst_n;
  assign s_axil_arready = host_arready && i_rst_n;
  assign s_axil_rvalid = host_rvalid && i_rst_n;
  assign s_axis_tready = host_tready && i_rst_n;

  // Host
  irb_host u_host (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .o_now                   (o_now),
      .o_irq                   (host_irq),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (host_awready),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_awprot           (s_axil_awprot),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (host_wready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_bvalid           (host_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (host_arready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_arprot           (s_axil_arprot),
      .s_axil_rvalid           (host_rvalid),
      .s_axil_rready           (s_axil_rready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .s_axis_tvalid           (s_axis_tvalid),
      .s_axis_tready           (host_tready),
      .s_axis_tdata            (s_axis_tdata),
      .s_axis_tlast            (s_axis_tlast),
      .s_axis_tid              (s_axis_tid),
      .o_strm_valid            (strm_valid),
      .i_strm_ready            (strm_ready),
      .o_strm_data             (strm_data),
      .o_strm_last             (strm_last),
      .o_strm_hold_last        (strm_hold_last),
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
      .o_cpl_req_valid         (o_cpl_req_valid),
      .i_cpl_req_ready         (i_cpl_req_ready),
      .o_cpl_req               (o_cpl_req),
      .o_cpl_data_valid        (o_cpl_data_valid),
      .i_cpl_data_ready        (i_cpl_data_ready),
      .o_cpl_data              (o_cpl_data),
      .i_cpl_done              (i_cpl_done),
      .i_cpl_done_err          (i_cpl_done_err),
      .i_dma_rd_err_burst      (i_dma_rd_err_burst),
      .i_dma_wr_err_burst      (i_dma_wr_err_burst),
      .i_dma_busy              (i_dma_busy),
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
      .o_enc_valid             (enc_valid),
      .i_enc_ready             (enc_ready),
      .o_enc_slot              (enc_slot),
      .o_enc_par               (enc_par),
      .o_enc_s                 (enc_s),
      .o_enc_pn                (enc_pn),
      .o_enc_rv                (enc_rv),
      .o_enc_e                 (enc_e),
      .o_enc_dst_stream        (enc_dst_stream),
      .o_enc_src_addr          (enc_src_addr),
      .o_enc_src_len           (enc_src_len),
      .o_enc_dst_addr          (enc_dst_addr),
      .i_enc_done_valid        (enc_done_valid),
      .o_enc_done_ready        (enc_done_ready),
      .i_enc_done_error        (enc_done_error),
      .i_enc_done_detail       (enc_done_detail),
      .i_enc_done_start_ts     (enc_done_start_ts),
      .i_enc_done_stop_ts      (enc_done_stop_ts),
      .i_enc_done_end_ts       (enc_done_end_ts),
      .o_harq_valid            (harq_valid),
      .i_harq_ready            (harq_ready),
      .o_harq_ctx              (harq_ctx),
      .o_harq_slot             (harq_slot),
      .o_harq_par              (harq_par),
      .o_harq_s                (harq_s),
      .o_harq_pn               (harq_pn),
      .o_harq_rv               (harq_rv),
      .o_harq_e                (harq_e),
      .o_harq_max_iter         (harq_max_iter),
      .o_harq_src_stream       (harq_src_stream),
      .o_harq_src_addr         (harq_src_addr),
      .o_harq_src_len          (harq_src_len),
      .o_harq_harq_en          (harq_harq_en),
      .o_harq_harq_combine     (harq_harq_combine),
      .o_harq_harq_base        (harq_harq_base),
      .o_harq_proc             (harq_proc),
      .o_harq_mod              (harq_mod),
      .o_harq_base_wr          (harq_base_wr),
      .i_harq_go_valid         (harq_go_valid),
      .i_harq_go_ctx           (harq_go_ctx),
      .i_harq_done_valid       (harq_done_valid),
      .o_harq_done_ready       (harq_done_ready),
      .i_harq_done_ctx         (harq_done_ctx),
      .i_harq_done_error       (harq_done_error),
      .i_harq_done_detail      (harq_done_detail),
      .o_harq_expire           (harq_expire),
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
      .o_out_valid             (out_valid),
      .i_out_ready             (out_ready),
      .o_out_ctx               (out_ctx),
      .o_out_dst_stream        (out_dst_stream),
      .o_out_dst_addr          (out_dst_addr),
      .o_out_len               (out_len),
      .o_out_tag               (out_tag),
      .i_out_done_valid        (out_done_valid),
      .o_out_done_ready        (out_done_ready),
      .i_out_done_ctx          (out_done_ctx),
      .i_out_done_err          (out_done_err),
      .i_out_done_end_ts       (out_done_end_ts),
      .i_out_busy              (out_busy)
  );

  // Encoder
  irb_enc u_enc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (o_now),
      .i_job_valid     (enc_valid),
      .o_job_ready     (enc_ready),
      .i_job_slot      (enc_slot),
      .i_job_par       (enc_par),
      .i_job_s         (enc_s),
      .i_job_pn        (enc_pn),
      .i_job_rv        (enc_rv),
      .i_job_e         (enc_e),
      .i_job_dst_stream(enc_dst_stream),
      .i_job_src_addr  (enc_src_addr),
      .i_job_src_len   (enc_src_len),
      .i_job_dst_addr  (enc_dst_addr),
      .o_done_valid    (enc_done_valid),
      .i_done_ready    (enc_done_ready),
      .o_done_error    (enc_done_error),
      .o_done_detail   (enc_done_detail),
      .o_done_start_ts (enc_done_start_ts),
      .o_done_stop_ts  (enc_done_stop_ts),
      .o_done_end_ts   (enc_done_end_ts),
      .o_row_req       (o_enc_row_req),
      .i_row_ack       (i_enc_row_ack),
      .o_row_slot      (o_enc_row_slot),
      .o_row_pos       (o_enc_row_pos),
      .i_row_rvalid    (i_enc_row_rvalid),
      .i_row_row       (i_pass_row),
      .i_row_cols      (i_pass_cols),
      .o_col_req       (o_col_req[COL_ENC]),
      .i_col_ack       (i_col_ack[COL_ENC]),
      .o_col_slot      (o_col_slot[COL_ENC]),
      .o_col_col       (o_col_col[COL_ENC]),
      .i_col_bank      (i_col_bank),
      .i_col_addr      (i_col_addr),
      .o_rd_req_valid  (o_enc_rd_req_valid),
      .i_rd_req_ready  (i_enc_rd_req_ready),
      .o_rd_req        (o_enc_rd_req),
      .i_rd_rsp_valid  (i_enc_rd_rsp_valid),
      .o_rd_rsp_ready  (o_enc_rd_rsp_ready),
      .i_rd_rsp        (i_enc_rd_rsp),
      .o_wr_req_valid  (o_enc_wr_req_valid),
      .i_wr_req_ready  (i_enc_wr_req_ready),
      .o_wr_req        (o_enc_wr_req),
      .o_wr_data_valid (o_enc_wr_data_valid),
      .i_wr_data_ready (i_enc_wr_data_ready),
      .o_wr_data       (o_enc_wr_data),
      .i_wr_done       (i_enc_wr_done),
      .i_wr_done_err   (i_enc_wr_done_err),
      .o_busy          (enc_busy)
  );

  // De-rate-matching and HARQ
  irb_harq u_harq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_job_valid       (harq_valid),
      .o_job_ready       (harq_ready),
      .i_job_ctx         (harq_ctx),
      .i_job_slot        (harq_slot),
      .i_job_par         (harq_par),
      .i_job_s           (harq_s),
      .i_job_pn          (harq_pn),
      .i_job_rv          (harq_rv),
      .i_job_e           (harq_e),
      .i_job_max_iter    (harq_max_iter),
      .i_job_src_stream  (harq_src_stream),
      .i_job_src_addr    (harq_src_addr),
      .i_job_src_len     (harq_src_len),
      .i_job_harq_en     (harq_harq_en),
      .i_job_harq_combine(harq_harq_combine),
      .i_job_harq_base   (harq_harq_base),
      .i_job_proc        (harq_proc),
      .i_job_mod         (harq_mod),
      .i_harq_base_wr    (harq_base_wr),
      .i_expire          (harq_expire),
      .o_go_valid        (harq_go_valid),
      .o_go_ctx          (harq_go_ctx),
      .o_done_valid      (harq_done_valid),
      .i_done_ready      (harq_done_ready),
      .o_done_ctx        (harq_done_ctx),
      .o_done_error      (harq_done_error),
      .o_done_detail     (harq_done_detail),
      .o_col_req         (o_col_req[COL_HARQ]),
      .i_col_ack         (i_col_ack[COL_HARQ]),
      .o_col_slot        (o_col_slot[COL_HARQ]),
      .o_col_col         (o_col_col[COL_HARQ]),
      .i_col_bank        (i_col_bank),
      .i_col_addr        (i_col_addr),
      .o_rd_req_valid    (o_harq_rd_req_valid),
      .i_rd_req_ready    (i_harq_rd_req_ready),
      .o_rd_req          (o_harq_rd_req),
      .i_rd_rsp_valid    (i_harq_rd_rsp_valid),
      .o_rd_rsp_ready    (o_harq_rd_rsp_ready),
      .i_rd_rsp          (i_harq_rd_rsp),
      .o_wr_req_valid    (o_harq_wr_req_valid),
      .i_wr_req_ready    (i_harq_wr_req_ready),
      .o_wr_req          (o_harq_wr_req),
      .o_wr_data_valid   (o_harq_wr_data_valid),
      .i_wr_data_ready   (i_harq_wr_data_ready),
      .o_wr_data         (o_harq_wr_data),
      .i_wr_done         (i_harq_wr_done),
      .i_wr_done_err     (i_harq_wr_done_err),
      .i_strm_valid      (strm_valid),
      .o_strm_ready      (strm_ready),
      .i_strm_data       (strm_data),
      .i_strm_last       (strm_last),
      .i_strm_hold_last  (strm_hold_last),
      .o_smp_valid       (o_smp_valid),
      .i_smp_ready       (i_smp_ready),
      .o_smp_ctx         (o_smp_ctx),
      .o_smp_bank        (o_smp_bank),
      .o_smp_addr        (o_smp_addr),
      .o_smp_data        (o_smp_data),
      .o_init_valid      (o_init_valid),
      .i_init_ready      (i_init_ready),
      .o_init_ctx        (o_init_ctx),
      .o_init_col        (o_init_col),
      .o_init_sym        (o_init_sym),
      .o_busy            (harq_busy)
  );

  // Decoder output
  irb_out u_out (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (o_now),
      .i_job_valid     (out_valid),
      .o_job_ready     (out_ready),
      .i_job_ctx       (out_ctx),
      .i_job_dst_stream(out_dst_stream),
      .i_job_dst_addr  (out_dst_addr),
      .i_job_len       (out_len),
      .i_job_tag       (out_tag),
      .i_beat_valid    (i_beat_valid),
      .o_beat_ready    (o_beat_ready),
      .i_beat_data     (i_beat_data),
      .i_beat_last     (i_beat_last),
      .i_beat_ctx      (i_beat_ctx),
      .o_wr_req_valid  (o_out_wr_req_valid),
      .i_wr_req_ready  (i_out_wr_req_ready),
      .o_wr_req        (o_out_wr_req),
      .o_wr_data_valid (o_out_wr_data_valid),
      .i_wr_data_ready (i_out_wr_data_ready),
      .o_wr_data       (o_out_wr_data),
      .i_wr_done       (i_out_wr_done),
      .i_wr_done_err   (i_out_wr_done_err),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tid      (m_axis_tid),
      .o_done_valid    (out_done_valid),
      .i_done_ready    (out_done_ready),
      .o_done_ctx      (out_done_ctx),
      .o_done_err      (out_done_err),
      .o_done_end_ts   (out_done_end_ts),
      .o_busy          (out_busy)
  );

  // Idle flags have no user here
  logic unused;
  assign unused = ^{enc_busy, harq_busy};

endmodule

