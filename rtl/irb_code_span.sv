// First-iteration span of a code table, computed while its rows load.
// We run the issue rule over the rows in host order as they arrive, with empty pipelines and
// the first row at cycle 0. A row issues at the latest of one cycle after the row before it,
// T_row after the row P places back (the previous row of its pipeline, whatever the offset) and
// L_row after the last earlier row that shares a column. The span W_1 - I_1 is the last row's
// issue plus L_row.
module irb_code_span
  import irb_pkg::*;
#(
    localparam int unsigned SPAN_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input field_e i_field,
    input dc_t    i_dc_max,

    // Edges in record order, one per cycle at most, and at least four cycles per row
    input logic     i_edge,
    input col_t     i_edge_col,
    input row_idx_t i_edge_pos,
    input logic     i_edge_last,
    // In the cycle after i_edge: the column has no earlier edge in this table
    input logic     i_col_new,

    output logic              o_busy,
    output logic [SPAN_W-1:0] o_span
);

  typedef logic [SPAN_W-1:0] span_t;

  // Pipeline: S1 has the first-touch flag, S2 the column's last row, S4 that row's issue
  logic           s1_valid_r;
  logic           s1_last_r;
  row_idx_t       s1_pos_r;
  logic           s2_valid_r;
  logic           s2_last_r;
  logic           s2_touched_r;
  row_idx_t       s2_pos_r;
  logic     [1:0] s3_valid_r;
  logic     [1:0] s3_dep_r;
  row_idx_t       s3_pos_r     [    2];

  // Row dependence, the latest earlier row that shares a column
  logic           dep_valid_r;
  row_idx_t       dep_r;
  row_idx_t       last_writer;
  logic           dep_valid;
  row_idx_t       dep;

  // Issue cycles
  span_t          dep_issue;
  span_t          issue;
  span_t          prev_issue_r;
  span_t          pipe_issue_r [PIPES];
  span_t          l_row;
  span_t          t_row;
  span_t          span_r;

  // Every row waits at most L_row, so the span is at most M_MAX times the longest L_row
  if (M_MAX * l_row_of(GF256_EN ? FIELD_GF256 : FIELD_GF64, DC_MAX) >= 1 << SPAN_W) begin : g_span_w
    $error("irb_code_span: SPAN_W too narrow for M_MAX rows");
  end

  assign l_row = span_t'(l_row_of(i_field, 32'(i_dc_max)));
  assign t_row = span_t'(t_row_of(i_field));

  // Last row per column, written as each edge passes. A row never repeats a column, so the
  // read in the same cycle returns the previous row's entry.
  irb_ram_1r1w #(
      .DEPTH(N_MAX),
      .WIDTH(ROW_W)
  ) u_last_row (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_edge),
      .i_rd_addr(i_edge_col),
      .o_rd_data(last_writer),
      .i_wr_en  (i_edge),
      .i_wr_addr(i_edge_col),
      .i_wr_data(i_edge_pos)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= '0;
    end else begin
      s1_valid_r <= i_edge;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= {s3_valid_r[0], s2_valid_r && s2_last_r};
    end
  end

  always_ff @(posedge i_clk) begin
    s1_last_r    <= i_edge_last;
    s1_pos_r     <= i_edge_pos;
    s2_last_r    <= s1_last_r;
    s2_pos_r     <= s1_pos_r;
    s2_touched_r <= !i_col_new;
  end

  // Latest dependence over the row's edges, rows issuing in order
  always_comb begin
    dep_valid = dep_valid_r;
    dep = dep_r;
    if (s2_touched_r && (!dep_valid_r || last_writer > dep_r)) begin
      dep_valid = 1'b1;
      dep = last_writer;
    end
  end

  always_ff @(posedge i_clk) begin
    // A failed load can stop inside a record, so every load clears what it left
    if (!i_rst_n || i_clear) begin
      dep_valid_r <= 1'b0;
    end else if (s2_valid_r) begin
      dep_valid_r <= dep_valid && !s2_last_r;
    end
    if (s2_valid_r) dep_r <= dep;
  end

  // Issue cycle per row. The next row reads it no earlier than two cycles after the write.
  irb_ram_1r1w #(
      .DEPTH(M_MAX),
      .WIDTH(SPAN_W)
  ) u_issue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (s2_valid_r && s2_last_r && dep_valid),
      .i_rd_addr(dep),
      .o_rd_data(dep_issue),
      .i_wr_en  (s3_valid_r[1]),
      .i_wr_addr(s3_pos_r[1]),
      .i_wr_data(issue)
  );

  always_ff @(posedge i_clk) begin
    s3_dep_r <= {s3_dep_r[0], dep_valid};
    s3_pos_r[0] <= s2_pos_r;
    s3_pos_r[1] <= s3_pos_r[0];
  end

  always_comb begin
    issue = '0;
    if (s3_pos_r[1] != '0) issue = prev_issue_r + 1'b1;
    if (32'(s3_pos_r[1]) >= PIPES && pipe_issue_r[PIPES-1] + t_row > issue) begin
      issue = pipe_issue_r[PIPES-1] + t_row;
    end
    if (s3_dep_r[1] && dep_issue + l_row > issue) issue = dep_issue + l_row;
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r[1]) begin
      prev_issue_r    <= issue;
      pipe_issue_r[0] <= issue;
      for (int p = 1; p < PIPES; p++) pipe_issue_r[p] <= pipe_issue_r[p-1];
      span_r <= issue + l_row;
    end
  end

  assign o_busy = s1_valid_r || s2_valid_r || |s3_valid_r;
  assign o_span = span_r;

`ifndef SYNTHESIS
  a_dep_earlier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_touched_r |-> last_writer < s2_pos_r)
  else $error("irb_code_span: column's last row %0d is not before row %0d", last_writer, s2_pos_r);

  a_row_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_edge && i_edge_last |=> !(i_edge && i_edge_last) [* 3])
  else $error("irb_code_span: rows closer than four cycles");
`endif

endmodule
