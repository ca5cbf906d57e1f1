// Sample and hard-decision writes of one context's updated columns into the decoder core
module irb_harq_load
  import irb_pkg::*;
  import irb_rm_pkg::pos_t;
#(
    parameter  int unsigned DEPTH = 8,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned REC_W = SYM_W * SUM_W + COUNT_W
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input field_e i_field,
    input pos_t   i_info,
    input pos_t   i_k,

    // Updated column
    input logic              i_valid,
    input col_t              i_col,
    input bank_t             i_bank,
    input addr_t             i_addr,
    input logic  [REC_W-1:0] i_rec,

    output logic [CNT_W-1:0] o_count,
    output logic             o_empty,

    // Core sample load
    output logic         o_smp_valid,
    input  logic         i_smp_ready,
    output bank_t        o_smp_bank,
    output addr_t        o_smp_addr,
    output sym_samples_t o_smp_data,

    // Core channel hard decision, taken whenever valid and granted
    output logic o_init_valid,
    input  logic i_init_ready,
    input  logic i_init_grant,
    output col_t o_init_col,
    output sym_t o_init_sym
);

  typedef struct packed {
    sum_t [SYM_W-1:0] sums;
    count_t count;
  } rec_t;

  typedef struct packed {
    bank_t bank;
    addr_t addr;
    col_t col;
    sym_samples_t samples;
    sym_t hd;
  } core_wr_t;

  rec_t rec;
  core_wr_t entry;
  core_wr_t head;
  logic full;
  logic pop;
  logic smp_sent_r;
  logic init_sent_r;
  logic smp_fire;
  logic init_fire;
  int unsigned mbits;

  assign mbits = mbits_of(i_field);
  assign rec   = rec_t'(i_rec);

  // Hard decision from the sums, zero for shortened and unreceived columns
  always_comb begin
    logic shortened;
    sum_t [MBITS_GF256-1:0] sums;
    shortened = pos_t'(i_col) >= i_info && pos_t'(i_col) < i_k;
    sums = '0;
    entry.hd = '0;
    for (int i = 0; i < SYM_W; i++) begin
      sums[i] = rec.sums[i];
      entry.hd[i] = i < mbits && $signed(rec.sums[i]) > 0;
    end
    if (shortened || rec.count == '0) entry.hd = '0;
    entry.bank = i_bank;
    entry.addr = i_addr;
    entry.col = i_col;
    entry.samples = {sums, rec.count, shortened};
  end

  irb_dma_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(core_wr_t))
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_valid),
      .i_data (entry),
      .i_pop  (pop),
      .o_data (head),
      .o_empty(o_empty),
      .o_full (full),
      .o_count(o_count)
  );

  // Both writes of the head entry, in either order
  assign o_smp_valid = i_rst_n && !o_empty && !smp_sent_r;
  assign o_smp_bank = head.bank;
  assign o_smp_addr = head.addr;
  assign o_smp_data = head.samples;

  assign o_init_valid = i_rst_n && !o_empty && !init_sent_r && i_init_ready;
  assign o_init_col = head.col;
  assign o_init_sym = head.hd;

  assign smp_fire = o_smp_valid && i_smp_ready;
  assign init_fire = o_init_valid && i_init_grant;
  assign pop = !o_empty && (smp_sent_r || smp_fire) && (init_sent_r || init_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pop) begin
      smp_sent_r  <= 1'b0;
      init_sent_r <= 1'b0;
    end else begin
      if (smp_fire) smp_sent_r <= 1'b1;
      if (init_fire) init_sent_r <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !full);

  a_smp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_smp_valid && !i_smp_ready |=> o_smp_valid && $stable(
      o_smp_addr
  ) && $stable(
      o_smp_data
  ));

  a_col_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> 32'(i_col) < N_MAX);
`endif

endmodule
