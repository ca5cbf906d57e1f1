// One stage of the channel list's candidate enumeration.
// The input is a stream of candidates in key order, one per cycle. The stage merges WAYS copies of
// it, copy r adding the step of rank r (copy 0 adds nothing), ties going to the lower copy, and
// streams out as many candidates as came in, one cycle later. A copy never passes copy 0, so
// every head is always at or behind the input.
module irb_chan_merge
  import irb_pkg::*;
#(
    parameter int unsigned PSUM_W = 17,
    parameter int unsigned DEPTH  = 1,
    parameter int unsigned WAYS   = 2
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_valid,
    input  logic                          i_first,
    input  logic                          i_empty,
    input  logic [PSUM_W-1:0]             i_sum,
    input  sym_t                          i_mask,
    input  logic [  WAYS-1:1]             i_step_skip,
    input  logic [  WAYS-1:1][PSUM_W-1:0] i_step_cost,
    input  sym_t [  WAYS-1:1]             i_step_bit,
    output logic                          o_valid,
    output logic                          o_first,
    output logic                          o_empty,
    output logic [PSUM_W-1:0]             o_sum,
    output sym_t                          o_mask
);

  localparam int unsigned CELL_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Copy r takes an entry only after copies 0 to r - 1 have taken it, so its head trails the
  // input by at least r / (r + 1) and reads fewer cells.
  function automatic int unsigned span_max(int unsigned copy);
    return (NM_MAX + 1) / (copy + 1) + 1;
  endfunction

  function automatic int unsigned span_of(int unsigned copy);
    return (DEPTH < span_max(copy)) ? DEPTH : span_max(copy);
  endfunction

  typedef logic [LEN_W-1:0] index_t;

  typedef struct packed {
    logic empty;
    logic [PSUM_W-1:0] sum;
    sym_t mask;
  } pattern_t;

  localparam pattern_t PATTERN_EMPTY = '{empty: 1'b1, sum: '0, mask: '0};

  // Stored input patterns
  pattern_t buffer_r[DEPTH];

  // Stream positions: input, head of copy 0, heads of the other copies
  index_t in_index_r;
  index_t head_a_r;
  index_t head_b_r[WAYS];
  index_t head_b_next_r[WAYS];
  logic head_a_at_input_r;

  // Steps of this stage
  logic step_skip_r[WAYS];
  logic [PSUM_W-1:0] step_cost_r[WAYS];
  sym_t step_bit_r[WAYS];

  pattern_t in_pattern;
  pattern_t next_a_r;
  pattern_t next_b_r[WAYS];
  pattern_t cand[WAYS];
  pattern_t source_a;
  pattern_t source_b[WAYS];
  pattern_t flipped_b[WAYS];
  pattern_t out_pattern;
  logic [WAYS-1:0] take;
  logic ahead[WAYS][WAYS];

  pattern_t next_a_nxt;
  pattern_t next_b_nxt[WAYS];

  logic out_valid_r;
  logic out_first_r;
  pattern_t out_pattern_r;

  assign in_pattern = '{empty: i_empty, sum: i_sum, mask: i_mask};

  // Pattern at a stream position, from the buffer or the input
  function automatic pattern_t pattern_at(index_t position, index_t current, pattern_t incoming,
                                          pattern_t buffer[DEPTH], int unsigned span);
    if (position == current) return incoming;
    if (32'(position) < span) return buffer[CELL_W'(position)];
    return PATTERN_EMPTY;
  endfunction

  function automatic pattern_t flip(pattern_t source, logic skip, logic [PSUM_W-1:0] cost,
                                    sym_t bit_mask);
    pattern_t result;
    result.empty = source.empty || skip;
    result.sum   = source.sum + cost;
    result.mask  = source.mask | bit_mask;
    return result;
  endfunction

  // Heads and the pick. Between streams the positions return to zero and the other heads
  // empty, so a first pattern needs no special case here.
  assign cand[0] = head_a_at_input_r ? in_pattern : next_a_r;

  for (genvar r = 1; r < WAYS; r++) begin : g_cand
    assign cand[r] = next_b_r[r];
  end

  // Every pair is compared at once, so the pick is one comparator deep whatever WAYS is.
  // An empty candidate goes last and equal sums go to the lower copy.
  always_comb begin
    for (int i = 0; i < WAYS; i++) begin
      for (int j = 0; j < WAYS; j++) ahead[i][j] = 1'b0;
    end
    for (int i = 0; i < WAYS; i++) begin
      for (int j = i + 1; j < WAYS; j++) begin
        ahead[i][j] = cand[i].empty ? cand[j].empty : cand[j].empty || cand[i].sum <= cand[j].sum;
        ahead[j][i] = !ahead[i][j];
      end
    end
    for (int r = 0; r < WAYS; r++) begin
      take[r] = 1'b1;
      for (int i = 0; i < WAYS; i++) begin
        if (i != r && !ahead[r][i]) take[r] = 1'b0;
      end
    end
  end

  always_comb begin
    out_pattern = '0;
    for (int r = 0; r < WAYS; r++) begin
      if (take[r]) out_pattern = out_pattern | cand[r];
    end
  end

  // Prefetch of the heads for the next cycle
  assign source_a = pattern_at(head_a_r + 1'b1, in_index_r, in_pattern, buffer_r, DEPTH);

  for (genvar r = 0; r < WAYS; r++) begin : g_source
    assign source_b[r] = pattern_at(head_b_next_r[r], in_index_r, in_pattern, buffer_r, span_of(r));
  end

  always_comb begin
    next_a_nxt = take[0] ? source_a : cand[0];
    for (int r = 0; r < WAYS; r++) begin
      flipped_b[r] = flip(source_b[r], step_skip_r[r], step_cost_r[r], step_bit_r[r]);
      if (i_first) next_b_nxt[r] = flip(in_pattern, step_skip_r[r], step_cost_r[r], step_bit_r[r]);
      else if (take[r]) next_b_nxt[r] = flipped_b[r];
      else next_b_nxt[r] = next_b_r[r];
    end
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_index_r        <= '0;
      head_a_r          <= '0;
      head_b_r          <= '{default: '0};
      head_b_next_r     <= '{default: index_t'(1)};
      head_a_at_input_r <= 1'b1;
      out_valid_r       <= 1'b0;
      out_first_r       <= 1'b0;
    end else begin
      out_valid_r <= i_valid;
      out_first_r <= i_valid && i_first;
      if (i_valid) begin
        in_index_r <= in_index_r + 1'b1;
        head_a_r   <= head_a_r + index_t'(take[0]);
        for (int r = 0; r < WAYS; r++) begin
          head_b_r[r] <= head_b_r[r] + index_t'(take[r] && r != 0);
          head_b_next_r[r] <= head_b_next_r[r] + index_t'(take[r] && r != 0);
        end
        head_a_at_input_r <= head_a_at_input_r && take[0];
      end else begin
        in_index_r <= '0;
        head_a_r <= '0;
        head_b_r <= '{default: '0};
        head_b_next_r <= '{default: index_t'(1)};
        head_a_at_input_r <= 1'b1;
      end
    end
  end

  // Datapath. The steps are taken in the idle cycle ahead of each stream, which the T_row
  // spacing guarantees. Copy 0 has no step, and its slots only keep the arrays whole.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      if (32'(in_index_r) < DEPTH) buffer_r[CELL_W'(in_index_r)] <= in_pattern;
      next_a_r      <= next_a_nxt;
      out_pattern_r <= out_pattern;
    end else begin
      step_skip_r[0] <= 1'b1;
      step_cost_r[0] <= '0;
      step_bit_r[0]  <= '0;
      for (int r = 1; r < WAYS; r++) begin
        step_skip_r[r] <= i_step_skip[r];
        step_cost_r[r] <= i_step_cost[r];
        step_bit_r[r]  <= i_step_bit[r];
      end
    end
  end

  // Heads of the stepped copies, empty between streams
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_valid) next_b_r <= '{default: PATTERN_EMPTY};
    else next_b_r <= next_b_nxt;
  end

  assign o_valid = out_valid_r;
  assign o_first = out_first_r;
  assign o_empty = out_pattern_r.empty;
  assign o_sum   = out_pattern_r.sum;
  assign o_mask  = out_pattern_r.mask;

`ifndef SYNTHESIS
  a_input_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_a_at_input_r == (head_a_r == in_index_r));

  a_take_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot(take));

  // A copy never overtakes copy 0, so every head trails the input.
  for (genvar r = 1; r < WAYS; r++) begin : g_head_checks
    localparam int unsigned SPAN_MAX = span_max(r);

    a_heads_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid |-> head_b_r[r] <= head_a_r && head_a_r <= in_index_r);

    if (r > 1) begin : g_copy_order
      a_copies_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_valid |-> head_b_r[r] <= head_b_r[r-1]);
    end

    a_flipped_span :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && take[r] |-> 32'(head_b_next_r[r]) < SPAN_MAX || head_b_next_r[r] == in_index_r);

    a_flipped_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_b_next_r[r] == head_b_r[r] + 1'b1);

    a_flipped_buffered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && !i_first |-> head_b_r[r] < in_index_r);
  end

  // A stream is contiguous and follows an idle cycle.
  a_stream_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_first |-> $past(i_valid));

  a_idle_before_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_first |-> !$past(i_valid));

  a_first_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !$past(i_valid) |-> i_first);

  // Two listed copies at one sum, one of them above copy 1, which only a QAM step makes
  if (WAYS > 2) begin : g_tie_cover
    logic high_tie;

    always_comb begin
      high_tie = 1'b0;
      for (int i = 0; i < WAYS; i++) begin
        for (int j = i + 1; j < WAYS; j++) begin
          if (j >= 2 && !cand[i].empty && !cand[j].empty && cand[i].sum == cand[j].sum) begin
            high_tie = 1'b1;
          end
        end
      end
    end

    c_copy_tie :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && high_tie);
  end
`endif

endmodule
