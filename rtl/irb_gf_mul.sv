// Two-stage multiplier in GF(64) or GF(256)
module irb_gf_mul
  import irb_pkg::*;
(
    input  logic   i_clk,
    input  field_e i_field,
    input  sym_t   i_a,
    input  sym_t   i_b,
    output sym_t   o_p
);

  localparam int unsigned PROD_W = 2 * SYM_W - 1;
  localparam logic [MBITS_GF64:0] POLY_GF64 = 7'h5B;
  localparam logic [MBITS_GF256:0] POLY_GF256 = 9'h11D;

  typedef logic [PROD_W-1:0] prod_t;

  prod_t prod_nxt;
  prod_t prod_r;
  sym_t  p_nxt;
  sym_t  p_r;

  // Carry-less product
  always_comb begin
    prod_nxt = '0;
    for (int i = 0; i < SYM_W; i++) begin
      if (i_b[i]) prod_nxt ^= prod_t'(i_a) << i;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r <= prod_nxt;
  end

  // Reduction
  if (GF256_EN) begin : g_both
    field_e field_r;
    logic [2*MBITS_GF64-2:0] rem64;
    logic [2*MBITS_GF256-2:0] rem256;

    always_ff @(posedge i_clk) begin
      field_r <= i_field;
    end

    always_comb begin
      rem64 = prod_r[2*MBITS_GF64-2:0];
      for (int i = 2 * MBITS_GF64 - 2; i >= int'(MBITS_GF64); i--) begin
        if (rem64[i]) rem64 ^= (2 * MBITS_GF64 - 1)'(POLY_GF64) << (i - MBITS_GF64);
      end
      rem256 = prod_r;
      for (int i = 2 * MBITS_GF256 - 2; i >= int'(MBITS_GF256); i--) begin
        if (rem256[i]) rem256 ^= (2 * MBITS_GF256 - 1)'(POLY_GF256) << (i - MBITS_GF256);
      end
      if (field_r == FIELD_GF256) p_nxt = rem256[SYM_W-1:0];
      else p_nxt = sym_t'(rem64[MBITS_GF64-1:0]);
    end
  end else begin : g_gf64
    // The small build has one field, so the selector goes nowhere.
    field_e unused_field;
    prod_t  rem64;

    assign unused_field = i_field;

    always_comb begin
      rem64 = prod_r;
      for (int i = PROD_W - 1; i >= int'(MBITS_GF64); i--) begin
        if (rem64[i]) rem64 ^= prod_t'(POLY_GF64) << (i - MBITS_GF64);
      end
      p_nxt = rem64[SYM_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    p_r <= p_nxt;
  end

  assign o_p = p_r;

endmodule
