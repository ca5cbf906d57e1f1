// Edge pipeline of the code table loader, one edge word per cycle.
// E1 counts the column's weight, E2 has the column map entry and h x h^-1, and the row
// accumulator collects the record, which is written to the slot's row memory in E3.
module irb_code_edge
  import irb_pkg::*;
#(
    localparam int unsigned WEIGHT_W = $clog2(irb_cfg_pkg::DV_MAX + 2)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input field_e                i_field,
    input logic   [WEIGHT_W-1:0] i_dv_max,

    // Edge word, checked
    input logic     i_push,
    input logic     i_first,
    input logic     i_last,
    input dc_t      i_lane,
    input col_t     i_col,
    input sym_t     i_h,
    input sym_t     i_hinv,
    input row_idx_t i_row,
    input dc_t      i_dc,

    // Column map entry, two cycles after the push
    input bank_t i_colmap_bank,
    input addr_t i_colmap_addr,

    output logic o_col_new,
    output logic o_col_weight_bad,
    output logic o_inverse_bad,
    output logic o_row_bank_bad,
    output logic o_busy,

    // Row records of the slot
    output logic                  o_row_wr,
    output row_idx_t              o_row_wr_pos,
    output row_t                  o_row_wr_row,
    output col_t     [DC_MAX-1:0] o_row_wr_cols
);

  localparam int unsigned BANKS = DC_MAX;

  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [LANE_W-1:0] lane_t;

  typedef struct packed {
    logic     first;
    logic     last;
    dc_t      lane;
    col_t     col;
    sym_t     h;
    sym_t     hinv;
    row_idx_t row;
    dc_t      dc;
  } edge_stage_t;

  logic                     e1_valid_r;
  edge_stage_t              e1_r;
  logic                     e2_valid_r;
  edge_stage_t              e2_r;
  logic                     e3_valid_r;
  sym_t                     product;
  weight_t                  weight_r    [N_MAX];
  logic        [ BANKS-1:0] bank_mask_r;
  row_t                     acc_row_r;
  col_t        [DC_MAX-1:0] acc_cols_r;
  row_idx_t                 wr_pos_r;

  irb_gf_mul u_inverse_mul (
      .i_clk  (i_clk),
      .i_field(i_field),
      .i_a    (i_h),
      .i_b    (i_hinv),
      .o_p    (product)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
      e3_valid_r <= 1'b0;
    end else begin
      e1_valid_r <= i_push;
      e2_valid_r <= e1_valid_r;
      e3_valid_r <= e2_valid_r && e2_r.last;
    end
  end

  always_ff @(posedge i_clk) begin
    e1_r.first <= i_first;
    e1_r.last  <= i_last;
    e1_r.lane  <= i_lane;
    e1_r.col   <= i_col;
    e1_r.h     <= i_h;
    e1_r.hinv  <= i_hinv;
    e1_r.row   <= i_row;
    e1_r.dc    <= i_dc;
    e2_r       <= e1_r;
  end

  // Column weight, read and written in one cycle so back-to-back uses need no bypass
  assign o_col_new = weight_r[e1_r.col] == '0;
  assign o_col_weight_bad = e1_valid_r && weight_r[e1_r.col] >= i_dv_max;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int j = 0; j < N_MAX; j++) weight_r[j] <= '0;
    end else if (e1_valid_r && !o_col_weight_bad) begin
      weight_r[e1_r.col] <= weight_r[e1_r.col] + 1'b1;
    end
  end

  // Product and bank checks, then the row accumulator
  assign o_inverse_bad  = e2_valid_r && product != sym_t'(1);
  assign o_row_bank_bad = e2_valid_r && !e2_r.first && bank_mask_r[i_colmap_bank];

  always_ff @(posedge i_clk) begin
    if (e2_valid_r) begin
      if (e2_r.first) begin
        bank_mask_r <= BANKS'(1) << i_colmap_bank;
        acc_row_r <= '0;
        acc_cols_r <= '0;
        acc_row_r.row <= e2_r.row;
        acc_row_r.dc <= e2_r.dc;
      end else begin
        bank_mask_r[i_colmap_bank] <= 1'b1;
      end
      acc_row_r.edges[lane_t'(e2_r.lane)] <= '{
          bank: i_colmap_bank,
          addr: i_colmap_addr,
          h: e2_r.h,
          hinv: e2_r.hinv
      };
      acc_cols_r[lane_t'(e2_r.lane)] <= e2_r.col;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) wr_pos_r <= '0;
    else if (e3_valid_r) wr_pos_r <= wr_pos_r + 1'b1;
  end

  assign o_busy = e1_valid_r || e2_valid_r || e3_valid_r;
  assign o_row_wr = e3_valid_r;
  assign o_row_wr_pos = wr_pos_r;
  assign o_row_wr_row = acc_row_r;
  assign o_row_wr_cols = acc_cols_r;

`ifndef SYNTHESIS
  a_row_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_wr |-> 32'(wr_pos_r) < M_MAX);
`endif

endmodule
