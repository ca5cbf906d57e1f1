// Information syndrome of each row and its staircase coefficients
// We keep the information symbols in a copy banked like the posterior store, so all the lanes of a
// row are read in one cycle. The lane products are summed into the row's syndrome s_r, and the row's
// own parity coefficients give a_r = s_r f_r^-1 and b_r = g_r f_r^-1 for the staircase walk.
module irb_enc_synd
  import irb_pkg::*;
#(
    localparam int unsigned POS_W = COL_W + 1
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input field_e i_field,

    // Job constants
    input logic [POS_W-1:0] i_k,
    input logic [POS_W-1:0] i_info,

    // Banked information copy
    input logic  i_wr_en,
    input bank_t i_wr_bank,
    input addr_t i_wr_addr,
    input sym_t  i_wr_sym,

    // Row records
    input logic              i_row_valid,
    input row_t              i_row,
    input col_t [DC_MAX-1:0] i_cols,

    // Coefficients per natural row
    output logic     o_valid,
    output row_idx_t o_row,
    output sym_t     o_a,
    output sym_t     o_b
);

  localparam int unsigned MUL_LAT = 2;

  typedef logic [POS_W-1:0] pos_t;

  // Row input
  logic row_valid_r;
  row_t row_r;
  col_t [DC_MAX-1:0] cols_r;

  // Banked copy
  logic [DC_MAX-1:0] bank_wr_en;
  addr_t bank_rd_addr[DC_MAX];
  sym_t bank_rd_data[DC_MAX];

  // Lanes
  logic lane_valid_r;
  row_idx_t lane_row_r;
  sym_t lane_sym_r[DC_MAX];
  sym_t lane_h_r[DC_MAX];
  sym_t g_r;
  sym_t finv_r;
  sym_t lane_prod[DC_MAX];

  // Products
  logic [MUL_LAT-1:0] prod_valid_r;
  row_idx_t prod_row_r[MUL_LAT];
  sym_t prod_g_r[MUL_LAT];
  sym_t prod_finv_r[MUL_LAT];

  // Syndrome
  sym_t syndrome;
  logic synd_valid_r;
  row_idx_t synd_row_r;
  sym_t synd_r;
  sym_t synd_g_r;
  sym_t synd_finv_r;

  // Coefficients
  logic [MUL_LAT-1:0] coef_valid_r;
  row_idx_t coef_row_r[MUL_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) row_valid_r <= 1'b0;
    else row_valid_r <= i_row_valid;
  end

  always_ff @(posedge i_clk) begin
    row_r  <= i_row;
    cols_r <= i_cols;
  end

  for (genvar b = 0; b < DC_MAX; b++) begin : g_bank
    // No writes in reset, whose first edge still sees the power-up state
    assign bank_wr_en[b] = i_rst_n && i_wr_en && i_wr_bank == bank_t'(b);

    irb_ram_ff #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(SYM_W)
    ) u_info_bank (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_en[b]),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_sym),
        .i_rd_addr(bank_rd_addr[b]),
        .o_rd_data(bank_rd_data[b])
    );
  end

  // Bank crossbar: each lane's column sits in its own bank
  always_comb begin
    for (int b = 0; b < DC_MAX; b++) begin
      bank_rd_addr[b] = '0;
      for (int l = 0; l < DC_MAX; l++) begin
        if (dc_t'(l) < row_r.dc && row_r.edges[l].bank == bank_t'(b)) begin
          bank_rd_addr[b] = row_r.edges[l].addr;
        end
      end
    end
  end

  // Lane symbols, g and f^-1 of the row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lane_valid_r <= 1'b0;
    else lane_valid_r <= row_valid_r;
  end

  always_ff @(posedge i_clk) begin
    lane_row_r <= row_r.row;
    g_r <= '0;
    finv_r <= '0;
    for (int l = 0; l < DC_MAX; l++) begin
      lane_sym_r[l] <= '0;
      lane_h_r[l]   <= row_r.edges[l].h;
      if (dc_t'(l) < row_r.dc) begin
        if (pos_t'(cols_r[l]) < i_info) lane_sym_r[l] <= bank_rd_data[row_r.edges[l].bank];
        if (pos_t'(cols_r[l]) == i_k + pos_t'(row_r.row)) finv_r <= row_r.edges[l].hinv;
        if (row_r.row != '0 && pos_t'(cols_r[l]) == i_k + pos_t'(row_r.row) - 1'b1) begin
          g_r <= row_r.edges[l].h;
        end
      end
    end
  end

  for (genvar l = 0; l < DC_MAX; l++) begin : g_lane
    irb_gf_mul u_mul (
        .i_clk  (i_clk),
        .i_field(i_field),
        .i_a    (lane_h_r[l]),
        .i_b    (lane_sym_r[l]),
        .o_p    (lane_prod[l])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prod_valid_r <= '0;
    else prod_valid_r <= {prod_valid_r[MUL_LAT-2:0], lane_valid_r};
  end

  always_ff @(posedge i_clk) begin
    prod_row_r[0]  <= lane_row_r;
    prod_g_r[0]    <= g_r;
    prod_finv_r[0] <= finv_r;
    for (int i = 1; i < MUL_LAT; i++) begin
      prod_row_r[i]  <= prod_row_r[i-1];
      prod_g_r[i]    <= prod_g_r[i-1];
      prod_finv_r[i] <= prod_finv_r[i-1];
    end
  end

  // Information syndrome s_r
  always_comb begin
    syndrome = '0;
    for (int l = 0; l < DC_MAX; l++) syndrome ^= lane_prod[l];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) synd_valid_r <= 1'b0;
    else synd_valid_r <= prod_valid_r[MUL_LAT-1];
  end

  always_ff @(posedge i_clk) begin
    synd_row_r  <= prod_row_r[MUL_LAT-1];
    synd_r      <= syndrome;
    synd_g_r    <= prod_g_r[MUL_LAT-1];
    synd_finv_r <= prod_finv_r[MUL_LAT-1];
  end

  // a_r = s_r f_r^-1 and b_r = g_r f_r^-1
  irb_gf_mul u_mul_a (
      .i_clk  (i_clk),
      .i_field(i_field),
      .i_a    (synd_r),
      .i_b    (synd_finv_r),
      .o_p    (o_a)
  );

  irb_gf_mul u_mul_b (
      .i_clk  (i_clk),
      .i_field(i_field),
      .i_a    (synd_g_r),
      .i_b    (synd_finv_r),
      .o_p    (o_b)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) coef_valid_r <= '0;
    else coef_valid_r <= {coef_valid_r[MUL_LAT-2:0], synd_valid_r};
  end

  always_ff @(posedge i_clk) begin
    coef_row_r[0] <= synd_row_r;
    for (int i = 1; i < MUL_LAT; i++) coef_row_r[i] <= coef_row_r[i-1];
  end

  assign o_valid = coef_valid_r[MUL_LAT-1];
  assign o_row   = coef_row_r[MUL_LAT-1];

`ifndef SYNTHESIS
  a_write_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_wr_bank) < DC_MAX);

  a_row_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_valid_r |-> row_r.dc != '0 && 32'(row_r.dc) <= DC_MAX);
`endif

endmodule
