// Decoder side of the top level, with the code tables, their read port arbiter and the decoder core
module irb_top_decoder
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ts_t i_now,

    // Code table slots and loads
    input  logic                  i_load_valid,
    output logic                  o_load_ready,
    input  slot_t                 i_load_slot,
    input  logic      [     31:0] i_load_addr,
    input  logic      [     31:0] i_load_len,
    output logic                  o_load_done_valid,
    input  logic                  i_load_done_ready,
    output slot_t                 o_load_done_slot,
    output logic      [      7:0] o_load_done_error,
    output logic      [      7:0] o_load_done_detail,
    output ts_t                   o_load_done_start_ts,
    output ts_t                   o_load_done_stop_ts,
    output logic      [SLOTS-1:0] o_slot_valid,
    output code_par_t [SLOTS-1:0] o_slot_par,

    // Code table client of the memory port
    output logic         o_code_rd_req_valid,
    input  logic         i_code_rd_req_ready,
    output dma_req_t     o_code_rd_req,
    input  logic         i_code_rd_rsp_valid,
    output logic         o_code_rd_rsp_ready,
    input  dma_rd_beat_t i_code_rd_rsp,

    // Code table reads of the encoder and HARQ
    output row_t                  o_pass_row,
    output col_t     [DC_MAX-1:0] o_pass_cols,
    output bank_t                 o_col_bank,
    output addr_t                 o_col_addr,
    input  logic     [       1:0] i_col_req,
    output logic     [       1:0] o_col_ack,
    input  slot_t    [       1:0] i_col_slot,
    input  col_t     [       1:0] i_col_col,
    input  logic                  i_enc_row_req,
    output logic                  o_enc_row_ack,
    input  slot_t                 i_enc_row_slot,
    input  row_idx_t              i_enc_row_pos,
    output logic                  o_enc_row_rvalid,

    // Core start, go, abort and status
    input  logic                     i_core_start_valid,
    output logic      [   CTX_N-1:0] o_core_start_ready,
    input  ctx_t                     i_core_start_ctx,
    input  slot_t                    i_core_start_slot,
    input  mod_e                     i_core_start_mod,
    input  code_par_t                i_core_start_par,
    input  iter_t                    i_core_start_max_iter,
    input  ts_t                      i_core_start_deadline,
    input  logic      [     COL_W:0] i_core_start_info,
    input  logic                     i_core_go_valid,
    input  ctx_t                     i_core_go_ctx,
    input  logic                     i_core_abort_valid,
    input  ctx_t                     i_core_abort_ctx,
    output logic                     o_core_stat_valid,
    input  logic                     i_core_stat_ready,
    output ctx_t                     o_core_stat_ctx,
    output logic                     o_core_stat_converged,
    output iter_t                    o_core_stat_iter,
    output logic                     o_core_stat_deadline_cut,
    output logic      [WEIGHT_W-1:0] o_core_stat_weight,
    output logic      [  ROWS_W-1:0] o_core_stat_rows,
    output ts_t                      o_core_stat_start_ts,
    output ts_t                      o_core_stat_stop_ts,

    // Core samples and hard decisions
    input  logic         [SMP_LANES-1:0] i_smp_valid,
    output logic                         o_smp_ready,
    input  ctx_t                         i_smp_ctx,
    input  bank_t        [SMP_LANES-1:0] i_smp_bank,
    input  addr_t        [SMP_LANES-1:0] i_smp_addr,
    input  sym_samples_t [SMP_LANES-1:0] i_smp_data,
    input  logic         [SMP_LANES-1:0] i_init_valid,
    output logic         [    CTX_N-1:0] o_init_ready,
    input  ctx_t                         i_init_ctx,
    input  col_t         [SMP_LANES-1:0] i_init_col,
    input  sym_t         [SMP_LANES-1:0] i_init_sym,

    // Core output beats
    output logic      o_beat_valid,
    input  logic      i_beat_ready,
    output dma_data_t o_beat_data,
    output logic      o_beat_last,
    output ctx_t      o_beat_ctx
);

  localparam int unsigned VT_W = 16;

  // Client indices of the code table row port
  localparam int unsigned ROW_PASS = 0;
  localparam int unsigned ROW_ENC = 1;

  // Code table slots
  chan_par_t [ SLOTS-1:0][CHAN_PARS-1:0]                slot_chan;
  chan_par_t [ SLOTS-1:0][     MODS-1:1][CHAN_PARS-1:0] slot_chan_qam;
  logic      [ SLOTS-1:0][         15:0]                slot_span;

  // Code table read ports
  logic                                                 tab_req;
  slot_t                                                tab_slot;
  row_idx_t                                             tab_pos;
  row_t                                                 tab_row;
  col_t      [DC_MAX-1:0]                               tab_cols;
  logic                                                 pass_req;
  logic                                                 pass_ack;
  slot_t                                                pass_slot;
  row_idx_t                                             pass_pos;
  logic                                                 pass_rvalid;
  logic                                                 col_req;
  slot_t                                                col_slot;
  col_t                                                 col_col;
  logic      [       1:0]                               row_client_req;
  logic      [       1:0]                               row_client_ack;
  slot_t     [       1:0]                               row_client_slot;
  row_idx_t  [       1:0]                               row_client_pos;
  logic      [       1:0]                               row_client_rvalid;

  // Core measurement ports
  logic                                                 plan_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                                                 plan_ctx;
  ctx_t                                                 iss_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  iter_t                                                plan_iter;
  logic      [  VT_W-1:0]                               plan_start;
  logic      [  VT_W-1:0]                               plan_last_wb;
  logic                                                 iss_valid;
  pipe_t                                                iss_pipe;
  row_idx_t                                             iss_pos;
  iter_t                                                iss_iter;
  logic      [ CTX_N-1:0]                               core_busy;
  logic                                                 core_flush;

  // Code tables
  irb_code u_code (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_now          (i_now),
      .i_load_valid   (i_load_valid),
      .o_load_ready   (o_load_ready),
      .i_load_slot    (i_load_slot),
      .i_load_addr    (i_load_addr),
      .i_load_len     (i_load_len),
      .o_done_valid   (o_load_done_valid),
      .i_done_ready   (i_load_done_ready),
      .o_done_slot    (o_load_done_slot),
      .o_done_error   (o_load_done_error),
      .o_done_detail  (o_load_done_detail),
      .o_done_start_ts(o_load_done_start_ts),
      .o_done_stop_ts (o_load_done_stop_ts),
      .o_rd_req_valid (o_code_rd_req_valid),
      .i_rd_req_ready (i_code_rd_req_ready),
      .o_rd_req       (o_code_rd_req),
      .i_rd_rsp_valid (i_code_rd_rsp_valid),
      .o_rd_rsp_ready (o_code_rd_rsp_ready),
      .i_rd_rsp       (i_code_rd_rsp),
      .o_slot_valid   (o_slot_valid),
      .o_slot_par     (o_slot_par),
      .o_slot_chan    (slot_chan),
      .o_slot_chan_qam(slot_chan_qam),
      .o_slot_span    (slot_span),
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
      .o_pass_row     (o_pass_row),
      .o_pass_cols    (o_pass_cols),
      .i_col_req      (col_req),
      .i_col_slot     (col_slot),
      .i_col_col      (col_col),
      .o_col_bank     (o_col_bank),
      .o_col_addr     (o_col_addr)
  );

  irb_code_arb u_code_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_col_req    (i_col_req),
      .o_col_ack    (o_col_ack),
      .i_col_slot   (i_col_slot),
      .i_col_col    (i_col_col),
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

  // Decoder core
  irb_core u_core (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_now              (i_now),
      .i_start_valid      (i_core_start_valid),
      .o_start_ready      (o_core_start_ready),
      .i_start_ctx        (i_core_start_ctx),
      .i_start_slot       (i_core_start_slot),
      .i_start_mod        (i_core_start_mod),
      .i_start_par        (i_core_start_par),
      .i_start_max_iter   (i_core_start_max_iter),
      .i_start_deadline   (i_core_start_deadline),
      .i_start_info       (i_core_start_info),
      .i_slot_chan        (slot_chan),
      .i_slot_chan_qam    (slot_chan_qam),
      .i_go_valid         (i_core_go_valid),
      .i_go_ctx           (i_core_go_ctx),
      .i_abort_valid      (i_core_abort_valid),
      .i_abort_ctx        (i_core_abort_ctx),
      .i_smp_valid        (i_smp_valid),
      .o_smp_ready        (o_smp_ready),
      .i_smp_ctx          (i_smp_ctx),
      .i_smp_bank         (i_smp_bank),
      .i_smp_addr         (i_smp_addr),
      .i_smp_data         (i_smp_data),
      .i_init_valid       (i_init_valid),
      .o_init_ready       (o_init_ready),
      .i_init_ctx         (i_init_ctx),
      .i_init_col         (i_init_col),
      .i_init_sym         (i_init_sym),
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
      .i_pass_row         (o_pass_row),
      .i_pass_cols        (o_pass_cols),
      .o_out_valid        (o_beat_valid),
      .i_out_ready        (i_beat_ready),
      .o_out_data         (o_beat_data),
      .o_out_last         (o_beat_last),
      .o_out_ctx          (o_beat_ctx),
      .o_stat_valid       (o_core_stat_valid),
      .i_stat_ready       (i_core_stat_ready),
      .o_stat_ctx         (o_core_stat_ctx),
      .o_stat_converged   (o_core_stat_converged),
      .o_stat_iter        (o_core_stat_iter),
      .o_stat_deadline_cut(o_core_stat_deadline_cut),
      .o_stat_weight      (o_core_stat_weight),
      .o_stat_rows        (o_core_stat_rows),
      .o_stat_start_ts    (o_core_stat_start_ts),
      .o_stat_stop_ts     (o_core_stat_stop_ts),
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

  // Encoder on the row port
  assign row_client_req[ROW_ENC]  = i_enc_row_req;
  assign o_enc_row_ack            = row_client_ack[ROW_ENC];
  assign row_client_slot[ROW_ENC] = i_enc_row_slot;
  assign row_client_pos[ROW_ENC]  = i_enc_row_pos;
  assign o_enc_row_rvalid         = row_client_rvalid[ROW_ENC];

  // Measurement and idle ports have no user here
  logic unused;
  assign unused = ^{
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

endmodule

