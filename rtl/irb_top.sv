// Irbid-LDPC codec top level
// irb_host fetches descriptors and hands each job to its engine: loads to irb_code, encodes to irb_enc and
// decodes to irb_harq and then the decoder core. The core's packed symbols leave through irb_out, and every
// engine reads and writes memory through the client ports of irb_dma. The host and its engines sit in
// irb_top_host, the code tables and the core in irb_top_decoder.
module irb_top
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
#(
    localparam int unsigned REG_AW = 12,
    localparam int unsigned REG_DW = 32,
    localparam int unsigned AXI_ID_W = 4,
    localparam int unsigned AXI_AW = 32,
    localparam int unsigned AXI_DW = 128,
    localparam int unsigned STRM_W = 64,
    localparam int unsigned STRM_ID_W = 8
) (
    input  logic i_clk,
    input  logic i_rst_n,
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

    // Memory port
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [  AXI_AW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awlock,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [  AXI_DW-1:0] m_axi_wdata,
    output logic [AXI_DW/8-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [  AXI_AW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arlock,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [AXI_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,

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
    output logic [STRM_ID_W-1:0] m_axis_tid
);

  ts_t                          now;

  // DMA client ports
  logic         [ RD_PORTS-1:0] rd_req_valid;
  logic         [ RD_PORTS-1:0] rd_req_ready;
  dma_req_t     [ RD_PORTS-1:0] rd_req;
  logic         [ RD_PORTS-1:0] rd_rsp_valid;
  logic         [ RD_PORTS-1:0] rd_rsp_ready;
  dma_rd_beat_t [ RD_PORTS-1:0] rd_rsp;
  logic         [ WR_PORTS-1:0] wr_req_valid;
  logic         [ WR_PORTS-1:0] wr_req_ready;
  dma_req_t     [ WR_PORTS-1:0] wr_req;
  logic         [ WR_PORTS-1:0] wr_data_valid;
  logic         [ WR_PORTS-1:0] wr_data_ready;
  dma_data_t    [ WR_PORTS-1:0] wr_data;
  logic         [ WR_PORTS-1:0] wr_done;
  logic         [ WR_PORTS-1:0] wr_done_err;
  dma_tag_t     [ WR_PORTS-1:0] wr_done_tag;
  logic         [ WR_PORTS-1:0] wr_idle;
  logic                         dma_rd_err_burst;
  logic                         dma_wr_err_burst;
  logic                         dma_busy;

  // Code table slots and loads
  logic         [    SLOTS-1:0] slot_valid;
  code_par_t    [    SLOTS-1:0] slot_par;
  logic                         load_valid;
  logic                         load_ready;
  slot_t                        load_slot;
  logic         [         31:0] load_addr;
  logic         [         31:0] load_len;
  logic                         load_done_valid;
  logic                         load_done_ready;
  slot_t                        load_done_slot;
  logic         [          7:0] load_done_error;
  logic         [          7:0] load_done_detail;
  ts_t                          load_done_start_ts;
  ts_t                          load_done_stop_ts;

  // Code table read ports
  row_t                         pass_row;
  col_t         [   DC_MAX-1:0] pass_cols;
  bank_t                        col_bank;
  addr_t                        col_addr;
  logic                         enc_row_req;
  logic                         enc_row_ack;
  slot_t                        enc_row_slot;
  row_idx_t                     enc_row_pos;
  logic                         enc_row_rvalid;
  logic         [          1:0] col_client_req;
  logic         [          1:0] col_client_ack;
  slot_t        [          1:0] col_client_slot;
  col_t         [          1:0] col_client_col;

  // HARQ clients per context
  logic         [    CTX_N-1:0] harq_rd_req_valid;
  logic         [    CTX_N-1:0] harq_rd_req_ready;
  dma_req_t     [    CTX_N-1:0] harq_rd_req;
  logic         [    CTX_N-1:0] harq_rd_rsp_valid;
  logic         [    CTX_N-1:0] harq_rd_rsp_ready;
  dma_rd_beat_t [    CTX_N-1:0] harq_rd_rsp;
  logic         [    CTX_N-1:0] harq_wr_req_valid;
  logic         [    CTX_N-1:0] harq_wr_req_ready;
  dma_req_t     [    CTX_N-1:0] harq_wr_req;
  logic         [    CTX_N-1:0] harq_wr_data_valid;
  logic         [    CTX_N-1:0] harq_wr_data_ready;
  dma_data_t    [    CTX_N-1:0] harq_wr_data;
  logic         [    CTX_N-1:0] harq_wr_done;
  logic         [    CTX_N-1:0] harq_wr_done_err;

  // Core samples and hard decisions
  logic         [SMP_LANES-1:0] smp_valid;
  logic                         smp_ready;
  ctx_t                         smp_ctx;
  bank_t        [SMP_LANES-1:0] smp_bank;
  addr_t        [SMP_LANES-1:0] smp_addr;
  sym_samples_t [SMP_LANES-1:0] smp_data;
  logic         [SMP_LANES-1:0] init_valid;
  logic         [    CTX_N-1:0] init_ready;
  ctx_t                         init_ctx;
  col_t         [SMP_LANES-1:0] init_col;
  sym_t         [SMP_LANES-1:0] init_sym;

  // Core start, go and status
  logic                         core_start_valid;
  logic         [    CTX_N-1:0] core_start_ready;
  ctx_t                         core_start_ctx;
  slot_t                        core_start_slot;
  mod_e                         core_start_mod;
  code_par_t                    core_start_par;
  iter_t                        core_start_max_iter;
  ts_t                          core_start_deadline;
  logic         [      COL_W:0] core_start_info;
  logic                         core_go_valid;
  ctx_t                         core_go_ctx;
  logic                         core_abort_valid;
  ctx_t                         core_abort_ctx;
  logic                         core_stat_valid;
  logic                         core_stat_ready;
  ctx_t                         core_stat_ctx;
  logic                         core_stat_converged;
  iter_t                        core_stat_iter;
  logic                         core_stat_deadline_cut;
  logic         [ WEIGHT_W-1:0] core_stat_weight;
  logic         [   ROWS_W-1:0] core_stat_rows;
  ts_t                          core_stat_start_ts;
  ts_t                          core_stat_stop_ts;

  // Core output beats and output clients per context
  logic                         beat_valid;
  logic                         beat_ready;
  dma_data_t                    beat_data;
  logic                         beat_last;
  ctx_t                         beat_ctx;
  logic         [    CTX_N-1:0] out_wr_req_valid;
  logic         [    CTX_N-1:0] out_wr_req_ready;
  dma_req_t     [    CTX_N-1:0] out_wr_req;
  logic         [    CTX_N-1:0] out_wr_data_valid;
  logic         [    CTX_N-1:0] out_wr_data_ready;
  dma_data_t    [    CTX_N-1:0] out_wr_data;
  logic         [    CTX_N-1:0] out_wr_done;
  logic         [    CTX_N-1:0] out_wr_done_err;

  // Host, encoder, HARQ and output
  irb_top_host u_host_side (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .o_now                   (now),
      .o_irq                   (o_irq),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (s_axil_awready),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_awprot           (s_axil_awprot),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (s_axil_wready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_bvalid           (s_axil_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (s_axil_arready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_arprot           (s_axil_arprot),
      .s_axil_rvalid           (s_axil_rvalid),
      .s_axil_rready           (s_axil_rready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .s_axis_tvalid           (s_axis_tvalid),
      .s_axis_tready           (s_axis_tready),
      .s_axis_tdata            (s_axis_tdata),
      .s_axis_tlast            (s_axis_tlast),
      .s_axis_tid              (s_axis_tid),
      .m_axis_tvalid           (m_axis_tvalid),
      .m_axis_tready           (m_axis_tready),
      .m_axis_tdata            (m_axis_tdata),
      .m_axis_tlast            (m_axis_tlast),
      .m_axis_tid              (m_axis_tid),
      .o_desc_req_valid        (rd_req_valid[RD_DESC]),
      .i_desc_req_ready        (rd_req_ready[RD_DESC]),
      .o_desc_req              (rd_req[RD_DESC]),
      .i_desc_rsp_valid        (rd_rsp_valid[RD_DESC]),
      .o_desc_rsp_ready        (rd_rsp_ready[RD_DESC]),
      .i_desc_rsp              (rd_rsp[RD_DESC]),
      .o_urg_req_valid         (rd_req_valid[RD_URG_DESC]),
      .i_urg_req_ready         (rd_req_ready[RD_URG_DESC]),
      .o_urg_req               (rd_req[RD_URG_DESC]),
      .i_urg_rsp_valid         (rd_rsp_valid[RD_URG_DESC]),
      .o_urg_rsp_ready         (rd_rsp_ready[RD_URG_DESC]),
      .i_urg_rsp               (rd_rsp[RD_URG_DESC]),
      .o_cpl_req_valid         (wr_req_valid[WR_CPL]),
      .i_cpl_req_ready         (wr_req_ready[WR_CPL]),
      .o_cpl_req               (wr_req[WR_CPL]),
      .o_cpl_data_valid        (wr_data_valid[WR_CPL]),
      .i_cpl_data_ready        (wr_data_ready[WR_CPL]),
      .o_cpl_data              (wr_data[WR_CPL]),
      .i_cpl_done              (wr_done[WR_CPL]),
      .i_cpl_done_err          (wr_done_err[WR_CPL]),
      .i_dma_rd_err_burst      (dma_rd_err_burst),
      .i_dma_wr_err_burst      (dma_wr_err_burst),
      .i_dma_busy              (dma_busy),
      .i_slot_valid            (slot_valid),
      .i_slot_par              (slot_par),
      .o_load_valid            (load_valid),
      .i_load_ready            (load_ready),
      .o_load_slot             (load_slot),
      .o_load_addr             (load_addr),
      .o_load_len              (load_len),
      .i_load_done_valid       (load_done_valid),
      .o_load_done_ready       (load_done_ready),
      .i_load_done_slot        (load_done_slot),
      .i_load_done_error       (load_done_error),
      .i_load_done_detail      (load_done_detail),
      .i_load_done_start_ts    (load_done_start_ts),
      .i_load_done_stop_ts     (load_done_stop_ts),
      .o_enc_row_req           (enc_row_req),
      .i_enc_row_ack           (enc_row_ack),
      .o_enc_row_slot          (enc_row_slot),
      .o_enc_row_pos           (enc_row_pos),
      .i_enc_row_rvalid        (enc_row_rvalid),
      .i_pass_row              (pass_row),
      .i_pass_cols             (pass_cols),
      .o_col_req               (col_client_req),
      .i_col_ack               (col_client_ack),
      .o_col_slot              (col_client_slot),
      .o_col_col               (col_client_col),
      .i_col_bank              (col_bank),
      .i_col_addr              (col_addr),
      .o_enc_rd_req_valid      (rd_req_valid[RD_ENC]),
      .i_enc_rd_req_ready      (rd_req_ready[RD_ENC]),
      .o_enc_rd_req            (rd_req[RD_ENC]),
      .i_enc_rd_rsp_valid      (rd_rsp_valid[RD_ENC]),
      .o_enc_rd_rsp_ready      (rd_rsp_ready[RD_ENC]),
      .i_enc_rd_rsp            (rd_rsp[RD_ENC]),
      .o_enc_wr_req_valid      (wr_req_valid[WR_ENC]),
      .i_enc_wr_req_ready      (wr_req_ready[WR_ENC]),
      .o_enc_wr_req            (wr_req[WR_ENC]),
      .o_enc_wr_data_valid     (wr_data_valid[WR_ENC]),
      .i_enc_wr_data_ready     (wr_data_ready[WR_ENC]),
      .o_enc_wr_data           (wr_data[WR_ENC]),
      .i_enc_wr_done           (wr_done[WR_ENC]),
      .i_enc_wr_done_err       (wr_done_err[WR_ENC]),
      .o_harq_rd_req_valid     (harq_rd_req_valid),
      .i_harq_rd_req_ready     (harq_rd_req_ready),
      .o_harq_rd_req           (harq_rd_req),
      .i_harq_rd_rsp_valid     (harq_rd_rsp_valid),
      .o_harq_rd_rsp_ready     (harq_rd_rsp_ready),
      .i_harq_rd_rsp           (harq_rd_rsp),
      .o_harq_wr_req_valid     (harq_wr_req_valid),
      .i_harq_wr_req_ready     (harq_wr_req_ready),
      .o_harq_wr_req           (harq_wr_req),
      .o_harq_wr_data_valid    (harq_wr_data_valid),
      .i_harq_wr_data_ready    (harq_wr_data_ready),
      .o_harq_wr_data          (harq_wr_data),
      .i_harq_wr_done          (harq_wr_done),
      .i_harq_wr_done_err      (harq_wr_done_err),
      .o_out_wr_req_valid      (out_wr_req_valid),
      .i_out_wr_req_ready      (out_wr_req_ready),
      .o_out_wr_req            (out_wr_req),
      .o_out_wr_data_valid     (out_wr_data_valid),
      .i_out_wr_data_ready     (out_wr_data_ready),
      .o_out_wr_data           (out_wr_data),
      .i_out_wr_done           (out_wr_done),
      .i_out_wr_done_err       (out_wr_done_err),
      .o_core_start_valid      (core_start_valid),
      .i_core_start_ready      (core_start_ready),
      .o_core_start_ctx        (core_start_ctx),
      .o_core_start_slot       (core_start_slot),
      .o_core_start_mod        (core_start_mod),
      .o_core_start_par        (core_start_par),
      .o_core_start_max_iter   (core_start_max_iter),
      .o_core_start_deadline   (core_start_deadline),
      .o_core_start_info       (core_start_info),
      .o_core_go_valid         (core_go_valid),
      .o_core_go_ctx           (core_go_ctx),
      .o_core_abort_valid      (core_abort_valid),
      .o_core_abort_ctx        (core_abort_ctx),
      .i_core_stat_valid       (core_stat_valid),
      .o_core_stat_ready       (core_stat_ready),
      .i_core_stat_ctx         (core_stat_ctx),
      .i_core_stat_converged   (core_stat_converged),
      .i_core_stat_iter        (core_stat_iter),
      .i_core_stat_deadline_cut(core_stat_deadline_cut),
      .i_core_stat_weight      (core_stat_weight),
      .i_core_stat_rows        (core_stat_rows),
      .i_core_stat_start_ts    (core_stat_start_ts),
      .i_core_stat_stop_ts     (core_stat_stop_ts),
      .o_smp_valid             (smp_valid),
      .i_smp_ready             (smp_ready),
      .o_smp_ctx               (smp_ctx),
      .o_smp_bank              (smp_bank),
      .o_smp_addr              (smp_addr),
      .o_smp_data              (smp_data),
      .o_init_valid            (init_valid),
      .i_init_ready            (init_ready),
      .o_init_ctx              (init_ctx),
      .o_init_col              (init_col),
      .o_init_sym              (init_sym),
      .i_beat_valid            (beat_valid),
      .o_beat_ready            (beat_ready),
      .i_beat_data             (beat_data),
      .i_beat_last             (beat_last),
      .i_beat_ctx              (beat_ctx)
  );

  // Code tables and decoder core
  irb_top_decoder u_decoder (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_now                   (now),
      .i_load_valid            (load_valid),
      .o_load_ready            (load_ready),
      .i_load_slot             (load_slot),
      .i_load_addr             (load_addr),
      .i_load_len              (load_len),
      .o_load_done_valid       (load_done_valid),
      .i_load_done_ready       (load_done_ready),
      .o_load_done_slot        (load_done_slot),
      .o_load_done_error       (load_done_error),
      .o_load_done_detail      (load_done_detail),
      .o_load_done_start_ts    (load_done_start_ts),
      .o_load_done_stop_ts     (load_done_stop_ts),
      .o_slot_valid            (slot_valid),
      .o_slot_par              (slot_par),
      .o_code_rd_req_valid     (rd_req_valid[RD_CODE]),
      .i_code_rd_req_ready     (rd_req_ready[RD_CODE]),
      .o_code_rd_req           (rd_req[RD_CODE]),
      .i_code_rd_rsp_valid     (rd_rsp_valid[RD_CODE]),
      .o_code_rd_rsp_ready     (rd_rsp_ready[RD_CODE]),
      .i_code_rd_rsp           (rd_rsp[RD_CODE]),
      .o_pass_row              (pass_row),
      .o_pass_cols             (pass_cols),
      .o_col_bank              (col_bank),
      .o_col_addr              (col_addr),
      .i_col_req               (col_client_req),
      .o_col_ack               (col_client_ack),
      .i_col_slot              (col_client_slot),
      .i_col_col               (col_client_col),
      .i_enc_row_req           (enc_row_req),
      .o_enc_row_ack           (enc_row_ack),
      .i_enc_row_slot          (enc_row_slot),
      .i_enc_row_pos           (enc_row_pos),
      .o_enc_row_rvalid        (enc_row_rvalid),
      .i_core_start_valid      (core_start_valid),
      .o_core_start_ready      (core_start_ready),
      .i_core_start_ctx        (core_start_ctx),
      .i_core_start_slot       (core_start_slot),
      .i_core_start_mod        (core_start_mod),
      .i_core_start_par        (core_start_par),
      .i_core_start_max_iter   (core_start_max_iter),
      .i_core_start_deadline   (core_start_deadline),
      .i_core_start_info       (core_start_info),
      .i_core_go_valid         (core_go_valid),
      .i_core_go_ctx           (core_go_ctx),
      .i_core_abort_valid      (core_abort_valid),
      .i_core_abort_ctx        (core_abort_ctx),
      .o_core_stat_valid       (core_stat_valid),
      .i_core_stat_ready       (core_stat_ready),
      .o_core_stat_ctx         (core_stat_ctx),
      .o_core_stat_converged   (core_stat_converged),
      .o_core_stat_iter        (core_stat_iter),
      .o_core_stat_deadline_cut(core_stat_deadline_cut),
      .o_core_stat_weight      (core_stat_weight),
      .o_core_stat_rows        (core_stat_rows),
      .o_core_stat_start_ts    (core_stat_start_ts),
      .o_core_stat_stop_ts     (core_stat_stop_ts),
      .i_smp_valid             (smp_valid),
      .o_smp_ready             (smp_ready),
      .i_smp_ctx               (smp_ctx),
      .i_smp_bank              (smp_bank),
      .i_smp_addr              (smp_addr),
      .i_smp_data              (smp_data),
      .i_init_valid            (init_valid),
      .o_init_ready            (init_ready),
      .i_init_ctx              (init_ctx),
      .i_init_col              (init_col),
      .i_init_sym              (init_sym),
      .o_beat_valid            (beat_valid),
      .i_beat_ready            (beat_ready),
      .o_beat_data             (beat_data),
      .o_beat_last             (beat_last),
      .o_beat_ctx              (beat_ctx)
  );

  // Memory port
  irb_dma u_dma (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_req_valid (rd_req_valid),
      .o_rd_req_ready (rd_req_ready),
      .i_rd_req       (rd_req),
      .o_rd_rsp_valid (rd_rsp_valid),
      .i_rd_rsp_ready (rd_rsp_ready),
      .o_rd_rsp       (rd_rsp),
      .i_wr_req_valid (wr_req_valid),
      .o_wr_req_ready (wr_req_ready),
      .i_wr_req       (wr_req),
      .i_wr_data_valid(wr_data_valid),
      .o_wr_data_ready(wr_data_ready),
      .i_wr_data      (wr_data),
      .o_wr_done      (wr_done),
      .o_wr_done_err  (wr_done_err),
      .o_wr_done_tag  (wr_done_tag),
      .o_wr_idle      (wr_idle),
      .o_rd_err_burst (dma_rd_err_burst),
      .o_wr_err_burst (dma_wr_err_burst),
      .o_busy         (dma_busy),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  // HARQ clients per context: bulk on the bulk ports, urgent on the urgent ones
  assign rd_req_valid[RD_HARQ]      = harq_rd_req_valid[0];
  assign rd_req[RD_HARQ]            = harq_rd_req[0];
  assign rd_rsp_ready[RD_HARQ]      = harq_rd_rsp_ready[0];
  assign rd_req_valid[RD_URG_HARQ]  = harq_rd_req_valid[1];
  assign rd_req[RD_URG_HARQ]        = harq_rd_req[1];
  assign rd_rsp_ready[RD_URG_HARQ]  = harq_rd_rsp_ready[1];
  assign harq_rd_req_ready          = {rd_req_ready[RD_URG_HARQ], rd_req_ready[RD_HARQ]};
  assign harq_rd_rsp_valid          = {rd_rsp_valid[RD_URG_HARQ], rd_rsp_valid[RD_HARQ]};
  assign harq_rd_rsp                = {rd_rsp[RD_URG_HARQ], rd_rsp[RD_HARQ]};

  assign wr_req_valid[WR_HARQ]      = harq_wr_req_valid[0];
  assign wr_req[WR_HARQ]            = harq_wr_req[0];
  assign wr_data_valid[WR_HARQ]     = harq_wr_data_valid[0];
  assign wr_data[WR_HARQ]           = harq_wr_data[0];
  assign wr_req_valid[WR_URG_HARQ]  = harq_wr_req_valid[1];
  assign wr_req[WR_URG_HARQ]        = harq_wr_req[1];
  assign wr_data_valid[WR_URG_HARQ] = harq_wr_data_valid[1];
  assign wr_data[WR_URG_HARQ]       = harq_wr_data[1];
  assign harq_wr_req_ready          = {wr_req_ready[WR_URG_HARQ], wr_req_ready[WR_HARQ]};
  assign harq_wr_data_ready         = {wr_data_ready[WR_URG_HARQ], wr_data_ready[WR_HARQ]};
  assign harq_wr_done               = {wr_done[WR_URG_HARQ], wr_done[WR_HARQ]};
  assign harq_wr_done_err           = {wr_done_err[WR_URG_HARQ], wr_done_err[WR_HARQ]};

  // Output clients per context
  assign wr_req_valid[WR_OUT]       = out_wr_req_valid[0];
  assign wr_req[WR_OUT]             = out_wr_req[0];
  assign wr_data_valid[WR_OUT]      = out_wr_data_valid[0];
  assign wr_data[WR_OUT]            = out_wr_data[0];
  assign wr_req_valid[WR_URG_OUT]   = out_wr_req_valid[1];
  assign wr_req[WR_URG_OUT]         = out_wr_req[1];
  assign wr_data_valid[WR_URG_OUT]  = out_wr_data_valid[1];
  assign wr_data[WR_URG_OUT]        = out_wr_data[1];
  assign out_wr_req_ready           = {wr_req_ready[WR_URG_OUT], wr_req_ready[WR_OUT]};
  assign out_wr_data_ready          = {wr_data_ready[WR_URG_OUT], wr_data_ready[WR_OUT]};
  assign out_wr_done                = {wr_done[WR_URG_OUT], wr_done[WR_OUT]};
  assign out_wr_done_err            = {wr_done_err[WR_URG_OUT], wr_done_err[WR_OUT]};

  // Write tags and idle flags have no user here
  logic unused;
  assign unused = ^{wr_done_tag, wr_idle};

`ifndef SYNTHESIS
  // Nothing leaves while reset is low
  assert property (@(posedge i_clk) !i_rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
                   !m_axi_bready && !m_axi_rready && !s_axis_tready && !m_axis_tvalid && !o_irq);

`endif

endmodule
