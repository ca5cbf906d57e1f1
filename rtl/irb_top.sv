// Irbid-LDPC codec top level
// irb_host fetches descriptors and hands each job to its engine: loads to irb_code, encodes to irb_enc and
// decodes to irb_harq and then the decoder core. The core's packed symbols leave through irb_out, and every
// engine reads and writes memory through the client ports of irb_dma. irb_code's shared read ports are
// arbitrated in irb_code_arb.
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

  localparam int unsigned VT_W = 16;

  // Client indices of the code table ports
  localparam int unsigned COL_HARQ = 0;
  localparam int unsigned COL_ENC = 1;
  localparam int unsigned ROW_PASS = 0;
  localparam int unsigned ROW_ENC = 1;

  ts_t                                         now;

  // DMA client ports
  logic         [ RD_PORTS-1:0]                rd_req_valid;
  logic         [ RD_PORTS-1:0]                rd_req_ready;
  dma_req_t     [ RD_PORTS-1:0]                rd_req;
  logic         [ RD_PORTS-1:0]                rd_rsp_valid;
  logic         [ RD_PORTS-1:0]                rd_rsp_ready;
  dma_rd_beat_t [ RD_PORTS-1:0]                rd_rsp;
  logic         [ WR_PORTS-1:0]                wr_req_valid;
  logic         [ WR_PORTS-1:0]                wr_req_ready;
  dma_req_t     [ WR_PORTS-1:0]                wr_req;
  logic         [ WR_PORTS-1:0]                wr_data_valid;
  logic         [ WR_PORTS-1:0]                wr_data_ready;
  dma_data_t    [ WR_PORTS-1:0]                wr_data;
  logic         [ WR_PORTS-1:0]                wr_done;
  logic         [ WR_PORTS-1:0]                wr_done_err;
  dma_tag_t     [ WR_PORTS-1:0]                wr_done_tag;
  logic         [ WR_PORTS-1:0]                wr_idle;
  logic                                        dma_rd_err_burst;
  logic                                        dma_wr_err_burst;
  logic                                        dma_busy;

  // Code table slots and loads
  logic         [    SLOTS-1:0]                slot_valid;
  code_par_t    [    SLOTS-1:0]                slot_par;
  chan_par_t    [    SLOTS-1:0][CHAN_PARS-1:0] slot_chan;
  logic         [    SLOTS-1:0][         15:0] slot_span;
  logic                                        load_valid;
  logic                                        load_ready;
  slot_t                                       load_slot;
  logic         [         31:0]                load_addr;
  logic         [         31:0]                load_len;
  logic                                        load_done_valid;
  logic                                        load_done_ready;
  slot_t                                       load_done_slot;
  logic         [          7:0]                load_done_error;
  logic         [          7:0]                load_done_detail;
  ts_t                                         load_done_start_ts;
  ts_t                                         load_done_stop_ts;

  // Code table read ports
  logic                                        tab_req;
  slot_t                                       tab_slot;
  row_idx_t                                    tab_pos;
  row_t                                        tab_row;
  col_t         [   DC_MAX-1:0]                tab_cols;
  logic                                        pass_req;
  logic                                        pass_ack;
  slot_t                                       pass_slot;
  row_idx_t                                    pass_pos;
  logic                                        pass_rvalid;
  row_t                                        pass_row;
  col_t         [   DC_MAX-1:0]                pass_cols;
  logic                                        col_req;
  slot_t                                       col_slot;
  col_t                                        col_col;
  bank_t                                       col_bank;
  addr_t                                       col_addr;
  logic         [          1:0]                row_client_req;
  logic         [          1:0]                row_client_ack;
  slot_t        [          1:0]                row_client_slot;
  row_idx_t     [          1:0]                row_client_pos;
  logic         [          1:0]                row_client_rvalid;
  logic         [          1:0]                col_client_req;
  logic         [          1:0]                col_client_ack;
  slot_t        [          1:0]                col_client_slot;
  col_t         [          1:0]                col_client_col;

  // Encode jobs
  logic                                        enc_valid;
  logic                                        enc_ready;
  slot_t                                       enc_slot;
  code_par_t                                   enc_par;
  logic         [         15:0]                enc_s;
  logic         [         15:0]                enc_pn;
  logic         [          1:0]                enc_rv;
  logic         [         15:0]                enc_e;
  logic                                        enc_dst_stream;
  logic         [         31:0]                enc_src_addr;
  logic         [         31:0]                enc_src_len;
  logic         [         31:0]                enc_dst_addr;
  logic                                        enc_done_valid;
  logic                                        enc_done_ready;
  logic         [          7:0]                enc_done_error;
  logic         [          7:0]                enc_done_detail;
  ts_t                                         enc_done_start_ts;
  ts_t                                         enc_done_stop_ts;
  ts_t                                         enc_done_end_ts;
  logic                                        enc_busy;

  // Decode jobs, sample side
  logic                                        harq_valid;
  logic                                        harq_ready;
  ctx_t                                        harq_ctx;
  slot_t                                       harq_slot;
  code_par_t                                   harq_par;
  logic         [         15:0]                harq_s;
  logic         [         15:0]                harq_pn;
  logic         [          1:0]                harq_rv;
  logic         [         15:0]                harq_e;
  iter_t                                       harq_max_iter;
  logic                                        harq_src_stream;
  logic         [         31:0]                harq_src_addr;
  logic         [         31:0]                harq_src_len;
  logic                                        harq_harq_en;
  logic                                        harq_harq_combine;
  logic         [         31:0]                harq_harq_base;
  logic                                        harq_go_valid;
  ctx_t                                        harq_go_ctx;
  logic                                        harq_done_valid;
  logic                                        harq_done_ready;
  ctx_t                                        harq_done_ctx;
  logic         [          7:0]                harq_done_error;
  logic         [          7:0]                harq_done_detail;
  logic         [    CTX_N-1:0]                harq_rd_req_valid;
  logic         [    CTX_N-1:0]                harq_rd_req_ready;
  dma_req_t     [    CTX_N-1:0]                harq_rd_req;
  logic         [    CTX_N-1:0]                harq_rd_rsp_valid;
  logic         [    CTX_N-1:0]                harq_rd_rsp_ready;
  dma_rd_beat_t [    CTX_N-1:0]                harq_rd_rsp;
  logic         [    CTX_N-1:0]                harq_wr_req_valid;
  logic         [    CTX_N-1:0]                harq_wr_req_ready;
  dma_req_t     [    CTX_N-1:0]                harq_wr_req;
  logic         [    CTX_N-1:0]                harq_wr_data_valid;
  logic         [    CTX_N-1:0]                harq_wr_data_ready;
  dma_data_t    [    CTX_N-1:0]                harq_wr_data;
  logic         [    CTX_N-1:0]                harq_wr_done;
  logic         [    CTX_N-1:0]                harq_wr_done_err;
  logic                                        harq_busy;

  // Input stream hand-off
  logic                                        strm_valid;
  logic                                        strm_ready;
  logic         [   STRM_W-1:0]                strm_data;
  logic                                        strm_last;
  logic                                        strm_hold_last;

  // Core samples and hard decisions
  logic         [SMP_LANES-1:0]                smp_valid;
  logic                                        smp_ready;
  ctx_t                                        smp_ctx;
  bank_t        [SMP_LANES-1:0]                smp_bank;
  addr_t        [SMP_LANES-1:0]                smp_addr;
  sym_samples_t [SMP_LANES-1:0]                smp_data;
  logic         [SMP_LANES-1:0]                init_valid;
  logic         [    CTX_N-1:0]                init_ready;
  ctx_t                                        init_ctx;
  col_t         [SMP_LANES-1:0]                init_col;
  sym_t         [SMP_LANES-1:0]                init_sym;

  // Core start, go and status
  logic                                        core_start_valid;
  logic         [    CTX_N-1:0]                core_start_ready;
  ctx_t                                        core_start_ctx;
  slot_t                                       core_start_slot;
  code_par_t                                   core_start_par;
  iter_t                                       core_start_max_iter;
  ts_t                                         core_start_deadline;
  logic         [      COL_W:0]                core_start_info;
  logic                                        core_go_valid;
  ctx_t                                        core_go_ctx;
  logic                                        core_abort_valid;
  ctx_t                                        core_abort_ctx;
  logic         [    CTX_N-1:0]                harq_expire;
  logic                                        core_stat_valid;
  logic                                        core_stat_ready;
  ctx_t                                        core_stat_ctx;
  logic                                        core_stat_converged;
  iter_t                                       core_stat_iter;
  logic                                        core_stat_deadline_cut;
  logic         [ WEIGHT_W-1:0]                core_stat_weight;
  logic         [   ROWS_W-1:0]                core_stat_rows;
  ts_t                                         core_stat_start_ts;
  ts_t                                         core_stat_stop_ts;
  logic         [    CTX_N-1:0]                core_busy;

  // Core measurement ports
  logic                                        plan_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                                        plan_ctx;
  ctx_t                                        iss_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  iter_t                                       plan_iter;
  logic         [     VT_W-1:0]                plan_start;
  logic         [     VT_W-1:0]                plan_last_wb;
  logic                                        iss_valid;
  pipe_t                                       iss_pipe;
  row_idx_t                                    iss_pos;
  iter_t                                       iss_iter;
  logic                                        core_flush;

  // Core output beats and output jobs
  logic                                        beat_valid;
  logic                                        beat_ready;
  dma_data_t                                   beat_data;
  logic                                        beat_last;
  ctx_t                                        beat_ctx;
  logic                                        out_valid;
  logic                                        out_ready;
  ctx_t                                        out_ctx;
  logic                                        out_dst_stream;
  logic         [         31:0]                out_dst_addr;
  dma_len_t                                    out_len;
  logic         [          7:0]                out_tag;
  logic                                        out_done_valid;
  logic                                        out_done_ready;
  ctx_t                                        out_done_ctx;
  logic                                        out_done_err;
  ts_t                                         out_done_end_ts;
  logic                                        out_busy;
  logic         [    CTX_N-1:0]                out_wr_req_valid;
  logic         [    CTX_N-1:0]                out_wr_req_ready;
  dma_req_t     [    CTX_N-1:0]                out_wr_req;
  logic         [    CTX_N-1:0]                out_wr_data_valid;
  logic         [    CTX_N-1:0]                out_wr_data_ready;
  dma_data_t    [    CTX_N-1:0]                out_wr_data;
  logic         [    CTX_N-1:0]                out_wr_done;
  logic         [    CTX_N-1:0]                out_wr_done_err;

  // Host
  irb_host u_host (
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
      .o_strm_valid            (strm_valid),
      .i_strm_ready            (strm_ready),
      .o_strm_data             (strm_data),
      .o_strm_last             (strm_last),
      .o_strm_hold_last        (strm_hold_last),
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
      .i_harq_go_valid         (harq_go_valid),
      .i_harq_go_ctx           (harq_go_ctx),
      .i_harq_done_valid       (harq_done_valid),
      .o_harq_done_ready       (harq_done_ready),
      .i_harq_done_ctx         (harq_done_ctx),
      .i_harq_done_error       (harq_done_error),
      .i_harq_done_detail      (harq_done_detail),
      .o_harq_expire           (harq_expire),
      .o_core_start_valid      (core_start_valid),
      .i_core_start_ready      (core_start_ready),
      .o_core_start_ctx        (core_start_ctx),
      .o_core_start_slot       (core_start_slot),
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

  // Code tables
  irb_code u_code (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_now          (now),
      .i_load_valid   (load_valid),
      .o_load_ready   (load_ready),
      .i_load_slot    (load_slot),
      .i_load_addr    (load_addr),
      .i_load_len     (load_len),
      .o_done_valid   (load_done_valid),
      .i_done_ready   (load_done_ready),
      .o_done_slot    (load_done_slot),
      .o_done_error   (load_done_error),
      .o_done_detail  (load_done_detail),
      .o_done_start_ts(load_done_start_ts),
      .o_done_stop_ts (load_done_stop_ts),
      .o_rd_req_valid (rd_req_valid[RD_CODE]),
      .i_rd_req_ready (rd_req_ready[RD_CODE]),
      .o_rd_req       (rd_req[RD_CODE]),
      .i_rd_rsp_valid (rd_rsp_valid[RD_CODE]),
      .o_rd_rsp_ready (rd_rsp_ready[RD_CODE]),
      .i_rd_rsp       (rd_rsp[RD_CODE]),
      .o_slot_valid   (slot_valid),
      .o_slot_par     (slot_par),
      .o_slot_chan    (slot_chan),
      .i_tab_req      (tab_req),
      .i_tab_slot     (tab_slot),
      .i_tab_pos      (tab_pos),
      .o_tab_row      (tab_row),
      .o_tab_cols     (tab_cols),
      .i_pass_req     (pass_req),
      .o_pass_ack     (pass_ack),
      .i_pass_slot    (pass_slot),
      .i_pass_pos     (pass_pos),
      .o_pass_rvalid  (pass_rvalid),
      .o_pass_row     (pass_row),
      .o_pass_cols    (pass_cols),
      .i_col_req      (col_req),
      .i_col_slot     (col_slot),
      .i_col_col      (col_col),
      .o_col_bank     (col_bank),
      .o_col_addr     (col_addr)
  );

  irb_code_arb u_code_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_col_req    (col_client_req),
      .o_col_ack    (col_client_ack),
      .i_col_slot   (col_client_slot),
      .i_col_col    (col_client_col),
      .o_col_req    (col_req),
      .o_col_slot   (col_slot),
      .o_col_col    (col_col),
      .i_row_req    (row_client_req),
      .o_row_ack    (row_client_ack),
      .i_row_slot   (row_client_slot),
      .i_row_pos    (row_client_pos),
      .o_row_rvalid (row_client_rvalid),
      .o_pass_req   (pass_req),
      .i_pass_ack   (pass_ack),
      .o_pass_slot  (pass_slot),
      .o_pass_pos   (pass_pos),
      .i_pass_rvalid(pass_rvalid)
  );

  // Encoder
  irb_enc u_enc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (now),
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
      .o_row_req       (row_client_req[ROW_ENC]),
      .i_row_ack       (row_client_ack[ROW_ENC]),
      .o_row_slot      (row_client_slot[ROW_ENC]),
      .o_row_pos       (row_client_pos[ROW_ENC]),
      .i_row_rvalid    (row_client_rvalid[ROW_ENC]),
      .i_row_row       (pass_row),
      .i_row_cols      (pass_cols),
      .o_col_req       (col_client_req[COL_ENC]),
      .i_col_ack       (col_client_ack[COL_ENC]),
      .o_col_slot      (col_client_slot[COL_ENC]),
      .o_col_col       (col_client_col[COL_ENC]),
      .i_col_bank      (col_bank),
      .i_col_addr      (col_addr),
      .o_rd_req_valid  (rd_req_valid[RD_ENC]),
      .i_rd_req_ready  (rd_req_ready[RD_ENC]),
      .o_rd_req        (rd_req[RD_ENC]),
      .i_rd_rsp_valid  (rd_rsp_valid[RD_ENC]),
      .o_rd_rsp_ready  (rd_rsp_ready[RD_ENC]),
      .i_rd_rsp        (rd_rsp[RD_ENC]),
      .o_wr_req_valid  (wr_req_valid[WR_ENC]),
      .i_wr_req_ready  (wr_req_ready[WR_ENC]),
      .o_wr_req        (wr_req[WR_ENC]),
      .o_wr_data_valid (wr_data_valid[WR_ENC]),
      .i_wr_data_ready (wr_data_ready[WR_ENC]),
      .o_wr_data       (wr_data[WR_ENC]),
      .i_wr_done       (wr_done[WR_ENC]),
      .i_wr_done_err   (wr_done_err[WR_ENC]),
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
      .i_expire          (harq_expire),
      .o_go_valid        (harq_go_valid),
      .o_go_ctx          (harq_go_ctx),
      .o_done_valid      (harq_done_valid),
      .i_done_ready      (harq_done_ready),
      .o_done_ctx        (harq_done_ctx),
      .o_done_error      (harq_done_error),
      .o_done_detail     (harq_done_detail),
      .o_col_req         (col_client_req[COL_HARQ]),
      .i_col_ack         (col_client_ack[COL_HARQ]),
      .o_col_slot        (col_client_slot[COL_HARQ]),
      .o_col_col         (col_client_col[COL_HARQ]),
      .i_col_bank        (col_bank),
      .i_col_addr        (col_addr),
      .o_rd_req_valid    (harq_rd_req_valid),
      .i_rd_req_ready    (harq_rd_req_ready),
      .o_rd_req          (harq_rd_req),
      .i_rd_rsp_valid    (harq_rd_rsp_valid),
      .o_rd_rsp_ready    (harq_rd_rsp_ready),
      .i_rd_rsp          (harq_rd_rsp),
      .o_wr_req_valid    (harq_wr_req_valid),
      .i_wr_req_ready    (harq_wr_req_ready),
      .o_wr_req          (harq_wr_req),
      .o_wr_data_valid   (harq_wr_data_valid),
      .i_wr_data_ready   (harq_wr_data_ready),
      .o_wr_data         (harq_wr_data),
      .i_wr_done         (harq_wr_done),
      .i_wr_done_err     (harq_wr_done_err),
      .i_strm_valid      (strm_valid),
      .o_strm_ready      (strm_ready),
      .i_strm_data       (strm_data),
      .i_strm_last       (strm_last),
      .i_strm_hold_last  (strm_hold_last),
      .o_smp_valid       (smp_valid),
      .i_smp_ready       (smp_ready),
      .o_smp_ctx         (smp_ctx),
      .o_smp_bank        (smp_bank),
      .o_smp_addr        (smp_addr),
      .o_smp_data        (smp_data),
      .o_init_valid      (init_valid),
      .i_init_ready      (init_ready),
      .o_init_ctx        (init_ctx),
      .o_init_col        (init_col),
      .o_init_sym        (init_sym),
      .o_busy            (harq_busy)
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

  // Decoder core
  irb_core u_core (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_now              (now),
      .i_start_valid      (core_start_valid),
      .o_start_ready      (core_start_ready),
      .i_start_ctx        (core_start_ctx),
      .i_start_slot       (core_start_slot),
      .i_start_par        (core_start_par),
      .i_start_max_iter   (core_start_max_iter),
      .i_start_deadline   (core_start_deadline),
      .i_start_info       (core_start_info),
      .i_slot_chan        (slot_chan),
      .i_go_valid         (core_go_valid),
      .i_go_ctx           (core_go_ctx),
      .i_abort_valid      (core_abort_valid),
      .i_abort_ctx        (core_abort_ctx),
      .i_smp_valid        (smp_valid),
      .o_smp_ready        (smp_ready),
      .i_smp_ctx          (smp_ctx),
      .i_smp_bank         (smp_bank),
      .i_smp_addr         (smp_addr),
      .i_smp_data         (smp_data),
      .i_init_valid       (init_valid),
      .o_init_ready       (init_ready),
      .i_init_ctx         (init_ctx),
      .i_init_col         (init_col),
      .i_init_sym         (init_sym),
      .i_slot_span        (slot_span),
      .o_tab_req          (tab_req),
      .o_tab_slot         (tab_slot),
      .o_tab_pos          (tab_pos),
      .i_tab_row          (tab_row),
      .i_tab_cols         (tab_cols),
      .o_pass_req         (row_client_req[ROW_PASS]),
      .i_pass_ack         (row_client_ack[ROW_PASS]),
      .o_pass_slot        (row_client_slot[ROW_PASS]),
      .o_pass_pos         (row_client_pos[ROW_PASS]),
      .i_pass_rvalid      (row_client_rvalid[ROW_PASS]),
      .i_pass_row         (pass_row),
      .i_pass_cols        (pass_cols),
      .o_out_valid        (beat_valid),
      .i_out_ready        (beat_ready),
      .o_out_data         (beat_data),
      .o_out_last         (beat_last),
      .o_out_ctx          (beat_ctx),
      .o_stat_valid       (core_stat_valid),
      .i_stat_ready       (core_stat_ready),
      .o_stat_ctx         (core_stat_ctx),
      .o_stat_converged   (core_stat_converged),
      .o_stat_iter        (core_stat_iter),
      .o_stat_deadline_cut(core_stat_deadline_cut),
      .o_stat_weight      (core_stat_weight),
      .o_stat_rows        (core_stat_rows),
      .o_stat_start_ts    (core_stat_start_ts),
      .o_stat_stop_ts     (core_stat_stop_ts),
      .o_plan_valid       (plan_valid),
      .o_plan_ctx         (plan_ctx),
      .o_plan_iter        (plan_iter),
      .o_plan_start       (plan_start),
      .o_plan_last_wb     (plan_last_wb),
      .o_iss_valid        (iss_valid),
      .o_iss_ctx          (iss_ctx),
      .o_iss_pipe         (iss_pipe),
      .o_iss_pos          (iss_pos),
      .o_iss_iter         (iss_iter),
      .o_busy             (core_busy),
      .o_flush            (core_flush)
  );

  // Decoder output
  irb_out u_out (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (now),
      .i_job_valid     (out_valid),
      .o_job_ready     (out_ready),
      .i_job_ctx       (out_ctx),
      .i_job_dst_stream(out_dst_stream),
      .i_job_dst_addr  (out_dst_addr),
      .i_job_len       (out_len),
      .i_job_tag       (out_tag),
      .i_beat_valid    (beat_valid),
      .o_beat_ready    (beat_ready),
      .i_beat_data     (beat_data),
      .i_beat_last     (beat_last),
      .i_beat_ctx      (beat_ctx),
      .o_wr_req_valid  (out_wr_req_valid),
      .i_wr_req_ready  (out_wr_req_ready),
      .o_wr_req        (out_wr_req),
      .o_wr_data_valid (out_wr_data_valid),
      .i_wr_data_ready (out_wr_data_ready),
      .o_wr_data       (out_wr_data),
      .i_wr_done       (out_wr_done),
      .i_wr_done_err   (out_wr_done_err),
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

  // Output clients per context
  assign wr_req_valid[WR_OUT]      = out_wr_req_valid[0];
  assign wr_req[WR_OUT]            = out_wr_req[0];
  assign wr_data_valid[WR_OUT]     = out_wr_data_valid[0];
  assign wr_data[WR_OUT]           = out_wr_data[0];
  assign wr_req_valid[WR_URG_OUT]  = out_wr_req_valid[1];
  assign wr_req[WR_URG_OUT]        = out_wr_req[1];
  assign wr_data_valid[WR_URG_OUT] = out_wr_data_valid[1];
  assign wr_data[WR_URG_OUT]       = out_wr_data[1];
  assign out_wr_req_ready          = {wr_req_ready[WR_URG_OUT], wr_req_ready[WR_OUT]};
  assign out_wr_data_ready         = {wr_data_ready[WR_URG_OUT], wr_data_ready[WR_OUT]};
  assign out_wr_done               = {wr_done[WR_URG_OUT], wr_done[WR_OUT]};
  assign out_wr_done_err           = {wr_done_err[WR_URG_OUT], wr_done_err[WR_OUT]};

  // First-iteration span of each slot, bounded by M L_row: no row waits longer than L_row after the
  // row before it when the pipelines start empty
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_span[s] = 16'(32'(slot_par[s].m) * l_row_of(slot_par[s].field, 32'(slot_par[s].dc_max)));
    end
  end

  // Measurement and idle ports have no user here
  logic unused;
  assign unused = ^{
    wr_done_tag,
    wr_idle,
    enc_busy,
    harq_busy,
    plan_valid,
    plan_iter,
    plan_start,
    plan_last_wb,
    iss_valid,
    core_busy,
    iss_pipe,
    iss_pos,
    iss_iter,
    core_flush
  };

`ifndef SYNTHESIS
  // Nothing leaves while reset is low
  assert property (@(posedge i_clk) !i_rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
                   !m_axi_bready && !m_axi_rready && !s_axis_tready && !m_axis_tvalid && !o_irq);

`endif

endmodule
