// Plans and deadline checks of the scheduler
// Each context has its own planner. We keep the plan of the iteration the issuer is in or about to
// start, and apart from it the first plan after a planner start, which covers the launch row's
// iteration and serves the launch and the waiting check. A new job may launch before that plan on its
// table slot's span, the exact first-iteration W_1 - I_1 from empty pipelines. The late flags tell a
// waiting job from the cycle after its start that no launch can meet its deadline any more, on the
// span while its next row is its first and on L_row, the least any plan can be, otherwise.
module irb_sched_plan
  import irb_pkg::*;
  import irb_sched_pkg::*;
#(
    parameter int unsigned CTX_N           = 2,
    parameter int unsigned VT_W            = 16,
    parameter int unsigned SPAN_W          = 16,
    parameter int unsigned SLOTS           = 1 << SLOT_W,
    parameter int unsigned START_LAT_GF64  = start_lat_of(FIELD_GF64),
    parameter int unsigned START_LAT_GF256 = start_lat_of(FIELD_GF256)
) (
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // Job start, as the port gives it
    input ts_t    i_start_deadline,
    input slot_t  i_start_slot,
    input field_e i_start_field,

    // Jobs and their progress
    input logic     [CTX_N-1:0] i_start,
    input logic     [CTX_N-1:0] i_replan,
    input logic     [CTX_N-1:0] i_clear,
    input job_t     [CTX_N-1:0] i_job,
    input row_idx_t [CTX_N-1:0] i_next_pos,
    input iter_t    [CTX_N-1:0] i_next_iter,
    input iter_t    [CTX_N-1:0] i_iters,
    input logic     [CTX_N-1:0] i_running,
    input logic     [CTX_N-1:0] i_launched,
    input logic     [CTX_N-1:0] i_first_issue,
    input ctx_t                 i_act,

    // First-iteration span of each table slot
    input logic [SLOTS-1:0][SPAN_W-1:0] i_slot_span,

    // Table reads of the planners
    output logic     [CTX_N-1:0] o_req,
    output row_idx_t [CTX_N-1:0] o_req_pos,
    input  logic     [CTX_N-1:0] i_gnt,
    input  row_t                 i_tab_row,

    // Plans per context
    output logic  [CTX_N-1:0]           o_plan_ready,
    output logic  [CTX_N-1:0]           o_plan_have,
    output iter_t [CTX_N-1:0]           o_plan_iter,
    output logic  [CTX_N-1:0][VT_W-1:0] o_plan_start,
    output logic  [CTX_N-1:0]           o_launch_ready,
    output logic  [CTX_N-1:0]           o_launch_have,
    output logic  [CTX_N-1:0]           o_bound_ready,
    output logic  [CTX_N-1:0]           o_launch_fits,
    output logic                        o_fits,
    output logic  [CTX_N-1:0]           o_late_span,
    output logic  [CTX_N-1:0]           o_late_row,

    // Plans as the planners make them
    output logic  [CTX_N-1:0]           o_new_valid,
    output iter_t [CTX_N-1:0]           o_new_iter,
    output logic  [CTX_N-1:0][VT_W-1:0] o_new_last_wb,

    // Plan report, the bulk plan one cycle late when both arrive together
    output logic             o_plan_valid,
    output ctx_t             o_plan_ctx,
    output iter_t            o_plan_iter_out,
    output logic  [VT_W-1:0] o_plan_start_out,
    output logic  [VT_W-1:0] o_plan_last_wb
);

  localparam int unsigned URGENT = 1;

  typedef logic [VT_W-1:0] vt_t;

  // Planners
  logic  [CTX_N-1:0] plan_valid;
  iter_t [CTX_N-1:0] plan_iter;
  vt_t   [CTX_N-1:0] plan_start;
  vt_t   [CTX_N-1:0] plan_last_wb;
  iter_t [CTX_N-1:0] plan_allow;
  logic  [CTX_N-1:0] planner_start;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      // A waiting job may have the rest of its launch iteration and the next one planned
      if (i_running[c]) plan_allow[c] = i_iters[c] + 1'b1;
      else if (i_next_pos[c] == '0) plan_allow[c] = i_next_iter[c];
      else plan_allow[c] = i_next_iter[c] + 1'b1;
      planner_start[c] = i_start[c] || i_replan[c];
    end
  end

  for (genvar c = 0; c < CTX_N; c++) begin : g_planner
    irb_planner #(
        .VT_W(VT_W)
    ) u_planner (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_start       (planner_start[c]),
        .i_start_pos   (i_replan[c] ? i_next_pos[c] : row_idx_t'(0)),
        .i_start_iter  (i_replan[c] ? i_next_iter[c] : iter_t'(1)),
        .i_clear       (i_clear[c]),
        .i_m           (i_job[c].m),
        .i_l_row       (i_job[c].l_row),
        .i_t_row       (i_job[c].t_row),
        .i_offset      (i_job[c].offset),
        .i_max_iter    (i_job[c].max_iter),
        .i_allow_iter  (plan_allow[c]),
        .o_req         (o_req[c]),
        .o_req_pos     (o_req_pos[c]),
        .i_gnt         (i_gnt[c]),
        .i_row         (i_tab_row),
        .o_plan_valid  (plan_valid[c]),
        .o_plan_iter   (plan_iter[c]),
        .o_plan_start  (plan_start[c]),
        .o_plan_last_wb(plan_last_wb[c])
    );
  end

  assign o_new_valid   = plan_valid;
  assign o_new_iter    = plan_iter;
  assign o_new_last_wb = plan_last_wb;

  // Plan report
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
    o_plan_valid     = plan_valid != '0 || hold_valid_r;
    o_plan_ctx       = ctx_t'(0);
    o_plan_iter_out  = plan_iter[0];
    o_plan_start_out = plan_start[0];
    o_plan_last_wb   = plan_last_wb[0];
    if (plan_valid[URGENT]) begin
      o_plan_ctx       = ctx_t'(URGENT);
      o_plan_iter_out  = plan_iter[URGENT];
      o_plan_start_out = plan_start[URGENT];
      o_plan_last_wb   = plan_last_wb[URGENT];
    end else if (hold_valid_r) begin
      o_plan_iter_out  = hold_iter_r;
      o_plan_start_out = hold_start_r;
      o_plan_last_wb   = hold_wb_r;
    end
  end

  // Plans per context
  logic [CTX_N-1:0][1:0] plan_age_r;
  vt_t  [CTX_N-1:0]      plan_wb_r;
  logic [CTX_N-1:0]      first_pend_r;
  logic [CTX_N-1:0][1:0] launch_age_r;
  ts_t  [CTX_N-1:0]      launch_span_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (!i_rst_n || planner_start[c] || i_clear[c]) begin
        o_plan_have[c]   <= 1'b0;
        plan_age_r[c]    <= '0;
        first_pend_r[c]  <= 1'b1;
        o_launch_have[c] <= 1'b0;
        launch_age_r[c]  <= '0;
      end else begin
        if (plan_valid[c]) begin
          o_plan_have[c]  <= 1'b1;
          plan_age_r[c]   <= '0;
          first_pend_r[c] <= 1'b0;
        end else if (plan_age_r[c] != 2'd2) begin
          plan_age_r[c] <= plan_age_r[c] + 1'b1;
        end
        // A first plan that arrives after the launch row has issued, as it does behind a launch on the
        // span, is no launch plan, and a flush would otherwise cut the job on it
        if (i_first_issue[c]) begin
          o_launch_have[c] <= 1'b0;
          first_pend_r[c]  <= 1'b0;
        end else if (plan_valid[c] && first_pend_r[c]) begin
          o_launch_have[c] <= 1'b1;
          launch_age_r[c]  <= '0;
        end else if (launch_age_r[c] != 2'd2) begin
          launch_age_r[c] <= launch_age_r[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (plan_valid[c]) begin
        o_plan_iter[c]  <= plan_iter[c];
        o_plan_start[c] <= plan_start[c];
        plan_wb_r[c]    <= plan_last_wb[c];
      end
      if (plan_valid[c] && first_pend_r[c]) begin
        launch_span_r[c] <= ts_t'(vt_t'(plan_last_wb[c] - plan_start[c]));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      o_plan_ready[c]   = o_plan_have[c] && plan_age_r[c] == 2'd2;
      o_launch_ready[c] = o_launch_have[c] && launch_age_r[c] == 2'd2;
    end
  end

  // Span of a new job's first iteration, ready four cycles after its start
  ts_t  [CTX_N-1:0]      bound_r;
  logic [CTX_N-1:0][1:0] bound_age_r;
  ts_t  [CTX_N-1:0]      launch_span;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      bound_r[c] <= ts_t'(i_slot_span[i_job[c].slot]);
      if (!i_rst_n || i_start[c]) bound_age_r[c] <= '0;
      else if (bound_age_r[c] != 2'd3) bound_age_r[c] <= bound_age_r[c] + 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      o_bound_ready[c] = !i_launched[c] && bound_age_r[c] == 2'd3;
      launch_span[c]   = o_launch_have[c] ? launch_span_r[c] : bound_r[c];
    end
  end

  // Deadline: a fits flag says that the current cycle is no later than its limit. The timestamp is
  // taken two cycles ahead so that neither subtraction sits in the issue path.
  ts_t             now_ahead_r;
  ts_t             limit_r;
  ts_t [CTX_N-1:0] launch_limit_r;
  ts_t             act_deadline;

  assign act_deadline = i_job[i_act].deadline;

  always_ff @(posedge i_clk) begin
    now_ahead_r <= i_now + ts_t'(2);
    limit_r <= act_deadline - ts_t'(vt_t'(plan_wb_r[i_act] - o_plan_start[i_act]));
    o_fits <= act_deadline == '0 || $signed(limit_r - now_ahead_r) >= 0;
    for (int c = 0; c < CTX_N; c++) begin
      launch_limit_r[c] <= i_job[c].deadline - launch_span[c] - ts_t'(i_job[c].start_lat) - 1'b1;
      o_launch_fits[c]  <= i_job[c].deadline == '0 || $signed(launch_limit_r[c] - now_ahead_r) >= 0;
    end
  end

  // Late flags, each for its own cycle: a launch in that cycle would write back past the deadline even
  // on the span, or on L_row. The room is the deadline less that write-back. The start cycle takes the
  // span flag from the ports, because a go with the start may leave the job only one cycle before
  // its deadline. The row flag starts a cycle later, when the job is still at its first row.
  ts_t              start_room;
  ts_t  [CTX_N-1:0] span_room;
  ts_t  [CTX_N-1:0] row_room;
  logic [CTX_N-1:0] late_span_r;
  logic [CTX_N-1:0] late_row_r;

  always_comb begin
    start_room = i_start_deadline - ts_t'(i_slot_span[i_start_slot]) - now_ahead_r -
        ts_t'(1 + (i_start_field == FIELD_GF256 ? START_LAT_GF256 : START_LAT_GF64));
    for (int c = 0; c < CTX_N; c++) begin
      span_room[c] = i_job[c].deadline - ts_t'(i_slot_span[i_job[c].slot]) - now_ahead_r -
          ts_t'(i_job[c].start_lat) - ts_t'(1);
      row_room[c] = i_job[c].deadline - ts_t'(i_job[c].l_row) - now_ahead_r -
          ts_t'(i_job[c].start_lat) - ts_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (!i_rst_n) begin
        late_span_r[c] <= 1'b0;
        late_row_r[c]  <= 1'b0;
      end else if (i_start[c]) begin
        late_span_r[c] <= i_start_deadline != '0 && start_room[TS_W-1];
        late_row_r[c]  <= 1'b0;
      end else begin
        late_span_r[c] <= i_job[c].deadline != '0 && span_room[c][TS_W-1];
        late_row_r[c]  <= i_job[c].deadline != '0 && row_room[c][TS_W-1];
      end
    end
  end

  assign o_late_span = late_span_r;
  assign o_late_row  = late_row_r;

endmodule
