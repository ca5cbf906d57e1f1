// Sequential reciprocal of the k-fold clipping distance for k = 1 to 15 and every modulation.
// We run the counts of one dmax after another and write each result to every modulation that has
// that dmax, so a table whose QAM dmax values are those of BPSK divides only once.
module irb_recip_div
  import irb_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  logic      [PBITS_W-1:0]             i_p,
    input  logic      [   MODS-1:0][DMAX_W-1:0] i_dmax,
    output logic                                o_busy,
    output logic                                o_wr,
    output logic      [   MODS-1:0]             o_wr_mods,
    output count_t                              o_wr_count,
    output chan_par_t                           o_wr_par
);

  localparam int unsigned AMP_SHIFT = 2 * $clog2(CHAN_AMP);
  localparam int unsigned REM_W = DIST_W + 1;
  localparam int unsigned STEP_W = $clog2(RECIP_W);
  localparam int unsigned QUOT_SHIFT = RECIP_FRAC - RECIP_W;

  typedef logic [REM_W-1:0] rem_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [DMAX_W-1:0] dmax_t;

  logic busy_r;
  logic wr_r;
  count_t count_r;
  step_t step_r;
  dist_t dist_r;
  dist_t dist_inc_r;
  dist_t dist_base_r;
  rem_t rem_r;
  logic [RECIP_W-2:0] quot_r;
  logic [PBITS_W-1:0] p_r;
  count_t wr_count_r;
  chan_par_t wr_par_r;
  logic [MODS-1:0] wr_mods_r;

  rem_t rem_init;
  rem_t rem_shift;
  rem_t rem_diff;
  logic rem_ge;
  logic load_step;
  logic last_step;
  logic run_end;

  // Modulations still to divide and the dmax of the current run
  dmax_t [MODS-1:0] dmax_r;
  dmax_t cur_dmax_r;
  logic [MODS-1:0] todo_r;
  logic [MODS-1:0] group;
  logic [MODS-1:0] todo_left;
  dmax_t next_dmax;
  dmax_t run_dmax;

  always_comb begin
    for (int b = 0; b < MODS; b++) group[b] = todo_r[b] && dmax_r[b] == cur_dmax_r;
  end

  assign todo_left = todo_r & ~group;

  always_comb begin
    next_dmax = cur_dmax_r;
    for (int b = MODS - 1; b >= 0; b--) begin
      if (todo_left[b]) next_dmax = dmax_r[b];
    end
  end

  // The dividend is (2^p - 1) << 24 and the quotient fits in RECIP_W bits, so the
  // remainder starts at the dividend's top bits and only zeros shift in after that.
  assign rem_init = rem_t'(((1 << p_r) - 1) << QUOT_SHIFT);
  assign rem_shift = {rem_r[REM_W-2:0], 1'b0};
  assign rem_diff = rem_shift - rem_t'(dist_r);
  assign rem_ge = rem_shift >= rem_t'(dist_r);
  assign load_step = step_r == step_t'(RECIP_W);
  assign last_step = step_r == '0;
  assign run_end = busy_r && last_step && count_r == count_t'(COUNT_MAX);

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      wr_r    <= 1'b0;
      count_r <= '0;
      step_r  <= '0;
      todo_r  <= '0;
    end else begin
      wr_r <= busy_r && last_step;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= count_t'(1);
        step_r  <= step_t'(RECIP_W);
        todo_r  <= '1;
      end else if (busy_r) begin
        if (last_step) begin
          step_r <= step_t'(RECIP_W);
          if (run_end) begin
            count_r <= count_t'(1);
            todo_r  <= todo_left;
            if (todo_left == '0) busy_r <= 1'b0;
          end else begin
            count_r <= count_r + 1'b1;
          end
        end else begin
          step_r <= step_r - 1'b1;
        end
      end
    end
  end

  // Next distance: dmax_k grows by (2k + 1) dmax A^2 from k to k + 1, and a new run restarts at k = 1
  assign run_dmax = i_start ? i_dmax[0] : next_dmax;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      p_r    <= i_p;
      dmax_r <= i_dmax;
    end
    if (i_start || run_end) begin
      cur_dmax_r  <= run_dmax;
      dist_base_r <= dist_t'(run_dmax) << AMP_SHIFT;
      dist_r      <= dist_t'(run_dmax) << AMP_SHIFT;
      dist_inc_r  <= dist_t'(3 * run_dmax) << AMP_SHIFT;
    end else if (busy_r && last_step) begin
      dist_r     <= dist_r + dist_inc_r;
      dist_inc_r <= dist_inc_r + (dist_base_r << 1);
    end
  end

  // Restoring division, one quotient bit per step after the load step
  always_ff @(posedge i_clk) begin
    if (busy_r) begin
      if (load_step) begin
        rem_r  <= rem_init;
        quot_r <= '0;
      end else begin
        rem_r  <= rem_ge ? rem_diff : rem_shift;
        quot_r <= {quot_r[RECIP_W-3:0], rem_ge};
      end
    end
  end

  // Result of one count
  always_ff @(posedge i_clk) begin
    if (busy_r && last_step) begin
      wr_count_r     <= count_r;
      wr_mods_r      <= group;
      wr_par_r.dmax  <= dist_r;
      wr_par_r.recip <= {quot_r, rem_ge};
    end
  end

  assign o_busy = busy_r || wr_r;
  assign o_wr = wr_r;
  assign o_wr_mods = wr_mods_r;
  assign o_wr_count = wr_count_r;
  assign o_wr_par = wr_par_r;

`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && !load_step |-> rem_r < rem_t'(dist_r));

  // Every run writes at least the modulation it started for
  a_write_has_mods :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr |-> o_wr_mods != '0);

  // Each result against the formula, k^2 dmax A^2 and floor((2^p - 1) 2^24 / dmax_k), for every
  // modulation it is written to
  dmax_t wr_dmax;

  always_comb begin
    wr_dmax = '0;
    for (int b = MODS - 1; b >= 0; b--) begin
      if (wr_mods_r[b]) wr_dmax = dmax_r[b];
    end
  end

  a_write_same_dmax :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr |-> (o_wr_mods[1] -> dmax_r[1] == wr_dmax) && (o_wr_mods[2] -> dmax_r[2] == wr_dmax));

  a_result_formula :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr |-> 64'(o_wr_par.dmax) == 64'(o_wr_count) * 64'(o_wr_count) * 64'(wr_dmax) *
      64'(CHAN_AMP * CHAN_AMP) && 64'(o_wr_par.recip) ==
      (((64'(1) << p_r) - 64'(1)) << RECIP_FRAC) / 64'(o_wr_par.dmax));
`endif

endmodule
