// Job state of one scheduler context
// We keep the context's job registers, its next row, its busy, touched and first-touch bits, its rows
// in flight and its stop and done state. A flush drops the context's rows that write back after the
// flush cycle and rolls the job back to the oldest of them, so that its replay gives the result of the
// job run alone.
module irb_sched_ctx
  import irb_pkg::*;
  import irb_sched_pkg::*;
#(
    parameter int unsigned ROWS_W          = 16,
    parameter int unsigned FLIGHT_W        = 8,
    parameter int unsigned T_ROW_GF64      = t_row_of(FIELD_GF64),
    parameter int unsigned T_ROW_GF256     = t_row_of(FIELD_GF256),
    parameter int unsigned START_LAT_GF64  = start_lat_of(FIELD_GF64),
    parameter int unsigned START_LAT_GF256 = start_lat_of(FIELD_GF256),
    parameter int unsigned L_ROW_GF64      = l_row_of(FIELD_GF64, DC_MIN),
    parameter int unsigned L_ROW_GF256     = l_row_of(FIELD_GF256, DC_MIN),
    parameter int unsigned L_ROW_STEP      = ECN_LAG
) (
    input logic i_clk,
    input logic i_rst_n,

    // Start, go and abort
    input logic      i_start,
    input slot_t     i_start_slot,
    input code_par_t i_start_par,
    input iter_t     i_start_max_iter,
    input ts_t       i_start_deadline,
    input pipe_t     i_start_offset,
    input logic      i_go,
    input logic      i_abort,

    // Issuer
    input logic      i_launched_now,
    input logic      i_launch,
    input pipe_t     i_launch_offset,
    input logic      i_issue,
    input row_idx_t  i_head_pos,
    input iter_t     i_head_iter,
    input col_mask_t i_head_mask,
    input logic      i_end_cut,
    input logic      i_launch_ready,
    input logic      i_launch_fits,
    input logic      i_late_span,
    input logic      i_late_row,

    // Write-back and convergence
    input col_mask_t i_clear_mask,
    input logic      i_wb,
    input logic      i_conv,

    // Flush cycle and the oldest row of ours that writes back after it
    input logic     i_flush,
    input logic     i_flush_own,
    input logic     i_kept_valid,
    input row_idx_t i_kept_pos,
    input iter_t    i_kept_iter,

    input logic i_done_take,

    output job_t                     o_job,
    output pipe_t                    o_offset,
    output logic                     o_launched,
    output logic                     o_fresh,
    output row_idx_t                 o_next_pos,
    output iter_t                    o_next_iter,
    output col_mask_t                o_busy,
    output col_mask_t                o_touched,
    output logic      [FLIGHT_W-1:0] o_flight,
    output logic                     o_flight_left,
    output logic                     o_present,
    output logic                     o_ready,
    output logic                     o_ended,
    output logic                     o_stop,
    output logic                     o_stop_idle,
    output logic                     o_stop_conv,
    output logic                     o_stop_cut,
    output logic                     o_replan,
    output logic                     o_done_pend,
    output logic                     o_converged,
    output logic                     o_cut,
    output iter_t                    o_iters,
    output logic      [  ROWS_W-1:0] o_rows,
    output logic      [  ROWS_W-1:0] o_discarded
);

  typedef logic [FLIGHT_W-1:0] flight_t;

  job_t                   job_r;
  pipe_t                  offset_r;
  logic                   launched_r;
  logic                   fresh_r;
  row_idx_t               next_pos_r;
  iter_t                  next_iter_r;
  col_mask_t              busy_r;
  col_mask_t              touched_r;
  col_mask_t              first_r;
  flight_t                flight_r;
  flight_t                flight_nxt;
  logic                   present_r;
  logic                   stopped_r;
  logic                   ended_r;
  logic                   done_pend_r;
  logic                   conv_r;
  logic                   cut_r;
  iter_t                  iters_r;
  logic      [ROWS_W-1:0] issued_r;
  logic      [ROWS_W-1:0] discarded_r;
  logic                   replan_r;
  logic                   wb_last_r;
  logic                   at_first_r;

  logic                   end_max;
  logic                   stop_zero;
  logic                   stop_end;
  logic                   roll;

  // Job registers
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      job_r <= '{
          slot: i_start_slot,
          m: i_start_par.m,
          field: i_start_par.field,
          dc_max: i_start_par.dc_max,
          l_row:
          lrow_t
          '(
          (
          i_start_par.field == FIELD_GF256 ? L_ROW_GF256 : L_ROW_GF64
          ) +
          L_ROW_STEP
          * (
          32'(i_start_par.dc_max) - DC_MIN
          )
          ),
          t_row: lrow_t'(i_start_par.field == FIELD_GF256 ? T_ROW_GF256 : T_ROW_GF64),
          start_lat: lrow_t'(i_start_par.field == FIELD_GF256 ? START_LAT_GF256 : START_LAT_GF64),
          max_iter: i_start_max_iter,
          deadline: i_start_deadline,
          offset: i_start_offset
      };
    end
  end

  // Stops. The issue side ends at the last row or at a boundary cut, and the job stops at its last
  // write-back, so a preemption before then can still drop its rows and roll it back.
  assign o_ready = present_r && !stopped_r && i_go;
  assign o_stop_conv = i_conv && present_r && !stopped_r;
  assign end_max = i_issue && i_head_iter == job_r.max_iter &&
      ROW_W'(i_head_pos) == ROW_W'(job_r.m - 1'b1);
  assign stop_zero = o_ready && job_r.max_iter == '0;
  assign stop_end = present_r && !stopped_r && (ended_r || end_max || i_end_cut) && flight_nxt == '0;

  // A waiting job is cut on the plan of its launch row, before that plan on the slot's span while its
  // next row is its first, and on L_row whatever it waits for. A suspended job is checked only without
  // rows in flight, so that a cut never meets a write-back.
  logic late;

  assign late = i_launch_ready ? !i_launch_fits || i_late_row : i_late_row || (at_first_r && i_late_span);
  assign o_stop_cut = o_ready && !i_launched_now && late && job_r.max_iter != '0 && flight_r == '0 &&
      next_iter_r <= job_r.max_iter;
  assign o_stop = o_stop_conv || stop_zero || stop_end || o_stop_cut;

  // The stop in a cycle without an issue or a boundary cut of ours, which the launch decision uses so
  // that it does not wait for the issue logic
  assign o_stop_idle = o_stop_conv || stop_zero || o_stop_cut ||
      (present_r && !stopped_r && ended_r && flight_r == flight_t'(i_wb));

  // Rollback, unless the job has converged: a converging write-back in the flush cycle or the one
  // before is seen after the rollback and then stops the job as it stands
  assign roll = i_flush && i_kept_valid && present_r && !stopped_r && !conv_r && !i_conv;

  always_comb begin
    flight_nxt = flight_r + flight_t'(i_issue) - flight_t'(i_wb);
  end

  // A convergence can also arrive while the job drains after its last issue. It comes two cycles
  // after the converging write-back, so the write-back in between is discarded too, and a done taken
  // in the same cycle already counts it.
  logic              conv_new;
  logic [ROWS_W-1:0] discarded_nxt;

  assign conv_new = i_conv && present_r && !conv_r;
  assign discarded_nxt = conv_new ? ROWS_W'(flight_r) + ROWS_W'(wb_last_r) : discarded_r;

  // Next row and launch state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_pos_r  <= '0;
      next_iter_r <= iter_t'(1);
      at_first_r  <= 1'b1;
      launched_r  <= 1'b0;
      fresh_r     <= 1'b0;
      ended_r     <= 1'b0;
      replan_r    <= 1'b0;
    end else begin
      replan_r <= i_flush_own && present_r && !stopped_r && !o_stop && launched_r && !fresh_r;
      if (i_start) begin
        next_pos_r  <= '0;
        next_iter_r <= iter_t'(1);
        at_first_r  <= 1'b1;
        launched_r  <= 1'b0;
        fresh_r     <= 1'b0;
        ended_r     <= 1'b0;
      end else if (roll) begin
        next_pos_r  <= i_kept_pos;
        next_iter_r <= i_kept_iter;
        at_first_r  <= i_kept_pos == '0 && i_kept_iter == iter_t'(1);
        ended_r     <= 1'b0;
      end else begin
        if (i_launch) begin
          offset_r   <= i_launch_offset;
          launched_r <= 1'b1;
          fresh_r    <= 1'b1;
        end else if (i_issue) begin
          fresh_r <= 1'b0;
        end
        if (end_max || i_end_cut) ended_r <= 1'b1;
        if (i_issue) begin
          at_first_r <= 1'b0;
          if (ROW_W'(i_head_pos) == ROW_W'(job_r.m - 1'b1)) begin
            next_pos_r  <= '0;
            next_iter_r <= i_head_iter + 1'b1;
          end else begin
            next_pos_r  <= i_head_pos + 1'b1;
            next_iter_r <= i_head_iter;
          end
        end
      end
    end
  end

  // Busy, touched and first-touch bits. A column whose first touch is in flight becomes untouched
  // again when the flush drops that row, so the replay fetches its channel list once more.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      touched_r <= '0;
      first_r   <= '0;
    end else if (i_flush) begin
      busy_r  <= '0;
      first_r <= '0;
      if (roll) touched_r <= touched_r & ~(first_r & ~i_clear_mask);
    end else begin
      busy_r  <= (busy_r & ~i_clear_mask) | (i_issue ? i_head_mask : '0);
      first_r <= (first_r & ~i_clear_mask) | (i_issue ? i_head_mask & ~touched_r : '0);
      if (i_start) touched_r <= '0;
      else if (i_issue) touched_r <= touched_r | i_head_mask;
    end
  end

  // Job record and done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r    <= '0;
      wb_last_r   <= '0;
      present_r   <= '0;
      stopped_r   <= '0;
      done_pend_r <= '0;
      conv_r      <= '0;
      cut_r       <= '0;
      iters_r     <= '0;
      issued_r    <= '0;
      discarded_r <= '0;
    end else begin
      flight_r  <= i_flush ? '0 : flight_nxt;
      wb_last_r <= i_wb;
      if (i_start) begin
        present_r   <= 1'b1;
        stopped_r   <= 1'b0;
        conv_r      <= 1'b0;
        cut_r       <= 1'b0;
        iters_r     <= '0;
        issued_r    <= '0;
        discarded_r <= '0;
      end else begin
        if (roll) begin
          issued_r <= issued_r - ROWS_W'(flight_nxt);
          iters_r  <= (i_kept_pos == '0) ? i_kept_iter - 1'b1 : i_kept_iter;
          cut_r    <= 1'b0;
        end else if (i_issue) begin
          issued_r <= issued_r + 1'b1;
          if (i_head_pos == '0) iters_r <= i_head_iter;
        end
        if (o_stop) stopped_r <= 1'b1;
        if (i_end_cut || o_stop_cut) cut_r <= 1'b1;

        if (conv_new) begin
          conv_r      <= 1'b1;
          discarded_r <= discarded_nxt;
        end
        if ((stopped_r || o_stop) && (i_flush || flight_nxt == '0) && !done_pend_r && present_r) begin
          done_pend_r <= 1'b1;
        end
        if (i_done_take || i_abort) begin
          done_pend_r <= 1'b0;
          present_r   <= 1'b0;
          stopped_r   <= 1'b0;
        end
      end
    end
  end

  // Sizes and list parameters of the code belong to other units
  logic unused_par;
  assign unused_par    = ^{i_start_par.n, i_start_par.k, i_start_par.offset, i_start_par.scale};

  assign o_job         = job_r;
  assign o_offset      = offset_r;
  assign o_launched    = launched_r;
  assign o_fresh       = fresh_r;
  assign o_next_pos    = next_pos_r;
  assign o_next_iter   = next_iter_r;
  assign o_busy        = busy_r;
  assign o_touched     = touched_r;
  assign o_flight      = flight_r;
  assign o_flight_left = flight_nxt != '0;
  assign o_present     = present_r;
  assign o_ended       = ended_r;
  assign o_replan      = replan_r;
  assign o_done_pend   = done_pend_r;
  assign o_converged   = conv_r || conv_new;
  assign o_cut         = cut_r;
  assign o_iters       = iters_r;
  assign o_rows        = issued_r - discarded_nxt;
  assign o_discarded   = discarded_nxt;

`ifndef SYNTHESIS
  // Write-back never frees a column that is not busy, and a first touch in flight is busy
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_clear_mask & ~busy_r) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (first_r & ~busy_r) == '0);

  // Nothing issues after the issue side has ended, and the rows in flight match the record
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !ended_r && present_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) roll |-> flight_nxt != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wb || flight_r != '0 || i_issue);

  // Without an issue or a boundary cut the stop is that of an idle cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_issue && !i_end_cut |-> o_stop_idle == o_stop);

  // A flush comes only where every row in flight may be dropped
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_issue && !i_launch);

  // Abort only a started job without its go and without rows
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort |-> present_r && !i_go && !i_start && flight_r == '0 && !i_launched_now);

  // The first-row flag follows the next row, and no launch goes ahead while its bound is late
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      at_first_r == (next_pos_r == '0 && next_iter_r == iter_t'(1)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> !late);
`endif

`ifndef SYNTHESIS
  `define IRB_SCHED_CTX_INVARIANTS
`elsif FORMAL
  `define IRB_SCHED_CTX_INVARIANTS
`endif

`ifdef IRB_SCHED_CTX_INVARIANTS
  // A done is owed only by a stopped job, and only a present job stops
  h_ctx_done_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !done_pend_r || stopped_r);
  h_ctx_stopped_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stopped_r || present_r);

  // The job's timing follows its field and row weight
  h_ctx_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !present_r || (job_r.field == FIELD_GF256 ?
      job_r.t_row == lrow_t'(T_ROW_GF256) && job_r.start_lat == lrow_t'(START_LAT_GF256) &&
      job_r.l_row == lrow_t'(L_ROW_GF256 + L_ROW_STEP * (32'(job_r.dc_max) - DC_MIN)) :
      job_r.t_row == lrow_t'(T_ROW_GF64) && job_r.start_lat == lrow_t'(START_LAT_GF64) &&
      job_r.l_row == lrow_t'(L_ROW_GF64 + L_ROW_STEP * (32'(job_r.dc_max) - DC_MIN))));
`endif
  `undef IRB_SCHED_CTX_INVARIANTS

endmodule
