// De-rate-matching and HARQ combining with one engine per decoding context
// Bulk and urgent jobs run in their own engines, so an urgent job never waits behind a bulk job's
// sample read or write-back. The engines share the column map, the core's sample and hard-decision
// ports and the go and result outputs, and the urgent engine wins each of them. The modulation state
// of every HARQ process is kept here, because jobs of both engines combine with the same processes.
module irb_harq
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::HARQ_PROCS;
  import irb_host_pkg::proc_t;
#(
    localparam int unsigned CTX_N  = 2,
    localparam int unsigned STRM_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic             i_job_valid,
    output logic             o_job_ready,
    input  ctx_t             i_job_ctx,
    input  slot_t            i_job_slot,
    input  code_par_t        i_job_par,
    input  logic      [15:0] i_job_s,
    input  logic      [15:0] i_job_pn,
    input  logic      [ 1:0] i_job_rv,
    input  logic      [15:0] i_job_e,
    input  iter_t            i_job_max_iter,
    input  logic             i_job_src_stream,
    input  logic      [31:0] i_job_src_addr,
    input  logic      [31:0] i_job_src_len,
    input  logic             i_job_harq_en,
    input  logic             i_job_harq_combine,
    input  logic      [31:0] i_job_harq_base,
    input  proc_t            i_job_proc,
    input  mod_e             i_job_mod,

    // Accepted writes of each process's HARQ_BASE
    input logic [HARQ_PROCS-1:0] i_harq_base_wr,

    // Deadline of a stream job passed
    input logic [CTX_N-1:0] i_expire,

    // Samples complete
    output logic o_go_valid,
    output ctx_t o_go_ctx,

    // Result
    output logic       o_done_valid,
    input  logic       i_done_ready,
    output ctx_t       o_done_ctx,
    output logic [7:0] o_done_error,
    output logic [7:0] o_done_detail,

    // Column map
    output logic  o_col_req,
    input  logic  i_col_ack,
    output slot_t o_col_slot,
    output col_t  o_col_col,
    input  bank_t i_col_bank,
    input  addr_t i_col_addr,

    // Memory reads, one client per context
    output logic         [CTX_N-1:0] o_rd_req_valid,
    input  logic         [CTX_N-1:0] i_rd_req_ready,
    output dma_req_t     [CTX_N-1:0] o_rd_req,
    input  logic         [CTX_N-1:0] i_rd_rsp_valid,
    output logic         [CTX_N-1:0] o_rd_rsp_ready,
    input  dma_rd_beat_t [CTX_N-1:0] i_rd_rsp,

    // HARQ write-back, one client per context
    output logic     [CTX_N-1:0]                 o_wr_req_valid,
    input  logic     [CTX_N-1:0]                 i_wr_req_ready,
    output dma_req_t [CTX_N-1:0]                 o_wr_req,
    output logic     [CTX_N-1:0]                 o_wr_data_valid,
    input  logic     [CTX_N-1:0]                 i_wr_data_ready,
    output logic     [CTX_N-1:0][DMA_DATA_W-1:0] o_wr_data,
    input  logic     [CTX_N-1:0]                 i_wr_done,
    input  logic     [CTX_N-1:0]                 i_wr_done_err,

    // Input stream
    input  logic              i_strm_valid,
    output logic              o_strm_ready,
    input  logic [STRM_W-1:0] i_strm_data,
    input  logic              i_strm_last,
    input  logic              i_strm_hold_last,

    // Core sample load, one lane per symbol
    output logic         [SMP_LANES-1:0] o_smp_valid,
    input  logic                         i_smp_ready,
    output ctx_t                         o_smp_ctx,
    output bank_t        [SMP_LANES-1:0] o_smp_bank,
    output addr_t        [SMP_LANES-1:0] o_smp_addr,
    output sym_samples_t [SMP_LANES-1:0] o_smp_data,

    // Core channel hard decisions, written with the samples
    output logic [SMP_LANES-1:0] o_init_valid,
    input  logic [    CTX_N-1:0] i_init_ready,
    output ctx_t                 o_init_ctx,
    output col_t [SMP_LANES-1:0] o_init_col,
    output sym_t [SMP_LANES-1:0] o_init_sym,

    output logic o_busy
);

  localparam int unsigned URG = 1;

  logic [CTX_N-1:0] job_valid;
  logic [CTX_N-1:0] job_ready;
  logic [CTX_N-1:0] go_valid;
  logic [CTX_N-1:0] go_ready;
  logic [CTX_N-1:0] done_valid;
  logic [CTX_N-1:0] done_ready;
  logic [CTX_N-1:0][7:0] done_error;
  logic [CTX_N-1:0][7:0] done_detail;
  logic [CTX_N-1:0] col_req;
  logic [CTX_N-1:0] col_ack;
  slot_t [CTX_N-1:0] col_slot;
  col_t [CTX_N-1:0] col_col;
  logic [CTX_N-1:0] smp_valid;
  logic [CTX_N-1:0] smp_ready;
  logic [CTX_N-1:0][SMP_LANES-1:0] smp_lanes;
  bank_t [CTX_N-1:0][SMP_LANES-1:0] smp_bank;
  addr_t [CTX_N-1:0][SMP_LANES-1:0] smp_addr;
  sym_samples_t [CTX_N-1:0][SMP_LANES-1:0] smp_data;
  col_t [CTX_N-1:0][SMP_LANES-1:0] smp_col;
  sym_t [CTX_N-1:0][SMP_LANES-1:0] smp_hd;
  logic [CTX_N-1:0] strm_ready;
  logic [CTX_N-1:0] busy;
  proc_t [CTX_N-1:0] eng_proc;
  mod_e [CTX_N-1:0] eng_mod;
  logic [CTX_N-1:0] wb_end;
  logic [CTX_N-1:0] wb_ok;

  // Modulation of each process's last good write-back, unknown after reset and a HARQ_BASE write
  logic [HARQ_PROCS-1:0] known_r;
  mod_e [HARQ_PROCS-1:0] proc_mod_r;

  ctx_t smp_pick;
  ctx_t smp_owner_r;
  logic smp_hold_r;
  ctx_t done_pick;
  ctx_t done_owner_r;
  logic done_hold_r;
  ctx_t col_pick;
  logic smp_fire;

  // Jobs go to their context's engine
  assign o_job_ready = job_ready[i_job_ctx];

  for (genvar c = 0; c < CTX_N; c++) begin : g_job
    assign job_valid[c] = i_job_valid && i_job_ctx == ctx_t'(c);

    irb_harq_job #(
        .URGENT(c == URG)
    ) u_job (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_job_valid       (job_valid[c]),
        .o_job_ready       (job_ready[c]),
        .i_job_slot        (i_job_slot),
        .i_job_par         (i_job_par),
        .i_job_s           (i_job_s),
        .i_job_pn          (i_job_pn),
        .i_job_rv          (i_job_rv),
        .i_job_e           (i_job_e),
        .i_job_max_iter    (i_job_max_iter),
        .i_job_src_stream  (i_job_src_stream),
        .i_job_src_addr    (i_job_src_addr),
        .i_job_src_len     (i_job_src_len),
        .i_job_harq_en     (i_job_harq_en),
        .i_job_harq_combine(i_job_harq_combine),
        .i_job_harq_base   (i_job_harq_base),
        .i_job_proc        (i_job_proc),
        .i_job_mod         (i_job_mod),
        .i_proc_known      (known_r[eng_proc[c]]),
        .i_proc_mod        (proc_mod_r[eng_proc[c]]),
        .o_proc            (eng_proc[c]),
        .o_mod             (eng_mod[c]),
        .o_wb_end          (wb_end[c]),
        .o_wb_ok           (wb_ok[c]),
        .i_expire          (i_expire[c]),
        .o_go_valid        (go_valid[c]),
        .i_go_ready        (go_ready[c]),
        .o_done_valid      (done_valid[c]),
        .i_done_ready      (done_ready[c]),
        .o_done_error      (done_error[c]),
        .o_done_detail     (done_detail[c]),
        .o_col_req         (col_req[c]),
        .i_col_ack         (col_ack[c]),
        .o_col_slot        (col_slot[c]),
        .o_col_col         (col_col[c]),
        .i_col_bank        (i_col_bank),
        .i_col_addr        (i_col_addr),
        .o_rd_req_valid    (o_rd_req_valid[c]),
        .i_rd_req_ready    (i_rd_req_ready[c]),
        .o_rd_req          (o_rd_req[c]),
        .i_rd_rsp_valid    (i_rd_rsp_valid[c]),
        .o_rd_rsp_ready    (o_rd_rsp_ready[c]),
        .i_rd_rsp          (i_rd_rsp[c]),
        .o_wr_req_valid    (o_wr_req_valid[c]),
        .i_wr_req_ready    (i_wr_req_ready[c]),
        .o_wr_req          (o_wr_req[c]),
        .o_wr_data_valid   (o_wr_data_valid[c]),
        .i_wr_data_ready   (i_wr_data_ready[c]),
        .o_wr_data         (o_wr_data[c]),
        .i_wr_done         (i_wr_done[c]),
        .i_wr_done_err     (i_wr_done_err[c]),
        .i_strm_valid      (c == URG && i_strm_valid),
        .o_strm_ready      (strm_ready[c]),
        .i_strm_data       (i_strm_data),
        .i_strm_last       (c == URG && i_strm_last),
        .i_strm_hold_last  (c == URG && i_strm_hold_last),
        .o_smp_valid       (smp_valid[c]),
        .i_smp_ready       (smp_ready[c]),
        .o_smp_lanes       (smp_lanes[c]),
        .o_smp_bank        (smp_bank[c]),
        .o_smp_addr        (smp_addr[c]),
        .o_smp_data        (smp_data[c]),
        .o_smp_col         (smp_col[c]),
        .o_smp_hd          (smp_hd[c]),
        .i_init_ready      (i_init_ready[c]),
        .o_busy            (busy[c])
    );

    assign col_ack[c] = i_col_ack && col_req[c] && col_pick == ctx_t'(c);
    assign smp_ready[c] = smp_fire && smp_pick == ctx_t'(c);
    assign go_ready[c] = c == URG || !go_valid[URG];
    assign done_ready[c] = i_done_ready && done_pick == ctx_t'(c);
  end

  // Modulation state. A HARQ_BASE write wins over a write-back that ends in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else begin
      for (int p = 0; p < HARQ_PROCS; p++) begin
        for (int c = 0; c < CTX_N; c++) begin
          if (wb_end[c] && eng_proc[c] == proc_t'(p)) known_r[p] <= wb_ok[c];
        end
        if (i_harq_base_wr[p]) known_r[p] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (wb_end[c]) proc_mod_r[eng_proc[c]] <= eng_mod[c];
    end
  end

  // Column map, granted again every cycle
  assign col_pick   = col_req[URG] ? ctx_t'(URG) : ctx_t'(0);
  assign o_col_req  = |col_req;
  assign o_col_slot = col_slot[col_pick];
  assign o_col_col  = col_col[col_pick];

  // Core sample port, held by its owner until taken
  // A write goes only while its context's decision half is free, because the hard decisions of its lanes
  // are taken in the same cycle and cannot wait.
  logic smp_offer;

  // The pick takes the urgent engine's first lane, which comes from a flip-flop without the reset gate,
  // so the reset input does not reach the sample outputs through their multiplexer.
  assign smp_pick  = smp_hold_r ? smp_owner_r : (smp_lanes[URG][0] ? ctx_t'(URG) : ctx_t'(0));
  assign smp_offer = smp_valid[smp_pick] && i_init_ready[smp_pick];
  assign smp_fire  = smp_offer && i_smp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      smp_hold_r  <= 1'b0;
      smp_owner_r <= '0;
    end else begin
      smp_hold_r  <= smp_offer && !smp_fire;
      smp_owner_r <= smp_pick;
    end
  end

  assign o_smp_valid = smp_offer ? smp_lanes[smp_pick] : '0;
  assign o_smp_ctx = smp_pick;
  assign o_smp_bank = smp_bank[smp_pick];
  assign o_smp_addr = smp_addr[smp_pick];
  assign o_smp_data = smp_data[smp_pick];

  assign o_init_valid = smp_fire ? smp_lanes[smp_pick] : '0;
  assign o_init_ctx = smp_pick;
  assign o_init_col = smp_col[smp_pick];
  assign o_init_sym = smp_hd[smp_pick];

  // Go, one pulse per cycle
  assign o_go_valid = |go_valid;
  assign o_go_ctx = go_valid[URG] ? ctx_t'(URG) : ctx_t'(0);

  // Results, held by their owner until taken
  assign done_pick = done_hold_r ? done_owner_r : (done_valid[URG] ? ctx_t'(URG) : ctx_t'(0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_hold_r  <= 1'b0;
      done_owner_r <= '0;
    end else begin
      done_hold_r  <= o_done_valid && !i_done_ready;
      done_owner_r <= done_pick;
    end
  end

  assign o_done_valid = done_valid[done_pick];
  assign o_done_ctx = done_pick;
  assign o_done_error = done_error[done_pick];
  assign o_done_detail = done_detail[done_pick];

  assign o_strm_ready = strm_ready[URG];
  assign o_busy = |busy;

  logic unused_ok;
  assign unused_ok = strm_ready[0];

`ifndef SYNTHESIS
  a_smp_owner_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      smp_offer && !smp_fire |=> smp_valid[smp_pick] && $stable(
      o_smp_ctx
  ));

  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done_ctx
  ) && $stable(
      o_done_error
  ));

  a_init_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_init_valid |-> i_init_ready[o_init_ctx]);

  a_init_with_samples :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_init_valid == (i_smp_ready ? o_smp_valid : '0));

  a_urgent_first_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) smp_valid[URG] == smp_lanes[URG][0]);

  // The process lock keeps two write-backs of one process apart
  a_one_write_back_per_process :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_end[0] && wb_end[1] |-> eng_proc[0] != eng_proc[1]);

  // The state changes only at a write-back end or a HARQ_BASE write
  for (genvar p = 0; p < HARQ_PROCS; p++) begin : g_state_check
    logic wb_here;
    assign wb_here = (wb_end[0] && eng_proc[0] == proc_t'(p)) || (wb_end[1] && eng_proc[1] == proc_t'(p));

    a_state_from_write_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !wb_here && !i_harq_base_wr[p] |=> $stable(
        known_r[p]
    ) && (!known_r[p] || $stable(
        proc_mod_r[p]
    )));

    a_state_unknown_after_base_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_harq_base_wr[p] |=> !known_r[p]);
  end

  c_state_base_write_meets_write_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_end[0] && wb_ok[0] && i_harq_base_wr[eng_proc[0]]);

  a_bulk_no_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !strm_ready[0]);
`endif

endmodule
