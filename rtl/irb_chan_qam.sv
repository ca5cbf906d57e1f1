// Level and dimension ranking of a QAM symbol for the channel list generator.
// Each dimension's sum is compared with the k-fold level midpoints, which gives its nearest level,
// the rank of every level and the excess cost of every level divided by 4 k A_b. The dimensions
// are then ranked by the cost of their rank-1 level and their level costs are handed to the last
// D merge stages of irb_chan, one dimension a stage. Every register is written once per symbol
// and holds until the next one, so later steps read earlier registers directly.
module irb_chan_qam
  import irb_pkg::*;
#(
    parameter int unsigned PSUM_W = 16,
    parameter int unsigned DIFF_W = 14,
    parameter int unsigned STAGES = SYM_W,
    parameter int unsigned WAYS   = 8,
    parameter int unsigned DIMS   = GF256_EN ? 4 : 3
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_flush,
    input  logic                                             i_valid,
    input  field_e                                           i_field,
    input  mod_e                                             i_mod,
    input  count_t                                           i_count,
    input  logic        [  DIMS-1:0][QSUM_W-1:0]             i_sums,
    output logic                                             o_term_valid,
    output logic signed [  DIMS-1:0][DIFF_W-1:0]             o_term,
    output sym_t                                             o_hd,
    output logic        [STAGES-1:0][  WAYS-1:1]             o_step_skip,
    output logic        [STAGES-1:0][  WAYS-1:1][PSUM_W-1:0] o_step_cost,
    output sym_t        [STAGES-1:0][  WAYS-1:1]             o_step_bit
);

  localparam int unsigned LEVELS_MAX = 8;
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned MID = LEVELS_MAX - 1;
  localparam int unsigned OFFSETS = 2 * LEVELS_MAX - 1;
  localparam int unsigned MULT_W = QSUM_W;
  localparam int unsigned RANK_W = $clog2(DIMS);

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [PSUM_W-1:0] cost_t;
  typedef logic [RANK_W-1:0] dim_rank_t;

  // Levels of a lane: the first two lanes also carry 64-QAM
  function automatic int unsigned lane_levels(int unsigned lane);
    return (lane < 2) ? 8 : 4;
  endfunction

  function automatic level_t gray(level_t level);
    return level ^ (level >> 1);
  endfunction

  //--------------------------------------------------------------------------
  // Symbol
  //--------------------------------------------------------------------------

  logic in_valid_r;
  field_e field_r;
  mod_e mod_r;
  count_t count_r;
  logic signed [QSUM_W-1:0] sum_r[DIMS];

  logic [2:0] bits;
  logic [LEVEL_W:0] levels;
  int unsigned dims;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      field_r <= i_field;
      mod_r   <= i_mod;
      count_r <= i_count;
      for (int d = 0; d < DIMS; d++) sum_r[d] <= i_sums[d];
    end
  end

  assign bits   = (mod_r == MOD_QAM64) ? 3'd3 : 3'd2;
  assign levels = (mod_r == MOD_QAM64) ? 4'd8 : 4'd4;
  assign dims   = dims_of(field_r, mod_r);

  // Multiples k A_b t of the level unit, t = 1 to 7
  logic q1_valid_r;
  logic [MULT_W-1:0] mult_r[LEVELS_MAX];

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      for (int t = 0; t < LEVELS_MAX; t++) begin
        mult_r[t] <= MULT_W'(count_r) * MULT_W'(amp_of(mod_r) * t);
      end
    end
  end

  // Offsets Y - k A_b t, t = -7 to 7, at index t + 7. Level L sits at t = 2 L - 2^b + 1 and the
  // midpoint of levels L and L' at t = L + L' - 2^b + 1.
  logic q2_valid_r;
  diff_t offset_r[DIMS][OFFSETS];

  always_ff @(posedge i_clk) begin
    if (q1_valid_r) begin
      for (int d = 0; d < DIMS; d++) begin
        for (int t = 0; t < LEVELS_MAX; t++) begin
          offset_r[d][MID+t] <= diff_t'(sum_r[d]) - diff_t'({1'b0, mult_r[t]});
          offset_r[d][MID-t] <= diff_t'(sum_r[d]) + diff_t'({1'b0, mult_r[t]});
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Nearest level and level ranks
  //--------------------------------------------------------------------------

  // Level L' < L comes ahead of L when Y lies at or below their midpoint, so a tie goes to the
  // lower level. The nearest level is the number of level midpoints of neighbours below Y.
  function automatic level_t nearest_of(logic [OFFSETS-1:0] above, int unsigned b);
    level_t result = '0;
    for (int j = 1; j < (1 << b); j++) result = result + level_t'(above[MID+2*j-(1<<b)]);
    return result;
  endfunction

  function automatic level_t rank_of(logic [OFFSETS-1:0] above, int unsigned b, int unsigned level);
    level_t result = '0;
    for (int other = 0; other < (1 << b); other++) begin
      if (other < level) result = result + level_t'(!above[MID+other+level+1-(1<<b)]);
      if (other > level) result = result + level_t'(above[MID+other+level+1-(1<<b)]);
    end
    return result;
  endfunction

  logic q3_valid_r;
  level_t nearest_r[DIMS];
  level_t rank_r[DIMS][LEVELS_MAX];
  logic [OFFSETS-1:0] above[DIMS];

  always_comb begin
    for (int d = 0; d < DIMS; d++) begin
      for (int t = 0; t < OFFSETS; t++) above[d][t] = offset_r[d][t] > 0;
    end
  end

  for (genvar d = 0; d < DIMS; d++) begin : g_rank
    always_ff @(posedge i_clk) begin
      if (q2_valid_r) begin
        if (lane_levels(d) == 8 && mod_r == MOD_QAM64) nearest_r[d] <= nearest_of(above[d], 3);
        else nearest_r[d] <= nearest_of(above[d], 2);
        for (int level = 0; level < LEVELS_MAX; level++) begin
          if (lane_levels(d) == 8 && mod_r == MOD_QAM64) begin
            rank_r[d][level] <= rank_of(above[d], 3, level);
          end else if (level < 4) begin
            rank_r[d][level] <= rank_of(above[d], 2, level);
          end else begin
            rank_r[d][level] <= level_t'(level);
          end
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Level costs, hard decision and nearest-level terms
  //--------------------------------------------------------------------------

  // e_d(L) / (4 k A_b) = |L* - L| |Y - k A_b (L* + L - 2^b + 1)|, which is never negative
  logic q4_valid_r;
  cost_t cost_r[DIMS][LEVELS_MAX];
  level_t level_of_rank_r[DIMS][LEVELS_MAX];
  diff_t term_r[DIMS];
  sym_t hd_r;

  sym_t hd_nxt;

  always_comb begin
    hd_nxt = '0;
    for (int d = 0; d < DIMS; d++) begin
      if (d < dims) hd_nxt = hd_nxt | (sym_t'(gray(nearest_r[d])) << (d * int'(bits)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (q3_valid_r) begin
      hd_r <= hd_nxt;
      for (int d = 0; d < DIMS; d++) begin
        for (int level = 0; level < LEVELS_MAX; level++) begin
          automatic int signed step = int'(nearest_r[d]) - level;
          automatic diff_t offset = offset_r[d][MID+int'(nearest_r[d])+level+1-int'(levels)];
          automatic diff_t size = offset < 0 ? -offset : offset;
          cost_r[d][level] <= cost_t'(step < 0 ? -step : step) * cost_t'(size);
          level_of_rank_r[d][level] <= '0;
          for (int other = 0; other < LEVELS_MAX; other++) begin
            if (rank_r[d][other] == level_t'(level)) level_of_rank_r[d][level] <= level_t'(other);
          end
        end
        term_r[d] <= (d < dims) ? offset_r[d][MID+2*int'(nearest_r[d])+1-int'(levels)] : '0;
      end
    end
  end

  assign o_term_valid = q4_valid_r;
  for (genvar d = 0; d < DIMS; d++) begin : g_term
    assign o_term[d] = term_r[d];
  end
  assign o_hd = hd_r;

  //--------------------------------------------------------------------------
  // Costs in rank order and dimension ranks
  //--------------------------------------------------------------------------

  logic   q5_valid_r;
  cost_t  rank_cost_r[DIMS][LEVELS_MAX];
  sym_t   rank_bit_r [DIMS][LEVELS_MAX];

  level_t label_flip [DIMS][LEVELS_MAX];

  // Label bits that change from the nearest level to the level of each rank
  always_comb begin
    for (int d = 0; d < DIMS; d++) begin
      for (int r = 0; r < LEVELS_MAX; r++) begin
        label_flip[d][r] = gray(nearest_r[d]) ^ gray(level_of_rank_r[d][r]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (q4_valid_r) begin
      for (int d = 0; d < DIMS; d++) begin
        for (int r = 0; r < LEVELS_MAX; r++) begin
          rank_cost_r[d][r] <= cost_r[d][level_of_rank_r[d][r]];
          rank_bit_r[d][r]  <= sym_t'(label_flip[d][r]) << (d * int'(bits));
        end
      end
    end
  end

  // Dimensions by (cost of the rank-1 level, index), unused lanes last
  logic q6_valid_r;
  dim_rank_t dim_rank_r[DIMS];
  logic [PSUM_W:0] dim_key[DIMS];
  dim_rank_t dim_rank_nxt[DIMS];

  always_comb begin
    for (int d = 0; d < DIMS; d++) begin
      dim_key[d] = {d >= dims, rank_cost_r[d][1]};
      dim_rank_nxt[d] = '0;
    end
    for (int i = 0; i < DIMS; i++) begin
      for (int j = i + 1; j < DIMS; j++) begin
        if (dim_key[j] < dim_key[i]) dim_rank_nxt[i] = dim_rank_nxt[i] + 1'b1;
        else dim_rank_nxt[j] = dim_rank_nxt[j] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (q5_valid_r) dim_rank_r <= dim_rank_nxt;
  end

  //--------------------------------------------------------------------------
  // Steps of the merge stages
  //--------------------------------------------------------------------------

  // Dimension rank s goes to stage STAGES - D + s, and the stages ahead of it pass through.
  // The steps are ready 7 cycles after i_valid and the first QAM stage takes its own 12 - D
  // cycles after, so they need no register of their own.
  always_comb begin
    for (int p = 0; p < STAGES; p++) begin
      for (int r = 1; r < WAYS; r++) begin
        o_step_skip[p][r] = 1'b1;
        o_step_cost[p][r] = '0;
        o_step_bit[p][r]  = '0;
        for (int d = 0; d < DIMS; d++) begin
          if (p + DIMS >= STAGES && p + dims >= STAGES && d < dims &&
              32'(dim_rank_r[d]) == p + dims - STAGES) begin
            o_step_skip[p][r] = r >= int'(levels);
            o_step_cost[p][r] = rank_cost_r[d][r%LEVELS_MAX];
            o_step_bit[p][r]  = rank_bit_r[d][r%LEVELS_MAX];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_valid_r <= 1'b0;
      q1_valid_r <= 1'b0;
      q2_valid_r <= 1'b0;
      q3_valid_r <= 1'b0;
      q4_valid_r <= 1'b0;
      q5_valid_r <= 1'b0;
      q6_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid && i_mod != MOD_BPSK;
      q1_valid_r <= in_valid_r;
      q2_valid_r <= q1_valid_r;
      q3_valid_r <= q2_valid_r;
      q4_valid_r <= q3_valid_r;
      q5_valid_r <= q4_valid_r;
      q6_valid_r <= q5_valid_r;
    end
  end

`ifndef SYNTHESIS
  // Rank 0 is the nearest level at no cost, and the costs grow with the rank. The largest cost,
  // 7 times a sum of 2,048, keeps the sum over the dimensions within PSUM_W bits.
  for (genvar d = 0; d < DIMS; d++) begin : g_rank_checks
    a_nearest_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        q5_valid_r && count_r != '0 && d < dims |-> rank_cost_r[d][0] == '0 && rank_bit_r[d][0] == '0);

    for (genvar r = 1; r < LEVELS_MAX; r++) begin : g_level
      a_costs_ordered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          q5_valid_r && count_r != '0 && d < dims && r < levels |->
          rank_cost_r[d][r-1] <= rank_cost_r[d][r] && rank_cost_r[d][r] <= cost_t'(7 * 2048));
    end
  end

  a_dim_ranks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q6_valid_r |-> dim_ranks_distinct(
      dim_rank_r
  ));

  function automatic logic dim_ranks_distinct(dim_rank_t ranks[DIMS]);
    for (int i = 0; i < DIMS; i++) begin
      for (int j = i + 1; j < DIMS; j++) if (ranks[i] == ranks[j]) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_mod_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> mod_supported(
      i_field, i_mod
  ));
`endif

endmodule
