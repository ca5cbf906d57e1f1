// Announcements of the scheduler's first-iteration rows
// A launch announces its first 2P rows at fixed offsets from the launch cycle, and later first-iteration
// rows become due when the row 2P before them issues. A due announcement waits here, one per
// pipeline, until its pipeline's channel list generators are free, and the oldest goes out first.
// We count each pipeline's generator time so the launch can check that its own announcements start
// at once.
module irb_sched_ann
  import irb_pkg::*;
  import irb_sched_pkg::*;
#(
    parameter  int unsigned BODY_DEPTH = 2 * PIPES + 4,
    parameter  int unsigned GEN_W      = 7,
    localparam int unsigned BODY_PTR_W = $clog2(BODY_DEPTH),
    localparam int unsigned BODY_CNT_W = $clog2(BODY_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issuer
    input  iss_state_e                   i_state,
    input  ctx_t                         i_act,
    input  logic        [       ROW_W:0] i_act_m,
    input  lrow_t                        i_act_t_row,
    input  lrow_t                        i_act_start_lat,
    input  pipe_t                        i_act_start_offset,
    input  pipe_t                        i_act_offset,
    input  logic                         i_act_launched,
    input  row_idx_t                     i_act_next_pos,
    input  iter_t                        i_act_next_iter,
    input  logic                         i_leave,
    input  logic                         i_flush,
    input  logic                         i_issue,
    input  queued_row_t                  i_head,
    input  pipe_t                        i_head_pipe,
    input  logic        [BODY_CNT_W-1:0] i_body_cnt,
    output logic        [BODY_PTR_W-1:0] o_peek,
    input  queued_row_t                  i_peek,

    // Launch conditions
    output logic            o_gens_free,
    output pipe_t           o_launch_offset,
    output logic  [ROW_W:0] o_launch_rows,
    output logic            o_launch_done,

    // Channel list preparation
    output logic                  o_prep_valid,
    output pipe_t                 o_prep_pipe,
    output ctx_t                  o_prep_ctx,
    output row_t                  o_prep_row,
    output col_t     [DC_MAX-1:0] o_prep_cols,
    output row_idx_t              o_prep_pos
);

  localparam int unsigned PREP_AHEAD = 2 * PIPES;

  typedef logic [GEN_W-1:0] gen_t;

  // Generators: cycles until an announcement to each pipeline would start its generators at once.
  // A flush empties them, and the scheduler announces nothing before they have cleared.
  gen_t  [PIPES-1:0] gen_wait_r;
  pipe_t             last_prep_pipe_r;
  logic              gens_idle;

  always_comb begin
    gens_idle = 1'b1;
    for (int p = 0; p < PIPES; p++) begin
      if (gen_wait_r[p] != '0) gens_idle = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      gen_wait_r       <= '0;
      last_prep_pipe_r <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (o_prep_valid && o_prep_pipe == pipe_t'(p)) begin
          gen_wait_r[p] <= gen_wait_r[p] + gen_t'(i_act_t_row) - 1'b1;
        end else if (gen_wait_r[p] != '0) begin
          gen_wait_r[p] <= gen_wait_r[p] - 1'b1;
        end
      end
      if (o_prep_valid) last_prep_pipe_r <= o_prep_pipe;
    end
  end

  // A new job takes its start offset on idle generators, otherwise the pipeline after the one
  // announced last, whose generators free first
  always_comb begin
    if (i_act_launched) o_launch_offset = i_act_offset;
    else if (gens_idle) o_launch_offset = i_act_start_offset;
    else o_launch_offset = pipe_t'((PIPE_W + 1)'(last_prep_pipe_r) + 1'b1);
  end

  logic [ROW_W:0] rows_left;

  assign rows_left = i_act_m - (ROW_W + 1)'(i_act_next_pos);
  always_comb begin
    if (i_act_next_iter != iter_t'(1)) o_launch_rows = '0;
    else if (rows_left < (ROW_W + 1)'(PREP_AHEAD)) o_launch_rows = rows_left;
    else o_launch_rows = (ROW_W + 1)'(PREP_AHEAD);
  end

  always_comb begin
    o_gens_free = 1'b1;
    for (int k = 0; k < PIPES; k++) begin
      if ((ROW_W + 1)'(k) < o_launch_rows && gen_wait_r[pipe_of(
              pipe_t'(i_act_next_pos)+pipe_t'(k), o_launch_offset
          )] > gen_t'(k + 1))
        o_gens_free = 1'b0;
    end
  end

  // Launch: row k of the launch is announced 1 + (k div P) T_row + (k mod P) cycles after it
  lrow_t    launch_cnt_r;
  lrow_t    prep_due_r;
  lrow_t    prep_group_r;
  pipe_t    prep_lane_r;
  row_idx_t prep_idx_r;
  logic     launch_prep;

  assign launch_prep = i_state == ISS_LAUNCH && launch_cnt_r == prep_due_r &&
      (ROW_W + 1)'(prep_idx_r) < o_launch_rows;
  assign o_launch_done = launch_cnt_r == i_act_start_lat - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_state != ISS_LAUNCH) begin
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
          prep_group_r <= prep_group_r + i_act_t_row;
          prep_due_r   <= prep_group_r + i_act_t_row;
        end else begin
          prep_lane_r <= prep_lane_r + 1'b1;
          prep_due_r  <= prep_due_r + 1'b1;
        end
      end
    end
  end

  // Run: the row 2P ahead of the head sits at body position 2P - 1
  logic run_prep;

  assign o_peek = (i_state == ISS_RUN) ? BODY_PTR_W'(PREP_AHEAD - 1) : BODY_PTR_W'(prep_idx_r - 1'b1);
  assign run_prep = i_issue && i_head.iter == iter_t'(1) && i_peek.iter == iter_t'(1) &&
      i_body_cnt >= BODY_CNT_W'(PREP_AHEAD);

  // Announcements of the run wait here, one per pipeline, until the pipeline's generators are free,
  // and then go out oldest first. A leave drops the ones that have not gone out.
  logic  [PIPES-1:0]            pend_valid_r;
  prep_t [PIPES-1:0]            pend_r;
  logic  [PIPES-1:0][PIPES-1:0] pend_older_r;
  logic  [PIPES-1:0]            pend_ready;
  logic  [PIPES-1:0]            pend_pick;
  logic                         run_announce;
  prep_t                        pend_entry;
  prep_t                        prep_entry;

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
    if (!i_rst_n || i_leave || i_state != ISS_RUN) begin
      pend_valid_r <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (run_prep && i_head_pipe == pipe_t'(p)) pend_valid_r[p] <= 1'b1;
        else if (pend_pick[p]) pend_valid_r[p] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_prep) begin
      pend_r[i_head_pipe] <= '{row: i_peek.row, cols: i_peek.cols, pos: i_peek.pos};
      for (int q = 0; q < PIPES; q++) begin
        pend_older_r[q][i_head_pipe] <= pend_valid_r[q] && !pend_pick[q] && pipe_t'(q) != i_head_pipe;
        pend_older_r[i_head_pipe][q] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (i_state == ISS_RUN) prep_entry = pend_entry;
    else if (prep_idx_r == '0)
      prep_entry = '{row: i_head.row, cols: i_head.cols, pos: i_head.pos};
    else prep_entry = '{row: i_peek.row, cols: i_peek.cols, pos: i_peek.pos};
  end

  assign o_prep_valid = launch_prep || (i_state == ISS_RUN && run_announce);
  assign o_prep_pipe  = pipe_of(pipe_t'(prep_entry.pos), i_act_offset);
  assign o_prep_ctx   = i_act;
  assign o_prep_row   = prep_entry.row;
  assign o_prep_cols  = prep_entry.cols;
  assign o_prep_pos   = prep_entry.pos;

  logic unused_peek;
  assign unused_peek = ^{i_peek.slot, i_head.slot};

`ifndef SYNTHESIS
  // The row announced with an issue is already queued
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue && i_head.iter == iter_t'(1) && 32'(i_head.pos) + PREP_AHEAD < 32'(i_act_m) |->
      run_prep);

  // One waiting announcement per pipeline, and announcements start their generators at once
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_prep |-> !pend_valid_r[i_head_pipe] || pend_pick[i_head_pipe]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prep_valid |-> gen_wait_r[o_prep_pipe] == '0);

  // A launch announces only rows already queued, in order
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch_prep && prep_idx_r != '0 |->
      32'(prep_idx_r) <= 32'(i_body_cnt) && i_peek.pos == i_head.pos + prep_idx_r);

  // Nothing is announced in a flush cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !o_prep_valid);
`endif

endmodule
