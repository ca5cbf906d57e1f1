// Write-back record of the scheduler
// The write-backs and the columns they free must not come from the write-back ports, whose paths
// through the interlock and the stop to the issue, launch and stop outputs miss the clock. The
// pipelines only hold rows of one context, so every row in flight has the same L_row and rows write
// back in issue order, at most one per cycle, exactly L_row after their issue. We keep our own queue
// of them, form the clear mask one cycle ahead, and at a flush name the oldest row that has not
// written back.
module irb_sched_record
  import irb_pkg::*;
  import irb_sched_pkg::*;
#(
    parameter int unsigned CTX_N = 2,
    parameter int unsigned FLIGHT_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issue
    input logic     i_issue,
    input ctx_t     i_issue_ctx,
    input lrow_t    i_issue_l_row,
    input row_t     i_issue_row,
    input row_idx_t i_issue_pos,
    input iter_t    i_issue_iter,

    // This cycle's write-back and the columns it frees
    output col_mask_t [CTX_N-1:0] o_clear_mask,
    output logic      [CTX_N-1:0] o_wb_now,

    // Flush cycle, and the oldest row that writes back after it
    input  logic     i_flush,
    output logic     o_kept_valid,
    output ctx_t     o_kept_ctx,
    output row_idx_t o_kept_pos,
    output iter_t    o_kept_iter,

    // Write-back ports, checked against the record
    input logic [PIPES-1:0] i_wb_valid,
    input ctx_t [PIPES-1:0] i_wb_ctx,
    input row_t [PIPES-1:0] i_wb_row
);

  localparam int unsigned FQ_PTR_W = (FLIGHT_DEPTH > 1) ? $clog2(FLIGHT_DEPTH) : 1;

  typedef logic [FQ_PTR_W-1:0] fq_ptr_t;
  typedef logic [FQ_PTR_W:0] fq_cnt_t;

  typedef struct packed {
    dc_t                dc;
    bank_t [DC_MAX-1:0] bank;
    addr_t [DC_MAX-1:0] addr;
  } flight_cols_t;

  typedef struct packed {
    ctx_t         ctx;
    lrow_t        due;
    row_idx_t     pos;
    iter_t        iter;
    flight_cols_t cols;
  } flight_row_t;

  function automatic col_mask_t flight_mask_of(flight_cols_t cols);
    flight_mask_of = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < cols.dc) flight_mask_of[cols.bank[l]][cols.addr[l]] = 1'b1;
    end
  endfunction

  function automatic fq_ptr_t fq_at(fq_ptr_t ptr);
    return (32'(ptr) == FLIGHT_DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  flight_row_t [FLIGHT_DEPTH-1:0] fq_r;
  fq_ptr_t                        fq_wr_r;
  fq_ptr_t                        fq_rd_r;
  fq_cnt_t                        fq_cnt_r;
  lrow_t                          fq_cycle_r;
  logic                           fq_pop;
  logic                           wb_now_r;
  ctx_t                           wb_now_ctx_r;
  col_mask_t                      wb_now_mask_r;

  assign fq_pop = fq_cnt_r != '0 && fq_r[fq_rd_r].due == fq_cycle_r;

  // A row popped in the flush cycle would write back after it, so it is the kept row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fq_wr_r    <= '0;
      fq_rd_r    <= '0;
      fq_cnt_r   <= '0;
      fq_cycle_r <= '0;
      wb_now_r   <= 1'b0;
    end else begin
      fq_cycle_r <= fq_cycle_r + 1'b1;
      if (i_flush) begin
        fq_rd_r  <= fq_wr_r;
        fq_cnt_r <= '0;
        wb_now_r <= 1'b0;
      end else begin
        if (i_issue) fq_wr_r <= fq_at(fq_wr_r);
        if (fq_pop) fq_rd_r <= fq_at(fq_rd_r);
        fq_cnt_r <= fq_cnt_r + fq_cnt_t'(i_issue) - fq_cnt_t'(fq_pop);
        wb_now_r <= fq_pop;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      fq_r[fq_wr_r].ctx <= i_issue_ctx;
      fq_r[fq_wr_r].due <= fq_cycle_r + i_issue_l_row - 1'b1;
      fq_r[fq_wr_r].pos <= i_issue_pos;
      fq_r[fq_wr_r].iter <= i_issue_iter;
      fq_r[fq_wr_r].cols.dc <= i_issue_row.dc;
      for (int l = 0; l < DC_MAX; l++) begin
        fq_r[fq_wr_r].cols.bank[l] <= i_issue_row.edges[l].bank;
        fq_r[fq_wr_r].cols.addr[l] <= i_issue_row.edges[l].addr;
      end
    end
    wb_now_ctx_r  <= fq_r[fq_rd_r].ctx;
    wb_now_mask_r <= flight_mask_of(fq_r[fq_rd_r].cols);
  end

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      o_wb_now[c]     = wb_now_r && wb_now_ctx_r == ctx_t'(c);
      o_clear_mask[c] = o_wb_now[c] ? wb_now_mask_r : '0;
    end
  end

  assign o_kept_valid = fq_cnt_r != '0;
  assign o_kept_ctx   = fq_r[fq_rd_r].ctx;
  assign o_kept_pos   = fq_r[fq_rd_r].pos;
  assign o_kept_iter  = fq_r[fq_rd_r].iter;

  // The write-back ports are only checked against our own record
  logic unused_wb;
  assign unused_wb = ^{i_wb_valid, i_wb_ctx, i_wb_row, i_issue_row.row};

`ifndef SYNTHESIS
  // Room for every row in flight, and no issue in a flush cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue |-> 32'(fq_cnt_r) < FLIGHT_DEPTH || fq_pop);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_issue);

  // Rows of one context in flight at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue && fq_cnt_r != '0 && !(fq_cnt_r == fq_cnt_t'(1) && fq_pop) |->
      fq_r[fq_rd_r].ctx == i_issue_ctx);

  // The record matches the write-back ports
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_wb_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wb_valid != '0) == wb_now_r);
  for (genvar p = 0; p < PIPES; p++) begin : g_record_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wb_valid[p] |-> i_wb_ctx[p] == wb_now_ctx_r &&
        mask_of(
        i_wb_row[p].dc, i_wb_row[p].edges
    ) == wb_now_mask_r);
  end
`endif

`ifndef SYNTHESIS
  `define IRB_SCHED_RECORD_INVARIANTS
`elsif FORMAL
  `define IRB_SCHED_RECORD_INVARIANTS
`endif

`ifdef IRB_SCHED_RECORD_INVARIANTS
  // Queue count and pointers
  logic [FQ_PTR_W+1:0] fq_end;

  assign fq_end = (FQ_PTR_W + 2)'(fq_rd_r) + (FQ_PTR_W + 2)'(fq_cnt_r);

  h_record_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fq_cnt_r) <= FLIGHT_DEPTH);
  h_record_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(fq_rd_r) < FLIGHT_DEPTH && 32'(fq_wr_r) < FLIGHT_DEPTH);
  h_record_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(fq_wr_r) == ((32'(fq_end) >= FLIGHT_DEPTH) ? 32'(fq_end) - FLIGHT_DEPTH : 32'(fq_end)));
`endif
  `undef IRB_SCHED_RECORD_INVARIANTS

endmodule
