// Sequential reciprocal of the k-fold clipping distance for k = 1 to 15
module irb_recip_div
  import irb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic      [PBITS_W-1:0] i_p,
    input  logic      [ DMAX_W-1:0] i_dmax,
    output logic                    o_busy,
    output logic                    o_wr,
    output count_t                  o_wr_count,
    output chan_par_t               o_wr_par
);

  localparam int unsigned AMP_SHIFT = 2 * $clog2(CHAN_AMP);
  localparam int unsigned REM_W = DIST_W + 1;
  localparam int unsigned STEP_W = $clog2(RECIP_W);
  localparam int unsigned QUOT_SHIFT = RECIP_FRAC - RECIP_W;

  typedef logic [REM_W-1:0] rem_t;
  typedef logic [STEP_W-1:0] step_t;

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

  rem_t rem_init;
  rem_t rem_shift;
  rem_t rem_diff;
  logic rem_ge;
  logic load_step;
  logic last_step;

  // The dividend is (2^p - 1) << 24 and the quotient fits in RECIP_W bits, so the
  // remainder starts at the dividend's top bits and only zeros shift in after that.
  assign rem_init = rem_t'(((1 << p_r) - 1) << QUOT_SHIFT);
  assign rem_shift = {rem_r[REM_W-2:0], 1'b0};
  assign rem_diff = rem_shift - rem_t'(dist_r);
  assign rem_ge = rem_shift >= rem_t'(dist_r);
  assign load_step = step_r == step_t'(RECIP_W);
  assign last_step = step_r == '0;

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      wr_r    <= 1'b0;
      count_r <= '0;
      step_r  <= '0;
    end else begin
      wr_r <= busy_r && last_step;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= count_t'(1);
        step_r  <= step_t'(RECIP_W);
      end else if (busy_r) begin
        if (last_step) begin
          step_r  <= step_t'(RECIP_W);
          count_r <= count_r + 1'b1;
          if (count_r == count_t'(COUNT_MAX)) busy_r <= 1'b0;
        end else begin
          step_r <= step_r - 1'b1;
        end
      end
    end
  end

  // Next distance: dmax_k grows by (2k + 1) dmax A^2 from k to k + 1
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      p_r         <= i_p;
      dist_base_r <= dist_t'(i_dmax) << AMP_SHIFT;
      dist_r      <= dist_t'(i_dmax) << AMP_SHIFT;
      dist_inc_r  <= dist_t'(3 * i_dmax) << AMP_SHIFT;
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
      wr_par_r.dmax  <= dist_r;
      wr_par_r.recip <= {quot_r, rem_ge};
    end
  end

  assign o_busy = busy_r || wr_r;
  assign o_wr = wr_r;
  assign o_wr_count = wr_count_r;
  assign o_wr_par = wr_par_r;

`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && !load_step |-> rem_r < rem_t'(dist_r));
`endif

endmodule
