// irb_enc_stair against its mutant, same inputs, under the encoder's input contract
module irb_enc_stair_miter
  import irb_pkg::*;
#(
    // Zero drops the row 0 rule of the contract, under which the mutant must show
    parameter bit ROW0_RULE = 1'b1
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input field_e   i_field,
    input logic     i_start,
    input logic     i_valid,
    input row_idx_t i_row,
    input sym_t     i_a,
    input sym_t     i_b
);

  // Cycles from a row's i_valid to its o_valid
  localparam int unsigned STAIR_LAT = 5;

  logic     orig_valid;
  row_idx_t orig_row;
  sym_t     orig_p;
  logic     mutant_valid;
  row_idx_t mutant_row;
  sym_t     mutant_p;

  irb_enc_stair u_orig (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_field(i_field),
      .i_start(i_start),
      .i_valid(i_valid),
      .i_row  (i_row),
      .i_a    (i_a),
      .i_b    (i_b),
      .o_valid(orig_valid),
      .o_row  (orig_row),
      .o_p    (orig_p)
  );

  irb_enc_stair_mutant u_mutant (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_field(i_field),
      .i_start(i_start),
      .i_valid(i_valid),
      .i_row  (i_row),
      .i_a    (i_a),
      .i_b    (i_b),
      .o_valid(mutant_valid),
      .o_row  (mutant_row),
      .o_p    (mutant_p)
  );

  // The initial values are for the solver only. Every other register starts free and can differ
  // between the two instances, so the proof also covers their power-up state.
  logic reset_seen_r = 1'b0;
  logic seen_row_r = 1'b0;
  row_idx_t last_row_r = '0;
  logic [STAIR_LAT-1:0] valid_hist_r = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      seen_row_r <= 1'b0;
      last_row_r <= '0;
    end else if (i_valid) begin
      seen_row_r <= 1'b1;
      last_row_r <= i_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_hist_r <= '0;
    else valid_hist_r <= {valid_hist_r[STAIR_LAT-2:0], i_valid};
  end

  // Input contract of irb_enc
  // Rows come in natural order from row 0, a job starts only on an empty pipeline, and natural row 0
  // has no column K - 1, so its b is zero. irb_enc_stair asserts all three in simulation.
  always_comb begin
    if (!reset_seen_r) assume (!i_rst_n);
    if (i_rst_n && i_valid) begin
      assume (!i_start);
      assume (seen_row_r ? i_row == last_row_r + 1'b1 : i_row == '0);
      if (ROW0_RULE && i_row == '0) assume (i_b == '0);
    end
    if (i_rst_n && i_start) assume (valid_hist_r == '0);
  end

  // Same outputs, o_row and o_p only with o_valid because irb_enc takes them only then
  always_comb begin
    if (reset_seen_r) begin
      assert (orig_valid == mutant_valid);
      if (orig_valid) begin
        assert (orig_row == mutant_row);
        assert (orig_p == mutant_p);
      end
    end
  end

endmodule
