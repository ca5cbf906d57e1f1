// Row scheduler of the decoder
// Each context keeps its own job, next row, busy bits and planner, and one issuer works for the active
// context. The issuer walks the table's row order and issues each row to pipeline (pos + o) mod P in the
// first cycle its pipeline is T_row past its last issue and none of its columns is busy. A job starts
// or resumes with a launch that announces its first-iteration rows ahead of their issue, and a ready
// urgent job makes the issuer leave the bulk job at its next row and launch the urgent one.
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

    // Release of a started job before its go, without a done record
    input logic [CTX_N-1:0] i_abort,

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

    // Lists announced for rows that a left context did not issue
    output logic o_flush_valid,
    output ctx_t o_flush_ctx,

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

  localparam int unsigned TAB_LAT = 2;
  localparam int unsigned BODY_DEPTH = 2 * PIPES + 4;
  localparam int unsigned BODY_PTR_W = $clog2(BODY_DEPTH);
  localparam int unsigned BODY_CNT_W = $clog2(BODY_DEPTH + 1);
  localparam int unsigned QUEUE_ROWS = BODY_DEPTH + 1;
  localparam int unsigned PREP_AHEAD = 2 * PIPES;
  localparam int unsigned FLIGHT_W = 8;
  localparam int unsigned TROW_CNT_W = 5;
  localparam int unsigned GEN_W = 7;
  localparam int unsigned PREP_START_LAT = 5;
  localparam int unsigned PREP_DRAIN = PREP_START_LAT + chan_lat_of(
      GF256_EN ? FIELD_GF256 : FIELD_GF64
  );
  localparam int unsigned QUIET_W = $clog2(PREP_DRAIN + 1);
  localparam int unsigned FLUSH_W = $clog2(FETCH_LAT + 1);
  localparam int unsigned URGENT = 1;

  // Rows in flight: a pipeline holds at most ceil(L_row / T_row) of them
  function automatic int unsigned pipe_flight_of(field_e field);
    return (l_row_of(field, DC_MAX) + t_row_of(field) - 1) / t_row_of(field);
  endfunction

  localparam int unsigned FLIGHT_GF64 = pipe_flight_of(FIELD_GF64);
  localparam int unsigned FLIGHT_GF256 = pipe_flight_of(FIELD_GF256);
  localparam int unsigned FLIGHT_DEPTH =
      PIPES * ((FLIGHT_GF256 > FLIGHT_GF64 && GF256_EN) ? FLIGHT_GF256 : FLIGHT_GF64);
  localparam int unsigned FQ_PTR_W = $clog2(FLIGHT_DEPTH);

  typedef logic [DC_MAX-1:0][BANK_DEPTH-1:0] col_mask_t;
  typedef logic [BODY_PTR_W-1:0] body_ptr_t;
  typedef logic [BODY_CNT_W-1:0] body_cnt_t;
  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [VT_W-1:0] vt_t;
  typedef logic [GEN_W-1:0] gen_t;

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
    prow_t             slot;
  } entry_t;

  typedef struct packed {
    row_idx_t pos;
    iter_t    iter;
  } req_meta_t;

  // A row as its announcement carries it
  typedef struct packed {
    row_t              row;
    col_t [DC_MAX-1:0] cols;
    row_idx_t          pos;
  } prep_t;

  // Job registers of a context
  typedef struct packed {
    slot_t          slot;
    logic [ROW_W:0] m;
    field_e         field;
    dc_t            dc_max;
    lrow_t          l_row;
    lrow_t          t_row;
    lrow_t          start_lat;
    iter_t          max_iter;
    ts_t            deadline;
    pipe_t          offset;
  } job_t;

  function automatic col_mask_t mask_of(dc_t dc, edge_t [DC_MAX-1:0] edges);
    mask_of = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < dc) mask_of[edges[l].bank][edges[l].addr] = 1'b1;
    end
  endfunction

  // A row in flight as the write-back record keeps it
  typedef struct packed {
    dc_t                dc;
    bank_t [DC_MAX-1:0] bank;
    addr_t [DC_MAX-1:0] addr;
  } flight_cols_t;

  typedef struct packed {
    ctx_t         ctx;
    lrow_t        due;
    flight_cols_t cols;
  } flight_row_t;

  typedef logic [FQ_PTR_W-1:0] fq_ptr_t;
  typedef logic [FQ_PTR_W:0] fq_cnt_t;

  function automatic col_mask_t flight_mask_of(flight_cols_t cols);
    flight_mask_of = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < cols.dc) flight_mask_of[cols.bank[l]][cols.addr[l]] = 1'b1;
    end
  endfunction

  function automatic fq_ptr_t fq_at(fq_ptr_t ptr);
    return (32'(ptr) == FLIGHT_DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  function automatic body_ptr_t body_at(body_ptr_t base, body_ptr_t ofs);
    logic [BODY_PTR_W:0] sum;
    sum = (BODY_PTR_W + 1)'(base) + (BODY_PTR_W + 1)'(ofs);
    if (sum >= (BODY_PTR_W + 1)'(BODY_DEPTH)) sum = sum - (BODY_PTR_W + 1)'(BODY_DEPTH);
    return body_ptr_t'(sum);
  endfunction

  function automatic pipe_t pipe_of(pipe_t pos_low, pipe_t offset);
    return pipe_t'((PIPE_W + 1)'(pos_low) + (PIPE_W + 1)'(offset));
  endfunction

  // Issuer
  iss_state_e                         state_r;
  ctx_t                               act_r;
  job_t                               act_job;
  pipe_t                              act_offset;

  // Per context state
  job_t       [CTX_N-1:0]             job_r;
  pipe_t      [CTX_N-1:0]             offset_r;
  logic       [CTX_N-1:0]             launched_r;
  logic       [CTX_N-1:0]             fresh_r;
  row_idx_t   [CTX_N-1:0]             next_pos_r;
  iter_t      [CTX_N-1:0]             next_iter_r;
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

  logic                               start_fire;
  logic       [CTX_N-1:0]             bound_ready;
  logic       [CTX_N-1:0]             launch_fits_r;
  logic       [CTX_N-1:0]             stop;
  logic       [CTX_N-1:0]             stop_conv;
  logic       [CTX_N-1:0]             stop_max;
  logic       [CTX_N-1:0]             stop_wait_cut;
  logic                               stop_boundary_cut;
  logic       [CTX_N-1:0]             ready;
  logic                               preempt;
  logic                               leave;
  logic                               choose;
  ctx_t                               choose_ctx;
  logic       [CTX_N-1:0]             replan;
  logic                               launch_go;
  pipe_t                              launch_offset;
  logic                               issue;

  assign act_job    = job_r[act_r];
  assign act_offset = offset_r[act_r];

  // Start
  assign start_fire = i_start_valid && o_start_ready[i_start_ctx];

  always_comb begin
    for (int c = 0; c < CTX_N; c++) o_start_ready[c] = !present_r[c];
  end

  always_ff @(posedge i_clk) begin
    if (start_fire) begin
      job_r[i_start_ctx] <= '{
          slot: i_start_slot,
          m: i_start_par.m,
          field: i_start_par.field,
          dc_max: i_start_par.dc_max,
          l_row: lrow_t'(l_row_of(i_start_par.field, 32'(i_start_par.dc_max))),
          t_row: lrow_t'(t_row_of(i_start_par.field)),
          start_lat: lrow_t'(start_lat_of(i_start_par.field)),
          max_iter: i_start_max_iter,
          deadline: i_start_deadline,
          offset: i_start_offset
      };
    end
  end

  // A context is ready to issue once its go is seen, until it stops
  always_comb begin
    for (int c = 0; c < CTX_N; c++) ready[c] = present_r[c] && !stopped_r[c] && i_go[c];
  end

  assign preempt = act_r != ctx_t'(URGENT) && ready[URGENT];
  assign leave = state_r != ISS_IDLE && (stop[act_r] || preempt);
  assign choose = state_r == ISS_IDLE && (ready & ~stop) != '0;
  assign choose_ctx = (ready[URGENT] && !stop[URGENT]) ? ctx_t'(URGENT) : ctx_t'(0);

  // Table port
  logic      [ TAB_LAT-1:0] pf_read_r;
  req_meta_t [ TAB_LAT-1:0] pf_meta_r;
  logic                     pf_room;
  logic                     pf_req;
  row_idx_t                 pf_pos_r;
  iter_t                    pf_iter_r;
  logic                     pf_done_r;
  logic      [   CTX_N-1:0] plan_req;
  row_idx_t  [   CTX_N-1:0] plan_req_pos;
  logic      [   CTX_N-1:0] plan_gnt;
  logic      [   CTX_N-1:0] launch_have_r;
  logic                     pf_arrive;
  logic      [BODY_CNT_W:0] pf_pending;
  logic                     plan_first;

  // Body queue and head
  entry_t                   body_q        [BODY_DEPTH];
  body_ptr_t                body_rd_r;
  body_ptr_t                body_wr_r;
  body_cnt_t                body_cnt_r;
  logic                     head_valid_r;
  entry_t                   head_r;
  col_mask_t                head_mask_r;
  pipe_t                    head_pipe;
  logic                     head_load;
  entry_t                   arrive_entry;

  always_comb begin
    pf_pending = (BODY_CNT_W + 1)'(body_cnt_r) + (BODY_CNT_W + 1)'(head_valid_r);
    for (int s = 0; s < TAB_LAT; s++) begin
      if (pf_read_r[s]) pf_pending = pf_pending + 1'b1;
    end
  end

  // The issuer reads first, except that its own planner goes first while the launch waits for its
  // plan. The urgent planner goes before the bulk one, because its plan is on the urgent start path.
  assign plan_first = state_r == ISS_WAIT && plan_req[act_r] && !launch_have_r[act_r] &&
      !(bound_ready[act_r] && launch_fits_r[act_r]);
  assign pf_room = state_r != ISS_IDLE && !pf_done_r && !leave &&
      pf_pending - (BODY_CNT_W + 1)'(issue) < (BODY_CNT_W + 1)'(QUEUE_ROWS);
  assign pf_req = pf_room && !plan_first;

  always_comb begin
    plan_gnt = '0;
    if (!pf_req) begin
      if (plan_first) plan_gnt[act_r] = 1'b1;
      else if (plan_req[URGENT]) plan_gnt[URGENT] = 1'b1;
      else plan_gnt[0] = 1'b1;
    end
  end

  assign o_tab_req = pf_req || plan_req != '0;
  always_comb begin
    o_tab_slot = act_job.slot;
    o_tab_pos  = pf_pos_r;
    if (!pf_req) begin
      for (int c = 0; c < CTX_N; c++) begin
        if (plan_gnt[c]) begin
          o_tab_slot = job_r[c].slot;
          o_tab_pos  = plan_req_pos[c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_read_r <= '0;
    end else begin
      pf_read_r[0] <= pf_req;
      for (int s = 1; s < TAB_LAT; s++) pf_read_r[s] <= pf_read_r[s-1] && !leave;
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
    arrive_entry.row  = i_tab_row;
    arrive_entry.cols = i_tab_cols;
    arrive_entry.pos  = pf_meta_r[TAB_LAT-1].pos;
    arrive_entry.iter = pf_meta_r[TAB_LAT-1].iter;
    arrive_entry.slot = prow_t'(pf_meta_r[TAB_LAT-1].pos >> PIPE_W);
  end

  // Prefetch position, from the chosen context's next row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_pos_r  <= '0;
      pf_iter_r <= '0;
      pf_done_r <= 1'b1;
    end else if (choose) begin
      pf_pos_r  <= next_pos_r[choose_ctx];
      pf_iter_r <= next_iter_r[choose_ctx];
      pf_done_r <= next_iter_r[choose_ctx] > job_r[choose_ctx].max_iter;
    end else if (pf_req) begin
      if (ROW_W'(pf_pos_r) == ROW_W'(act_job.m - 1'b1)) begin
        pf_pos_r  <= '0;
        pf_iter_r <= pf_iter_r + 1'b1;
        pf_done_r <= pf_iter_r == act_job.max_iter;
      end else begin
        pf_pos_r <= pf_pos_r + 1'b1;
      end
    end
  end

  // Queue
  assign head_load = (!head_valid_r || issue) && body_cnt_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || leave || state_r == ISS_IDLE) begin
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

  assign head_pipe = pipe_of(pipe_t'(head_r.pos), act_offset);

  // Planners, one per context
  logic  [CTX_N-1:0] plan_valid;
  iter_t [CTX_N-1:0] plan_iter;
  vt_t   [CTX_N-1:0] plan_start;
  vt_t   [CTX_N-1:0] plan_last_wb;
  iter_t [CTX_N-1:0] plan_allow;
  logic  [CTX_N-1:0] planner_start;
  logic  [CTX_N-1:0] planner_clear;
  logic  [CTX_N-1:0] running;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      running[c] = state_r == ISS_RUN && act_r == ctx_t'(c);
      // A waiting job may have the rest of its launch iteration and the next one planned
      if (running[c]) plan_allow[c] = iters_r[c] + 1'b1;
      else if (next_pos_r[c] == '0) plan_allow[c] = next_iter_r[c];
      else plan_allow[c] = next_iter_r[c] + 1'b1;
      planner_start[c] = (start_fire && i_start_ctx == ctx_t'(c)) || replan[c];
      planner_clear[c] = stop[c] || i_abort[c];
    end
  end

  for (genvar c = 0; c < CTX_N; c++) begin : g_planner
    irb_planner #(
        .VT_W(VT_W)
    ) u_planner (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_start       (planner_start[c]),
        .i_start_pos   (replan[c] ? next_pos_r[c] : row_idx_t'(0)),
        .i_start_iter  (replan[c] ? next_iter_r[c] : iter_t'(1)),
        .i_clear       (planner_clear[c]),
        .i_m           (job_r[c].m),
        .i_l_row       (job_r[c].l_row),
        .i_t_row       (job_r[c].t_row),
        .i_offset      (job_r[c].offset),
        .i_max_iter    (job_r[c].max_iter),
        .i_allow_iter  (plan_allow[c]),
        .o_req         (plan_req[c]),
        .o_req_pos     (plan_req_pos[c]),
        .i_gnt         (plan_gnt[c]),
        .i_row         (i_tab_row),
        .o_plan_valid  (plan_valid[c]),
        .o_plan_iter   (plan_iter[c]),
        .o_plan_start  (plan_start[c]),
        .o_plan_last_wb(plan_last_wb[c])
    );
  end

  // Plan report, the bulk plan one cycle late when both arrive together
  logic  hold_valid_r;
  iter_t hold_iter_r;
  vt_t   hold_start_r;
  vt_t   hold_wb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_valid_r <= 1'b0;
    else hold_valid_r <= plan_valid[0] && plan_valid[URGENT];
  end

  always_ff @(posedge i_clk) begin
    hold_iter_r  <= plan_iter[0];
    hold_start_r <= plan_start[0];
    hold_wb_r    <= plan_last_wb[0];
  end

  always_comb begin
    o_plan_valid   = plan_valid != '0 || hold_valid_r;
    o_plan_ctx     = ctx_t'(0);
    o_plan_iter    = plan_iter[0];
    o_plan_start   = plan_start[0];
    o_plan_last_wb = plan_last_wb[0];
    if (plan_valid[URGENT]) begin
      o_plan_ctx     = ctx_t'(URGENT);
      o_plan_iter    = plan_iter[URGENT];
      o_plan_start   = plan_start[URGENT];
      o_plan_last_wb = plan_last_wb[URGENT];
    end else if (hold_valid_r) begin
      o_plan_iter    = hold_iter_r;
      o_plan_start   = hold_start_r;
      o_plan_last_wb = hold_wb_r;
    end
  end

  // Plans per context. The first plan after a planner start covers the launch row's iteration from
  // the launch row, and it is kept apart for the launch and the waiting check.
  logic  [CTX_N-1:0]      plan_have_r;
  logic  [CTX_N-1:0][1:0] plan_age_r;
  iter_t [CTX_N-1:0]      plan_iter_r;
  vt_t   [CTX_N-1:0]      plan_start_r;
  vt_t   [CTX_N-1:0]      plan_wb_r;
  logic  [CTX_N-1:0]      first_pend_r;
  logic  [CTX_N-1:0][1:0] launch_age_r;
  ts_t   [CTX_N-1:0]      launch_span_r;
  logic  [CTX_N-1:0]      plan_ready;
  logic  [CTX_N-1:0]      launch_ready;
  logic                   first_issue;

  assign first_issue = issue && fresh_r[act_r];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (!i_rst_n || planner_start[c] || planner_clear[c]) begin
        plan_have_r[c]   <= 1'b0;
        plan_age_r[c]    <= '0;
        first_pend_r[c]  <= 1'b1;
        launch_have_r[c] <= 1'b0;
        launch_age_r[c]  <= '0;
      end else begin
        if (plan_valid[c]) begin
          plan_have_r[c]  <= 1'b1;
          plan_age_r[c]   <= '0;
          first_pend_r[c] <= 1'b0;
        end else if (plan_age_r[c] != 2'd2) begin
          plan_age_r[c] <= plan_age_r[c] + 1'b1;
        end
        if (plan_valid[c] && first_pend_r[c]) begin
          launch_have_r[c] <= 1'b1;
          launch_age_r[c]  <= '0;
        end else if (first_issue && act_r == ctx_t'(c)) begin
          launch_have_r[c] <= 1'b0;
        end else if (launch_age_r[c] != 2'd2) begin
          launch_age_r[c] <= launch_age_r[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (plan_valid[c]) begin
        plan_iter_r[c]  <= plan_iter[c];
        plan_start_r[c] <= plan_start[c];
        plan_wb_r[c]    <= plan_last_wb[c];
      end
      if (plan_valid[c] && first_pend_r[c]) begin
        launch_span_r[c] <= ts_t'(vt_t'(plan_last_wb[c] - plan_start[c]));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      plan_ready[c]   = plan_have_r[c] && plan_age_r[c] == 2'd2;
      launch_ready[c] = launch_have_r[c] && launch_age_r[c] == 2'd2;
    end
  end

  // Deadline: a fits flag says that the current cycle is no later than its limit. The timestamp is
  // taken two cycles ahead so that neither subtraction sits in the issue path.
  ts_t              now_ahead_r;
  ts_t              limit_r;
  logic             fits_r;
  ts_t  [CTX_N-1:0] launch_limit_r;

  // A new job may launch before its first plan on a bound of its first iteration. No row waits longer
  // than L_row after the row before it when the pipelines start empty, so W_1 is at most M L_row.
  typedef logic [ROW_W+LROW_W:0] bound_t;
  bound_t [CTX_N-1:0]      bound_r;
  logic   [CTX_N-1:0][1:0] bound_age_r;
  ts_t    [CTX_N-1:0]      launch_span;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      bound_r[c] <= bound_t'(job_r[c].m) * bound_t'(job_r[c].l_row);
      if (!i_rst_n || (start_fire && i_start_ctx == ctx_t'(c))) bound_age_r[c] <= '0;
      else if (bound_age_r[c] != 2'd3) bound_age_r[c] <= bound_age_r[c] + 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      bound_ready[c] = !launched_r[c] && bound_age_r[c] == 2'd3;
      launch_span[c] = launch_have_r[c] ? launch_span_r[c] : ts_t'(bound_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    now_ahead_r <= i_now + ts_t'(2);
    limit_r <= act_job.deadline - ts_t'(vt_t'(plan_wb_r[act_r] - plan_start_r[act_r]));
    fits_r <= act_job.deadline == '0 || $signed(limit_r - now_ahead_r) >= 0;
    for (int c = 0; c < CTX_N; c++) begin
      launch_limit_r[c] <= job_r[c].deadline - launch_span[c] - ts_t'(job_r[c].start_lat) - 1'b1;
      launch_fits_r[c]  <= job_r[c].deadline == '0 || $signed(launch_limit_r[c] - now_ahead_r) >= 0;
    end
  end

  // Generators: cycles until an announcement to each pipeline would start its generators at once
  gen_t  [  PIPES-1:0] gen_wait_r;
  pipe_t               last_prep_pipe_r;
  logic  [QUIET_W-1:0] prep_quiet_r;
  logic                gens_idle;
  logic                gens_free;

  always_comb begin
    gens_idle = 1'b1;
    for (int p = 0; p < PIPES; p++) begin
      if (gen_wait_r[p] != '0) gens_idle = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_wait_r       <= '0;
      last_prep_pipe_r <= '0;
      prep_quiet_r     <= QUIET_W'(PREP_DRAIN);
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (o_prep_valid && o_prep_pipe == pipe_t'(p)) begin
          gen_wait_r[p] <= gen_wait_r[p] + gen_t'(act_job.t_row) - 1'b1;
        end else if (gen_wait_r[p] != '0) begin
          gen_wait_r[p] <= gen_wait_r[p] - 1'b1;
        end
      end
      if (o_prep_valid) begin
        last_prep_pipe_r <= o_prep_pipe;
        prep_quiet_r     <= '0;
      end else if (prep_quiet_r != QUIET_W'(PREP_DRAIN)) begin
        prep_quiet_r <= prep_quiet_r + 1'b1;
      end
    end
  end

  // A new job takes its start offset on idle generators, otherwise the pipeline after the one
  // announced last, whose generators free first
  always_comb begin
    if (launched_r[act_r]) launch_offset = act_offset;
    else if (gens_idle) launch_offset = act_job.offset;
    else launch_offset = pipe_t'((PIPE_W + 1)'(last_prep_pipe_r) + 1'b1);
  end

  // Launch: rows below 2P of the launch are announced at fixed offsets from it, and the launch row
  // issues START_LAT cycles after it
  lrow_t              launch_cnt_r;
  lrow_t              prep_due_r;
  lrow_t              prep_group_r;
  pipe_t              prep_lane_r;
  row_idx_t           prep_idx_r;
  logic               launch_ok;
  logic               launch_prep;
  logic               run_prep;
  prep_t              prep_entry;
  logic     [ROW_W:0] launch_rows;
  logic     [ROW_W:0] rows_left;
  ctx_t               other;
  logic               shared;

  assign other = ~act_r;
  assign rows_left = act_job.m - (ROW_W + 1)'(next_pos_r[act_r]);
  always_comb begin
    if (next_iter_r[act_r] != iter_t'(1)) launch_rows = '0;
    else if (rows_left < (ROW_W + 1)'(PREP_AHEAD)) launch_rows = rows_left;
    else launch_rows = (ROW_W + 1)'(PREP_AHEAD);
  end

  // The pipelines carry rows of both contexts only when every row in flight has the same L_row
  assign shared = !present_r[other] || job_r[other].field == act_job.field && job_r[other].dc_max == act_job.dc_max;

  always_comb begin
    gens_free = 1'b1;
    for (int k = 0; k < PIPES; k++) begin
      if ((ROW_W + 1)'(k) < launch_rows && gen_wait_r[pipe_of(
              pipe_t'(next_pos_r[act_r])+pipe_t'(k), launch_offset
          )] > gen_t'(k + 1))
        gens_free = 1'b0;
    end
  end

  always_comb begin
    launch_ok = state_r == ISS_WAIT && !leave && (launch_ready[act_r] || bound_ready[act_r]) &&
        i_go[act_r] &&
        flight_r[act_r] == '0 && gens_free && head_valid_r &&
        (ROW_W + 1)'(body_cnt_r) + 1'b1 >= launch_rows &&
        (shared || (flight_r[other] == '0 && prep_quiet_r == QUIET_W'(PREP_DRAIN)));
  end

  assign launch_go = launch_ok && launch_fits_r[act_r];
  assign o_launch_valid = launch_go;
  assign o_launch_ctx = act_r;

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
          prep_group_r <= prep_group_r + act_job.t_row;
          prep_due_r   <= prep_group_r + act_job.t_row;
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

  assign cols_free = ~|(head_mask_r & busy_r[act_r] & ~clear_mask[act_r]);
  assign pipe_free = pipe_wait_r[head_pipe] == '0;
  assign boundary = head_r.pos == '0 && !fresh_r[act_r];
  assign issue_basic = state_r == ISS_RUN && head_valid_r && i_go[act_r] && pipe_free && cols_free &&
      !stop_conv[act_r] && !preempt;
  assign boundary_ok = plan_ready[act_r] && plan_iter_r[act_r] == head_r.iter && fits_r;
  assign issue = issue_basic && (!boundary || boundary_ok);

  entry_t run_entry;

  assign run_entry = body_q[body_at(body_rd_r, body_ptr_t'(PREP_AHEAD-1))];
  assign run_prep = issue && head_r.iter == iter_t'(1) && run_entry.iter == iter_t'(1) &&
      body_cnt_r >= body_cnt_t'(PREP_AHEAD);

  // Announcements of the run wait here, one per pipeline, until the pipeline's generators are free,
  // and then go out oldest first. Holding them here rather than behind the generators lets a leave
  // drop the ones that have not started, so they cannot delay the other context's launch.
  logic  [PIPES-1:0]            pend_valid_r;
  prep_t [PIPES-1:0]            pend_r;
  logic  [PIPES-1:0][PIPES-1:0] pend_older_r;
  logic  [PIPES-1:0]            pend_ready;
  logic  [PIPES-1:0]            pend_pick;
  logic                         run_announce;
  prep_t                        pend_entry;

  always_comb begin
    for (int p = 0; p < PIPES; p++) pend_ready[p] = pend_valid_r[p] && gen_wait_r[p] == '0;
    for (int p = 0; p < PIPES; p++) begin
      pend_pick[p] = pend_ready[p];
      for (int q = 0; q < PIPES; q++) begin
        if (pend_ready[q] && pend_older_r[q][p]) pend_pick[p] = 1'b0;
      end
    end
    run_announce = pend_ready != '0;
    pend_entry   = '0;
    for (int p = 0; p < PIPES; p++) begin
      if (pend_pick[p]) pend_entry = pend_entry | pend_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || leave || state_r != ISS_RUN) begin
      pend_valid_r <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (run_prep && head_pipe == pipe_t'(p)) pend_valid_r[p] <= 1'b1;
        else if (pend_pick[p]) pend_valid_r[p] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_prep) begin
      pend_r[head_pipe] <= '{row: run_entry.row, cols: run_entry.cols, pos: run_entry.pos};
      for (int q = 0; q < PIPES; q++) begin
        pend_older_r[q][head_pipe] <= pend_valid_r[q] && !pend_pick[q] && pipe_t'(q) != head_pipe;
        pend_older_r[head_pipe][q] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (state_r == ISS_RUN) prep_entry = pend_entry;
    else if (prep_idx_r == '0)
      prep_entry = '{row: head_r.row, cols: head_r.cols, pos: head_r.pos};
    else begin
      prep_entry = '{
          row: body_q[body_at(body_rd_r, body_ptr_t'(prep_idx_r-1'b1))].row,
          cols: body_q[body_at(body_rd_r, body_ptr_t'(prep_idx_r-1'b1))].cols,
          pos: body_q[body_at(body_rd_r, body_ptr_t'(prep_idx_r-1'b1))].pos
      };
    end
  end

  assign o_prep_valid = launch_prep || run_announce;
  assign o_prep_pipe  = pipe_of(pipe_t'(prep_entry.pos), act_offset);
  assign o_prep_ctx   = act_r;
  assign o_prep_row   = prep_entry.row;
  assign o_prep_cols  = prep_entry.cols;
  assign o_prep_pos   = prep_entry.pos;

  always_comb begin
    for (int l = 0; l < DC_MAX; l++) begin
      o_iss_first_touch[l] = dc_t'(l) < head_r.row.dc &&
          !touched_r[act_r][head_r.row.edges[l].bank][head_r.row.edges[l].addr];
    end
  end

  assign o_iss_valid      = issue;
  assign o_iss_pipe       = head_pipe;
  assign o_iss_ctx        = act_r;
  assign o_iss_row        = head_r.row;
  assign o_iss_cols       = head_r.cols;
  assign o_iss_pos        = head_r.pos;
  assign o_iss_slot       = head_r.slot;
  assign o_iss_iter       = head_r.iter;
  assign o_iss_first_iter = head_r.iter == iter_t'(1);

  // T_row spacing per pipeline, whichever context took the previous row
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

  // Stops
  assign stop_boundary_cut = issue_basic && boundary && plan_ready[act_r] &&
      plan_iter_r[act_r] == head_r.iter && !fits_r;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      stop_conv[c] = i_conv_valid && i_conv_ctx == ctx_t'(c) && present_r[c] && !stopped_r[c];
    end
  end

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      logic launched_now;
      launched_now = act_r == ctx_t'(c) && (state_r == ISS_LAUNCH || state_r == ISS_RUN);
      // A job with no iterations stops at its go with nothing to launch, because its decisions are
      // the channel hard decisions, and these are in only from the go
      stop_max[c]  = ready[c] && job_r[c].max_iter == '0;
      if (issue && act_r == ctx_t'(c) && head_r.iter == job_r[c].max_iter &&
          ROW_W'(head_r.pos) == ROW_W'(job_r[c].m - 1'b1))
        stop_max[c] = 1'b1;
      // A suspended job is checked only once its own rows have drained, so that a cut never meets a
      // write-back, and not at all once its kept row is past its last iteration
      stop_wait_cut[c] = ready[c] && !launched_now && launch_ready[c] && !launch_fits_r[c] &&
          job_r[c].max_iter != '0 && flight_r[c] == '0 && next_iter_r[c] <= job_r[c].max_iter;
      stop[c] = stop_conv[c] || stop_max[c] || stop_wait_cut[c] ||
          (stop_boundary_cut && act_r == ctx_t'(c));
    end
  end

  // A context left in mid-job plans again from its next row
  always_comb begin
    replan = '0;
    if (leave && !stop[act_r] && state_r == ISS_RUN && !fresh_r[act_r]) replan[act_r] = 1'b1;
  end

  // Issuer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ISS_IDLE;
      act_r   <= '0;
    end else begin
      case (state_r)
        ISS_IDLE: begin
          if (choose) begin
            state_r <= ISS_WAIT;
            act_r   <= choose_ctx;
          end
        end
        ISS_WAIT: begin
          if (leave) state_r <= ISS_IDLE;
          else if (launch_go) state_r <= ISS_LAUNCH;
        end
        ISS_LAUNCH: begin
          if (leave) state_r <= ISS_IDLE;
          else if (launch_cnt_r == act_job.start_lat - 1'b1) state_r <= ISS_RUN;
        end
        ISS_RUN: if (leave) state_r <= ISS_IDLE;
        default: state_r <= ISS_IDLE;
      endcase
    end
  end

  // Next row and offset per context
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (!i_rst_n) begin
        launched_r[c] <= 1'b0;
        fresh_r[c]    <= 1'b0;
      end else if (start_fire && i_start_ctx == ctx_t'(c)) begin
        next_pos_r[c]  <= '0;
        next_iter_r[c] <= iter_t'(1);
        launched_r[c]  <= 1'b0;
        fresh_r[c]     <= 1'b0;
      end else begin
        if (launch_go && act_r == ctx_t'(c)) begin
          offset_r[c]   <= launch_offset;
          launched_r[c] <= 1'b1;
          fresh_r[c]    <= 1'b1;
        end else if (first_issue && act_r == ctx_t'(c)) begin
          fresh_r[c] <= 1'b0;
        end
        if (issue && act_r == ctx_t'(c)) begin
          if (ROW_W'(head_r.pos) == ROW_W'(job_r[c].m - 1'b1)) begin
            next_pos_r[c]  <= '0;
            next_iter_r[c] <= head_r.iter + 1'b1;
          end else begin
            next_pos_r[c]  <= head_r.pos + 1'b1;
            next_iter_r[c] <= head_r.iter;
          end
        end
      end
    end
  end

  // Lists announced by a left context are dropped once its issued rows have taken theirs
  logic               flush_pend_r;
  ctx_t               flush_ctx_r;
  logic [FLUSH_W-1:0] flush_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_pend_r <= 1'b0;
      flush_cnt_r  <= '0;
    end else if (leave && (state_r == ISS_LAUNCH || state_r == ISS_RUN)) begin
      flush_pend_r <= 1'b1;
      flush_cnt_r  <= '0;
    end else if (flush_pend_r) begin
      flush_cnt_r <= flush_cnt_r + 1'b1;
      if (flush_cnt_r == FLUSH_W'(FETCH_LAT - 1)) flush_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (leave && (state_r == ISS_LAUNCH || state_r == ISS_RUN)) flush_ctx_r <= act_r;
  end

  assign o_flush_valid = flush_pend_r && flush_cnt_r == FLUSH_W'(FETCH_LAT - 1);
  assign o_flush_ctx   = flush_ctx_r;

  // Write-back record. The columns a write-back frees must not come from the write-back port, whose
  // path through the interlock to the issue and prepare outputs misses the clock. Every row in flight
  // has the same L_row, so rows write back in issue order, at most one per cycle, exactly L_row after
  // their issue, and we keep our own queue of them and form the clear mask one cycle ahead.
  flight_row_t [FLIGHT_DEPTH-1:0] fq_r;
  fq_ptr_t                        fq_wr_r;
  fq_ptr_t                        fq_rd_r;
  fq_cnt_t                        fq_cnt_r;
  lrow_t                          fq_cycle_r;
  logic                           fq_pop;
  logic                           wb_now_r;
  ctx_t                           wb_now_ctx_r;
  col_mask_t                      wb_now_mask_r;

  assign fq_pop = fq_cnt_r != '0 && fq_r[fq_rd_r].due == fq_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fq_wr_r    <= '0;
      fq_rd_r    <= '0;
      fq_cnt_r   <= '0;
      fq_cycle_r <= '0;
      wb_now_r   <= 1'b0;
    end else begin
      fq_cycle_r <= fq_cycle_r + 1'b1;
      if (issue) fq_wr_r <= fq_at(fq_wr_r);
      if (fq_pop) fq_rd_r <= fq_at(fq_rd_r);
      fq_cnt_r <= fq_cnt_r + fq_cnt_t'(issue) - fq_cnt_t'(fq_pop);
      wb_now_r <= fq_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      fq_r[fq_wr_r].ctx <= act_r;
      fq_r[fq_wr_r].due <= fq_cycle_r + act_job.l_row - 1'b1;
      fq_r[fq_wr_r].cols.dc <= head_r.row.dc;
      for (int l = 0; l < DC_MAX; l++) begin
        fq_r[fq_wr_r].cols.bank[l] <= head_r.row.edges[l].bank;
        fq_r[fq_wr_r].cols.addr[l] <= head_r.row.edges[l].addr;
      end
    end
    wb_now_ctx_r  <= fq_r[fq_rd_r].ctx;
    wb_now_mask_r <= flight_mask_of(fq_r[fq_rd_r].cols);
  end

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      clear_mask[c] = (wb_now_r && wb_now_ctx_r == ctx_t'(c)) ? wb_now_mask_r : '0;
    end
  end

  // Busy, touched and in-flight state per context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      touched_r <= '0;
    end else begin
      for (int c = 0; c < CTX_N; c++) begin
        busy_r[c] <= (busy_r[c] & ~clear_mask[c]) |
            ((issue && act_r == ctx_t'(c)) ? head_mask_r : '0);
        if (start_fire && i_start_ctx == ctx_t'(c)) touched_r[c] <= '0;
        else if (issue && act_r == ctx_t'(c)) touched_r[c] <= touched_r[c] | head_mask_r;
      end
    end
  end

  // Job records and done
  flight_t [CTX_N-1:0] flight_nxt;
  logic    [CTX_N-1:0] done_take;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      flight_nxt[c] = flight_r[c] + flight_t'(issue && act_r == ctx_t'(c));
      for (int p = 0; p < PIPES; p++) begin
        if (i_wb_valid[p] && i_wb_ctx[p] == ctx_t'(c)) flight_nxt[c] = flight_nxt[c] - 1'b1;
      end
    end
    done_take = '0;
    for (int c = CTX_N - 1; c >= 0; c--) begin
      if (done_pend_r[c] && !i_done_hold[c] && !i_abort[c] && done_take == '0) done_take[c] = 1'b1;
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
          if (issue && act_r == ctx_t'(c)) begin
            issued_r[c] <= issued_r[c] + 1'b1;
            if (head_r.pos == '0) iters_r[c] <= head_r.iter;
          end
          if (stop[c]) begin
            stopped_r[c] <= 1'b1;
            if (stop_wait_cut[c] || (stop_boundary_cut && act_r == ctx_t'(c))) cut_r[c] <= 1'b1;
          end
          // A convergence can also arrive while the job drains after its last issue
          if (i_conv_valid && i_conv_ctx == ctx_t'(c) && present_r[c] && !conv_r[c]) begin
            conv_r[c]      <= 1'b1;
            discarded_r[c] <= ROWS_W'(flight_r[c]);
          end
          if (stopped_r[c] && flight_nxt[c] == '0 && !done_pend_r[c] && present_r[c]) begin
            done_pend_r[c] <= 1'b1;
          end
          if (done_take[c] || i_abort[c]) begin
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
  assign o_stop = stop;

  // Table sizes and list parameters belong to other units, and the write-back rows are only checked
  // against our own record
  logic unused_inputs;
  assign unused_inputs = ^{i_start_par.n, i_start_par.k, i_start_par.offset, i_start_par.scale,
                           run_entry.slot, i_wb_row};

  if (PIPES != (1 << PIPE_W)) begin : g_pipes_check
    $error("irb_sched: PIPES must be a power of two");
  end

  if (CTX_N != 2) begin : g_ctx_check
    $error("irb_sched: the issuer serves exactly a bulk and an urgent context");
  end

`ifndef SYNTHESIS
  // Queue bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_cnt_r <= body_cnt_t'(BODY_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pf_arrive && !head_load |-> body_cnt_r < body_cnt_t'(BODY_DEPTH));

  // The row announced with an issue is already queued
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && head_r.iter == iter_t'(1) && 32'(head_r.pos) + PREP_AHEAD < 32'(act_job.m) |->
      run_prep);

  // One waiting announcement per pipeline, and announcements start their generators at once
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_prep |-> !pend_valid_r[head_pipe] || pend_pick[head_pipe]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prep_valid |-> gen_wait_r[o_prep_pipe] == '0);

  // Issue rule
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> (head_mask_r & busy_r[act_r] & ~clear_mask[act_r]) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> pipe_wait_r[head_pipe] == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> 32'(head_pipe) == (32'(head_r.pos) + 32'(offset_r[act_r])) % PIPES);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> head_r.pos == next_pos_r[act_r] && head_r.iter == next_iter_r[act_r]);

  // No bulk row issues while an urgent job is ready
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && act_r != ctx_t'(URGENT) |-> !ready[URGENT]);

  // Rows of both contexts share a pipeline only with equal L_row
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && flight_r[other] != '0 |-> job_r[other].l_row == act_job.l_row);

  // The planner stays ahead of the issuer
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_basic && boundary |-> plan_ready[act_r] && plan_iter_r[act_r] == head_r.iter);

  // One flush at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leave && (state_r == ISS_LAUNCH || state_r == ISS_RUN) |-> !flush_pend_r);

  // The write-back record matches the write-back ports
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_wb_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wb_valid != '0) == wb_now_r);
  for (genvar p = 0; p < PIPES; p++) begin : g_record_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wb_valid[p] |-> i_wb_ctx[p] == wb_now_ctx_r &&
        mask_of(
        i_wb_row[p].dc, i_wb_row[p].edges
    ) == wb_now_mask_r);
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> 32'(fq_cnt_r) < FLIGHT_DEPTH || fq_pop);

  // Write-back never frees a column that is not busy
  for (genvar c = 0; c < CTX_N; c++) begin : g_ctx_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (clear_mask[c] & ~busy_r[c]) == '0);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flight_nxt[c] <= flight_t'(QUEUE_ROWS * PIPES * 2));
  end

  // Write-back arrives exactly L_row after issue, in issue order on every pipeline, and issued costs
  // follow the plan of the launch
  longint unsigned cycle_q;
  longint unsigned first_issue_q[CTX_N];
  longint unsigned wb_due_q[PIPES][$];
  ctx_t wb_ctx_q[PIPES][$];
  logic [PIPES-1:0] wb_due;
  vt_t plan_wb_q[CTX_N][1 << ITER_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_q <= 0;
      for (int p = 0; p < PIPES; p++) begin
        wb_due_q[p].delete();
        wb_ctx_q[p].delete();
      end
    end else begin
      cycle_q <= cycle_q + 1;
      if (issue) begin
        wb_due_q[head_pipe].push_back(cycle_q + longint'(act_job.l_row));
        wb_ctx_q[head_pipe].push_back(act_r);
      end
      for (int p = 0; p < PIPES; p++) begin
        if (wb_due[p]) begin
          void'(wb_due_q[p].pop_front());
          void'(wb_ctx_q[p].pop_front());
        end
      end
      for (int c = 0; c < CTX_N; c++) begin
        if (plan_valid[c]) plan_wb_q[c][plan_iter[c]] <= plan_last_wb[c];
      end
      if (first_issue) first_issue_q[act_r] <= cycle_q;
    end
  end

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      wb_due[p] = wb_due_q[p].size() != 0 && wb_due_q[p][0] == cycle_q;
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_wb_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_valid[p] == wb_due[p]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wb_valid[p] |-> i_wb_ctx[p] == wb_ctx_q[p][0]);
  end

  vt_t issued_start;
  assign issued_start = first_issue ? '0 : vt_t'(cycle_q - first_issue_q[act_r]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && head_r.pos == '0 && !first_issue |->
      plan_iter_r[act_r] == head_r.iter && issued_start == plan_start_r[act_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch_go |-> launch_ready[act_r] || bound_ready[act_r]);

  // The plan of an iteration is there before its last row issues
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && ROW_W'(head_r.pos) == ROW_W'(act_job.m - 1'b1) |->
      plan_have_r[act_r] && plan_iter_r[act_r] >= head_r.iter);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && ROW_W'(head_r.pos) == ROW_W'(act_job.m - 1'b1) |->
      vt_t'(issued_start + vt_t'(act_job.l_row)) == plan_wb_q[act_r][head_r.iter]);

  // The launch leads the launch row by exactly START_LAT
  longint unsigned launch_q;
  always_ff @(posedge i_clk) begin
    if (launch_go && !leave) launch_q <= cycle_q + 1;
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_issue |-> cycle_q == launch_q + longint'(act_job.start_lat));

  // A job with no iterations reads no row and issues nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ISS_IDLE && act_job.max_iter == '0 |-> !pf_req && !o_prep_valid && !issue);

  // Handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(done_take));
  for (genvar c = 0; c < CTX_N; c++) begin : g_abort_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_abort[c] |-> present_r[c] && !i_go[c] && !(start_fire && i_start_ctx == ctx_t'(c)));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_abort[c] |-> flight_r[c] == '0 && !(state_r != ISS_IDLE && act_r == ctx_t'(c)));
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_conv_valid |-> present_r[i_conv_ctx]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> !(i_conv_valid && i_conv_ctx == act_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(plan_gnt));

  // Deadline reached in the cycle an iteration would start
  c_deadline_at_iteration_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_boundary_cut && $past(fits_r) && $past(act_r) == act_r);

  for (genvar c = 0; c < CTX_N; c++) begin : g_deadline_covers
    c_deadline_at_launch :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_wait_cut[c] && $past(launch_fits_r[c]));
  end
`endif

endmodule
