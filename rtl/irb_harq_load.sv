// Sample and hard-decision writes of one context's updated columns into the decoder core
// Updated columns arrive up to SMP_LANES per cycle in any banks of the core's sample buffer. They wait
// in a word queue and then move to a small queue per bank, and every cycle the heads of up to SMP_LANES
// banks leave together, so the lanes of one core write always name distinct banks. A column keeps its
// order because all its writes pass through its bank's queue.
module irb_harq_load
  import irb_pkg::*;
  import irb_rm_pkg::pos_t;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned REC_W = SYM_W * SUM_W + COUNT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input field_e i_field,
    input mod_e i_mod,
    input logic [DIM_W-1:0] i_dims,
    input pos_t i_info,
    input pos_t i_k,

    // Updated columns
    input logic                             i_valid,
    input logic  [SMP_LANES-1:0]            i_lanes,
    input col_t  [SMP_LANES-1:0]            i_col,
    input bank_t [SMP_LANES-1:0]            i_bank,
    input addr_t [SMP_LANES-1:0]            i_addr,
    input logic  [SMP_LANES-1:0][REC_W-1:0] i_rec,

    output logic [CNT_W-1:0] o_count,
    output logic             o_empty,

    // Core write: samples to the sample buffer and the hard decision to the decision store
    output logic                         o_smp_valid,
    input  logic                         i_smp_ready,
    output logic         [SMP_LANES-1:0] o_smp_lanes,
    output bank_t        [SMP_LANES-1:0] o_smp_bank,
    output addr_t        [SMP_LANES-1:0] o_smp_addr,
    output sym_samples_t [SMP_LANES-1:0] o_smp_data,
    output col_t         [SMP_LANES-1:0] o_smp_col,
    output sym_t         [SMP_LANES-1:0] o_smp_hd
);

  localparam int unsigned BANKS = DC_MAX;
  localparam int unsigned QUEUE_DEPTH = irb_cfg_pkg::HARQ_BANK_QUEUE_DEPTH;
  localparam int unsigned QCNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned QPTR_W = $clog2(QUEUE_DEPTH);

  typedef struct packed {
    sum_t [SYM_W-1:0] sums;
    count_t count;
  } rec_t;

  typedef struct packed {
    addr_t addr;
    col_t col;
    sym_samples_t samples;
    sym_t hd;
  } core_wr_t;

  typedef struct packed {
    logic [SMP_LANES-1:0] lanes;
    bank_t [SMP_LANES-1:0] bank;
    core_wr_t [SMP_LANES-1:0] entry;
  } word_t;

  typedef logic [QCNT_W-1:0] qcnt_t;
  typedef logic [QPTR_W-1:0] qptr_t;

  // Heads taken in one write and the pointer after them
  typedef struct packed {
    logic [BANKS-1:0]      pick;
    bank_t [SMP_LANES-1:0] bank;
    logic [SMP_LANES-1:0]  valid;
    bank_t                 next;
  } pick_t;

  // Up to SMP_LANES non-empty banks, round robin from the pointer
  function automatic pick_t pick_heads(logic [BANKS-1:0] busy, bank_t next);
    pick_t result;
    result = '0;
    result.next = next;
    for (int i = 0; i < BANKS; i++) begin
      int unsigned b;
      int unsigned lane;
      b = 32'(next) + i;
      if (b >= BANKS) b = b - BANKS;
      lane = $countones(result.valid);
      if (busy[b] && lane < SMP_LANES) begin
        result.pick[b] = 1'b1;
        result.bank[lane] = bank_t'(b);
        result.valid[lane] = 1'b1;
        result.next = (b == BANKS - 1) ? '0 : bank_t'(b + 1);
      end
    end
    return result;
  endfunction

  localparam int unsigned FLAT_W = SYM_W * SUM_W;
  localparam int unsigned QDIMS = FLAT_W / QSUM_W;
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned UNIT_W = 10;
  localparam int unsigned THRESH_W = QSUM_W + 2;

  typedef logic signed [THRESH_W-1:0] thresh_t;

  int unsigned mbits;

  assign mbits = mbits_of(i_field);

  // Nearest level of a QAM dimension: the thresholds k A_b (2 j - 2^b) that the sum exceeds, so a tie
  // goes to the lower level
  function automatic logic [LEVEL_W-1:0] qam_level(mod_e modulation, count_t count,
                                                   logic signed [QSUM_W-1:0] sum);
    logic [UNIT_W-1:0] unit;
    logic [LEVEL_W-1:0] level;
    int levels;
    unit = (modulation == MOD_QAM64) ? UNIT_W'(count) * UNIT_W'(QAM_AMP64) :
        UNIT_W'(count) * UNIT_W'(QAM_AMP16);
    levels = (modulation == MOD_QAM64) ? 8 : 4;
    level = '0;
    for (int j = 1; j < 8; j++) begin
      thresh_t threshold;
      threshold = thresh_t'($signed({1'b0, unit})) * thresh_t'(2 * j - levels);
      if (j < levels && thresh_t'(sum) > threshold) level = level + 1'b1;
    end
    return level;
  endfunction

  // Gray labels of each dimension's nearest level, b bits at d b
  function automatic sym_t qam_decision(mod_e modulation, logic [DIM_W-1:0] dims, count_t count,
                                        logic [FLAT_W-1:0] sums);
    sym_t decision;
    decision = '0;
    for (int d = 0; d < QDIMS; d++) begin
      logic [LEVEL_W-1:0] level;
      logic [LEVEL_W-1:0] label;
      level = qam_level(modulation, count, sums[QSUM_W*d+:QSUM_W]);
      label = level ^ (level >> 1);
      if (DIM_W'(d) < dims) begin
        if (modulation == MOD_QAM64) begin
          for (int j = 0; j < 3; j++) if (3 * d + j < SYM_W) decision[3*d+j] = label[j];
        end else begin
          for (int j = 0; j < 2; j++) if (2 * d + j < SYM_W) decision[2*d+j] = label[j];
        end
      end
    end
    return decision;
  endfunction

  // Hard decision from the sums, zero for shortened and unreceived columns
  word_t in_word;

  always_comb begin
    in_word.lanes = i_lanes;
    in_word.bank  = i_bank;
    for (int l = 0; l < SMP_LANES; l++) begin
      rec_t rec;
      logic shortened;
      sum_t [MBITS_GF256-1:0] sums;
      rec = rec_t'(i_rec[l]);
      shortened = pos_t'(i_col[l]) >= i_info && pos_t'(i_col[l]) < i_k;
      sums = '0;
      in_word.entry[l].hd = '0;
      for (int i = 0; i < SYM_W; i++) begin
        sums[i] = rec.sums[i];
        in_word.entry[l].hd[i] = i < mbits && $signed(rec.sums[i]) > 0;
      end
      if (shortened || rec.count == '0) in_word.entry[l].hd = '0;
      in_word.entry[l].addr = i_addr[l];
      in_word.entry[l].col = i_col[l];
      in_word.entry[l].samples = {sums, rec.count, shortened};
    end
  end

  // Word queue
  word_t head;
  logic  word_empty;
  logic  word_full;
  logic  word_pop;

  irb_dma_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(word_t))
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_valid),
      .i_data (in_word),
      .i_pop  (word_pop),
      .o_data (head),
      .o_empty(word_empty),
      .o_full (word_full),
      .o_count(o_count)
  );

  // Bank queues, each a ring of QUEUE_DEPTH entries
  core_wr_t [BANKS-1:0][QUEUE_DEPTH-1:0] queue_r;
  qptr_t    [BANKS-1:0]                  rd_ptr_r;
  qptr_t    [BANKS-1:0]                  wr_ptr_r;
  qcnt_t    [BANKS-1:0]                  qcount_r;

  // The head word moves once every bank has room for all of its lanes
  logic     [BANKS-1:0][ SMP_LANE_W-1:0] head_need;
  logic                                  room;

  always_comb begin
    head_need = '0;
    for (int l = 0; l < SMP_LANES; l++) begin
      if (head.lanes[l]) head_need[head.bank[l]] = head_need[head.bank[l]] + 1'b1;
    end
    room = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if (32'(qcount_r[b]) + 32'(head_need[b]) > QUEUE_DEPTH) room = 1'b0;
    end
  end

  assign word_pop = !word_empty && room;

  // Bank counts and the next pick, with and without the pop of the picked heads
  // Both are formed from registers and the core's take selects one at the flip-flops, because the
  // take comes late from the core's ready. The pick of the next write is kept in flip-flops, so the
  // core write leaves through the head multiplexers alone. The rings are written at their own write
  // pointers, so no queue entry waits for the take.
  qcnt_t [BANKS-1:0] qcount_pop;
  qcnt_t [BANKS-1:0] qcount_hold;
  logic  [BANKS-1:0] busy_pop;
  logic  [BANKS-1:0] busy_hold;
  bank_t             next_r;
  logic              fire;
  pick_t             pick_r;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      qcount_hold[b] = qcount_r[b] + (word_pop ? qcnt_t'(head_need[b]) : '0);
      qcount_pop[b] = qcount_hold[b] - qcnt_t'(pick_r.pick[b]);
      busy_pop[b] = qcount_pop[b] != '0;
      busy_hold[b] = qcount_hold[b] != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qcount_r <= '0;
      rd_ptr_r <= '0;
      next_r   <= '0;
      pick_r   <= '0;
    end else if (fire) begin
      qcount_r <= qcount_pop;
      for (int b = 0; b < BANKS; b++) begin
        if (pick_r.pick[b]) rd_ptr_r[b] <= rd_ptr_r[b] + 1'b1;
      end
      next_r <= pick_r.next;
      pick_r <= pick_heads(busy_pop, pick_r.next);
    end else begin
      qcount_r <= qcount_hold;
      pick_r   <= pick_heads(busy_hold, next_r);
    end
  end

  // QAM decisions are formed from the head word, off the accumulator's path into the word queue
  sym_t [SMP_LANES-1:0] head_hd;

  always_comb begin
    for (int l = 0; l < SMP_LANES; l++) begin
      sym_samples_t samples;
      samples = head.entry[l].samples;
      head_hd[l] = head.entry[l].hd;
      if (i_mod != MOD_BPSK) begin
        head_hd[l] = qam_decision(i_mod, i_dims, samples.count, FLAT_W'(samples.sum));
        if (samples.shortened || samples.count == '0) head_hd[l] = '0;
      end
    end
  end

  // Ring writes of the head word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
    end else if (word_pop) begin
      for (int b = 0; b < BANKS; b++) wr_ptr_r[b] <= wr_ptr_r[b] + qptr_t'(head_need[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_pop) begin
      for (int b = 0; b < BANKS; b++) begin
        qptr_t slot;
        slot = wr_ptr_r[b];
        for (int l = 0; l < SMP_LANES; l++) begin
          if (head.lanes[l] && head.bank[l] == bank_t'(b)) begin
            core_wr_t entry;
            entry = head.entry[l];
            entry.hd = head_hd[l];
            queue_r[b][slot] <= entry;
            slot = slot + 1'b1;
          end
        end
      end
    end
  end

  // Core write from the registered pick
  logic [BANKS-1:0] busy;

  always_comb begin
    for (int b = 0; b < BANKS; b++) busy[b] = qcount_r[b] != '0;
  end

  assign o_smp_valid = pick_r.valid[0];
  assign fire = o_smp_valid && i_smp_ready;

  always_comb begin
    for (int l = 0; l < SMP_LANES; l++) begin
      core_wr_t entry;
      entry = queue_r[pick_r.bank[l]][rd_ptr_r[pick_r.bank[l]]];
      o_smp_lanes[l] = pick_r.valid[l];
      o_smp_bank[l]  = pick_r.bank[l];
      o_smp_addr[l]  = entry.addr;
      o_smp_data[l]  = entry.samples;
      o_smp_col[l]   = entry.col;
      o_smp_hd[l]    = entry.hd;
    end
  end

  assign o_empty = word_empty && !(|busy);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !word_full);

  a_col_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_lanes[0] |-> 32'(i_col[0]) < N_MAX);

  for (genvar b = 0; b < BANKS; b++) begin : g_ring_check
    a_ring_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        qptr_t'(wr_ptr_r[b] - rd_ptr_r[b]) == qptr_t'(qcount_r[b]));
  end

  a_pick_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_r == pick_heads(busy, next_r));

  // Round robin bound
  // Every write that passes over a busy bank serves three banks between the pointer and it, so it
  // is passed over at most (BANKS - 1) / SMP_LANES writes in a row. The count saturates past that.
  localparam int unsigned PASS_MAX = (BANKS - 1) / SMP_LANES;
  localparam int unsigned PASS_W = $clog2(PASS_MAX + 2);

  logic [BANKS-1:0][PASS_W-1:0] passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else if (fire) begin
      for (int b = 0; b < BANKS; b++) begin
        if (!busy[b] || pick_r.pick[b]) passed_r[b] <= '0;
        else if (32'(passed_r[b]) <= PASS_MAX) passed_r[b] <= passed_r[b] + 1'b1;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_fair_check
    a_round_robin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(passed_r[b]) <= PASS_MAX);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_queue_check
    a_queue_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(qcount_r[b]) <= QUEUE_DEPTH);
  end
`endif

endmodule
