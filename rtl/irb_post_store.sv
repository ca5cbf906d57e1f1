// Posterior store of both contexts, one single-port bank per lane.
// A row's lanes sit in distinct banks, so an issued row reads every bank at most once, FETCH_READ_OFS
// cycles after its issue, and the bank data is steered back onto the row's lanes in time for the fetch
// select. A write-back steers the row's lanes onto their banks in its write-back cycle. The context is
// the top part of the bank address.
module irb_post_store
  import irb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Fetch
    input  logic               i_iss_valid,
    input  ctx_t               i_iss_ctx,
    input  row_t               i_iss_row,
    output list_t [DC_MAX-1:0] o_post,

    // Write-back
    input logic  [PIPES-1:0]             i_wb_valid,
    input ctx_t  [PIPES-1:0]             i_wb_ctx,
    input row_t  [PIPES-1:0]             i_wb_row,
    input list_t [PIPES-1:0][DC_MAX-1:0] i_wb_post
);

  localparam int unsigned BANKS = DC_MAX;
  localparam int unsigned POST_DEPTH = 2 * BANK_DEPTH;
  localparam int unsigned POST_AW = $clog2(POST_DEPTH);
  localparam int unsigned RD_LAT = 2;
  localparam int unsigned READ_TAP = FETCH_READ_OFS - 2;
  localparam int unsigned SELECT_TAP = FETCH_READ_OFS + RD_LAT - 2;
  localparam int unsigned SR_LEN = SELECT_TAP + 1;

  typedef logic [POST_AW-1:0] post_addr_t;

  typedef struct packed {
    logic [BANKS-1:0]       bank_en;
    post_addr_t [BANKS-1:0] bank_addr;
    bank_t [DC_MAX-1:0]     lane_bank;
  } fetch_t;

  function automatic post_addr_t post_addr(ctx_t ctx, addr_t addr);
    return ctx == ctx_t'(1) ? post_addr_t'(addr) + post_addr_t'(BANK_DEPTH) : post_addr_t'(addr);
  endfunction

  // Issue register
  logic issue_valid_r;
  ctx_t issue_ctx_r;
  row_t issue_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) issue_valid_r <= 1'b0;
    else issue_valid_r <= i_iss_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_iss_valid) begin
      issue_ctx_r <= i_iss_ctx;
      issue_row_r <= i_iss_row;
    end
  end

  // Read crossbar, lane to bank
  fetch_t fetch_nxt;

  always_comb begin
    fetch_nxt = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      fetch_nxt.lane_bank[l] = issue_row_r.edges[l].bank;
      if (dc_t'(l) < issue_row_r.dc) begin
        fetch_nxt.bank_en[issue_row_r.edges[l].bank] = 1'b1;
        fetch_nxt.bank_addr[issue_row_r.edges[l].bank] =
            post_addr(issue_ctx_r, issue_row_r.edges[l].addr);
      end
    end
  end

  // Delay to the bank read and on to the lane select
  logic   [SR_LEN-1:0] fetch_valid_r;
  fetch_t              fetch_r       [SR_LEN];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fetch_valid_r <= '0;
    else fetch_valid_r <= {fetch_valid_r[SR_LEN-2:0], issue_valid_r};
  end

  always_ff @(posedge i_clk) begin
    fetch_r[0] <= fetch_nxt;
    for (int s = 1; s < SR_LEN; s++) fetch_r[s] <= fetch_r[s-1];
  end

  // Write-back select, at most one pipeline per cycle
  logic                    wb_any;
  ctx_t                    wb_ctx;
  row_t                    wb_row;
  list_t      [DC_MAX-1:0] wb_post;
  logic       [ BANKS-1:0] bank_wr_en;
  post_addr_t [ BANKS-1:0] bank_wr_addr;
  list_t      [ BANKS-1:0] bank_wr_data;

  always_comb begin
    wb_any  = 1'b0;
    wb_ctx  = i_wb_ctx[0];
    wb_row  = i_wb_row[0];
    wb_post = i_wb_post[0];
    for (int p = 0; p < PIPES; p++) begin
      if (i_wb_valid[p]) begin
        wb_any  = 1'b1;
        wb_ctx  = i_wb_ctx[p];
        wb_row  = i_wb_row[p];
        wb_post = i_wb_post[p];
      end
    end
  end

  // Write crossbar, lane to bank
  always_comb begin
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = wb_post;
    for (int l = 0; l < DC_MAX; l++) begin
      if (wb_any && dc_t'(l) < wb_row.dc) begin
        bank_wr_en[wb_row.edges[l].bank]   = 1'b1;
        bank_wr_addr[wb_row.edges[l].bank] = post_addr(wb_ctx, wb_row.edges[l].addr);
        bank_wr_data[wb_row.edges[l].bank] = wb_post[l];
      end
    end
  end

  // Banks
  list_t [BANKS-1:0] bank_rd_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    irb_ram_sp #(
        .DEPTH(POST_DEPTH),
        .WIDTH(LIST_W)
    ) u_bank (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (fetch_valid_r[READ_TAP] && fetch_r[READ_TAP].bank_en[b]),
        .i_rd_addr(fetch_r[READ_TAP].bank_addr[b]),
        .o_rd_data(bank_rd_data[b]),
        .i_wr_en  (bank_wr_en[b]),
        .i_wr_addr(bank_wr_addr[b]),
        .i_wr_data(bank_wr_data[b])
    );
  end

  // Read crossbar, bank to lane
  list_t [DC_MAX-1:0] post_r;

  always_ff @(posedge i_clk) begin
    if (fetch_valid_r[SELECT_TAP]) begin
      for (int l = 0; l < DC_MAX; l++) begin
        post_r[l] <= bank_rd_data[fetch_r[SELECT_TAP].lane_bank[l]];
      end
    end
  end

  assign o_post = post_r;

  // The natural row index is not needed here
  logic unused_row_index;
  assign unused_row_index = ^{issue_row_r.row, wb_row.row};

`ifndef SYNTHESIS
  function automatic logic banks_distinct(dc_t dc, edge_t [DC_MAX-1:0] edges);
    for (int a = 0; a < DC_MAX; a++) begin
      for (int b = a + 1; b < DC_MAX; b++) begin
        if (dc_t'(b) < dc && edges[a].bank == edges[b].bank) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A row never has two lanes in one bank
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid_r |-> banks_distinct(
      issue_row_r.dc, issue_row_r.edges
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_any |-> banks_distinct(
      wb_row.dc, wb_row.edges
  ));

  // Rows write back one at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_wb_valid));

  // Banks and addresses in range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r |-> issue_row_r.dc >= dc_t'(DC_MIN) && issue_row_r.dc <= dc_t'(DC_MAX));
  for (genvar l = 0; l < DC_MAX; l++) begin : g_lane_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issue_valid_r && dc_t'(l) < issue_row_r.dc |->
        32'(issue_row_r.edges[l].bank) < BANKS &&
        32'(issue_row_r.edges[l].addr) < BANK_DEPTH);
  end
`endif

endmodule
