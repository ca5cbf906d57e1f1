// Channel list generator of one lane, Algorithm 1 in integers, for BPSK and symbol-level QAM.
// For BPSK we rank the bits of the hard decision by flip cost and enumerate flip patterns in
// increasing cost with a chain of streaming merge stages, one per bit, so the n_m + 1 best patterns
// leave the chain one per cycle. A QAM symbol uses the last D stages of the chain as 2^b-way merges,
// one per dimension, fed by irb_chan_qam, and the stages ahead of them pass its stream through.
// Each candidate then gets its distance, possibility and normalized value and is written into the
// output list. Punctured and shortened symbols replace the list at the end.
module irb_chan
  import irb_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  logic         i_valid,
    input  field_e       i_field,
    input  mod_e         i_mod,
    input  sym_samples_t i_samples,
    input  chan_par_t    i_par,
    output logic         o_valid,
    output list_t        o_list,
    output sym_t         o_hd
);

  // Widths and timing
  localparam int unsigned BITS = SYM_W;
  localparam int unsigned DIMS = GF256_EN ? 4 : 3;
  localparam int unsigned WAYS_MAX = 8;
  localparam int unsigned MAG_W = SUM_W;
  localparam int unsigned DIFF_W = QSUM_W + 2;
  localparam int unsigned SQ_W = 2 * DIFF_W - 2;
  localparam int unsigned DHD_W = DIST_W + 2;
  localparam int unsigned PSUM_W = irb_cfg_pkg::PATTERN_SUM_W;
  localparam int unsigned COUNT_SCALE_W = COUNT_W + 2;
  localparam int unsigned FLIP_W = COUNT_SCALE_W + PSUM_W;
  localparam int unsigned WIDE_W = DIST_W + 2;
  localparam int unsigned RANK_W = $clog2(BITS);
  localparam int unsigned BIT_INDEX_W = $clog2(BITS);
  localparam int unsigned COST_SHIFT = $clog2(4 * CHAN_AMP);
  localparam int unsigned COST_SHIFT16 = $clog2(4 * QAM_AMP16 / 3);
  localparam int unsigned COST_SHIFT64 = $clog2(4 * QAM_AMP64 / 3);
  localparam int unsigned AMP_SHIFT = $clog2(CHAN_AMP);
  localparam int unsigned RECIP_LO_W = RECIP_W / 2;
  localparam int unsigned RECIP_HI_W = RECIP_W - RECIP_LO_W;
  localparam int unsigned PROD_W = DIST_W + RECIP_W;
  localparam int unsigned POSS_W = PROD_W - RECIP_FRAC;
  localparam int unsigned KMAX = NM_MAX + 1;

  // Fixed latency without the list length is 11 cycles plus one per merge stage, so we hold
  // the stream start back by the rest of CHAN_EXTRA.
  localparam int unsigned CORE_EXTRA = 11 + BITS;
  localparam int unsigned HOLD = CHAN_EXTRA - CORE_EXTRA;

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [SQ_W-1:0] sq_t;
  typedef logic [DHD_W-1:0] dhd_t;
  typedef logic [PSUM_W-1:0] psum_t;
  typedef logic [FLIP_W-1:0] flip_t;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [COUNT_SCALE_W-1:0] scale_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [POSS_W-1:0] poss_t;
  typedef logic [LEN_W-1:0] index_t;

  // Per-symbol values that stay put for a whole T_row
  typedef struct packed {
    field_e field;
    mod_e   mod;
    logic   shortened;
    logic   punctured;
    count_t count;
    sym_t   hd;
    dist_t  dmax;
    recip_t recip;
  } symbol_t;

  // What the back end needs of a symbol after the distance
  typedef struct packed {
    field_e field;
    mod_e   mod;
    logic   shortened;
    logic   punctured;
    sym_t   hd;
  } tag_t;

  function automatic logic bit_used(field_e field, int unsigned bit_index);
    return bit_index < mbits_of(field);
  endfunction

  // Copies a merge stage needs: a QAM symbol of D dimensions takes the last D stages
  function automatic int unsigned ways_at(int unsigned stage);
    int unsigned ways = 2;
    if (stage + dims_of(FIELD_GF64, MOD_QAM16) >= BITS) ways = 4;
    if (GF256_EN && stage + dims_of(FIELD_GF256, MOD_QAM16) >= BITS) ways = 4;
    if (stage + dims_of(FIELD_GF64, MOD_QAM64) >= BITS) ways = 8;
    return ways;
  endfunction

  //--------------------------------------------------------------------------
  // Front: magnitudes, distances, costs and bit ranking
  //--------------------------------------------------------------------------

  symbol_t symbol_nxt;
  symbol_t s1_symbol_r;
  logic s1_valid_r;
  mag_t s1_mag_r[BITS];
  diff_t s1_diff_r[BITS];
  mag_t mag_nxt[BITS];
  diff_t diff_nxt[BITS];

  logic s2_valid_r;
  rank_t s2_rank_r[BITS];
  logic [BITS-1:0] s2_spare_r;
  rank_t rank_nxt[BITS];
  logic [MAG_W:0] rank_key[BITS];

  logic s3_valid_r;
  psum_t s3_step_cost_r[BITS];
  sym_t s3_step_bit_r[BITS];
  logic [BITS-1:0] s3_step_skip_r;
  psum_t step_cost_nxt[BITS];
  sym_t step_bit_nxt[BITS];
  logic [BITS-1:0] step_skip_nxt;

  sum_t [MBITS_GF256-1:0] sums;

  assign sums = i_samples.sum;

  // Hard decision, magnitudes and distance terms
  always_comb begin
    symbol_nxt.field = i_field;
    symbol_nxt.mod = i_mod;
    symbol_nxt.shortened = i_samples.shortened;
    symbol_nxt.punctured = !i_samples.shortened && i_samples.count == '0;
    symbol_nxt.count = i_samples.count;
    symbol_nxt.dmax = i_par.dmax;
    symbol_nxt.recip = i_par.recip;
    symbol_nxt.hd = '0;
    for (int i = 0; i < BITS; i++) begin
      mag_nxt[i] = sums[i][SUM_W-1] ? mag_t'(-sums[i]) : mag_t'(sums[i]);
      diff_nxt[i] = diff_t'({1'b0, mag_nxt[i]}) - diff_t'({i_samples.count, AMP_SHIFT'(0)});
      symbol_nxt.hd[i] = bit_used(i_field, i) && sums[i] > 0;
    end
    if (i_samples.shortened || i_samples.count == '0) symbol_nxt.hd = '0;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_symbol_r <= symbol_nxt;
      s1_mag_r    <= mag_nxt;
      s1_diff_r   <= diff_nxt;
    end
  end

  // Ranks by (magnitude, bit index), spare bits last. Every flip cost is 4 k A times the
  // magnitude, so the magnitudes order the costs.
  always_comb begin
    for (int i = 0; i < BITS; i++) begin
      rank_key[i] = {!bit_used(s1_symbol_r.field, i), s1_mag_r[i]};
      rank_nxt[i] = '0;
    end
    for (int i = 0; i < BITS; i++) begin
      for (int j = i + 1; j < BITS; j++) begin
        if (rank_key[j] < rank_key[i]) rank_nxt[i] = rank_nxt[i] + 1'b1;
        else rank_nxt[j] = rank_nxt[j] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      for (int i = 0; i < BITS; i++) begin
        s2_rank_r[i]  <= rank_nxt[i];
        s2_spare_r[i] <= !bit_used(s1_symbol_r.field, i);
      end
    end
  end

  // Magnitudes in rank order. Every flip cost is k times its magnitude, so the merge chain sums
  // magnitudes and the back end multiplies the sum by k once. With k of 1 or more the order and the
  // ties are the same, and a list with k of 0 is replaced whatever its order.
  always_comb begin
    for (int r = 0; r < BITS; r++) begin
      step_cost_nxt[r] = '0;
      step_bit_nxt[r]  = '0;
      step_skip_nxt[r] = 1'b0;
      for (int i = 0; i < BITS; i++) begin
        if (s2_rank_r[i] == rank_t'(r)) begin
          step_cost_nxt[r]   = step_cost_nxt[r] | psum_t'(s1_mag_r[i]);
          step_bit_nxt[r][i] = 1'b1;
          step_skip_nxt[r]   = step_skip_nxt[r] | s2_spare_r[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_step_cost_r <= step_cost_nxt;
      s3_step_bit_r  <= step_bit_nxt;
      s3_step_skip_r <= step_skip_nxt;
    end
  end

  // Level ranking of a QAM symbol. Its steps are ready 8 cycles after i_valid, in time for the
  // first QAM stage, which takes its step 12 - D cycles after i_valid.
  logic qam_term_valid;
  logic signed [DIMS-1:0][DIFF_W-1:0] qam_term;
  sym_t qam_hd;
  logic [BITS-1:0][WAYS_MAX-1:1] qam_step_skip;
  logic [BITS-1:0][WAYS_MAX-1:1][PSUM_W-1:0] qam_step_cost;
  sym_t [BITS-1:0][WAYS_MAX-1:1] qam_step_bit;
  logic [DIMS*QSUM_W-1:0] qam_sums;
  diff_t qam_term_at[BITS];

  // Dimension d sits at bits QSUM_W d and up of the flat sum vector
  assign qam_sums = (DIMS * QSUM_W)'(i_samples.sum);

  irb_chan_qam #(
      .PSUM_W(PSUM_W),
      .DIFF_W(DIFF_W),
      .STAGES(BITS),
      .WAYS  (WAYS_MAX),
      .DIMS  (DIMS)
  ) u_qam (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_valid     (i_valid),
      .i_field     (i_field),
      .i_mod       (i_mod),
      .i_count     (i_samples.count),
      .i_sums      (qam_sums),
      .o_term_valid(qam_term_valid),
      .o_term      (qam_term),
      .o_hd        (qam_hd),
      .o_step_skip (qam_step_skip),
      .o_step_cost (qam_step_cost),
      .o_step_bit  (qam_step_bit)
  );

  // Distance of the hard decision, one bit or dimension per cycle through a single squarer.
  // The back end takes the sum 12 cycles after i_valid and the next symbol comes a T_row later.
  // A BPSK symbol starts a cycle after i_valid and a QAM symbol 5 cycles after, when its
  // nearest-level terms are ready, so both sums are complete in time.
  logic square_run_r;
  logic square_start;
  logic square_run;
  logic bpsk;
  diff_t square_in;
  logic square_more;
  logic [BIT_INDEX_W-1:0] square_bit_r;
  logic [BIT_INDEX_W-1:0] square_bit;
  sq_t square_r;
  logic square_keep_r;
  logic square_first_r;
  dhd_t dhd_r;

  assign bpsk = s1_symbol_r.mod == MOD_BPSK;
  assign square_start = bpsk ? s1_valid_r : qam_term_valid;
  assign square_run = square_start || square_run_r;
  assign square_bit = square_start ? '0 : square_bit_r;
  assign square_more = square_run && square_bit != BIT_INDEX_W'(BITS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      square_run_r   <= 1'b0;
      square_bit_r   <= '0;
      square_keep_r  <= 1'b0;
      square_first_r <= 1'b0;
    end else begin
      square_run_r <= square_more;
      square_bit_r <= square_more ? square_bit + 1'b1 : '0;
      square_keep_r <= square_run && (bpsk ? bit_used(
          s1_symbol_r.field, int'(square_bit)
      ) : int'(square_bit) < DIMS);
      square_first_r <= square_start;
    end
  end

  always_comb begin
    for (int d = 0; d < BITS; d++) qam_term_at[d] = (d < DIMS) ? qam_term[d%DIMS] : '0;
    square_in = bpsk ? s1_diff_r[square_bit] : qam_term_at[square_bit];
  end

  always_ff @(posedge i_clk) begin
    if (square_run) square_r <= sq_t'(square_in * square_in);
  end

  // Reset although every symbol's sum starts from zero, because the clear leaves a netlist that
  // starts from X with X in the sum's upper bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dhd_r <= '0;
    end else if (square_keep_r || square_first_r) begin
      dhd_r <= (square_first_r ? '0 : dhd_r) + (square_keep_r ? dhd_t'(square_r) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  //--------------------------------------------------------------------------
  // Pattern enumeration
  //--------------------------------------------------------------------------

  // Stream position 0 is the generator, position r + 1 the output of stage r
  logic [HOLD:0] hold_r;
  logic start;
  logic gen_valid_r;
  index_t gen_index_r;
  index_t gen_last_r;

  logic stream_valid[BITS+1];
  logic stream_first[BITS+1];
  logic stream_empty[BITS+1];
  psum_t stream_sum[BITS+1];
  sym_t stream_mask[BITS+1];

  // Start of the stream, held back to meet the fixed latency
  assign hold_r[0] = s3_valid_r;

  for (genvar d = 0; d < HOLD; d++) begin : g_hold
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) hold_r[d+1] <= 1'b0;
      else hold_r[d+1] <= hold_r[d];
    end
  end

  assign start = hold_r[HOLD];

  // The empty pattern, then nothing, for n_m + 1 cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      gen_valid_r <= 1'b0;
      gen_index_r <= '0;
      gen_last_r  <= '0;
    end else if (start) begin
      gen_valid_r <= 1'b1;
      gen_index_r <= '0;
      gen_last_r  <= index_t'(nm_of(s1_symbol_r.field));
    end else if (gen_valid_r) begin
      gen_valid_r <= gen_index_r != gen_last_r;
      gen_index_r <= gen_index_r + 1'b1;
    end
  end

  assign stream_valid[0] = gen_valid_r;
  assign stream_first[0] = gen_index_r == '0;
  assign stream_empty[0] = gen_index_r != '0;
  assign stream_sum[0]   = '0;
  assign stream_mask[0]  = '0;

  // Stage r sees at most 2^r patterns before the rest are empty. A QAM stage at r sees at most
  // (2^b)^(r + D - BITS), which is fewer.
  for (genvar r = 0; r < BITS; r++) begin : g_merge
    localparam int unsigned DEPTH = ((1 << r) < KMAX) ? (1 << r) : KMAX;
    localparam int unsigned WAYS = ways_at(r);

    logic [WAYS-1:1] step_skip;
    logic [WAYS-1:1][PSUM_W-1:0] step_cost;
    sym_t [WAYS-1:1] step_bit;

    // Copy 1 of a BPSK stage flips the bit of rank r, and its other copies stay empty. A stage
    // ahead of a QAM symbol's D stages takes its step before irb_chan_qam has the symbol's steps,
    // so we empty its copies here.
    always_comb begin
      for (int way = 1; way < WAYS; way++) begin
        step_skip[way] = qam_step_skip[r][way] ||
            r + dims_of(s1_symbol_r.field, s1_symbol_r.mod) < BITS;
        step_cost[way] = qam_step_cost[r][way];
        step_bit[way] = qam_step_bit[r][way];
        if (bpsk) begin
          step_skip[way] = way != 1 || s3_step_skip_r[r];
          step_cost[way] = s3_step_cost_r[r];
          step_bit[way]  = s3_step_bit_r[r];
        end
      end
    end

    irb_chan_merge #(
        .PSUM_W(PSUM_W),
        .DEPTH (DEPTH),
        .WAYS  (WAYS)
    ) u_merge (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush),
        .i_valid    (stream_valid[r]),
        .i_first    (stream_first[r]),
        .i_empty    (stream_empty[r]),
        .i_sum      (stream_sum[r]),
        .i_mask     (stream_mask[r]),
        .i_step_skip(step_skip),
        .i_step_cost(step_cost),
        .i_step_bit (step_bit),
        .o_valid    (stream_valid[r+1]),
        .o_first    (stream_first[r+1]),
        .o_empty    (stream_empty[r+1]),
        .o_sum      (stream_sum[r+1]),
        .o_mask     (stream_mask[r+1])
    );
  end

  //--------------------------------------------------------------------------
  // Possibility and list assembly
  //--------------------------------------------------------------------------

  // The front keeps a symbol's registers for a whole T_row, and the back end copies them as
  // the stream enters the last merge stage, before the next symbol arrives.
  tag_t   back_tag_r;
  scale_t back_scale_r;
  dist_t  back_dmax_r;
  recip_t back_recip_r;
  dhd_t   back_dhd_r;
  index_t pattern_index;
  index_t pattern_index_r;

  always_ff @(posedge i_clk) begin
    if (stream_valid[BITS-1] && stream_first[BITS-1]) begin
      back_tag_r.field     <= s1_symbol_r.field;
      back_tag_r.mod       <= s1_symbol_r.mod;
      back_tag_r.shortened <= s1_symbol_r.shortened;
      back_tag_r.punctured <= s1_symbol_r.punctured;
      back_tag_r.hd        <= s1_symbol_r.hd;
      back_scale_r         <= scale_t'(s1_symbol_r.count);
      if (!bpsk) begin
        if (!s1_symbol_r.shortened && !s1_symbol_r.punctured) back_tag_r.hd <= qam_hd;
        back_scale_r <= scale_t'(s1_symbol_r.count) * scale_t'(3);
      end
      back_dmax_r  <= s1_symbol_r.dmax;
      back_recip_r <= s1_symbol_r.recip;
      back_dhd_r   <= dhd_r;
    end
  end

  assign pattern_index = stream_first[BITS] ? '0 : pattern_index_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) pattern_index_r <= '0;
    else if (stream_valid[BITS]) pattern_index_r <= pattern_index;
  end

  // Excess cost of the candidate. The stream carries e / (4 k A_b), so we multiply by k, or by 3 k
  // for QAM, and shift by the rest of 4 A_b, which is 128, 96 = 3 x 32 or 48 = 3 x 16.
  logic   flip_valid_r;
  logic   flip_first_r;
  index_t flip_index_r;
  sym_t   flip_mask_r;
  flip_t  flip_cost_r;

  always_ff @(posedge i_clk) begin
    if (stream_valid[BITS]) begin
      flip_index_r <= pattern_index;
      flip_mask_r  <= stream_mask[BITS];
      flip_cost_r  <= flip_t'(back_scale_r) * flip_t'(stream_sum[BITS]);
    end
  end

  // Distance
  logic   e0_valid_r;
  logic   e0_first_r;
  index_t e0_index_r;
  tag_t   e0_tag_r;
  dist_t  e0_dmax_r;
  recip_t e0_recip_r;
  sym_t   e0_mask_r;
  wide_t  e0_dist_r;
  wide_t  excess;

  always_comb begin
    case (back_tag_r.mod)
      MOD_QAM16: excess = wide_t'(flip_cost_r) << COST_SHIFT16;
      MOD_QAM64: excess = wide_t'(flip_cost_r) << COST_SHIFT64;
      default:   excess = wide_t'(flip_cost_r) << COST_SHIFT;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (flip_valid_r) begin
      e0_index_r <= flip_index_r;
      e0_tag_r   <= back_tag_r;
      e0_dmax_r  <= back_dmax_r;
      e0_recip_r <= back_recip_r;
      e0_mask_r  <= flip_mask_r;
      e0_dist_r  <= wide_t'(back_dhd_r) + excess;
    end
  end

  // Clipped distance below dmax
  logic   e1_valid_r;
  logic   e1_first_r;
  index_t e1_index_r;
  tag_t   e1_tag_r;
  recip_t e1_recip_r;
  sym_t   e1_mask_r;
  dist_t  e1_margin_r;

  always_ff @(posedge i_clk) begin
    if (e0_valid_r) begin
      e1_index_r  <= e0_index_r;
      e1_tag_r    <= e0_tag_r;
      e1_recip_r  <= e0_recip_r;
      e1_mask_r   <= e0_mask_r;
      e1_margin_r <= (e0_dist_r < wide_t'(e0_dmax_r)) ? e0_dmax_r - dist_t'(e0_dist_r) : '0;
    end
  end

  // Reciprocal multiply in two halves
  logic e2_valid_r;
  logic e2_first_r;
  index_t e2_index_r;
  tag_t e2_tag_r;
  sym_t e2_mask_r;
  logic [DIST_W+RECIP_HI_W-1:0] e2_prod_hi_r;
  logic [DIST_W+RECIP_LO_W-1:0] e2_prod_lo_r;

  always_ff @(posedge i_clk) begin
    if (e1_valid_r) begin
      e2_index_r   <= e1_index_r;
      e2_tag_r     <= e1_tag_r;
      e2_mask_r    <= e1_mask_r;
      e2_prod_hi_r <= e1_margin_r * e1_recip_r[RECIP_W-1:RECIP_LO_W];
      e2_prod_lo_r <= e1_margin_r * e1_recip_r[RECIP_LO_W-1:0];
    end
  end

  // Possibility
  logic e3_valid_r;
  logic e3_first_r;
  index_t e3_index_r;
  tag_t e3_tag_r;
  sym_t e3_mask_r;
  poss_t e3_poss_r;
  logic [PROD_W-1:0] product;
  logic [RECIP_FRAC-1:0] unused_fraction;

  assign product = (PROD_W'(e2_prod_hi_r) << RECIP_LO_W) + PROD_W'(e2_prod_lo_r);
  assign unused_fraction = product[RECIP_FRAC-1:0];

  always_ff @(posedge i_clk) begin
    if (e2_valid_r) begin
      e3_index_r <= e2_index_r;
      e3_tag_r   <= e2_tag_r;
      e3_mask_r  <= e2_mask_r;
      e3_poss_r  <= product[PROD_W-1:RECIP_FRAC];
    end
  end

  // Normalization against the hard decision's possibility
  logic   e4_valid_r;
  index_t e4_index_r;
  tag_t   e4_tag_r;
  sym_t   e4_mask_r;
  val_t   e4_val_r;
  poss_t  top_poss;
  poss_t  top_poss_r;
  poss_t  drop;
  val_t   vmax;

  assign top_poss = e3_first_r ? e3_poss_r : top_poss_r;
  assign drop = top_poss - e3_poss_r;
  assign vmax = val_t'(vmax_of(e3_tag_r.field));

  always_ff @(posedge i_clk) begin
    if (e3_valid_r && e3_first_r) top_poss_r <= e3_poss_r;
    if (e3_valid_r) begin
      e4_index_r <= e3_index_r;
      e4_tag_r   <= e3_tag_r;
      e4_mask_r  <= e3_mask_r;
      e4_val_r   <= (drop > poss_t'(vmax)) ? '0 : vmax - val_t'(drop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      flip_valid_r <= 1'b0;
      flip_first_r <= 1'b0;
      e0_valid_r   <= 1'b0;
      e0_first_r   <= 1'b0;
      e1_valid_r   <= 1'b0;
      e1_first_r   <= 1'b0;
      e2_valid_r   <= 1'b0;
      e2_first_r   <= 1'b0;
      e3_valid_r   <= 1'b0;
      e3_first_r   <= 1'b0;
      e4_valid_r   <= 1'b0;
    end else begin
      flip_valid_r <= stream_valid[BITS];
      flip_first_r <= stream_valid[BITS] && stream_first[BITS];
      e0_valid_r   <= flip_valid_r;
      e0_first_r   <= flip_first_r;
      e1_valid_r   <= e0_valid_r;
      e1_first_r   <= e0_first_r;
      e2_valid_r   <= e1_valid_r;
      e2_first_r   <= e1_first_r;
      e3_valid_r   <= e2_valid_r;
      e3_first_r   <= e2_first_r;
      e4_valid_r   <= e3_valid_r;
    end
  end

  // List assembly, with the fixed lists of punctured and shortened symbols
  list_t  list_r;
  sym_t   hd_r;
  logic   out_valid_r;
  logic   last;
  val_t   last_vmax;
  val_t   floor_offset;
  entry_t entry;
  val_t   floor_val;

  assign last = e4_index_r == index_t'(nm_of(e4_tag_r.field));
  assign last_vmax = val_t'(vmax_of(e4_tag_r.field));
  assign floor_offset = val_t'(chan_floor_offset_of(e4_tag_r.field));

  // The floor pattern's value goes CHAN_FLOOR_OFFSET lower, clamped at 0
  always_comb begin
    entry.sym = e4_tag_r.hd ^ e4_mask_r;
    entry.val = e4_val_r;
    floor_val = (e4_val_r > floor_offset) ? e4_val_r - floor_offset : '0;
    if (e4_tag_r.punctured) begin
      entry.sym = sym_t'(e4_index_r);
      entry.val = last_vmax;
      floor_val = last_vmax;
    end
    if (e4_tag_r.shortened) begin
      entry.sym = '0;
      entry.val = last_vmax;
      floor_val = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e4_valid_r) begin
      if (last) list_r.floor_val <= floor_val;
      else list_r.entry[e4_index_r] <= entry;
      if (e4_index_r == '0) begin
        list_r.len <= e4_tag_r.shortened ? len_t'(1) : len_t'(nm_of(e4_tag_r.field));
        hd_r <= e4_tag_r.hd;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) out_valid_r <= 1'b0;
    else out_valid_r <= e4_valid_r && last;
  end

  assign o_valid = out_valid_r;
  assign o_list  = list_r;
  assign o_hd    = hd_r;

`ifndef SYNTHESIS
  // Symbols at least T_row apart
  irb_trow_check #(
      .UNIT("irb_chan")
  ) u_trow_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(i_valid),
      .i_field(i_field)
  );

  // Nothing of a flushed symbol comes out
  irb_flush_check #(
      .UNIT   ("irb_chan"),
      .LAT_MIN(NM_GF64 + CHAN_EXTRA)
  ) u_flush_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (i_valid),
      .i_out_valid(o_valid)
  );

  c_flush_front :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && (s1_valid_r || square_run_r));

  c_flush_stream :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && stream_valid[BITS]);

  // A computed list's floor is CHAN_FLOOR_OFFSET below the floor pattern's value, or zero
  a_floor_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e4_valid_r && last && !e4_tag_r.punctured && !e4_tag_r.shortened |->
      (floor_val == '0 ? e4_val_r <= floor_offset :
       32'(floor_val) + 32'(floor_offset) == 32'(e4_val_r)));

  a_latency_gf64 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_valid && i_field == FIELD_GF64 |-> ##(NM_GF64 + CHAN_EXTRA) o_valid);

  if (GF256_EN) begin : g_gf256_checks
    a_latency_gf256 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        i_valid && i_field == FIELD_GF256 |-> ##(NM_GF256 + CHAN_EXTRA) o_valid);
  end

  logic [2:0] in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) in_flight_r <= '0;
    else in_flight_r <= in_flight_r + 3'(i_valid) - 3'(o_valid);
  end

  a_no_orphan_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> in_flight_r != '0);

  a_field_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> GF256_EN || i_field == FIELD_GF64);

  a_mod_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> mod_supported(
      i_field, i_mod
  ));

  // PARAMS keeps every possibility within 2^p - 1, and p within the field's values
  a_possibility_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e3_valid_r |-> e3_poss_r <= poss_t'(vmax));

  // Entry 0 is the hard decision, also of the fixed lists
  a_hd_first_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_hd == o_list.entry[0].sym);

  // A computed list of every modulation
  for (genvar mod = 0; mod < MODS; mod++) begin : g_mod_covers
    c_list :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        e4_valid_r && last && !e4_tag_r.punctured && !e4_tag_r.shortened &&
        e4_tag_r.mod == mod_e'(mod));
  end

  // Every entry of the finished list and its floor at one value
  logic list_all_equal;

  always_comb begin
    list_all_equal = (floor_val == last_vmax);
    for (int i = 0; i < NM_MAX; i++) begin
      if (i < nm_of(e4_tag_r.field) && list_r.entry[i].val != floor_val) list_all_equal = 1'b0;
    end
  end

  c_punctured_all_equal_gf64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      e4_valid_r && last && e4_tag_r.punctured && e4_tag_r.field == FIELD_GF64 && list_all_equal);

  if (GF256_EN) begin : g_gf256_covers
    c_punctured_all_equal_gf256 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        e4_valid_r && last && e4_tag_r.punctured && e4_tag_r.field == FIELD_GF256 && list_all_equal);
  end
`endif

endmodule
