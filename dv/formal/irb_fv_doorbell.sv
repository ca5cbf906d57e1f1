// Proof bench of the doorbell refusal: irb_host_regs with the descriptor fetch of both rings
//
// Software writes any register at any time, and the fetch units see any DMA timing. We decode each write the
// way the register map describes it and check, in the cycle it is applied and at its B response, that a
// doorbell posting entries while its ring keeps DB_LOG_DEPTH doorbells is refused with SLVERR and posts
// nothing, that one with room is accepted, and that no log ever holds more than DB_LOG_DEPTH doorbells.
module irb_fv_doorbell
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  s_axil_awvalid,
    input logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input logic                  s_axil_wvalid,
    input logic [REG_DATA_W-1:0] s_axil_wdata,
    input logic [           3:0] s_axil_wstrb,
    input logic                  s_axil_bready,
    input logic                  s_axil_arvalid,
    input logic [REG_ADDR_W-1:0] s_axil_araddr,
    input logic                  s_axil_rready,

    input logic         [           1:0] i_enable,
    input logic         [           1:0] i_req_ready,
    input logic         [           1:0] i_rsp_valid,
    input dma_rd_beat_t [           1:0] i_rsp,
    input logic         [LOAD_CNT_W-1:0] i_loads,
    input logic                          i_busy
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Reset in the first cycle
  logic started = 1'b0;
  logic check;

  always_ff @(posedge i_clk) started <= 1'b1;
  assign check = started && i_rst_n;

  // Register file
  logic awready;
  logic wready;
  logic bvalid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [REG_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic ctrl_en;
  logic [1:0][31:0] base;
  ring_size_t [1:0] size;
  ring_idx_t [1:0] tail;
  logic [1:0] cfg;
  logic db_valid;
  ring_idx_t db_end;
  seq_t db_seq;
  logic db_load;
  logic udb_valid;
  ring_idx_t udb_end;
  ring_idx_t [1:0] head;
  logic [1:0] log_full;
  logic [1:0] fetch_busy;

  irb_host_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_rvalid  (rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (rdata),
      .s_axil_rresp   (rresp),
      .o_now          (),
      .o_ctrl_en      (ctrl_en),
      .o_bulk_base    (base[0]),
      .o_bulk_size    (size[0]),
      .o_bulk_tail    (tail[0]),
      .o_urg_base     (base[1]),
      .o_urg_size     (size[1]),
      .o_urg_tail     (tail[1]),
      .o_cpl_base     (),
      .o_cpl_size     (),
      .o_cpl_head     (),
      .o_irq_thresh   (),
      .o_irq_timer    (),
      .o_harq_base    (),
      .o_bulk_cfg     (cfg[0]),
      .o_urg_cfg      (cfg[1]),
      .o_cpl_cfg      (),
      .o_db_valid     (db_valid),
      .o_db_end       (db_end),
      .o_db_seq       (db_seq),
      .o_db_load      (db_load),
      .o_db_slot      (),
      .o_db_index     (),
      .o_udb_valid    (udb_valid),
      .o_udb_end      (udb_end),
      .o_irq_ack      (),
      .o_irq_ack_count(),
      .i_bulk_head    (head[0]),
      .i_db_log_full  (log_full[0]),
      .i_urg_head     (head[1]),
      .i_udb_log_full (log_full[1]),
      .i_stream_wait  (1'b0),
      .i_loads        (i_loads),
      .i_cpl_tail     ('0),
      .i_busy         (i_busy || (|fetch_busy)),
      .i_fatal        (1'b0),
      .i_cpl_full     (1'b0),
      .i_slot_valid   ('0),
      .i_slot_gf256   ('0),
      .i_irq_count    ('0),
      .i_cpl_write_err(1'b0),
      .i_job_err      (1'b0),
      .i_cut          (1'b0),
      .i_rd_err       (1'b0),
      .i_wr_err       (1'b0),
      .i_drop         (1'b0)
  );

  // Descriptor fetch of both rings
  logic [1:0] ring_db_valid;
  ring_idx_t [1:0] ring_db_end;
  logic [1:0][DB_LOG_W:0] log_cnt;

  assign ring_db_valid = {udb_valid, db_valid};
  assign ring_db_end   = {udb_end, db_end};

  for (genvar r = 0; r < 2; r++) begin : g_ring
    irb_host_fetch u_fetch (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_enable     (i_enable[r] && ctrl_en),
        .i_base       (base[r]),
        .i_size       (size[r]),
        .i_tail       (tail[r]),
        .i_cfg        (cfg[r]),
        .i_db_valid   (ring_db_valid[r]),
        .i_db_end     (ring_db_end[r]),
        .i_db_seq     (db_seq),
        .o_req_valid  (),
        .i_req_ready  (i_req_ready[r]),
        .o_req        (),
        .i_rsp_valid  (i_rsp_valid[r]),
        .o_rsp_ready  (),
        .i_rsp        (i_rsp[r]),
        .o_fire       (),
        .o_fire_idx   (),
        .o_fire_seq   (),
        .o_fill       (),
        .o_fill_err   (),
        .o_fill_desc  (),
        .o_head       (head[r]),
        .o_log_full   (log_full[r]),
        .o_log_valid  (),
        .o_log_seq    (),
        .o_all_fetched(),
        .o_busy       (fetch_busy[r])
    );

    assign log_cnt[r] = u_fetch.log_cnt_r;
  end

  // Writes as the register map describes them: taken with AW and W, applied in the next cycle
  logic pend_r;
  logic [REG_ADDR_W-1:0] addr_r;
  logic [REG_DATA_W-1:0] data_r;
  logic [3:0] strb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pend_r <= 1'b0;
    else pend_r <= awready && wready;
    if (awready && wready) begin
      addr_r <= {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
      data_r <= s_axil_wdata;
      strb_r <= s_axil_wstrb;
    end
  end

  // Doorbells that post entries, per ring, and the refusals owed to other reasons
  ring_idx_t [1:0] mask;
  ring_idx_t index;
  logic [1:0] at_tail;
  logic [1:0] in_range;
  logic [1:0] posting;
  logic at_load;
  logic load_other;
  logic [1:0] want_refused;
  logic [1:0] want_posted;

  assign index = data_r[IDX_W-1:0];

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      mask[r] = size_mask(size[r]);
      in_range[r] = (size[r] != '0) && ((index & ~mask[r]) == '0);
    end
    at_tail[0] = pend_r && (strb_r == 4'hF) && (addr_r == REG_BULK_TAIL);
    at_tail[1] = pend_r && (strb_r == 4'hF) && (addr_r == REG_URG_TAIL);
    at_load = pend_r && (strb_r == 4'hF) && (addr_r == REG_BULK_LOAD);
    load_other = (size[0] == '0) || (i_loads == LOAD_CNT_W'(LOADS_MAX)) ||
        (((tail[0] + 1'b1) & mask[0]) == head[0]);
    for (int r = 0; r < 2; r++) begin
      posting[r] = at_tail[r] && in_range[r] && (index != tail[r]);
      want_refused[r] = posting[r] && log_full[r];
      want_posted[r] = posting[r] && !log_full[r];
    end
  end

  logic want_load_refused;
  logic want_load_posted;

  assign want_load_refused = at_load && !load_other && log_full[0];
  assign want_load_posted  = at_load && !load_other && !log_full[0];

  // B response owed to the write applied in the previous cycle
  logic resp_due_r;
  logic refused_r;
  logic accepted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) resp_due_r <= 1'b0;
    else resp_due_r <= pend_r;
    refused_r  <= (|want_refused) || want_load_refused;
    accepted_r <= (|want_posted) || want_load_posted;
  end

  always_comb begin
    if (!started) assume (!i_rst_n);
  end

  always_comb begin
    if (check) begin
      h_log_cnt_bulk : assert (log_cnt[0] <= (DB_LOG_W + 1)'(DB_LOG_DEPTH));
      h_log_cnt_urgent : assert (log_cnt[1] <= (DB_LOG_W + 1)'(DB_LOG_DEPTH));

      a_bulk_refused : assert (!want_refused[0] || !db_valid);
      a_urgent_refused : assert (!want_refused[1] || !udb_valid);
      a_load_refused : assert (!want_load_refused || !db_valid);
      a_bulk_posted : assert (!want_posted[0] || (db_valid && !db_load && db_end == index));
      a_urgent_posted : assert (!want_posted[1] || (udb_valid && udb_end == index));
      a_load_posted : assert (!want_load_posted || (db_valid && db_load));
      a_bulk_bound : assert (!db_valid || !log_full[0]);
      a_urgent_bound : assert (!udb_valid || !log_full[1]);
      if (resp_due_r) begin
        a_refused_resp : assert (!refused_r || (bvalid && bresp == RESP_SLVERR));
        a_accepted_resp : assert (!accepted_r || (bvalid && bresp == RESP_OKAY));
      end
    end
  end

  logic unused;
  assign unused = ^{arready, rvalid, rdata, rresp};

endmodule
