// AXI4 manager of the block: the read engine for the five ARIDs and the write engine with its
// urgent and bulk queues, behind the client ports of the host, the code loader, the encoder, HARQ
// and the output packer. Reset gates every valid and ready on both sides.
module irb_dma
  import irb_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Read clients
    input  logic         [RD_PORTS-1:0] i_rd_req_valid,
    output logic         [RD_PORTS-1:0] o_rd_req_ready,
    input  dma_req_t     [RD_PORTS-1:0] i_rd_req,
    output logic         [RD_PORTS-1:0] o_rd_rsp_valid,
    input  logic         [RD_PORTS-1:0] i_rd_rsp_ready,
    output dma_rd_beat_t [RD_PORTS-1:0] o_rd_rsp,

    // Write clients
    input  logic      [WR_PORTS-1:0] i_wr_req_valid,
    output logic      [WR_PORTS-1:0] o_wr_req_ready,
    input  dma_req_t  [WR_PORTS-1:0] i_wr_req,
    input  logic      [WR_PORTS-1:0] i_wr_data_valid,
    output logic      [WR_PORTS-1:0] o_wr_data_ready,
    input  dma_data_t [WR_PORTS-1:0] i_wr_data,
    output logic      [WR_PORTS-1:0] o_wr_done,
    output logic      [WR_PORTS-1:0] o_wr_done_err,
    output dma_tag_t  [WR_PORTS-1:0] o_wr_done_tag,
    output logic      [WR_PORTS-1:0] o_wr_idle,

    // Events and status
    output logic o_rd_err_burst,
    output logic o_wr_err_burst,
    output logic o_busy,

    // AXI4 manager
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic      [  DMA_ID_W-1:0] m_axi_awid,
    output dma_addr_t                  m_axi_awaddr,
    output logic      [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic      [           2:0] m_axi_awsize,
    output logic      [           1:0] m_axi_awburst,
    output logic                       m_axi_awlock,
    output logic      [           3:0] m_axi_awcache,
    output logic      [           2:0] m_axi_awprot,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    output dma_data_t                  m_axi_wdata,
    output dma_strb_t                  m_axi_wstrb,
    output logic                       m_axi_wlast,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    input  logic      [  DMA_ID_W-1:0] m_axi_bid,
    input  logic      [AXI_RESP_W-1:0] m_axi_bresp,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    output logic      [  DMA_ID_W-1:0] m_axi_arid,
    output dma_addr_t                  m_axi_araddr,
    output logic      [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic      [           2:0] m_axi_arsize,
    output logic      [           1:0] m_axi_arburst,
    output logic                       m_axi_arlock,
    output logic      [           3:0] m_axi_arcache,
    output logic      [           2:0] m_axi_arprot,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready,
    input  logic      [  DMA_ID_W-1:0] m_axi_rid,
    input  dma_data_t                  m_axi_rdata,
    input  logic      [AXI_RESP_W-1:0] m_axi_rresp,
    input  logic                       m_axi_rlast
);

  logic rd_busy;
  logic wr_busy;

  irb_dma_rd u_rd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req_valid(i_rd_req_valid),
      .o_req_ready(o_rd_req_ready),
      .i_req      (i_rd_req),
      .o_rsp_valid(o_rd_rsp_valid),
      .i_rsp_ready(i_rd_rsp_ready),
      .o_rsp      (o_rd_rsp),
      .o_ar_valid (m_axi_arvalid),
      .i_ar_ready (m_axi_arready),
      .o_ar_id    (m_axi_arid),
      .o_ar_addr  (m_axi_araddr),
      .o_ar_len   (m_axi_arlen),
      .i_r_valid  (m_axi_rvalid),
      .o_r_ready  (m_axi_rready),
      .i_r_id     (m_axi_rid),
      .i_r_data   (m_axi_rdata),
      .i_r_resp   (m_axi_rresp),
      .i_r_last   (m_axi_rlast),
      .o_err_burst(o_rd_err_burst),
      .o_busy     (rd_busy)
  );

  irb_dma_wr u_wr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (i_wr_req_valid),
      .o_req_ready (o_wr_req_ready),
      .i_req       (i_wr_req),
      .i_data_valid(i_wr_data_valid),
      .o_data_ready(o_wr_data_ready),
      .i_data      (i_wr_data),
      .o_done      (o_wr_done),
      .o_done_err  (o_wr_done_err),
      .o_done_tag  (o_wr_done_tag),
      .o_idle      (o_wr_idle),
      .o_aw_valid  (m_axi_awvalid),
      .i_aw_ready  (m_axi_awready),
      .o_aw_addr   (m_axi_awaddr),
      .o_aw_len    (m_axi_awlen),
      .o_w_valid   (m_axi_wvalid),
      .i_w_ready   (m_axi_wready),
      .o_w_data    (m_axi_wdata),
      .o_w_strb    (m_axi_wstrb),
      .o_w_last    (m_axi_wlast),
      .i_b_valid   (m_axi_bvalid),
      .o_b_ready   (m_axi_bready),
      .i_b_resp    (m_axi_bresp),
      .o_err_burst (o_wr_err_burst),
      .o_busy      (wr_busy)
  );

  // Fixed burst attributes
  assign m_axi_awid    = '0;
  assign m_axi_awsize  = AXI_SIZE_16B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_arsize  = AXI_SIZE_16B;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot  = 3'b000;

  assign o_busy = rd_busy || wr_busy;

`ifndef SYNTHESIS
  // Every write goes out on AWID 0, so a B with another ID is a subordinate fault.
  a_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_axi_bvalid |-> m_axi_bid == '0);
  a_rid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_axi_rvalid |-> 32'(m_axi_rid) < RD_IDS);
`endif

endmodule
