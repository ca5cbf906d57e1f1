// Row scheduler of the decoder
// We walk the table's row order iteration after iteration and issue each row to pipeline
// (pos + o) mod P in the first cycle its pipeline is T_row past its last issue and none of its
// columns is busy. Rows are prefetched into a small queue so the head is always ready and the row
// 2P ahead can be announced for channel list preparation. The planner runs the same rule one
// iteration ahead, which gives the deadline check before every iteration.
module irb_sched
  import irb_pkg::*;
#(
    parameter int unsigned CTX_N  = 2,
    parameter int unsigned ROWS_W = 16,
    parameter int unsigned VT_W   = 16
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
    input  logic      [CTX_N-1:0] i_go,

    // Code table rows
    output logic                  o_tab_req,
    output slot_t                 o_tab_slot,
    output row_idx_t              o_tab_pos,
    input  row_t                  i_tab_row,
    input  col_t     [DC_MAX-1:0] i_tab_cols,

    // Channel list preparation
    output logic                  o_prep_valid,
    output pipe_t                 o_prep_pipe,
    output ctx_t                  o_prep_ctx,
    output row_t                  o_prep_row,
    output col_t     [DC_MAX-1:0] o_prep_cols,
    output row_idx_t              o_prep_pos,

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

    // Job done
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
    output iter_t            o_plan_iter,
    output logic  [VT_W-1:0] o_plan_start,
    output logic  [VT_W-1:0] o_plan_last_wb
);

  localparam int unsigned TAB_LAT = 2;
  localparam int unsigned BODY_DEPTH = 2 * PIPES + 4;
  localparam int unsigned BODY_PTR_W = $clog2(BODY_DEPTH);
  localparam int unsigned BODY_CNT_W = $clog2(BODY_DEPTH + 1);
  localparam int unsigned QUEUE_ROWS = BODY_DEPTH + 1;
  localparam int unsigned PREP_AHEAD = 2 * PIPES;
  localparam int unsigned FLIGHT_W = 8;
  localparam int unsigned TROW_CNT_W = 5;

  typedef logic [DC_MAX-1:0][BANK_DEPTH-1:0] col_mask_t;
  typedef logic [BODY_PTR_W-1:0] body_ptr_t;
  typedef logic [BODY_CNT_W-1:0] body_cnt_t;
  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [VT_W-1:0] vt_t;

  typedef enum logic [1:0] {
    ISS_IDLE,
    ISS_WAIT,
    ISS_LAUNCH,
    ISS_RUN
  } iss_state_e;

  typedef struct packed {
    row_t              row;
    col_t [DC_MAX-1:0] cols;
    row_idx_t          pos;
    iter_t             iter;
    pipe_t             pipe;
    prow_t             slot;
  } entry_t;

  typedef struct packed {
    row_idx_t pos;
    iter_t    iter;
  } req_meta_t;

  function automatic col_mask_t mask_of(dc_t dc, edge_t [DC_MAX-1:0] edges);
    mask_of = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < dc) mask_of[edges[l].bank][edges[l].addr] = 1'b1;
    end
  endfunction

  function automatic body_ptr_t body_at(body_ptr_t base, body_ptr_t ofs);
    logic [BODY_PTR_W:0] sum;
    sum = (BODY_PTR_W + 1)'(base) + (BODY_PTR_W + 1)'(ofs);
    if (sum >= (BODY_PTR_W + 1)'(BODY_DEPTH)) sum = sum - (BODY_PTR_W + 1)'(BODY_DEPTH);
    return body_ptr_t'(sum);
  endfunction

  // Job registers
  iss_state_e                         state_r;
  ctx_t                               job_ctx_r;
  slot_t                              job_slot_r;
  logic       [  ROW_W:0]             job_m_r;
  lrow_t                              job_l_row_r;
  lrow_t                              job_t_row_r;
  lrow_t                              job_start_lat_r;
  iter_t                              job_max_iter_r;
  ts_t                                job_deadline_r;
  pipe_t                              job_offset_r;

  logic                               start_fire;
  logic                               stop_now;
  logic                               stop_conv;
  logic                               stop_cut;
  logic                               stop_max;

  // Per context state
  col_mask_t  [CTX_N-1:0]             busy_r;
  col_mask_t  [CTX_N-1:0]             touched_r;
  col_mask_t  [CTX_N-1:0]             clear_mask;
  flight_t    [CTX_N-1:0]             flight_r;
  logic       [CTX_N-1:0]             present_r;
  logic       [CTX_N-1:0]             stopped_r;
  logic       [CTX_N-1:0]             done_pend_r;
  logic       [CTX_N-1:0]             conv_r;
  logic       [CTX_N-1:0]             cut_r;
  iter_t      [CTX_N-1:0]             iters_r;
  logic       [CTX_N-1:0][ROWS_W-1:0] issued_r;
  logic       [CTX_N-1:0][ROWS_W-1:0] discarded_r;

  // Start
  assign start_fire = i_start_valid && o_start_ready[i_start_ctx];

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      o_start_ready[c] = state_r == ISS_IDLE && !present_r[c];
    end
  end

  // Table port
  logic      [ TAB_LAT-1:0] pf_read_r;
  req_meta_t [ TAB_LAT-1:0] pf_meta_r;
  logic                     pf_room;
  logic                     pf_req;
  row_idx_t                 pf_pos_r;
  iter_t                    pf_iter_r;
  logic                     pf_done_r;
  logic                     plan_req;
  row_idx_t                 plan_req_pos;
  logic                     plan_gnt;
  logic                     pf_arrive;
  logic      [BODY_CNT_W:0] pf_pending;

  // Body queue and head
  entry_t                   body_q       [BODY_DEPTH];
  body_ptr_t                body_rd_r;
  body_ptr_t                body_wr_r;
  body_cnt_t                body_cnt_r;
  logic                     head_valid_r;
  entry_t                   head_r;
  col_mask_t                head_mask_r;
  logic                     head_load;
  logic                     issue;
  entry_t                   arrive_entry;

  always_comb begin
    pf_pending = (BODY_CNT_W + 1)'(body_cnt_r) + (BODY_CNT_W + 1)'(head_valid_r);
    for (int s = 0; s < TAB_LAT; s++) begin
      if (pf_read_r[s]) pf_pending = pf_pending + 1'b1;
    end
  end

  // The issuer reads first, except that before the launch the planner goes first, because the
  // launch waits for the plan of iteration 1 and the queue fills in the planner's drain time
  assign pf_room = state_r != ISS_IDLE && !pf_done_r && !stop_now &&
      pf_pending - (BODY_CNT_W + 1)'(issue) < (BODY_CNT_W + 1)'(QUEUE_ROWS);
  assign pf_req = pf_room && !(state_r == ISS_WAIT && plan_req);
  assign plan_gnt = !pf_req;

  assign o_tab_req = pf_req || plan_req;
  assign o_tab_slot = job_slot_r;
  assign o_tab_pos = pf_req ? pf_pos_r : plan_req_pos;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_read_r <= '0;
    end else begin
      pf_read_r[0] <= pf_req;
      for (int s = 1; s < TAB_LAT; s++) pf_read_r[s] <= pf_read_r[s-1] && !stop_now;
    end
  end

  always_ff @(posedge i_clk) begin
    pf_meta_r[0].pos  <= pf_pos_r;
    pf_meta_r[0].iter <= pf_iter_r;
    for (int s = 1; s < TAB_LAT; s++) begin
      pf_meta_r[s] <= pf_meta_r[s-1];
    end
  end

  assign pf_arrive = pf_read_r[TAB_LAT-1] && state_r != ISS_IDLE;

  always_comb begin
    arrive_entry.row = i_tab_row;
    arrive_entry.cols = i_tab_cols;
    arrive_entry.pos = pf_meta_r[TAB_LAT-1].pos;
    arrive_entry.iter = pf_meta_r[TAB_LAT-1].iter;
    arrive_entry.pipe = pipe_t'((PIPE_W + 1)'(pf_meta_r[TAB_LAT-1].pos[PIPE_W-1:0]) +
                                (PIPE_W + 1)'(job_offset_r));
    arrive_entry.slot = prow_t'(pf_meta_r[TAB_LAT-1].pos >> PIPE_W);
  end

  // Prefetch position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_pos_r  <= '0;
      pf_iter_r <= '0;
      pf_done_r <= 1'b1;
    end else if (start_fire) begin
      pf_pos_r  <= '0;
      pf_iter_r <= iter_t'(1);
      pf_done_r <= i_start_max_iter == '0;
    end else if (pf_req) begin
      if (ROW_W'(pf_pos_r) == ROW_W'(job_m_r - 1'b1)) begin
        pf_pos_r  <= '0;
        pf_iter_r <= pf_iter_r + 1'b1;
        pf_done_r <= pf_iter_r == job_max_iter_r;
      end else begin
        pf_pos_r <= pf_pos_r + 1'b1;
      end
    end
  end

  // Queue
  assign head_load = (!head_valid_r || issue) && body_cnt_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || stop_now || start_fire) begin
      body_rd_r    <= '0;
      body_wr_r    <= '0;
      body_cnt_r   <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (pf_arrive) body_wr_r <= body_at(body_wr_r, body_ptr_t'(1));
      if (head_load) body_rd_r <= body_at(body_rd_r, body_ptr_t'(1));
      body_cnt_r <= body_cnt_r + body_cnt_t'(pf_arrive) - body_cnt_t'(head_load);
      if (head_load) head_valid_r <= 1'b1;
      else if (issue) head_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pf_arrive) body_q[body_wr_r] <= arrive_entry;
    if (head_load) begin
      head_r      <= body_q[body_rd_r];
      head_mask_r <= mask_of(body_q[body_rd_r].row.dc, body_q[body_rd_r].row.edges);
    end
  end

  // Planner
  iter_t iss_iter_r;
  logic  plan_valid;
  iter_t plan_iter;
  vt_t   plan_start;
  vt_t   plan_last_wb;

  irb_planner #(
      .VT_W(VT_W)
  ) u_planner (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (start_fire),
      .i_clear       (stop_now),
      .i_m           (job_m_r),
      .i_l_row       (job_l_row_r),
      .i_t_row       (job_t_row_r),
      .i_offset      (job_offset_r),
      .i_max_iter    (job_max_iter_r),
      .i_allow_iter  (iss_iter_r + 1'b1),
      .o_req         (plan_req),
      .o_req_pos     (plan_req_pos),
      .i_gnt         (plan_gnt),
      .i_row         (i_tab_row),
      .o_plan_valid  (plan_valid),
      .o_plan_iter   (plan_iter),
      .o_plan_start  (plan_start),
      .o_plan_last_wb(plan_last_wb)
  );

  assign o_plan_valid   = plan_valid;
  assign o_plan_iter    = plan_iter;
  assign o_plan_start   = plan_start;
  assign o_plan_last_wb = plan_last_wb;

  // Deadline: fits_r says that the current cycle is no later than limit_r. The timestamp
  // is taken two cycles ahead so that neither subtraction sits in the issue path.
  logic plan_have_r;
  iter_t plan_iter_r;
  vt_t plan_start_r;
  vt_t plan_wb_r;
  logic [1:0] plan_age_r;
  ts_t limit_r;
  ts_t now_ahead_r;
  logic fits_r;
  logic plan_ready;
  ts_t plan_span;

  assign plan_span = ts_t'(vt_t'(plan_wb_r - plan_start_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_fire || stop_now) begin
      plan_have_r <= 1'b0;
      plan_age_r  <= '0;
    end else if (plan_valid) begin
      plan_have_r <= 1'b1;
      plan_age_r  <= '0;
    end else if (plan_age_r != 2'd2) begin
      plan_age_r <= plan_age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (plan_valid) begin
      plan_iter_r  <= plan_iter;
      plan_start_r <= plan_start;
      plan_wb_r    <= plan_last_wb;
    end
    if (plan_iter_r == iter_t'(1)) begin
      limit_r <= job_deadline_r - plan_span - ts_t'(job_start_lat_r) - 1'b1;
    end else begin
      limit_r <= job_deadline_r - plan_span;
    end
    now_ahead_r <= i_now + ts_t'(2);
    fits_r <= job_deadline_r == '0 || $signed(limit_r - now_ahead_r) >= 0;
  end

  assign plan_ready = plan_have_r && plan_age_r == 2'd2;

  // Launch: rows below 2P are announced at fixed offsets from the launch, and row 0 issues
  // START_LAT cycles after it
  lrow_t              launch_cnt_r;
  lrow_t              prep_due_r;
  lrow_t              prep_group_r;
  pipe_t              prep_lane_r;
  row_idx_t           prep_idx_r;
  logic               launch_ok;
  logic               launch_prep;
  logic               run_prep;
  entry_t             prep_entry;
  logic     [ROW_W:0] launch_rows;

  assign launch_rows = (job_m_r < (ROW_W + 1)'(PREP_AHEAD)) ? job_m_r : (ROW_W + 1)'(PREP_AHEAD);

  always_comb begin
    logic drained;
    drained = 1'b1;
    for (int c = 0; c < CTX_N; c++) begin
      if (flight_r[c] != '0 || stopped_r[c]) drained = 1'b0;
    end
    launch_ok = state_r == ISS_WAIT && plan_ready && plan_iter_r == iter_t'(1) && i_go[job_ctx_r] &&
        drained && head_valid_r && (ROW_W + 1)'(body_cnt_r) + 1'b1 >= launch_rows;
  end

  assign launch_prep = state_r == ISS_LAUNCH && launch_cnt_r == prep_due_r &&
      (ROW_W + 1)'(prep_idx_r) < launch_rows;

  always_ff @(posedge i_clk) begin
    if (state_r != ISS_LAUNCH) begin
      launch_cnt_r <= '0;
      prep_due_r   <= '0;
      prep_group_r <= '0;
      prep_lane_r  <= '0;
      prep_idx_r   <= '0;
    end else begin
      launch_cnt_r <= launch_cnt_r + 1'b1;
      if (launch_prep) begin
        prep_idx_r <= prep_idx_r + 1'b1;
        if (32'(prep_lane_r) == PIPES - 1) begin
          prep_lane_r  <= '0;
          prep_group_r <= prep_group_r + job_t_row_r;
          prep_due_r   <= prep_group_r + job_t_row_r;
        end else begin
          prep_lane_r <= prep_lane_r + 1'b1;
          prep_due_r  <= prep_due_r + 1'b1;
        end
      end
    end
  end

  // Issue: the row 2P ahead of the head sits at body position 2P - 1
  logic [PIPES-1:0][TROW_CNT_W-1:0] pipe_wait_r;
  logic cols_free;
  logic pipe_free;
  logic boundary;
  logic issue_basic;
  logic boundary_ok;

  assign cols_free = ~|(head_mask_r & busy_r[job_ctx_r] & ~clear_mask[job_ctx_r]);
  assign pipe_free = pipe_wait_r[head_r.pipe] == '0;
  assign boundary = head_r.pos == '0 && head_r.iter != iter_t'(1);
  assign issue_basic = state_r == ISS_RUN && head_valid_r && i_go[job_ctx_r] && pipe_free &&
      cols_free && !stop_conv;
  assign boundary_ok = plan_ready && plan_iter_r == head_r.iter && fits_r;
  assign issue = issue_basic && (!boundary || boundary_ok);

  assign run_prep = issue && head_r.iter == iter_t'(1) && body_q[body_at(
      body_rd_r, body_ptr_t'(PREP_AHEAD-1)
  )].iter == iter_t'(1) && body_cnt_r >= body_cnt_t'(PREP_AHEAD);

  always_comb begin
    if (prep_idx_r == '0) prep_entry = head_r;
    else prep_entry = body_q[body_at(body_rd_r, body_ptr_t'(prep_idx_r-1'b1))];
    if (run_prep) prep_entry = body_q[body_at(body_rd_r, body_ptr_t'(PREP_AHEAD-1))];
  end

  assign o_prep_valid = launch_prep || run_prep;
  assign o_prep_pipe  = prep_entry.pipe;
  assign o_prep_ctx   = job_ctx_r;
  assign o_prep_row   = prep_entry.row;
  assign o_prep_cols  = prep_entry.cols;
  assign o_prep_pos   = prep_entry.pos;

  always_comb begin
    for (int l = 0; l < DC_MAX; l++) begin
      o_iss_first_touch[l] = dc_t'(l) < head_r.row.dc &&
          !touched_r[job_ctx_r][head_r.row.edges[l].bank][head_r.row.edges[l].addr];
    end
  end

  assign o_iss_valid      = issue;
  assign o_iss_pipe       = head_r.pipe;
  assign o_iss_ctx        = job_ctx_r;
  assign o_iss_row        = head_r.row;
  assign o_iss_cols       = head_r.cols;
  assign o_iss_pos        = head_r.pos;
  assign o_iss_slot       = head_r.slot;
  assign o_iss_iter       = head_r.iter;
  assign o_iss_first_iter = head_r.iter == iter_t'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_wait_r <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (issue && head_r.pipe == pipe_t'(p)) begin
          pipe_wait_r[p] <= TROW_CNT_W'(job_t_row_r - 1'b1);
        end else if (pipe_wait_r[p] != '0) begin
          pipe_wait_r[p] <= pipe_wait_r[p] - 1'b1;
        end
      end
    end
  end

  // Stops
  assign stop_conv = i_conv_valid && i_conv_ctx == job_ctx_r && state_r != ISS_IDLE;
  assign stop_cut = (issue_basic && boundary && plan_ready && plan_iter_r == head_r.iter && !fits_r) ||
      (state_r == ISS_WAIT && launch_ok && !fits_r && job_max_iter_r != '0);
  // A job with no iterations stops before planning, with nothing to launch
  assign stop_max = (issue && head_r.iter == job_max_iter_r &&
                     ROW_W'(head_r.pos) == ROW_W'(job_m_r - 1'b1)) ||
      (state_r == ISS_WAIT && job_max_iter_r == '0);
  assign stop_now = stop_conv || stop_cut || stop_max;

  // Issuer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ISS_IDLE;
      iss_iter_r <= '0;
    end else begin
      if (start_fire) iss_iter_r <= '0;
      else if (issue && head_r.pos == '0) iss_iter_r <= head_r.iter;
      case (state_r)
        ISS_IDLE: if (start_fire) state_r <= ISS_WAIT;
        ISS_WAIT: begin
          if (stop_now) state_r <= ISS_IDLE;
          else if (launch_ok && fits_r) state_r <= ISS_LAUNCH;
        end
        ISS_LAUNCH: begin
          if (stop_now) state_r <= ISS_IDLE;
          else if (launch_cnt_r == job_start_lat_r - 1'b1) state_r <= ISS_RUN;
        end
        ISS_RUN:  if (stop_now) state_r <= ISS_IDLE;
        default:  state_r <= ISS_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_fire) begin
      job_ctx_r       <= i_start_ctx;
      job_slot_r      <= i_start_slot;
      job_m_r         <= i_start_par.m;
      job_l_row_r     <= lrow_t'(l_row_of(i_start_par.field, 32'(i_start_par.dc_max)));
      job_t_row_r     <= lrow_t'(t_row_of(i_start_par.field));
      job_start_lat_r <= lrow_t'(start_lat_of(i_start_par.field));
      job_max_iter_r  <= i_start_max_iter;
      job_deadline_r  <= i_start_deadline;
      job_offset_r    <= i_start_offset;
    end
  end

  // Busy, touched and in-flight state per context
  always_comb begin
    clear_mask = '0;
    for (int p = 0; p < PIPES; p++) begin
      for (int c = 0; c < CTX_N; c++) begin
        if (i_wb_valid[p] && i_wb_ctx[p] == ctx_t'(c))
          clear_mask[c] |= mask_of(i_wb_row[p].dc, i_wb_row[p].edges);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      touched_r <= '0;
    end else begin
      for (int c = 0; c < CTX_N; c++) begin
        busy_r[c] <= (busy_r[c] & ~clear_mask[c]) |
            ((issue && job_ctx_r == ctx_t'(c)) ? head_mask_r : '0);
        if (start_fire && i_start_ctx == ctx_t'(c)) touched_r[c] <= '0;
        else if (issue && job_ctx_r == ctx_t'(c)) touched_r[c] <= touched_r[c] | head_mask_r;
      end
    end
  end

  // Job records and done
  flight_t [CTX_N-1:0] flight_nxt;
  logic    [CTX_N-1:0] done_take;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      flight_nxt[c] = flight_r[c] + flight_t'(issue && job_ctx_r == ctx_t'(c));
      for (int p = 0; p < PIPES; p++) begin
        if (i_wb_valid[p] && i_wb_ctx[p] == ctx_t'(c)) flight_nxt[c] = flight_nxt[c] - 1'b1;
      end
    end
    done_take = '0;
    for (int c = CTX_N - 1; c >= 0; c--) begin
      if (done_pend_r[c] && done_take == '0) done_take[c] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r    <= '0;
      present_r   <= '0;
      stopped_r   <= '0;
      done_pend_r <= '0;
      conv_r      <= '0;
      cut_r       <= '0;
      iters_r     <= '0;
      issued_r    <= '0;
      discarded_r <= '0;
    end else begin
      flight_r <= flight_nxt;
      for (int c = 0; c < CTX_N; c++) begin
        if (start_fire && i_start_ctx == ctx_t'(c)) begin
          present_r[c]   <= 1'b1;
          stopped_r[c]   <= 1'b0;
          conv_r[c]      <= 1'b0;
          cut_r[c]       <= 1'b0;
          iters_r[c]     <= '0;
          issued_r[c]    <= '0;
          discarded_r[c] <= '0;
        end else begin
          if (issue && job_ctx_r == ctx_t'(c)) begin
            issued_r[c] <= issued_r[c] + 1'b1;
            if (head_r.pos == '0) iters_r[c] <= head_r.iter;
          end
          if (stop_now && job_ctx_r == ctx_t'(c)) begin
            stopped_r[c] <= 1'b1;
            if (stop_cut) cut_r[c] <= 1'b1;
          end
          // A convergence can also arrive while the job drains after its last issue
          if (i_conv_valid && i_conv_ctx == ctx_t'(c) && present_r[c] && !conv_r[c]) begin
            conv_r[c]      <= 1'b1;
            discarded_r[c] <= ROWS_W'(flight_r[c]);
          end
          if (stopped_r[c] && flight_nxt[c] == '0 && !done_pend_r[c] && present_r[c]) begin
            done_pend_r[c] <= 1'b1;
          end
          if (done_take[c]) begin
            done_pend_r[c] <= 1'b0;
            present_r[c]   <= 1'b0;
            stopped_r[c]   <= 1'b0;
          end
        end
      end
    end
  end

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
        o_done_iter         <= iters_r[c];
        o_done_converged    <= conv_r[c];
        o_done_deadline_cut <= cut_r[c];
        o_done_rows         <= issued_r[c] - discarded_r[c];
        o_done_discarded    <= discarded_r[c];
      end
    end
  end

  assign o_busy = present_r;

  // Row index, table sizes and list parameters belong to other units
  logic unused_inputs;
  assign unused_inputs = ^{i_start_par.n, i_start_par.k, i_start_par.offset, i_start_par.scale,
                           prep_entry.iter, prep_entry.slot, i_wb_row[0].row};

  if (PIPES != (1 << PIPE_W)) begin : g_pipes_check
    $error("irb_sched: PIPES must be a power of two");
  end

`ifndef SYNTHESIS
  // Queue bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_cnt_r <= body_cnt_t'(BODY_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pf_arrive && !head_load |-> body_cnt_r < body_cnt_t'(BODY_DEPTH));

  // The row announced with an issue is already queued
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && head_r.iter == iter_t'(1) && 32'(head_r.pos) + PREP_AHEAD < 32'(job_m_r) |->
      run_prep);

  // Issue rule
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> (head_mask_r & busy_r[job_ctx_r] & ~clear_mask[job_ctx_r]) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> pipe_wait_r[head_r.pipe] == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> 32'(head_r.pipe) == (32'(head_r.pos) + 32'(job_offset_r)) % PIPES);

  // The planner stays ahead of the issuer
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_basic && boundary |-> plan_ready && plan_iter_r == head_r.iter);

  // Write-back never frees a column that is not busy
  for (genvar c = 0; c < CTX_N; c++) begin : g_ctx_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (clear_mask[c] & ~busy_r[c]) == '0);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flight_nxt[c] <= flight_t'(QUEUE_ROWS * PIPES * 2));
  end

  // Write-back arrives exactly L_row after issue, and issued costs follow the plan
  longint unsigned cycle_q;
  longint unsigned first_issue_q;
  longint unsigned wb_due_q[PIPES][$];
  logic [PIPES-1:0] wb_due;
  vt_t plan_wb_q[1 << ITER_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_q <= 0;
      for (int p = 0; p < PIPES; p++) wb_due_q[p].delete();
    end else begin
      cycle_q <= cycle_q + 1;
      if (issue) wb_due_q[head_r.pipe].push_back(cycle_q + longint'(job_l_row_r));
      for (int p = 0; p < PIPES; p++) begin
        if (wb_due[p]) void'(wb_due_q[p].pop_front());
      end
      if (plan_valid) plan_wb_q[plan_iter] <= plan_last_wb;
      if (issue && head_r.pos == '0 && head_r.iter == iter_t'(1)) first_issue_q <= cycle_q;
    end
  end

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      wb_due[p] = wb_due_q[p].size() != 0 && wb_due_q[p][0] == cycle_q;
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_wb_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_valid[p] == wb_due[p]);
  end

  vt_t issued_start;
  assign issued_start = vt_t'(cycle_q - first_issue_q);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && head_r.pos == '0 && head_r.iter != iter_t'(1) |->
      plan_iter_r == head_r.iter && issued_start == plan_start_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && head_r.pos == '0 && head_r.iter == iter_t'(1) |-> plan_start_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && ROW_W'(head_r.pos) == ROW_W'(job_m_r - 1'b1) |->
      vt_t'(issued_start + vt_t'(job_l_row_r)) == plan_wb_q[head_r.iter]);

  // The launch leads row 0 by exactly START_LAT
  longint unsigned launch_q;
  always_ff @(posedge i_clk) begin
    if (state_r == ISS_WAIT && launch_ok && fits_r && !stop_now) launch_q <= cycle_q + 1;
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && head_r.pos == '0 && head_r.iter == iter_t'(1) |->
      cycle_q == launch_q + longint'(job_start_lat_r));

  // A job with no iterations reads no row and issues nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ISS_IDLE && job_max_iter_r == '0 |-> !o_tab_req && !o_prep_valid && !issue);

  // Handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(done_take));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_conv_valid |-> present_r[i_conv_ctx]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> !(i_conv_valid && i_conv_ctx == job_ctx_r));
`endif

endmodule
