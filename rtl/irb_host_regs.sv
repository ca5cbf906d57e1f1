// AXI4-Lite register file of the host
//
// A write is taken into a one-entry stage when AW and W are both valid, and is checked and applied in the next
// cycle, which also raises B. Doorbells leave as events to the ring with the sequence number they were given.
// A read is answered in the cycle after AR from the current register values, so a read of a register being
// written returns the old value.
module irb_host_regs
  import irb_cfg_pkg::*;
  import irb_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite subordinate
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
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
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    // Timestamp
    output ts_t o_now,

    // Configuration
    output logic                              o_ctrl_en,
    output logic       [          31:0]       o_bulk_base,
    output ring_size_t                        o_bulk_size,
    output ring_idx_t                         o_bulk_tail,
    output logic       [          31:0]       o_urg_base,
    output ring_size_t                        o_urg_size,
    output ring_idx_t                         o_urg_tail,
    output logic       [          31:0]       o_cpl_base,
    output ring_size_t                        o_cpl_size,
    output ring_idx_t                         o_cpl_head,
    output logic       [          15:0]       o_irq_thresh,
    output logic       [          31:0]       o_irq_timer,
    output logic       [HARQ_PROCS-1:0][31:0] o_harq_base,
    output logic       [HARQ_PROCS-1:0]       o_harq_base_wr,

    // Events to the ring, the retirement and the interrupt
    output logic             o_bulk_cfg,
    output logic             o_urg_cfg,
    output logic             o_cpl_cfg,
    output logic             o_db_valid,
    output ring_idx_t        o_db_end,
    output seq_t             o_db_seq,
    output logic             o_db_load,
    output slot_t            o_db_slot,
    output ring_idx_t        o_db_index,
    output logic             o_udb_valid,
    output ring_idx_t        o_udb_end,
    output logic             o_irq_ack,
    output logic      [15:0] o_irq_ack_count,

    // State shown in the registers
    input ring_idx_t                  i_bulk_head,
    input logic                       i_db_log_full,
    input ring_idx_t                  i_urg_head,
    input logic                       i_udb_log_full,
    input logic                       i_stream_wait,
    input logic      [LOAD_CNT_W-1:0] i_loads,
    input ring_idx_t                  i_cpl_tail,
    input logic                       i_busy,
    input logic                       i_fatal,
    input logic                       i_cpl_full,
    input logic      [     SLOTS-1:0] i_slot_valid,
    input logic      [     SLOTS-1:0] i_slot_gf256,
    input logic      [          15:0] i_irq_count,

    // Counted events
    input logic i_cpl_write_err,
    input logic i_job_err,
    input logic i_cut,
    input logic i_rd_err,
    input logic i_wr_err,
    input logic i_drop
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [3:0] STRB_FULL = 4'hF;
  localparam int unsigned HARQ_SEL_W = REG_ADDR_W - PROC_W - 2;
  localparam logic [HARQ_SEL_W-1:0] HARQ_SEL = HARQ_SEL_W'(REG_HARQ_BASE >> (PROC_W + 2));

  // Build constants
  localparam logic [31:0] BUILD_VALUE = {
    4'(STREAM_QUEUE),
    4'(LOADS_MAX),
    4'(SLOTS),
    4'(DC_MAX),
    4'(DV_MAX),
    4'(DC_MAX),
    2'b00,
    GF256_EN,
    1'b1,
    4'(PIPES)
  };
  localparam logic [31:0] SIZES_VALUE = {16'(M_MAX), 16'(N_MAX)};
  localparam logic [31:0] LIMITS_VALUE = {8'(HARQ_PROCS), 8'(BANK_DEPTH), 16'(E_MAX)};

  typedef enum logic [1:0] {
    COUNT_DROP,
    COUNT_JOB_ERR,
    COUNT_RD_ERR,
    COUNT_WR_ERR
  } count_e;

  // Registers
  logic wr_pend_r;
  logic [REG_ADDR_W-1:0] wr_addr_r;
  logic [REG_DATA_W-1:0] wr_data_r;
  logic [3:0] wr_strb_r;
  logic bvalid_r;
  logic bresp_err_r;
  logic rvalid_r;
  logic [REG_DATA_W-1:0] rdata_r;

  ts_t now_r;
  logic ctrl_en_r;
  logic [ERR_BITS-1:0] err_r;
  seq_t seq_r;
  logic [31:0] bulk_base_r;
  ring_size_t bulk_size_r;
  ring_idx_t bulk_tail_r;
  logic [31:0] urg_base_r;
  ring_size_t urg_size_r;
  ring_idx_t urg_tail_r;
  logic [31:0] cpl_base_r;
  ring_size_t cpl_size_r;
  ring_idx_t cpl_head_r;
  logic [15:0] irq_thresh_r;
  logic [31:0] irq_timer_r;
  logic [HARQ_PROCS-1:0][31:0] harq_base_r;
  logic [3:0][31:0] count_r;
  logic [31:0] cut_count_r;

  logic wr_take;
  logic rd_take;
  logic [REG_DATA_W-1:0] rd_value;

  // Write decode
  logic strb_ok;
  ring_idx_t wr_index;
  ring_size_t wr_size;
  logic size_ok;
  logic cfg_busy;
  logic wr_refused;
  logic [ERR_BITS-1:0] err_set;
  logic [ERR_BITS-1:0] err_clear;
  logic bulk_cfg_write;
  logic urg_cfg_write;
  logic cpl_cfg_write;
  logic bulk_tail_ok;
  logic urg_tail_ok;
  logic bulk_post;
  logic urg_post;
  logic load_post;
  logic cpl_head_ok;
  ring_idx_t bulk_next;
  logic bulk_full;
  logic [3:0] count_clear;
  logic cut_clear;
  logic at_harq;

  // AXI4-Lite handshakes
  assign wr_take = s_axil_awvalid && s_axil_wvalid && !wr_pend_r && !bvalid_r;
  assign rd_take = s_axil_arvalid && !rvalid_r;

  assign s_axil_awready = wr_take;
  assign s_axil_wready = wr_take;
  assign s_axil_bvalid = bvalid_r;
  assign s_axil_bresp = bresp_err_r ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_arready = rd_take;
  assign s_axil_rvalid = rvalid_r;
  assign s_axil_rdata = rdata_r;
  assign s_axil_rresp = RESP_OKAY;

  // Write checks
  assign strb_ok = (wr_strb_r == STRB_FULL);
  assign wr_index = wr_data_r[IDX_W-1:0];
  assign wr_size = wr_data_r[SIZE_W-1:0];
  assign size_ok = (wr_size == '0) || ((wr_size >= SIZE_W'(RING_SIZE_MIN)) && (wr_size <= SIZE_W'(RING_SIZE_MAX)));
  assign cfg_busy = ctrl_en_r || i_busy;
  assign at_harq = (wr_addr_r[REG_ADDR_W-1:PROC_W+2] == HARQ_SEL);
  assign bulk_next = (bulk_tail_r + 1'b1) & size_mask(bulk_size_r);
  assign bulk_full = (bulk_next == i_bulk_head);

  always_comb begin
    wr_refused = 1'b0;
    err_set = '0;
    bulk_cfg_write = 1'b0;
    urg_cfg_write = 1'b0;
    cpl_cfg_write = 1'b0;
    bulk_tail_ok = 1'b0;
    urg_tail_ok = 1'b0;
    load_post = 1'b0;
    cpl_head_ok = 1'b0;

    if (wr_pend_r && !strb_ok) begin
      wr_refused = 1'b1;
      err_set[ERRB_BAD_ACCESS] = 1'b1;
    end else if (wr_pend_r) begin
      unique case (wr_addr_r)
        REG_BULK_BASE, REG_URG_BASE, REG_CPL_BASE, REG_BULK_SIZE, REG_URG_SIZE, REG_CPL_SIZE: begin
          if (cfg_busy) begin
            wr_refused = 1'b1;
            err_set[ERRB_CFG_BUSY] = 1'b1;
          end else if (wr_addr_r[2] && !size_ok) begin
            wr_refused = 1'b1;
            err_set[ERRB_BAD_INDEX] = 1'b1;
          end else begin
            bulk_cfg_write = (wr_addr_r == REG_BULK_BASE) || (wr_addr_r == REG_BULK_SIZE);
            urg_cfg_write  = (wr_addr_r == REG_URG_BASE) || (wr_addr_r == REG_URG_SIZE);
            cpl_cfg_write  = (wr_addr_r == REG_CPL_BASE) || (wr_addr_r == REG_CPL_SIZE);
          end
        end
        REG_BULK_TAIL: begin
          if ((bulk_size_r == '0) || ((wr_index & ~size_mask(bulk_size_r)) != '0)) begin
            wr_refused = 1'b1;
            err_set[ERRB_BAD_INDEX] = 1'b1;
          end else if ((wr_index != bulk_tail_r) && i_db_log_full) begin
            wr_refused = 1'b1;
            err_set[ERRB_RING_FULL] = 1'b1;
          end else begin
            bulk_tail_ok = 1'b1;
          end
        end
        REG_BULK_LOAD: begin
          if (bulk_size_r == '0) begin
            wr_refused = 1'b1;
            err_set[ERRB_BAD_INDEX] = 1'b1;
          end else if (i_loads == LOAD_CNT_W'(LOADS_MAX)) begin
            wr_refused = 1'b1;
            err_set[ERRB_LOAD_REFUSED] = 1'b1;
          end else if (bulk_full || i_db_log_full) begin
            wr_refused = 1'b1;
            err_set[ERRB_RING_FULL] = 1'b1;
          end else begin
            load_post = 1'b1;
          end
        end
        REG_URG_TAIL: begin
          if ((urg_size_r == '0) || ((wr_index & ~size_mask(urg_size_r)) != '0)) begin
            wr_refused = 1'b1;
            err_set[ERRB_BAD_INDEX] = 1'b1;
          end else if ((wr_index != urg_tail_r) && i_udb_log_full) begin
            wr_refused = 1'b1;
            err_set[ERRB_RING_FULL] = 1'b1;
          end else begin
            urg_tail_ok = 1'b1;
          end
        end
        REG_CPL_HEAD: begin
          if ((wr_index & ~size_mask(cpl_size_r)) != '0) begin
            wr_refused = 1'b1;
            err_set[ERRB_BAD_INDEX] = 1'b1;
          end else begin
            cpl_head_ok = 1'b1;
          end
        end
        default: ;
      endcase
    end

    err_set[ERRB_CPL_WRITE] = i_cpl_write_err;
  end

  assign bulk_post = bulk_tail_ok && (wr_index != bulk_tail_r);
  assign urg_post = urg_tail_ok && (wr_index != urg_tail_r);
  assign err_clear = (wr_pend_r && strb_ok && (wr_addr_r == REG_ERR)) ? wr_data_r[ERR_BITS-1:0] : '0;

  // Counter clears
  always_comb begin
    count_clear = '0;
    cut_clear   = 1'b0;
    if (wr_pend_r && strb_ok) begin
      count_clear[COUNT_DROP] = (wr_addr_r == REG_DROP_COUNT);
      count_clear[COUNT_JOB_ERR] = (wr_addr_r == REG_JOB_ERR_COUNT);
      count_clear[COUNT_RD_ERR] = (wr_addr_r == REG_RD_ERR_COUNT);
      count_clear[COUNT_WR_ERR] = (wr_addr_r == REG_WR_ERR_COUNT);
      cut_clear = (wr_addr_r == REG_CUT_COUNT);
    end
  end

  // AXI4-Lite state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pend_r <= 1'b0;
      bvalid_r <= 1'b0;
      bresp_err_r <= 1'b0;
      rvalid_r <= 1'b0;
    end else begin
      if (wr_take) begin
        wr_pend_r <= 1'b1;
      end else if (wr_pend_r) begin
        wr_pend_r <= 1'b0;
      end

      if (wr_pend_r) begin
        bvalid_r <= 1'b1;
        bresp_err_r <= wr_refused;
      end else if (s_axil_bready) begin
        bvalid_r <= 1'b0;
      end

      if (rd_take) begin
        rvalid_r <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_take) begin
      wr_addr_r <= {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
      wr_data_r <= s_axil_wdata;
      wr_strb_r <= s_axil_wstrb;
    end
    if (rd_take) begin
      rdata_r <= rd_value;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
      ctrl_en_r <= 1'b0;
      err_r <= '0;
      seq_r <= '0;
      bulk_base_r <= '0;
      bulk_size_r <= '0;
      bulk_tail_r <= '0;
      urg_base_r <= '0;
      urg_size_r <= '0;
      urg_tail_r <= '0;
      cpl_base_r <= '0;
      cpl_size_r <= '0;
      cpl_head_r <= '0;
      irq_thresh_r <= '0;
      irq_timer_r <= '0;
      harq_base_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      err_r <= (err_r & ~err_clear) | err_set;

      if (wr_pend_r && strb_ok) begin
        unique case (wr_addr_r)
          REG_CTRL: ctrl_en_r <= wr_data_r[0];
          REG_IRQ_THRESH: irq_thresh_r <= wr_data_r[15:0];
          REG_IRQ_TIMER: irq_timer_r <= wr_data_r;
          default: ;
        endcase
        if (at_harq) begin
          harq_base_r[wr_addr_r[PROC_W+1:2]] <= {wr_data_r[31:4], 4'b0000};
        end
      end

      // Ring configuration
      if (bulk_cfg_write) begin
        if (wr_addr_r[2]) begin
          bulk_size_r <= wr_size;
        end else begin
          bulk_base_r <= {wr_data_r[31:DESC_SHIFT], DESC_SHIFT'(0)};
        end
        bulk_tail_r <= '0;
      end
      if (urg_cfg_write) begin
        if (wr_addr_r[2]) begin
          urg_size_r <= wr_size;
        end else begin
          urg_base_r <= {wr_data_r[31:DESC_SHIFT], DESC_SHIFT'(0)};
        end
        urg_tail_r <= '0;
      end
      if (cpl_cfg_write) begin
        if (wr_addr_r[2]) begin
          cpl_size_r <= wr_size;
        end else begin
          cpl_base_r <= {wr_data_r[31:CPL_SHIFT], CPL_SHIFT'(0)};
        end
        cpl_head_r <= '0;
      end

      // Doorbells
      if (bulk_post) begin
        bulk_tail_r <= wr_index;
      end
      if (load_post) begin
        bulk_tail_r <= bulk_next;
      end
      if (urg_post) begin
        urg_tail_r <= wr_index;
      end
      if (bulk_post || load_post || urg_post) begin
        seq_r <= seq_r + 1'b1;
      end
      if (cpl_head_ok) begin
        cpl_head_r <= wr_index;
      end
    end
  end

  // Event counters, saturating, a clear wins over a count
  logic [3:0] count_event;
  assign count_event = {i_wr_err, i_rd_err, i_job_err, i_drop};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      cut_count_r <= '0;
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (count_clear[i]) begin
          count_r[i] <= '0;
        end else if (count_event[i] && (count_r[i] != '1)) begin
          count_r[i] <= count_r[i] + 1'b1;
        end
      end
      if (cut_clear) begin
        cut_count_r <= '0;
      end else if (i_cut && (cut_count_r != '1)) begin
        cut_count_r <= cut_count_r + 1'b1;
      end
    end
  end

  // Read mux
  logic [HARQ_SEL_W-1:0] rd_harq_sel;
  proc_t rd_proc;
  assign rd_harq_sel = s_axil_araddr[REG_ADDR_W-1:PROC_W+2];
  assign rd_proc = s_axil_araddr[PROC_W+1:2];

  always_comb begin
    rd_value = '0;
    unique case ({
      s_axil_araddr[REG_ADDR_W-1:2], 2'b00
    })
      REG_ID: rd_value = ID_VALUE;
      REG_VERSION: rd_value = VERSION_VALUE;
      REG_BUILD: rd_value = BUILD_VALUE;
      REG_SIZES: rd_value = SIZES_VALUE;
      REG_LIMITS: rd_value = LIMITS_VALUE;
      REG_CTRL: rd_value = 32'(ctrl_en_r);
      REG_STATUS: rd_value = 32'({i_loads, i_stream_wait, i_cpl_full, i_fatal, i_busy});
      REG_ERR: rd_value = 32'(err_r);
      REG_TIMESTAMP: rd_value = now_r;
      REG_SEQ: rd_value = 32'(seq_r);
      REG_SLOTS: rd_value = 32'({i_slot_gf256 & i_slot_valid, i_slot_valid});
      REG_BULK_BASE: rd_value = bulk_base_r;
      REG_BULK_SIZE: rd_value = 32'(bulk_size_r);
      REG_BULK_HEAD: rd_value = 32'(i_bulk_head);
      REG_BULK_TAIL: rd_value = 32'(bulk_tail_r);
      REG_URG_BASE: rd_value = urg_base_r;
      REG_URG_SIZE: rd_value = 32'(urg_size_r);
      REG_URG_HEAD: rd_value = 32'(i_urg_head);
      REG_URG_TAIL: rd_value = 32'(urg_tail_r);
      REG_CPL_BASE: rd_value = cpl_base_r;
      REG_CPL_SIZE: rd_value = 32'(cpl_size_r);
      REG_CPL_HEAD: rd_value = 32'(cpl_head_r);
      REG_CPL_TAIL: rd_value = 32'(i_cpl_tail);
      REG_IRQ_THRESH: rd_value = 32'(irq_thresh_r);
      REG_IRQ_TIMER: rd_value = irq_timer_r;
      REG_IRQ_COUNT: rd_value = 32'(i_irq_count);
      REG_DROP_COUNT: rd_value = count_r[COUNT_DROP];
      REG_JOB_ERR_COUNT: rd_value = count_r[COUNT_JOB_ERR];
      REG_RD_ERR_COUNT: rd_value = count_r[COUNT_RD_ERR];
      REG_WR_ERR_COUNT: rd_value = count_r[COUNT_WR_ERR];
      REG_CUT_COUNT: rd_value = cut_count_r;
      default: begin
        if (rd_harq_sel == HARQ_SEL) begin
          rd_value = harq_base_r[rd_proc];
        end
      end
    endcase
  end

  // Register addresses are word aligned
  logic unused;
  assign unused = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // Outputs
  assign o_now = now_r;
  assign o_ctrl_en = ctrl_en_r;
  assign o_bulk_base = bulk_base_r;
  assign o_bulk_size = bulk_size_r;
  assign o_bulk_tail = bulk_tail_r;
  assign o_urg_base = urg_base_r;
  assign o_urg_size = urg_size_r;
  assign o_urg_tail = urg_tail_r;
  assign o_cpl_base = cpl_base_r;
  assign o_cpl_size = cpl_size_r;
  assign o_cpl_head = cpl_head_r;
  assign o_irq_thresh = irq_thresh_r;
  assign o_irq_timer = irq_timer_r;
  assign o_harq_base = harq_base_r;

  // Accepted HARQ_BASE writes, in the cycle their register takes the new value
  always_comb begin
    o_harq_base_wr = '0;
    if (wr_pend_r && strb_ok && at_harq) o_harq_base_wr[wr_addr_r[PROC_W+1:2]] = 1'b1;
  end

  assign o_bulk_cfg = bulk_cfg_write;
  assign o_urg_cfg = urg_cfg_write;
  assign o_cpl_cfg = cpl_cfg_write;
  assign o_db_valid = bulk_post || load_post;
  assign o_db_end = load_post ? bulk_next : wr_index;
  assign o_db_seq = seq_r + 1'b1;
  assign o_db_load = load_post;
  assign o_db_slot = wr_data_r[SLOT_W-1:0];
  assign o_db_index = bulk_tail_r;
  assign o_udb_valid = urg_post;
  assign o_udb_end = wr_index;
  assign o_irq_ack = wr_pend_r && strb_ok && (wr_addr_r == REG_IRQ_ACK);
  assign o_irq_ack_count = wr_data_r[15:0];

`ifndef SYNTHESIS
  a_one_write_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_take |=> !wr_take);

  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  a_one_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {bulk_post, load_post, urg_post}
  ));
`endif

endmodule
