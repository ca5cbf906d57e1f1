// Staircase parity recurrence at one row per cycle
// Row r gives a_r = s_r f_r^-1 and b_r = g_r f_r^-1, so p_r = a_r + b_r p_{r-1}, a loop that a two-cycle
// multiplier cannot close every cycle. We unroll it once into p_r = A_r + B_r p_{r-2} with
// A_r = a_r + b_r a_{r-1} and B_r = b_r b_{r-1}, so even and odd rows form two chains that each go round
// the multiplier every two cycles. Rows must arrive in natural order.
module irb_enc_stair
  import irb_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input field_e i_field,
    input logic   i_start,

    input logic     i_valid,
    input row_idx_t i_row,
    input sym_t     i_a,
    input sym_t     i_b,

    output logic     o_valid,
    output row_idx_t o_row,
    output sym_t     o_p
);

  localparam int unsigned MUL_LAT = 2;

  // Previous row's a and b
  sym_t a_prev_r;
  sym_t b_prev_r;

  // Look-ahead coefficients
  logic [MUL_LAT-1:0] ahead_valid_r;
  row_idx_t ahead_row_r[MUL_LAT];
  sym_t ahead_a_r[MUL_LAT];
  sym_t cross_prod;
  sym_t b_prod;

  logic coef_valid_r;
  row_idx_t coef_row_r;
  sym_t coef_a_r;
  sym_t coef_b_r;

  // Recurrence
  logic [MUL_LAT-1:0] loop_valid_r;
  row_idx_t loop_row_r[MUL_LAT];
  sym_t loop_a_r[MUL_LAT];
  sym_t p_hist_r[2];
  sym_t p_older;
  sym_t loop_prod;
  sym_t p_new;
  logic p_new_valid;
  logic p_new_parity;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      a_prev_r <= '0;
      b_prev_r <= '0;
    end else if (i_valid) begin
      a_prev_r <= i_a;
      b_prev_r <= i_b;
    end
  end

  irb_gf_mul u_mul_cross (
      .i_clk  (i_clk),
      .i_field(i_field),
      .i_a    (i_b),
      .i_b    (a_prev_r),
      .o_p    (cross_prod)
  );

  irb_gf_mul u_mul_b (
      .i_clk  (i_clk),
      .i_field(i_field),
      .i_a    (i_b),
      .i_b    (b_prev_r),
      .o_p    (b_prod)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_valid_r <= '0;
      coef_valid_r  <= 1'b0;
    end else begin
      ahead_valid_r <= {ahead_valid_r[MUL_LAT-2:0], i_valid};
      coef_valid_r  <= ahead_valid_r[MUL_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    ahead_row_r[0] <= i_row;
    ahead_a_r[0]   <= i_a;
    for (int i = 1; i < MUL_LAT; i++) begin
      ahead_row_r[i] <= ahead_row_r[i-1];
      ahead_a_r[i]   <= ahead_a_r[i-1];
    end
    coef_row_r <= ahead_row_r[MUL_LAT-1];
    coef_a_r   <= ahead_a_r[MUL_LAT-1] ^ cross_prod;
    coef_b_r   <= b_prod;
  end

  // p_{r-2} is either leaving the multiplier in this very cycle or already in the history
  assign p_new_valid = loop_valid_r[MUL_LAT-1];
  assign p_new_parity = loop_row_r[MUL_LAT-1][0];
  assign p_new = loop_a_r[MUL_LAT-1] ^ loop_prod;
  assign p_older = (p_new_valid && p_new_parity == coef_row_r[0]) ? p_new : p_hist_r[coef_row_r[0]];

  irb_gf_mul u_mul_loop (
      .i_clk  (i_clk),
      .i_field(i_field),
      .i_a    (coef_b_r),
      .i_b    (p_older),
      .o_p    (loop_prod)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loop_valid_r <= '0;
    else loop_valid_r <= {loop_valid_r[MUL_LAT-2:0], coef_valid_r};
  end

  always_ff @(posedge i_clk) begin
    loop_row_r[0] <= coef_row_r;
    loop_a_r[0]   <= coef_a_r;
    for (int i = 1; i < MUL_LAT; i++) begin
      loop_row_r[i] <= loop_row_r[i-1];
      loop_a_r[i]   <= loop_a_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      p_hist_r[0] <= '0;
      p_hist_r[1] <= '0;
    end else if (p_new_valid) begin
      p_hist_r[p_new_parity] <= p_new;
    end
  end

  assign o_valid = p_new_valid;
  assign o_row   = loop_row_r[MUL_LAT-1];
  assign o_p     = p_new;

`ifndef SYNTHESIS
  // Rows in natural order, so the history always holds the right p_{r-2}
  row_idx_t last_row_r;
  logic     seen_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      seen_row_r <= 1'b0;
      last_row_r <= '0;
    end else if (i_valid) begin
      seen_row_r <= 1'b1;
      last_row_r <= i_row;
    end
  end

  a_rows_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_start |-> (seen_row_r ? i_row == last_row_r + 1'b1 : i_row == '0));

  // Natural row 0 has no column K - 1, so p_{-1} must never count
  a_first_row_without_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_row == '0 |-> i_b == '0);

  a_start_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !i_valid && ahead_valid_r == '0 && !coef_valid_r && loop_valid_r == '0);
`endif

endmodule
