// Sample buffer of both contexts, banked like the posterior store.
// Each context has two halves: the load port fills one while channel list preparation reads the other,
// and a job's go swaps them. A preparation read fetches the samples of every lane of one row, one bank
// per lane, and hands them back on the row's lanes three cycles later. A load writes up to SMP_LANES
// symbols in distinct banks, and each goes straight to its bank's write buffer, which drains on cycles
// without a read and forwards to reads.
module irb_smp_store
  import irb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job start
    input logic i_swap_valid,
    input ctx_t i_swap_ctx,

    // Load, lanes in distinct banks
    input  logic         [SMP_LANES-1:0] i_load_valid,
    output logic                         o_load_ready,
    input  ctx_t                         i_load_ctx,
    input  bank_t        [SMP_LANES-1:0] i_load_bank,
    input  addr_t        [SMP_LANES-1:0] i_load_addr,
    input  sym_samples_t [SMP_LANES-1:0] i_load_data,

    // Preparation read, from registers
    input  logic                      i_rd_valid,
    input  ctx_t                      i_rd_ctx,
    input  row_t                      i_rd_row,
    output logic                      o_rd_valid,
    output sym_samples_t [DC_MAX-1:0] o_rd_samples
);

  localparam int unsigned BANKS = DC_MAX;
  localparam int unsigned CTX_N = 2;
  localparam int unsigned SMP_DEPTH = 2 * CTX_N * BANK_DEPTH;
  localparam int unsigned SMP_AW = $clog2(SMP_DEPTH);
  localparam int unsigned SMP_W = $bits(sym_samples_t);
  localparam int unsigned RD_LAT = 2;
  localparam int unsigned WBUF_DEPTH = 4;
  localparam int unsigned WBUF_CNT_W = $clog2(WBUF_DEPTH + 1);

  typedef logic [SMP_AW-1:0] smp_addr_t;

  function automatic smp_addr_t smp_addr(ctx_t ctx, logic half, addr_t addr);
    logic [1:0] part;
    part = {ctx, half};
    return smp_addr_t'(part) * smp_addr_t'(BANK_DEPTH) + smp_addr_t'(addr);
  endfunction

  // Halves
  logic [CTX_N-1:0] read_half_r;

  logic [CTX_N-1:0] read_half_nxt;
  logic             load_half;

  always_comb begin
    read_half_nxt = read_half_r;
    if (i_swap_valid) read_half_nxt[i_swap_ctx] = !read_half_r[i_swap_ctx];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_half_r <= '0;
    else read_half_r <= read_half_nxt;
  end

  // A load in the cycle of its context's swap belongs to the next job, so it goes to the half that the
  // swap frees. Taking the half from before the swap would overwrite a sample of the job just started.
  assign load_half = !read_half_nxt[i_load_ctx];

  // Read crossbar, lane to bank
  logic      [BANKS-1:0] bank_rd_en;
  smp_addr_t [BANKS-1:0] bank_rd_addr;

  always_comb begin
    bank_rd_en   = '0;
    bank_rd_addr = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (i_rd_valid && dc_t'(l) < i_rd_row.dc) begin
        bank_rd_en[i_rd_row.edges[l].bank] = 1'b1;
        bank_rd_addr[i_rd_row.edges[l].bank] =
            smp_addr(i_rd_ctx, read_half_r[i_rd_ctx], i_rd_row.edges[l].addr);
      end
    end
  end

  // Lane to bank
  logic         [BANKS-1:0] bank_wr_en;
  addr_t        [BANKS-1:0] bank_wr_addr;
  sym_samples_t [BANKS-1:0] bank_wr_data;

  always_comb begin
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = '0;
    for (int l = 0; l < SMP_LANES; l++) begin
      if (i_load_valid[l] && o_load_ready) begin
        bank_wr_en[i_load_bank[l]]   = 1'b1;
        bank_wr_addr[i_load_bank[l]] = i_load_addr[l];
        bank_wr_data[i_load_bank[l]] = i_load_data[l];
      end
    end
  end

  // Write buffer fill of every bank, counted as the RAM wrapper fills and drains it
  // A load is taken only while every bank can take one more write, so a read in any bank never overflows
  // its buffer.
  logic [BANKS-1:0][WBUF_CNT_W-1:0] wbuf_fill_r;
  logic [BANKS-1:0]                 bank_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbuf_fill_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        logic parked;
        logic drained;
        parked  = bank_wr_en[b] && (bank_rd_en[b] || wbuf_fill_r[b] != '0);
        drained = !bank_rd_en[b] && wbuf_fill_r[b] != '0;
        wbuf_fill_r[b] <= wbuf_fill_r[b] + WBUF_CNT_W'(parked) - WBUF_CNT_W'(drained);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) bank_room[b] = 32'(wbuf_fill_r[b]) < WBUF_DEPTH;
  end

  assign o_load_ready = &bank_room;

  // Banks
  logic [BANKS-1:0][SMP_W-1:0] bank_rd_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    irb_ram_sp #(
        .DEPTH     (SMP_DEPTH),
        .WIDTH     (SMP_W),
        .WBUF_DEPTH(WBUF_DEPTH)
    ) u_bank (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (bank_rd_en[b]),
        .i_rd_addr(bank_rd_addr[b]),
        .o_rd_data(bank_rd_data[b]),
        .i_wr_en  (bank_wr_en[b]),
        .i_wr_addr(smp_addr(i_load_ctx, load_half, bank_wr_addr[b])),
        .i_wr_data(bank_wr_data[b])
    );
  end

  // Lane select
  logic         [  RD_LAT:0]             rd_valid_r;
  bank_t        [RD_LAT-1:0][DC_MAX-1:0] rd_lane_bank_r;
  sym_samples_t [DC_MAX-1:0]             samples_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_valid_r <= '0;
    else rd_valid_r <= {rd_valid_r[RD_LAT-1:0], i_rd_valid};
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < DC_MAX; l++) rd_lane_bank_r[0][l] <= i_rd_row.edges[l].bank;
    for (int s = 1; s < RD_LAT; s++) rd_lane_bank_r[s] <= rd_lane_bank_r[s-1];
    if (rd_valid_r[RD_LAT-1]) begin
      for (int l = 0; l < DC_MAX; l++) begin
        samples_r[l] <= bank_rd_data[rd_lane_bank_r[RD_LAT-1][l]];
      end
    end
  end

  // Only the lanes' banks and addresses matter here
  logic unused_rd_row;
  assign unused_rd_row = ^i_rd_row.row;

  assign o_rd_valid = rd_valid_r[RD_LAT];
  assign o_rd_samples = samples_r;

`ifndef SYNTHESIS
  // Loads are in range and in distinct banks, and swaps never meet a read
  for (genvar l = 0; l < SMP_LANES; l++) begin : g_lane_check
    a_load_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_load_valid[l] |-> 32'(i_load_bank[l]) < BANKS && 32'(i_load_addr[l]) < BANK_DEPTH);

    for (genvar e = 0; e < l; e++) begin : g_pair
      a_load_banks_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_load_valid[l] && i_load_valid[e] |-> i_load_bank[l] != i_load_bank[e]);
    end
  end

  a_swap_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> !(i_swap_valid && i_swap_ctx == i_rd_ctx));

  for (genvar b = 0; b < BANKS; b++) begin : g_fill_check
    a_wbuf_fill_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wbuf_fill_r[b]) <= WBUF_DEPTH);
  end
`endif

endmodule
