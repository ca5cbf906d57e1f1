// Decoder core: scheduler, channel list preparation, the row pipelines, the shared stores and irb_dec.
// irb_sched issues rows to the pipelines and announces first-iteration rows ahead of their issue, so
// irb_prep can start the channel list generators from the sample buffer in time for the fetch. Each
// pipeline reads its posteriors from the posterior store, hands its decisions to irb_dec two cycles
// before its write-back, and writes back unless irb_dec has stopped the context at convergence.
module irb_core
  import irb_pkg::*;
#(
    localparam int unsigned CTX_N = 2,
    localparam int unsigned OUT_W = 128,
    localparam int unsigned ROWS_W = 16,
    localparam int unsigned VT_W = 16,
    localparam int unsigned WEIGHT_W = ROW_W + 1,
    localparam int unsigned CHAN_PARS = COUNT_MAX + 1,
    localparam int unsigned SLOTS = 1 << SLOT_W,
    localparam int unsigned SPAN_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // Job start
    input  logic                  i_start_valid,
    output logic      [CTX_N-1:0] o_start_ready,
    input  ctx_t                  i_start_ctx,
    input  slot_t                 i_start_slot,
    input  mod_e                  i_start_mod,
    input  code_par_t             i_start_par,
    input  iter_t                 i_start_max_iter,
    input  ts_t                   i_start_deadline,
    input  logic      [  COL_W:0] i_start_info,

    // Channel constants of every table slot, from irb_code
    input chan_par_t [SLOTS-1:0][CHAN_PARS-1:0] i_slot_chan,
    input chan_par_t [SLOTS-1:0][MODS-1:1][CHAN_PARS-1:0] i_slot_chan_qam,

    // Samples and hard decisions of the started job are in
    input logic i_go_valid,
    input ctx_t i_go_ctx,

    // The started job failed before its go
    input logic i_abort_valid,
    input ctx_t i_abort_ctx,

    // Sample load, up to SMP_LANES symbols in distinct banks
    input  logic         [SMP_LANES-1:0] i_smp_valid,
    output logic                         o_smp_ready,
    input  ctx_t                         i_smp_ctx,
    input  bank_t        [SMP_LANES-1:0] i_smp_bank,
    input  addr_t        [SMP_LANES-1:0] i_smp_addr,
    input  sym_samples_t [SMP_LANES-1:0] i_smp_data,

    // Channel hard decisions, up to SMP_LANES columns
    input  logic [SMP_LANES-1:0] i_init_valid,
    output logic [    CTX_N-1:0] o_init_ready,
    input  ctx_t                 i_init_ctx,
    input  col_t [SMP_LANES-1:0] i_init_col,
    input  sym_t [SMP_LANES-1:0] i_init_sym,

    // First-iteration span of each table slot
    input logic [SLOTS-1:0][SPAN_W-1:0] i_slot_span,

    // Code table rows for the scheduler
    output logic                  o_tab_req,
    output slot_t                 o_tab_slot,
    output row_idx_t              o_tab_pos,
    input  row_t                  i_tab_row,
    input  col_t     [DC_MAX-1:0] i_tab_cols,

    // Code table rows for the syndrome pass
    output logic                  o_pass_req,
    input  logic                  i_pass_ack,
    output slot_t                 o_pass_slot,
    output row_idx_t              o_pass_pos,
    input  logic                  i_pass_rvalid,
    input  row_t                  i_pass_row,
    input  col_t     [DC_MAX-1:0] i_pass_cols,

    // Packed information symbols
    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [OUT_W-1:0] o_out_data,
    output logic             o_out_last,
    output ctx_t             o_out_ctx,

    // Completion status
    output logic                 o_stat_valid,
    input  logic                 i_stat_ready,
    output ctx_t                 o_stat_ctx,
    output logic                 o_stat_converged,
    output iter_t                o_stat_iter,
    output logic                 o_stat_deadline_cut,
    output logic  [WEIGHT_W-1:0] o_stat_weight,
    output logic  [  ROWS_W-1:0] o_stat_rows,
    output ts_t                  o_stat_start_ts,
    output ts_t                  o_stat_stop_ts,

    // Measurement
    output logic                 o_plan_valid,
    output ctx_t                 o_plan_ctx,
    output iter_t                o_plan_iter,
    output logic     [ VT_W-1:0] o_plan_start,
    output logic     [ VT_W-1:0] o_plan_last_wb,
    output logic                 o_iss_valid,
    output ctx_t                 o_iss_ctx,
    output pipe_t                o_iss_pipe,
    output row_idx_t             o_iss_pos,
    output iter_t                o_iss_iter,
    output logic     [CTX_N-1:0] o_busy,
    output logic                 o_flush
);

  // Ports stay closed in the cycle reset ends
  logic alive_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) alive_r <= 1'b0;
    else alive_r <= 1'b1;
  end

  // Job start. A context's next job can start, decode and be packed while the status of its previous
  // one is owed. Each context keeps the record fields of two jobs, and a third done waits.
  logic [CTX_N-1:0]      sched_start_ready;
  logic                  start_fire;
  logic [CTX_N-1:0][1:0] owed_r;
  logic [CTX_N-1:0]      rec_wr_r;
  logic [CTX_N-1:0]      rec_rd_r;
  logic [CTX_N-1:0]      done_hold;
  logic                  stat_take;
  logic                  done_valid;
  ctx_t                  done_ctx;
  logic                  stat_valid;

  assign stat_take = stat_valid && i_stat_ready;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      done_hold[c] = owed_r[c] == 2'd2 || (owed_r[c] == 2'd1 && done_valid && done_ctx == ctx_t'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r   <= '0;
      rec_wr_r <= '0;
      rec_rd_r <= '0;
    end else begin
      for (int c = 0; c < CTX_N; c++) begin
        logic done_here;
        logic take_here;
        done_here = done_valid && done_ctx == ctx_t'(c);
        take_here = stat_take && o_stat_ctx == ctx_t'(c);
        owed_r[c] <= owed_r[c] + 2'(done_here) - 2'(take_here);
        if (done_here) rec_wr_r[c] <= !rec_wr_r[c];
        if (take_here) rec_rd_r[c] <= !rec_rd_r[c];
      end
    end
  end

  assign o_start_ready = alive_r ? sched_start_ready : '0;
  assign start_fire = i_start_valid && o_start_ready[i_start_ctx];

  // Go: the loaded halves become the job's own, and the scheduler may launch it
  logic                           go_fire;
  slot_t     [CTX_N-1:0]          job_slot_r;
  code_par_t [CTX_N-1:0]          job_par_r;
  logic      [CTX_N-1:0][COL_W:0] job_info_r;
  slot_t                          go_slot;
  code_par_t                      go_par;
  logic      [  COL_W:0]          go_info;

  assign go_fire = i_go_valid && alive_r;

  // A job that failed in its sample stage leaves the scheduler without a record. Its loaded halves are
  // never swapped in, so the next job's loads simply overwrite them.
  logic [CTX_N-1:0] abort;

  always_comb begin
    abort = '0;
    if (i_abort_valid && alive_r) abort[i_abort_ctx] = 1'b1;
  end

  mod_e [CTX_N-1:0] job_mod_r;

  always_ff @(posedge i_clk) begin
    if (start_fire) begin
      job_slot_r[i_start_ctx] <= i_start_slot;
      job_mod_r[i_start_ctx]  <= i_start_mod;
      job_par_r[i_start_ctx]  <= i_start_par;
      job_info_r[i_start_ctx] <= i_start_info;
    end
  end

  // Go may come in the cycle of its start
  always_comb begin
    if (start_fire && i_start_ctx == i_go_ctx) begin
      go_slot = i_start_slot;
      go_par  = i_start_par;
      go_info = i_start_info;
    end else begin
      go_slot = job_slot_r[i_go_ctx];
      go_par  = job_par_r[i_go_ctx];
      go_info = job_info_r[i_go_ctx];
    end
  end

  // Pipeline constants of the launched job. Field and largest row weight set the pipelines' stage
  // timing, so they are reset and change only at a launch.
  logic                launch_valid;
  ctx_t                launch_ctx;
  field_e              pipe_field_r;
  dc_t                 pipe_dc_max_r;
  offset_t [CTX_N-1:0] ctx_offset;
  scale_t  [CTX_N-1:0] ctx_scale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_field_r  <= FIELD_GF64;
      pipe_dc_max_r <= dc_t'(DC_MIN);
    end else if (launch_valid) begin
      pipe_field_r  <= job_par_r[launch_ctx].field;
      pipe_dc_max_r <= job_par_r[launch_ctx].dc_max;
    end
  end

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      ctx_offset[c] = job_par_r[c].offset;
      ctx_scale[c]  = job_par_r[c].scale;
    end
  end

  // Scheduler
  logic                  prep_valid;
  pipe_t                 prep_pipe;
  ctx_t                  prep_ctx;
  row_t                  prep_row;
  col_t     [DC_MAX-1:0] prep_cols;
  row_idx_t              prep_pos;
  logic                  iss_valid;
  pipe_t                 iss_pipe;
  ctx_t                  iss_ctx;
  row_t                  iss_row;
  col_t     [DC_MAX-1:0] iss_cols;
  row_idx_t              iss_pos;
  prow_t                 iss_slot;
  iter_t                 iss_iter;
  logic                  iss_first_iter;
  logic     [DC_MAX-1:0] iss_first_touch;
  logic     [ PIPES-1:0] wb_valid;
  ctx_t     [ PIPES-1:0] wb_ctx;
  row_t     [ PIPES-1:0] wb_row;
  logic                  conv_valid;
  ctx_t                  conv_ctx;
  iter_t                 done_iter;
  logic                  done_converged;
  logic                  done_deadline_cut;
  logic     [ROWS_W-1:0] done_rows;
  logic     [ROWS_W-1:0] done_discarded;
  logic     [ CTX_N-1:0] busy;
  logic                  sched_flush;
  logic     [ CTX_N-1:0] sched_stop;

  irb_sched #(
      .CTX_N (CTX_N),
      .ROWS_W(ROWS_W),
      .VT_W  (VT_W)
  ) u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_now              (i_now),
      .i_start_valid      (start_fire),
      .o_start_ready      (sched_start_ready),
      .i_start_ctx        (i_start_ctx),
      .i_start_slot       (i_start_slot),
      .i_start_par        (i_start_par),
      .i_start_max_iter   (i_start_max_iter),
      .i_start_deadline   (i_start_deadline),
      .i_start_offset     ('0),
      .i_go_valid         (go_fire),
      .i_go_ctx           (i_go_ctx),
      .i_abort            (abort),
      .i_slot_span        (i_slot_span),
      .o_tab_req          (o_tab_req),
      .o_tab_slot         (o_tab_slot),
      .o_tab_pos          (o_tab_pos),
      .i_tab_row          (i_tab_row),
      .i_tab_cols         (i_tab_cols),
      .o_launch_valid     (launch_valid),
      .o_launch_ctx       (launch_ctx),
      .o_prep_valid       (prep_valid),
      .o_prep_pipe        (prep_pipe),
      .o_prep_ctx         (prep_ctx),
      .o_prep_row         (prep_row),
      .o_prep_cols        (prep_cols),
      .o_prep_pos         (prep_pos),
      .o_flush            (sched_flush),
      .o_iss_valid        (iss_valid),
      .o_iss_pipe         (iss_pipe),
      .o_iss_ctx          (iss_ctx),
      .o_iss_row          (iss_row),
      .o_iss_cols         (iss_cols),
      .o_iss_pos          (iss_pos),
      .o_iss_slot         (iss_slot),
      .o_iss_iter         (iss_iter),
      .o_iss_first_iter   (iss_first_iter),
      .o_iss_first_touch  (iss_first_touch),
      .i_wb_valid         (wb_valid),
      .i_wb_ctx           (wb_ctx),
      .i_wb_row           (wb_row),
      .i_conv_valid       (conv_valid),
      .i_conv_ctx         (conv_ctx),
      .o_stop             (sched_stop),
      .i_done_hold        (done_hold),
      .o_done_valid       (done_valid),
      .o_done_ctx         (done_ctx),
      .o_done_iter        (done_iter),
      .o_done_converged   (done_converged),
      .o_done_deadline_cut(done_deadline_cut),
      .o_done_rows        (done_rows),
      .o_done_discarded   (done_discarded),
      .o_busy             (busy),
      .o_plan_valid       (o_plan_valid),
      .o_plan_ctx         (o_plan_ctx),
      .o_plan_iter        (o_plan_iter),
      .o_plan_start       (o_plan_start),
      .o_plan_last_wb     (o_plan_last_wb)
  );

  assign o_iss_valid = iss_valid;
  assign o_iss_ctx   = iss_ctx;
  assign o_iss_pipe  = iss_pipe;
  assign o_iss_pos   = iss_pos;
  assign o_iss_iter  = iss_iter;
  assign o_busy      = busy;

  // Flush fan-out. Every unit takes its flush from a register of its own, all in the same cycle.
  logic             flush_prep_r;
  logic             flush_dec_r;
  logic [PIPES-1:0] flush_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_prep_r <= 1'b0;
      flush_dec_r  <= 1'b0;
      flush_pipe_r <= '0;
    end else begin
      flush_prep_r <= sched_flush;
      flush_dec_r  <= sched_flush;
      flush_pipe_r <= {PIPES{sched_flush}};
    end
  end

  assign o_flush = flush_dec_r;

  // Sample buffer and channel list preparation
  logic                                  smp_rd_valid;
  ctx_t                                  smp_rd_ctx;
  row_t                                  smp_rd_row;
  logic                                  smp_out_valid;
  sym_samples_t [DC_MAX-1:0]             smp_out_samples;
  logic                                  smp_load_ready;
  logic         [ PIPES-1:0]             chan_start;
  sym_samples_t [ PIPES-1:0][DC_MAX-1:0] chan_samples;
  chan_par_t    [ PIPES-1:0][DC_MAX-1:0] chan_par;
  mod_e         [ PIPES-1:0]             chan_mod;

  irb_smp_store u_smp_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_swap_valid(go_fire),
      .i_swap_ctx  (i_go_ctx),
      .i_load_valid(alive_r ? i_smp_valid : '0),
      .o_load_ready(smp_load_ready),
      .i_load_ctx  (i_smp_ctx),
      .i_load_bank (i_smp_bank),
      .i_load_addr (i_smp_addr),
      .i_load_data (i_smp_data),
      .i_rd_valid  (smp_rd_valid),
      .i_rd_ctx    (smp_rd_ctx),
      .i_rd_row    (smp_rd_row),
      .o_rd_valid  (smp_out_valid),
      .o_rd_samples(smp_out_samples)
  );

  assign o_smp_ready = alive_r && smp_load_ready;

  // Channel constants of the launch context's slot and modulation, picked every cycle and written to
  // irb_prep in the cycle after a launch. The launch's first prepare event comes in that cycle too,
  // and its samples are looked up four cycles later.
  typedef chan_par_t [CHAN_PARS-1:0] chan_set_t;

  function automatic chan_set_t slot_chan(input slot_t slot, input mod_e mod);
    case (mod)
      MOD_QAM16: return i_slot_chan_qam[slot][MOD_QAM16];
      MOD_QAM64: return i_slot_chan_qam[slot][MOD_QAM64];
      default:   return i_slot_chan[slot];
    endcase
  endfunction

  chan_set_t pick_chan;
  chan_set_t pick_chan_r;
  logic      pick_valid_r;
  ctx_t      pick_ctx_r;

  assign pick_chan = slot_chan(job_slot_r[launch_ctx], job_mod_r[launch_ctx]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pick_valid_r <= 1'b0;
    else pick_valid_r <= launch_valid;
  end

  always_ff @(posedge i_clk) begin
    pick_ctx_r  <= launch_ctx;
    pick_chan_r <= pick_chan;
  end

  irb_prep u_prep (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush_prep_r),
      .i_start_valid   (launch_valid),
      .i_start_ctx     (launch_ctx),
      .i_start_field   (job_par_r[launch_ctx].field),
      .i_start_mod     (job_mod_r[launch_ctx]),
      .i_chan_valid    (pick_valid_r),
      .i_chan_ctx      (pick_ctx_r),
      .i_chan          (pick_chan_r),
      .i_prep_valid    (prep_valid),
      .i_prep_pipe     (prep_pipe),
      .i_prep_ctx      (prep_ctx),
      .i_prep_row      (prep_row),
      .o_smp_rd_valid  (smp_rd_valid),
      .o_smp_rd_ctx    (smp_rd_ctx),
      .o_smp_rd_row    (smp_rd_row),
      .i_smp_rd_valid  (smp_out_valid),
      .i_smp_rd_samples(smp_out_samples),
      .o_pipe_valid    (chan_start),
      .o_samples       (chan_samples),
      .o_par           (chan_par),
      .o_mod           (chan_mod)
  );

  // Row pipelines
  list_t [DC_MAX-1:0]             fetch_post;
  logic  [ CTX_N-1:0]             discard;

  logic  [ PIPES-1:0]             dec_valid;
  ctx_t  [ PIPES-1:0]             dec_ctx;
  row_t  [ PIPES-1:0]             dec_row;
  col_t  [ PIPES-1:0][DC_MAX-1:0] dec_cols;
  sym_t  [ PIPES-1:0][DC_MAX-1:0] dec_sym;
  sym_t  [ PIPES-1:0][DC_MAX-1:0] dec_old;
  list_t [ PIPES-1:0][DC_MAX-1:0] wb_post;
  logic  [ PIPES-1:0]             wb_drop;
  logic  [ PIPES-1:0]             wb_keep;

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    assign wb_drop[p] = discard[wb_ctx[p]];
    assign wb_keep[p] = wb_valid[p] && !wb_drop[p];

    irb_pipe u_pipe (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_field            (pipe_field_r),
        .i_dc_max           (pipe_dc_max_r),
        .i_offset           (ctx_offset),
        .i_scale            (ctx_scale),
        .i_issue_valid      (iss_valid && iss_pipe == pipe_t'(p)),
        .i_issue_ctx        (iss_ctx),
        .i_issue_row        (iss_row),
        .i_issue_cols       (iss_cols),
        .i_issue_slot       (iss_slot),
        .i_issue_first_iter (iss_first_iter),
        .i_issue_first_touch(iss_first_touch),
        .i_ann_valid        (prep_valid && prep_pipe == pipe_t'(p)),
        .i_ann_ctx          (prep_ctx),
        .i_flush            (flush_pipe_r[p]),
        .i_prep_valid       (chan_start[p]),
        .i_prep_samples     (chan_samples[p]),
        .i_prep_par         (chan_par[p]),
        .i_prep_mod         (chan_mod[p]),
        .i_post             (fetch_post),
        .o_dec_valid        (dec_valid[p]),
        .o_dec_ctx          (dec_ctx[p]),
        .o_dec_row          (dec_row[p]),
        .o_dec_cols         (dec_cols[p]),
        .o_dec_sym          (dec_sym[p]),
        .o_dec_old          (dec_old[p]),
        .o_wb_valid         (wb_valid[p]),
        .o_wb_ctx           (wb_ctx[p]),
        .o_wb_row           (wb_row[p]),
        .o_wb_post          (wb_post[p]),
        .i_wb_drop          (wb_drop[p])
    );
  end

  // Posterior store
  irb_post_store u_post_store (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_iss_valid(iss_valid),
      .i_iss_ctx  (iss_ctx),
      .i_iss_row  (iss_row),
      .o_post     (fetch_post),
      .i_wb_valid (wb_keep),
      .i_wb_ctx   (wb_ctx),
      .i_wb_row   (wb_row),
      .i_wb_post  (wb_post)
  );

  // Decisions, stop rule and output
  logic [SMP_LANES-1:0] init_write;
  logic [    CTX_N-1:0] dec_init_ready;
  logic                 out_valid;

  assign init_write = o_init_ready[i_init_ctx] ? i_init_valid : '0;

  irb_dec #(
      .INIT_LANES(SMP_LANES)
  ) u_dec (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (flush_dec_r),
      .o_init_ready       (dec_init_ready),
      .i_init_valid       (init_write),
      .i_init_ctx         (i_init_ctx),
      .i_init_col         (i_init_col),
      .i_init_dec         (i_init_sym),
      .i_start_valid      (go_fire),
      .i_start_ctx        (i_go_ctx),
      .i_start_slot       (go_slot),
      .i_start_par        (go_par),
      .i_start_info       (go_info),
      .i_row_valid        (dec_valid),
      .i_row_ctx          (dec_ctx),
      .i_row_row          (dec_row),
      .i_row_cols         (dec_cols),
      .i_row_dec          (dec_sym),
      .i_row_old          (dec_old),
      .o_discard          (discard),
      .o_conv_valid       (conv_valid),
      .o_conv_ctx         (conv_ctx),
      .i_done_valid       (done_valid),
      .i_done_ctx         (done_ctx),
      .i_done_iter        (done_iter),
      .i_done_deadline_cut(done_deadline_cut),
      .o_tab_req          (o_pass_req),
      .i_tab_ack          (i_pass_ack),
      .o_tab_slot         (o_pass_slot),
      .o_tab_pos          (o_pass_pos),
      .i_tab_rvalid       (i_pass_rvalid),
      .i_tab_row          (i_pass_row),
      .i_tab_cols         (i_pass_cols),
      .o_out_valid        (out_valid),
      .i_out_ready        (i_out_ready),
      .o_out_data         (o_out_data),
      .o_out_last         (o_out_last),
      .o_out_ctx          (o_out_ctx),
      .o_stat_valid       (stat_valid),
      .i_stat_ready       (i_stat_ready),
      .o_stat_ctx         (o_stat_ctx),
      .o_stat_converged   (o_stat_converged),
      .o_stat_iter        (o_stat_iter),
      .o_stat_deadline_cut(o_stat_deadline_cut),
      .o_stat_weight      (o_stat_weight)
  );

  // A hard decision in the cycle of its context's go would land in the half that go hands to the job,
  // so it waits a cycle and then goes to the next job's half
  logic [CTX_N-1:0] init_block;

  always_comb begin
    init_block = '0;
    if (go_fire) init_block[i_go_ctx] = 1'b1;
  end

  assign o_init_ready = alive_r ? dec_init_ready & ~init_block : '0;
  assign o_out_valid  = out_valid;
  assign o_stat_valid = stat_valid;

  // Rows kept, held per context until the status leaves
  logic [CTX_N-1:0][1:0][ROWS_W-1:0] rows_r;

  always_ff @(posedge i_clk) begin
    if (done_valid) rows_r[done_ctx][rec_wr_r[done_ctx]] <= done_rows;
  end

  assign o_stat_rows = rows_r[o_stat_ctx][rec_rd_r[o_stat_ctx]];

  // Record timestamps: the first issue and the last kept write-back of each context's job, or its
  // stop when it issued nothing. A job's first row can be dropped by a flush and issued again, and
  // the job started at its first issue.

  logic                  first_issue;
  logic [CTX_N-1:0]      first_seen_r;
  logic [CTX_N-1:0]      wb_keep_ctx;
  ts_t  [CTX_N-1:0]      first_issue_ts_r;
  ts_t  [CTX_N-1:0]      last_keep_ts_r;
  ts_t  [CTX_N-1:0][1:0] start_ts_r;
  ts_t  [CTX_N-1:0][1:0] stop_ts_r;
  ts_t  [CTX_N-1:0]      cut_ts_r;

  assign first_issue = iss_valid && iss_iter == iter_t'(1) && iss_pos == '0 && !first_seen_r[iss_ctx];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (!i_rst_n || (start_fire && i_start_ctx == ctx_t'(c))) first_seen_r[c] <= 1'b0;
      else if (first_issue && iss_ctx == ctx_t'(c)) first_seen_r[c] <= 1'b1;
    end
  end

  always_comb begin
    wb_keep_ctx = '0;
    for (int p = 0; p < PIPES; p++) begin
      if (wb_keep[p]) wb_keep_ctx[wb_ctx[p]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_issue) first_issue_ts_r[iss_ctx] <= i_now;
    for (int c = 0; c < CTX_N; c++) begin
      if (wb_keep_ctx[c]) last_keep_ts_r[c] <= i_now;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (sched_stop[c]) cut_ts_r[c] <= i_now;
    end
    if (done_valid) begin
      if (done_iter == '0) begin
        start_ts_r[done_ctx][rec_wr_r[done_ctx]] <= cut_ts_r[done_ctx];
        stop_ts_r[done_ctx][rec_wr_r[done_ctx]]  <= cut_ts_r[done_ctx];
      end else begin
        start_ts_r[done_ctx][rec_wr_r[done_ctx]] <= first_issue_ts_r[done_ctx];
        stop_ts_r[done_ctx][rec_wr_r[done_ctx]]  <= last_keep_ts_r[done_ctx];
      end
    end
  end

  assign o_stat_start_ts = start_ts_r[o_stat_ctx][rec_rd_r[o_stat_ctx]];
  assign o_stat_stop_ts  = stop_ts_r[o_stat_ctx][rec_rd_r[o_stat_ctx]];

  // The converged flag and the discarded count are irb_dec's and the testbench's business
  logic unused_sched;
  assign unused_sched = ^{done_converged, done_discarded, prep_cols, prep_pos};

`ifndef SYNTHESIS
  // Handshakes hold until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stat_valid && !i_stat_ready |=> o_stat_valid && $stable(
      o_stat_ctx
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_data
  ) && $stable(
      o_out_last
  ));

  // At most two records of a context are owed
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid |-> owed_r[done_ctx] != 2'd2);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stat_valid |-> owed_r[o_stat_ctx] != '0);

  // Decisions come two cycles ahead of the write-back, one pipeline at a time. A flush in the cycle
  // of the decisions or the one after drops the row before its write-back.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(dec_valid));
  for (genvar p = 0; p < PIPES; p++) begin : g_pipe_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dec_valid[p] && !flush_dec_r && !sched_flush |-> ##WRITE_LAT wb_valid[p]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dec_valid[p] && (flush_dec_r || sched_flush) |-> ##WRITE_LAT !wb_valid[p]);
  end

  // No hard decision is taken in the cycle of its context's go
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go_fire |-> !(|init_write && i_init_ctx == i_go_ctx));

  // Nothing leaves while reset is low or in its first cycle after
  assert property (@(posedge i_clk) !alive_r |-> o_start_ready == '0 && !o_smp_ready);

  // Every generator start carries, on each lane, the constants of its count from the table slot and
  // the modulation of the context that announced the row. A pipeline's next announcement comes T_row
  // after the last, so the context of its start is that of its last announcement.
  ctx_t [PIPES-1:0] announced_ctx_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PIPES; p++) begin
      if (prep_valid && prep_pipe == pipe_t'(p)) announced_ctx_r[p] <= prep_ctx;
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_prep_checks
    mod_e                   start_mod;
    chan_set_t              start_set;
    chan_par_t [DC_MAX-1:0] start_par;

    assign start_mod = job_mod_r[announced_ctx_r[p]];
    assign start_set = slot_chan(job_slot_r[announced_ctx_r[p]], start_mod);

    always_comb begin
      for (int l = 0; l < DC_MAX; l++) start_par[l] = start_set[chan_samples[p][l].count];
    end

    a_prep_par :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chan_start[p] |-> chan_par[p] == start_par && chan_mod[p] == start_mod);
  end
`endif

endmodule
