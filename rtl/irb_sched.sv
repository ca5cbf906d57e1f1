// Row scheduler of the decoder
// Each context keeps its own job, next row, busy bits and planner, and one issuer works for the active
// context. The issuer walks the table's row order and issues each row to pipeline (pos + o) mod P in the
// first cycle its pipeline is T_row past its last issue and none of its columns is busy. A ready urgent
// job makes the issuer leave the bulk job, and a flush then drops the bulk rows in flight so the urgent
// job starts on empty pipelines; the bulk job later resumes at the oldest row it lost.
module irb_sched
  import irb_pkg::*;
  import irb_sched_pkg::*;
#(
    parameter int unsigned CTX_N = 2,
    parameter int unsigned ROWS_W = 16,
    parameter int unsigned VT_W = 16,
    parameter int unsigned SPAN_W = 16,
    parameter int unsigned SLOTS = 1 << SLOT_W,
    parameter int unsigned T_ROW_GF64 = t_row_of(FIELD_GF64),
    parameter int unsigned T_ROW_GF256 = t_row_of(FIELD_GF256),
    parameter int unsigned START_LAT_GF64 = start_lat_of(FIELD_GF64),
    parameter int unsigned START_LAT_GF256 = start_lat_of(FIELD_GF256),
    parameter int unsigned L_ROW_GF64 = l_row_of(FIELD_GF64, DC_MIN),
    parameter int unsigned L_ROW_GF256 = l_row_of(FIELD_GF256, DC_MIN),
    parameter int unsigned L_ROW_STEP = ECN_LAG,
    parameter int unsigned BODY_DEPTH = 2 * PIPES + 4,
    parameter int unsigned GEN_W = 7,
    // A pipeline holds at most ceil(L_row / T_row) rows, at the widest field and largest row weight
    parameter int unsigned FLIGHT_DEPTH    = PIPES * (GF256_EN ?
        (L_ROW_GF256 + L_ROW_STEP * (DC_MAX - DC_MIN) + T_ROW_GF256 - 1) / T_ROW_GF256 :
        (L_ROW_GF64 + L_ROW_STEP * (DC_MAX - DC_MIN) + T_ROW_GF64 - 1) / T_ROW_GF64)
) (
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // Job start
    input  logic                  i_start_valid,
    output logic      [CTX_N-1:0] o_start_ready,
    input  ctx_t                  i_start_ctx,
    input  slot_t                 i_start_slot,
    input  code_par_t             i_start_par,
    input  iter_t                 i_start_max_iter,
    input  ts_t                   i_start_deadline,
    input  pipe_t                 i_start_offset,

    // Go of a started job, a one-cycle pulse
    input logic i_go_valid,
    input ctx_t i_go_ctx,

    // Release of a started job before its go, without a done record
    input logic [CTX_N-1:0] i_abort,

    // First-iteration span of each table slot
    input logic [SLOTS-1:0][SPAN_W-1:0] i_slot_span,

    // Code table rows
    output logic                  o_tab_req,
    output slot_t                 o_tab_slot,
    output row_idx_t              o_tab_pos,
    input  row_t                  i_tab_row,
    input  col_t     [DC_MAX-1:0] i_tab_cols,

    // Launch of the active context, one cycle ahead of its first announcement
    output logic o_launch_valid,
    output ctx_t o_launch_ctx,

    // Channel list preparation
    output logic                  o_prep_valid,
    output pipe_t                 o_prep_pipe,
    output ctx_t                  o_prep_ctx,
    output row_t                  o_prep_row,
    output col_t     [DC_MAX-1:0] o_prep_cols,
    output row_idx_t              o_prep_pos,

    // Flush, one cycle ahead of the flush cycle
    output logic o_flush,

    // Issue
    output logic                  o_iss_valid,
    output pipe_t                 o_iss_pipe,
    output ctx_t                  o_iss_ctx,
    output row_t                  o_iss_row,
    output col_t     [DC_MAX-1:0] o_iss_cols,
    output row_idx_t              o_iss_pos,
    output prow_t                 o_iss_slot,
    output iter_t                 o_iss_iter,
    output logic                  o_iss_first_iter,
    output logic     [DC_MAX-1:0] o_iss_first_touch,

    // Write-back
    input logic [PIPES-1:0] i_wb_valid,
    input ctx_t [PIPES-1:0] i_wb_ctx,
    input row_t [PIPES-1:0] i_wb_row,

    // Convergence
    input logic i_conv_valid,
    input ctx_t i_conv_ctx,

    // Stop of each context's job, and its done, held per context while the previous status of that context is owed
    output logic  [ CTX_N-1:0] o_stop,
    input  logic  [ CTX_N-1:0] i_done_hold,
    output logic               o_done_valid,
    output ctx_t               o_done_ctx,
    output iter_t              o_done_iter,
    output logic               o_done_converged,
    output logic               o_done_deadline_cut,
    output logic  [ROWS_W-1:0] o_done_rows,
    output logic  [ROWS_W-1:0] o_done_discarded,
    output logic  [ CTX_N-1:0] o_busy,

    // Plans
    output logic             o_plan_valid,
    output ctx_t             o_plan_ctx,
    output iter_t            o_plan_iter,
    output logic  [VT_W-1:0] o_plan_start,
    output logic  [VT_W-1:0] o_plan_last_wb
);

  localparam int unsigned BODY_PTR_W = $clog2(BODY_DEPTH);
  localparam int unsigned BODY_CNT_W = $clog2(BODY_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_DEPTH + 1) + 1;
  localparam int unsigned TROW_CNT_W = 5;
  localparam int unsigned URGENT = 1;

  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [VT_W-1:0] vt_t;

  // Issuer
  iss_state_e                         state_r;
  ctx_t                               act_r;
  job_t                               act_job;
  pipe_t                              act_offset;

  // Context state
  job_t       [CTX_N-1:0]             job;
  pipe_t      [CTX_N-1:0]             offset;
  logic       [CTX_N-1:0]             launched;
  logic       [CTX_N-1:0]             fresh;
  row_idx_t   [CTX_N-1:0]             next_pos;
  iter_t      [CTX_N-1:0]             next_iter;
  col_mask_t  [CTX_N-1:0]             busy;
  col_mask_t  [CTX_N-1:0]             touched;
  flight_t    [CTX_N-1:0]             flight;
  logic       [CTX_N-1:0]             flight_left;
  logic       [CTX_N-1:0]             present;
  logic       [CTX_N-1:0]             ready;
  logic       [CTX_N-1:0]             ended;
  logic       [CTX_N-1:0]             stop;
  logic       [CTX_N-1:0]             stop_idle;
  logic       [CTX_N-1:0]             stop_conv;
  logic       [CTX_N-1:0]             stop_cut;
  logic       [CTX_N-1:0]             replan;
  logic       [CTX_N-1:0]             done_pend;
  logic       [CTX_N-1:0]             converged;
  logic       [CTX_N-1:0]             cut;
  iter_t      [CTX_N-1:0]             iters;
  logic       [CTX_N-1:0][ROWS_W-1:0] rows;
  logic       [CTX_N-1:0][ROWS_W-1:0] discarded;

  logic                               start_fire;
  logic       [CTX_N-1:0]             avail;
  logic                               preempt;
  logic                               leave;
  logic                               choose;
  ctx_t                               choose_ctx;
  logic                               launch_go;
  logic                               issue;
  logic                               first_issue;
  logic                               end_cut;

  assign act_job    = job[act_r];
  assign act_offset = offset[act_r];

  assign start_fire = i_start_valid && o_start_ready[i_start_ctx];
  assign o_start_ready = ~present;

  // Go, held from the cycle after the pulse until the context's next start. The go register sits here
  // rather than in irb_core because the go reaches the issue, the leave and the launch output late in
  // the cycle, and from an input port that path would have only 40 % of the period.
  logic [CTX_N-1:0] go_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_r <= '0;
    end else begin
      for (int c = 0; c < CTX_N; c++) begin
        if (i_go_valid && i_go_ctx == ctx_t'(c)) go_r[c] <= 1'b1;
        else if (start_fire && i_start_ctx == ctx_t'(c)) go_r[c] <= 1'b0;
      end
    end
  end

  // Issuer choice. A leave chooses the next context in the same cycle. An urgent job that stops at its
  // go has nothing to issue, so it does not preempt.
  assign avail = ready & ~stop;
  assign preempt = act_r != ctx_t'(URGENT) && avail[URGENT];
  assign leave = state_r != ISS_IDLE && (stop[act_r] || preempt);
  assign choose_ctx = avail[URGENT] ? ctx_t'(URGENT) : ctx_t'(0);
  assign choose = (state_r == ISS_IDLE || leave) && avail[choose_ctx];

  // The leave of a waiting context. Nothing issues in the wait state, so the stops are those of a
  // cycle without an issue, and the launch output does not wait for the issue logic.
  logic leave_wait;

  assign leave_wait = stop_idle[act_r] ||
      (act_r != ctx_t'(URGENT) && ready[URGENT] && !stop_idle[URGENT]);

  // Convergence. irb_dec reports it in the cycle after the converging write-back, and we register it
  // once more, so that its stop and the leave after it reach no output of the unit in that cycle.
  logic conv_valid_r;
  ctx_t conv_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) conv_valid_r <= 1'b0;
    else conv_valid_r <= i_conv_valid;
  end

  always_ff @(posedge i_clk) begin
    conv_ctx_r <= i_conv_ctx;
  end

  // Flush: decided in d, o_flush in d + 1, and every unit sees it in the flush cycle f = d + 2
  logic flush_go;
  logic flush_req;
  logic flush_d1_r;
  logic flush_f_r;
  logic flush_f1_r;
  logic flush_block;
  ctx_t flush_ctx;
  ctx_t flush_ctx_d1_r;
  ctx_t flush_ctx_f_r;

  assign flush_go  = leave && preempt && (state_r == ISS_LAUNCH || state_r == ISS_RUN);
  assign flush_req = flush_go || (stop_conv & flight_left) != '0;
  assign flush_ctx = flush_go ? act_r : ctx_t'((stop_conv & flight_left) == CTX_N'(1 << URGENT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_d1_r <= 1'b0;
      flush_f_r  <= 1'b0;
      flush_f1_r <= 1'b0;
    end else begin
      flush_d1_r <= flush_req && !flush_d1_r && !flush_f_r;
      flush_f_r  <= flush_d1_r;
      flush_f1_r <= flush_f_r;
    end
  end

  // The job whose rows the flush drops, which alone plans again
  always_ff @(posedge i_clk) begin
    flush_ctx_d1_r <= flush_ctx;
    flush_ctx_f_r  <= flush_ctx_d1_r;
  end

  assign o_flush = flush_d1_r;
  assign flush_block = flush_d1_r || flush_f_r || flush_f1_r;

  // Table port and row queue
  logic                         head_valid;
  queued_row_t                  head;
  col_mask_t                    head_mask;
  pipe_t                        head_pipe;
  logic        [BODY_CNT_W-1:0] body_cnt;
  logic        [  BODY_CNT_W:0] pending;
  logic        [BODY_PTR_W-1:0] peek_idx;
  queued_row_t                  peek;
  logic                         plan_first;
  logic        [     CTX_N-1:0] plan_req;
  row_idx_t    [     CTX_N-1:0] plan_req_pos;
  logic        [     CTX_N-1:0] plan_gnt;
  slot_t       [     CTX_N-1:0] plan_slot;

  // Plans
  logic        [     CTX_N-1:0] plan_ready;
  logic        [     CTX_N-1:0] plan_have;
  iter_t       [     CTX_N-1:0] plan_iter;
  vt_t         [     CTX_N-1:0] plan_start;
  logic        [     CTX_N-1:0] launch_ready;
  logic        [     CTX_N-1:0] launch_have;
  logic        [     CTX_N-1:0] bound_ready;
  logic        [     CTX_N-1:0] launch_fits;
  logic                         fits;
  logic        [     CTX_N-1:0] late_span;
  logic        [     CTX_N-1:0] late_row;
  logic        [     CTX_N-1:0] new_plan_valid;
  iter_t       [     CTX_N-1:0] new_plan_iter;
  vt_t         [     CTX_N-1:0] new_plan_last_wb;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) plan_slot[c] = job[c].slot;
  end

  assign plan_first = state_r == ISS_WAIT && plan_req[act_r] && !launch_have[act_r] &&
      !(bound_ready[act_r] && launch_fits[act_r]);

  irb_sched_fetch #(
      .CTX_N     (CTX_N),
      .BODY_DEPTH(BODY_DEPTH)
  ) u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_active      (state_r != ISS_IDLE),
      .i_choose      (choose),
      .i_choose_pos  (next_pos[choose_ctx]),
      .i_choose_iter (next_iter[choose_ctx]),
      .i_choose_done (next_iter[choose_ctx] > job[choose_ctx].max_iter),
      .i_leave       (leave),
      .i_issue       (issue),
      .i_plan_first  (plan_first),
      .i_act         (act_r),
      .i_act_slot    (act_job.slot),
      .i_act_m       (act_job.m),
      .i_act_max_iter(act_job.max_iter),
      .i_plan_req    (plan_req),
      .i_plan_req_pos(plan_req_pos),
      .i_plan_slot   (plan_slot),
      .o_plan_gnt    (plan_gnt),
      .o_tab_req     (o_tab_req),
      .o_tab_slot    (o_tab_slot),
      .o_tab_pos     (o_tab_pos),
      .i_tab_row     (i_tab_row),
      .i_tab_cols    (i_tab_cols),
      .o_head_valid  (head_valid),
      .o_head        (head),
      .o_head_mask   (head_mask),
      .o_body_cnt    (body_cnt),
      .o_pending     (pending),
      .i_peek        (peek_idx),
      .o_peek        (peek)
  );

  assign head_pipe = pipe_of(pipe_t'(head.pos), act_offset);

  logic [CTX_N-1:0] running;
  logic [CTX_N-1:0] first_issue_ctx;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      running[c] = state_r == ISS_RUN && act_r == ctx_t'(c);
      first_issue_ctx[c] = first_issue && act_r == ctx_t'(c);
    end
  end

  irb_sched_plan #(
      .CTX_N          (CTX_N),
      .VT_W           (VT_W),
      .SPAN_W         (SPAN_W),
      .SLOTS          (SLOTS),
      .START_LAT_GF64 (START_LAT_GF64),
      .START_LAT_GF256(START_LAT_GF256)
  ) u_plan (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (i_now),
      .i_start_deadline(i_start_deadline),
      .i_start_slot    (i_start_slot),
      .i_start_field   (i_start_par.field),
      .i_start         (start_fire ? CTX_N'(1) << i_start_ctx : '0),
      .i_replan        (replan),
      .i_clear         (stop | i_abort),
      .i_job           (job),
      .i_next_pos      (next_pos),
      .i_next_iter     (next_iter),
      .i_iters         (iters),
      .i_running       (running),
      .i_launched      (launched),
      .i_first_issue   (first_issue_ctx),
      .i_act           (act_r),
      .i_slot_span     (i_slot_span),
      .o_req           (plan_req),
      .o_req_pos       (plan_req_pos),
      .i_gnt           (plan_gnt),
      .i_tab_row       (i_tab_row),
      .o_plan_ready    (plan_ready),
      .o_plan_have     (plan_have),
      .o_plan_iter     (plan_iter),
      .o_plan_start    (plan_start),
      .o_launch_ready  (launch_ready),
      .o_launch_have   (launch_have),
      .o_bound_ready   (bound_ready),
      .o_launch_fits   (launch_fits),
      .o_fits          (fits),
      .o_late_span     (late_span),
      .o_late_row      (late_row),
      .o_new_valid     (new_plan_valid),
      .o_new_iter      (new_plan_iter),
      .o_new_last_wb   (new_plan_last_wb),
      .o_plan_valid    (o_plan_valid),
      .o_plan_ctx      (o_plan_ctx),
      .o_plan_iter_out (o_plan_iter),
      .o_plan_start_out(o_plan_start),
      .o_plan_last_wb  (o_plan_last_wb)
  );

  // Announcements
  logic            gens_free;
  pipe_t           launch_offset;
  logic  [ROW_W:0] launch_rows;
  logic  [ROW_W:0] launch_queued;
  logic            launch_done;

  irb_sched_ann #(
      .BODY_DEPTH(BODY_DEPTH),
      .GEN_W     (GEN_W)
  ) u_ann (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state           (state_r),
      .i_act             (act_r),
      .i_act_m           (act_job.m),
      .i_act_t_row       (act_job.t_row),
      .i_act_start_lat   (act_job.start_lat),
      .i_act_start_offset(act_job.offset),
      .i_act_offset      (act_offset),
      .i_act_launched    (launched[act_r]),
      .i_act_next_pos    (next_pos[act_r]),
      .i_act_next_iter   (next_iter[act_r]),
      .i_leave           (leave),
      .i_flush           (flush_f_r),
      .i_issue           (issue),
      .i_head            (head),
      .i_head_pipe       (head_pipe),
      .i_body_cnt        (body_cnt),
      .o_peek            (peek_idx),
      .i_peek            (peek),
      .o_gens_free       (gens_free),
      .o_launch_offset   (launch_offset),
      .o_launch_rows     (launch_rows),
      .o_launch_done     (launch_done),
      .o_prep_valid      (o_prep_valid),
      .o_prep_pipe       (o_prep_pipe),
      .o_prep_ctx        (o_prep_ctx),
      .o_prep_row        (o_prep_row),
      .o_prep_cols       (o_prep_cols),
      .o_prep_pos        (o_prep_pos)
  );

  // A resumed job in mid-iteration also waits for the plan of its next iteration, because the rest of
  // its launch iteration may be too short for its planner to catch up
  logic next_plan_ok;

  assign next_plan_ok = !launched[act_r] || next_pos[act_r] == '0 ||
      next_iter[act_r] >= act_job.max_iter ||
      (plan_ready[act_r] && plan_iter[act_r] > next_iter[act_r]);

  // Launch. Only P rows need to be queued or on their way from the table, because a row whose read
  // is in flight reaches the queue before its announcement, the issuer's reads go first from here on,
  // and the rows after them are announced T_row later.
  logic launch_ok;

  assign launch_queued = (launch_rows < (ROW_W + 1)'(PIPES)) ? launch_rows : (ROW_W + 1)'(PIPES);

  always_comb begin
    launch_ok = state_r == ISS_WAIT && !leave_wait && (launch_ready[act_r] || bound_ready[act_r]) &&
        go_r[act_r] && flight == '0 && !flush_block && gens_free && head_valid && next_plan_ok &&
        (ROW_W + 1)'(pending) >= launch_queued;
  end

  assign launch_go = launch_ok && launch_fits[act_r];
  assign o_launch_valid = launch_go;
  assign o_launch_ctx = act_r;

  // Issue
  col_mask_t [CTX_N-1:0]                 clear_mask;
  logic      [PIPES-1:0][TROW_CNT_W-1:0] pipe_wait_r;
  logic                                  cols_free;
  logic                                  pipe_free;
  logic                                  boundary;
  logic                                  issue_basic;
  logic                                  boundary_ok;
  logic      [CTX_N-1:0]                 cols_hit;
  logic      [CTX_N-1:0][    DC_MAX-1:0] lane_touched;

  // The head is checked against both contexts' busy and touched bits, and the active context picks its
  // result last. Selecting the context's bits first puts the issuer's context behind a fan-out to
  // every column, which left the issue and first-touch outputs short of the clock.
  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      cols_hit[c] = |(head_mask & busy[c] & ~clear_mask[c]);
      for (int l = 0; l < DC_MAX; l++) begin
        lane_touched[c][l] = touched[c][head.row.edges[l].bank][head.row.edges[l].addr];
      end
    end
  end

  assign cols_free = !cols_hit[act_r];
  assign pipe_free = pipe_wait_r[head_pipe] == '0;
  assign boundary = head.pos == '0 && !fresh[act_r];
  assign issue_basic = state_r == ISS_RUN && head_valid && go_r[act_r] && pipe_free && cols_free &&
      !stop_conv[act_r] && !ended[act_r] && !(act_r != ctx_t'(URGENT) && ready[URGENT]);
  assign boundary_ok = plan_ready[act_r] && plan_iter[act_r] == head.iter && fits;
  assign issue = issue_basic && (!boundary || boundary_ok);
  assign end_cut = issue_basic && boundary && plan_ready[act_r] && plan_iter[act_r] == head.iter && !fits;
  assign first_issue = issue && fresh[act_r];

  always_comb begin
    for (int l = 0; l < DC_MAX; l++) begin
      o_iss_first_touch[l] = dc_t'(l) < head.row.dc && !lane_touched[act_r][l];
    end
  end

  assign o_iss_valid      = issue;
  assign o_iss_pipe       = head_pipe;
  assign o_iss_ctx        = act_r;
  assign o_iss_row        = head.row;
  assign o_iss_cols       = head.cols;
  assign o_iss_pos        = head.pos;
  assign o_iss_slot       = head.slot;
  assign o_iss_iter       = head.iter;
  assign o_iss_first_iter = head.iter == iter_t'(1);

  // T_row spacing per pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_wait_r <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (issue && head_pipe == pipe_t'(p)) begin
          pipe_wait_r[p] <= TROW_CNT_W'(act_job.t_row - 1'b1);
        end else if (pipe_wait_r[p] != '0) begin
          pipe_wait_r[p] <= pipe_wait_r[p] - 1'b1;
        end
      end
    end
  end

  // Issuer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ISS_IDLE;
      act_r   <= '0;
    end else if (choose) begin
      state_r <= ISS_WAIT;
      act_r   <= choose_ctx;
    end else if (leave) begin
      state_r <= ISS_IDLE;
    end else begin
      case (state_r)
        ISS_WAIT:   if (launch_go) state_r <= ISS_LAUNCH;
        ISS_LAUNCH: if (launch_done) state_r <= ISS_RUN;
        default:    ;
      endcase
    end
  end

  // Write-back record
  logic     [CTX_N-1:0] wb_now;
  logic                 kept_valid;
  ctx_t                 kept_ctx;
  row_idx_t             kept_pos;
  iter_t                kept_iter;

  irb_sched_record #(
      .CTX_N       (CTX_N),
      .FLIGHT_DEPTH(FLIGHT_DEPTH)
  ) u_record (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue      (issue),
      .i_issue_ctx  (act_r),
      .i_issue_l_row(act_job.l_row),
      .i_issue_row  (head.row),
      .i_issue_pos  (head.pos),
      .i_issue_iter (head.iter),
      .o_clear_mask (clear_mask),
      .o_wb_now     (wb_now),
      .i_flush      (flush_f_r),
      .o_kept_valid (kept_valid),
      .o_kept_ctx   (kept_ctx),
      .o_kept_pos   (kept_pos),
      .o_kept_iter  (kept_iter),
      .i_wb_valid   (i_wb_valid),
      .i_wb_ctx     (i_wb_ctx),
      .i_wb_row     (i_wb_row)
  );

  // Contexts
  logic [CTX_N-1:0] done_take;

  always_comb begin
    done_take = '0;
    for (int c = CTX_N - 1; c >= 0; c--) begin
      if (done_pend[c] && !i_done_hold[c] && !i_abort[c] && done_take == '0) done_take[c] = 1'b1;
    end
  end

  for (genvar c = 0; c < CTX_N; c++) begin : g_ctx
    logic act_here;

    assign act_here = act_r == ctx_t'(c);

    irb_sched_ctx #(
        .ROWS_W         (ROWS_W),
        .FLIGHT_W       (FLIGHT_W),
        .T_ROW_GF64     (T_ROW_GF64),
        .T_ROW_GF256    (T_ROW_GF256),
        .START_LAT_GF64 (START_LAT_GF64),
        .START_LAT_GF256(START_LAT_GF256),
        .L_ROW_GF64     (L_ROW_GF64),
        .L_ROW_GF256    (L_ROW_GF256),
        .L_ROW_STEP     (L_ROW_STEP)
    ) u_ctx (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_start         (start_fire && i_start_ctx == ctx_t'(c)),
        .i_start_slot    (i_start_slot),
        .i_start_par     (i_start_par),
        .i_start_max_iter(i_start_max_iter),
        .i_start_deadline(i_start_deadline),
        .i_start_offset  (i_start_offset),
        .i_go            (go_r[c]),
        .i_abort         (i_abort[c]),
        .i_launched_now  (act_here && (state_r == ISS_LAUNCH || state_r == ISS_RUN)),
        .i_launch        (launch_go && act_here),
        .i_launch_offset (launch_offset),
        .i_issue         (issue && act_here),
        .i_head_pos      (head.pos),
        .i_head_iter     (head.iter),
        .i_head_mask     (head_mask),
        .i_end_cut       (end_cut && act_here),
        .i_launch_ready  (launch_ready[c]),
        .i_launch_fits   (launch_fits[c]),
        .i_late_span     (late_span[c]),
        .i_late_row      (late_row[c]),
        .i_clear_mask    (clear_mask[c]),
        .i_wb            (wb_now[c]),
        .i_conv          (conv_valid_r && conv_ctx_r == ctx_t'(c)),
        .i_flush         (flush_f_r),
        .i_flush_own     (flush_f_r && flush_ctx_f_r == ctx_t'(c)),
        .i_kept_valid    (kept_valid && kept_ctx == ctx_t'(c)),
        .i_kept_pos      (kept_pos),
        .i_kept_iter     (kept_iter),
        .i_done_take     (done_take[c]),
        .o_job           (job[c]),
        .o_offset        (offset[c]),
        .o_launched      (launched[c]),
        .o_fresh         (fresh[c]),
        .o_next_pos      (next_pos[c]),
        .o_next_iter     (next_iter[c]),
        .o_busy          (busy[c]),
        .o_touched       (touched[c]),
        .o_flight        (flight[c]),
        .o_flight_left   (flight_left[c]),
        .o_present       (present[c]),
        .o_ready         (ready[c]),
        .o_ended         (ended[c]),
        .o_stop          (stop[c]),
        .o_stop_idle     (stop_idle[c]),
        .o_stop_conv     (stop_conv[c]),
        .o_stop_cut      (stop_cut[c]),
        .o_replan        (replan[c]),
        .o_done_pend     (done_pend[c]),
        .o_converged     (converged[c]),
        .o_cut           (cut[c]),
        .o_iters         (iters[c]),
        .o_rows          (rows[c]),
        .o_discarded     (discarded[c])
    );
  end

  // Done record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= done_take != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (done_take[c]) begin
        o_done_ctx          <= ctx_t'(c);
        o_done_iter         <= iters[c];
        o_done_converged    <= converged[c];
        o_done_deadline_cut <= cut[c];
        o_done_rows         <= rows[c];
        o_done_discarded    <= discarded[c];
      end
    end
  end

  assign o_busy = present;
  assign o_stop = stop;

  // The plan unit checks the deadline, and field and row weight are in L_row
  logic unused_act;
  assign unused_act = ^{act_job.deadline, act_job.field, act_job.dc_max};

  // Table sizes and list parameters belong to other units
  logic unused_inputs;
  assign unused_inputs = ^{i_start_par.n, i_start_par.k, i_start_par.offset, i_start_par.scale,
                           peek.slot};

  if (PIPES != (1 << PIPE_W)) begin : g_pipes_check
    $error("irb_sched: PIPES must be a power of two");
  end

  if (CTX_N != 2) begin : g_ctx_check
    $error("irb_sched: the issuer serves exactly a bulk and an urgent context");
  end

`ifndef SYNTHESIS
  // Issue rule
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> (head_mask & busy[act_r] & ~clear_mask[act_r]) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> pipe_wait_r[head_pipe] == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> 32'(head_pipe) == (32'(head.pos) + 32'(offset[act_r])) % PIPES);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> head.pos == next_pos[act_r] && head.iter == next_iter[act_r]);

  // The launch decision's own leave
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ISS_WAIT |-> leave_wait == leave);

  // No bulk row issues while an urgent job is ready
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && act_r != ctx_t'(URGENT) |-> !ready[URGENT]);

  // Rows of one context in flight at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> flight[~act_r] == '0);

  // The planner stays ahead of the issuer
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_basic && boundary |-> plan_ready[act_r] && plan_iter[act_r] == head.iter);

  // One flush at a time, and nothing issued or announced from its decision until two cycles after it
  logic [2:0] since_flush_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_flush_r <= '1;
    else if (flush_d1_r) since_flush_r <= '0;
    else if (since_flush_r != '1) since_flush_r <= since_flush_r + 1'b1;
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_d1_r || flush_f_r || since_flush_r < 3'd3 |-> !issue && !o_prep_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_d1_r |-> !$past(flush_d1_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_f_r |-> $onehot0(flight_left));

  // Issued costs follow the plan of the launch, and the plan of an iteration is there before its
  // last row issues
  longint unsigned cycle_q;
  longint unsigned first_issue_q[CTX_N];
  vt_t plan_wb_q[CTX_N][1 << ITER_W];
  vt_t issued_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      for (int c = 0; c < CTX_N; c++) begin
        if (new_plan_valid[c]) plan_wb_q[c][new_plan_iter[c]] <= new_plan_last_wb[c];
      end
      if (first_issue) first_issue_q[act_r] <= cycle_q;
    end
  end

  assign issued_start = first_issue ? '0 : vt_t'(cycle_q - first_issue_q[act_r]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && head.pos == '0 && !first_issue |->
      plan_iter[act_r] == head.iter && issued_start == plan_start[act_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch_go |-> launch_ready[act_r] || bound_ready[act_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && ROW_W'(head.pos) == ROW_W'(act_job.m - 1'b1) |->
      plan_have[act_r] && plan_iter[act_r] >= head.iter);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && ROW_W'(head.pos) == ROW_W'(act_job.m - 1'b1) |->
      vt_t'(issued_start + vt_t'(act_job.l_row)) == plan_wb_q[act_r][head.iter]);

  // The launch leads the launch row by exactly START_LAT
  longint unsigned launch_q;
  always_ff @(posedge i_clk) begin
    if (launch_go) launch_q <= cycle_q + 1;
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_issue |-> cycle_q == launch_q + longint'(act_job.start_lat));

  // A job with no iterations reads no row and issues nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ISS_IDLE && act_job.max_iter == '0 |-> !o_prep_valid && !issue);

  // Handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(done_take));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_conv_valid |-> present[i_conv_ctx]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> !(conv_valid_r && conv_ctx_r == act_r));
  for (genvar c = 0; c < CTX_N; c++) begin : g_abort_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_abort[c] |-> !(state_r != ISS_IDLE && act_r == ctx_t'(c)));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_abort[c] |-> present[c] && !go_r[c] && !(i_go_valid && i_go_ctx == ctx_t'(c)) &&
        !(start_fire && i_start_ctx == ctx_t'(c)));
  end

  // Go follows its own start, once
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_go_valid |-> (start_fire && i_start_ctx == i_go_ctx) || (present[i_go_ctx] && !go_r[i_go_ctx]));

  // Deadline reached in the cycle an iteration would start, or a waiting job would launch, per context.
  // Each context has its own property name, because the coverage data holds a loop's copies as one point.
  logic             fits_q;
  ctx_t             act_q;
  logic [CTX_N-1:0] launch_fits_q;

  always_ff @(posedge i_clk) begin
    fits_q        <= fits;
    act_q         <= act_r;
    launch_fits_q <= launch_fits;
  end

  c_deadline_at_iteration_start_bulk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      end_cut && act_r == ctx_t'(0) && act_q == act_r && fits_q);
  c_deadline_at_iteration_start_urgent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      end_cut && act_r == ctx_t'(URGENT) && act_q == act_r && fits_q);
  c_deadline_at_launch_bulk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_cut[0] && launch_fits_q[0]);
  c_deadline_at_launch_urgent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_cut[URGENT] && launch_fits_q[URGENT]);

  // A waiting job whose go came before its deadline is cut no later than the deadline's cycle. The
  // span flag agrees with the launch's own check on the span, which lags the plan's arrival and its
  // clearing by two cycles, and a launch row's plan that fits leaves the row flag clear.
  logic [CTX_N-1:0] go_in_time_q;
  ts_t              go_deadline;
  ts_t  [CTX_N-1:0] cut_room;
  logic [CTX_N-1:0] launch_have_q;
  logic [CTX_N-1:0] launch_have_q2;
  logic [CTX_N-1:0] launch_had;

  assign go_deadline = start_fire && i_start_ctx == i_go_ctx ? i_start_deadline : job[i_go_ctx].deadline;

  always_ff @(posedge i_clk) begin
    if (i_go_valid) begin
      go_in_time_q[i_go_ctx] <= go_deadline == '0 || $signed(go_deadline - i_now) > 0;
    end
    launch_have_q  <= launch_have;
    launch_have_q2 <= launch_have_q;
  end

  assign launch_had = launch_have | launch_have_q | launch_have_q2;

  for (genvar c = 0; c < CTX_N; c++) begin : g_late_checks
    assign cut_room[c] = job[c].deadline - i_now;
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stop_cut[c] && go_in_time_q[c] |-> !cut_room[c][TS_W-1]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        present[c] && bound_ready[c] && !launch_had[c] |-> launch_fits[c] == !late_span[c]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        present[c] && launch_ready[c] && launch_fits[c] |-> !late_row[c]);
  end

  // Cuts without a plan: before the span is ready, on the span, and of a suspended job before its new
  // plan, and a cut in the deadline's own cycle
  c_deadline_cut_before_span_bulk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_cut[0] && !launched[0] && !bound_ready[0] && !launch_ready[0]);
  c_deadline_cut_before_span_urgent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_cut[URGENT] && !launched[URGENT] && !bound_ready[URGENT] && !launch_ready[URGENT]);
  c_deadline_cut_on_span_bulk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_cut[0] && bound_ready[0] && !launch_ready[0]);
  c_deadline_cut_on_span_urgent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_cut[URGENT] && bound_ready[URGENT] && !launch_ready[URGENT]);
  c_deadline_cut_suspended_without_plan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_cut[0] && launched[0] && !launch_ready[0] && !g_ctx[0].u_ctx.at_first_r);
  c_deadline_cut_in_deadline_cycle_urgent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_cut[URGENT] && i_now == job[URGENT].deadline);

  // Flush at every phase of the bulk job
  c_flush_in_first_iteration :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_go && next_iter[0] == iter_t'(1) && flight[0] != '0);
  c_flush_mid_iteration :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_go && next_iter[0] > iter_t'(1) && next_pos[0] != '0 && flight[0] != '0);
  c_flush_at_iteration_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_go && next_iter[0] > iter_t'(1) && next_pos[0] == '0 && !ended[0]);
  c_flush_after_last_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flush_go && ended[0] && !cut[0]);
  c_flush_after_boundary_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flush_go && ended[0] && cut[0]);
  c_flush_with_write_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flush_f_r && i_wb_valid != '0 && kept_valid);
  c_flush_at_convergence :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flush_req && !flush_go && !flush_block);
  c_converging_write_back_in_flush_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flush_f1_r && i_conv_valid);
  c_kept_row_in_previous_iteration :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_f_r && kept_valid && kept_iter != next_iter[kept_ctx]);
`endif

`ifndef SYNTHESIS
  `define IRB_SCHED_INVARIANTS
`elsif FORMAL
  `define IRB_SCHED_INVARIANTS
`endif

`ifdef IRB_SCHED_INVARIANTS
  // The issuer works only for a present job that has not stopped
  for (genvar c = 0; c < CTX_N; c++) begin : g_act_invariants
    h_act_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ISS_IDLE || act_r != ctx_t'(c) || (present[c] && !g_ctx[c].u_ctx.stopped_r));
  end

  // Nothing launches or runs from a flush decision until after its flush cycle, and a launched job
  // has the pipelines to itself
  h_flush_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(flush_d1_r || flush_f_r) || state_r == ISS_IDLE || state_r == ISS_WAIT);
  h_flight_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(state_r == ISS_LAUNCH || state_r == ISS_RUN) || flight[~act_r] == '0);
`endif
  `undef IRB_SCHED_INVARIANTS

endmodule
