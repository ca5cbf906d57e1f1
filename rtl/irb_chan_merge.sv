// One stage of the channel list's flip-pattern enumeration.
// The input is a stream of patterns in (cost sum, rank mask) order, one per cycle. The stage
// merges it with a copy of itself that also flips one more bit, ties going to the pattern
// without that bit, and streams out as many patterns as came in, one cycle later. A flipped
// pattern never passes its own source, so both heads are always at or behind the input.
module irb_chan_merge
  import irb_pkg::*;
#(
    parameter int unsigned PSUM_W = 17,
    parameter int unsigned DEPTH  = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush,
    input  logic              i_valid,
    input  logic              i_first,
    input  logic              i_empty,
    input  logic [PSUM_W-1:0] i_sum,
    input  sym_t              i_mask,
    input  logic              i_step_skip,
    input  logic [PSUM_W-1:0] i_step_cost,
    input  sym_t              i_step_bit,
    output logic              o_valid,
    output logic              o_first,
    output logic              o_empty,
    output logic [PSUM_W-1:0] o_sum,
    output sym_t              o_mask
);

  localparam int unsigned CELL_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // The flipped head trails the input by at least half, so it reads fewer cells.
  localparam int unsigned SPAN_B_MAX = (NM_MAX + 1) / 2 + 1;
  localparam int unsigned SPAN_B = (DEPTH < SPAN_B_MAX) ? DEPTH : SPAN_B_MAX;

  typedef logic [LEN_W-1:0] index_t;

  typedef struct packed {
    logic empty;
    logic [PSUM_W-1:0] sum;
    sym_t mask;
  } pattern_t;

  localparam pattern_t PATTERN_EMPTY = '{empty: 1'b1, sum: '0, mask: '0};

  // Stored input patterns
  pattern_t buffer_r[DEPTH];

  // Stream positions: input, unflipped head, flipped head
  index_t in_index_r;
  index_t head_a_r;
  index_t head_b_r;
  index_t head_b_next_r;
  logic head_a_at_input_r;

  // Step of this stage
  logic step_skip_r;
  logic [PSUM_W-1:0] step_cost_r;
  sym_t step_bit_r;

  pattern_t in_pattern;
  pattern_t next_a_r;
  pattern_t next_b_r;
  pattern_t cand_a;
  pattern_t cand_b;
  pattern_t source_a;
  pattern_t source_b;
  pattern_t flipped_b;
  pattern_t out_pattern;
  logic take_b;

  pattern_t next_a_nxt;
  pattern_t next_b_nxt;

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

  // Heads and the pick. Between streams the positions return to zero and the flipped head
  // empties, so a first pattern needs no special case here.
  assign cand_a = head_a_at_input_r ? in_pattern : next_a_r;
  assign cand_b = next_b_r;
  assign take_b = !cand_b.empty && (cand_a.empty || cand_b.sum < cand_a.sum);
  assign out_pattern = take_b ? cand_b : cand_a;

  // Prefetch of the heads for the next cycle
  assign source_a = pattern_at(head_a_r + 1'b1, in_index_r, in_pattern, buffer_r, DEPTH);
  assign source_b = pattern_at(head_b_next_r, in_index_r, in_pattern, buffer_r, SPAN_B);
  assign flipped_b = flip(source_b, step_skip_r, step_cost_r, step_bit_r);

  always_comb begin
    next_a_nxt = take_b ? cand_a : source_a;
    if (i_first) next_b_nxt = flip(in_pattern, step_skip_r, step_cost_r, step_bit_r);
    else if (take_b) next_b_nxt = flipped_b;
    else next_b_nxt = next_b_r;
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_index_r        <= '0;
      head_a_r          <= '0;
      head_b_r          <= '0;
      head_b_next_r     <= index_t'(1);
      head_a_at_input_r <= 1'b1;
      out_valid_r       <= 1'b0;
      out_first_r       <= 1'b0;
    end else begin
      out_valid_r <= i_valid;
      out_first_r <= i_valid && i_first;
      if (i_valid) begin
        in_index_r <= in_index_r + 1'b1;
        head_a_r <= head_a_r + index_t'(!take_b);
        head_b_r <= head_b_r + index_t'(take_b);
        head_b_next_r <= head_b_next_r + index_t'(take_b);
        head_a_at_input_r <= head_a_at_input_r && !take_b;
      end else begin
        in_index_r <= '0;
        head_a_r <= '0;
        head_b_r <= '0;
        head_b_next_r <= index_t'(1);
        head_a_at_input_r <= 1'b1;
      end
    end
  end

  // Datapath. The step is taken in the idle cycle ahead of each stream, which the T_row
  // spacing guarantees.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      if (32'(in_index_r) < DEPTH) buffer_r[CELL_W'(in_index_r)] <= in_pattern;
      next_a_r      <= next_a_nxt;
      next_b_r      <= next_b_nxt;
      out_pattern_r <= out_pattern;
    end else begin
      next_b_r    <= PATTERN_EMPTY;
      step_skip_r <= i_step_skip;
      step_cost_r <= i_step_cost;
      step_bit_r  <= i_step_bit;
    end
  end

  assign o_valid = out_valid_r;
  assign o_first = out_first_r;
  assign o_empty = out_pattern_r.empty;
  assign o_sum   = out_pattern_r.sum;
  assign o_mask  = out_pattern_r.mask;

`ifndef SYNTHESIS
  // A flipped pattern never overtakes its source, so both heads trail the input.
  a_heads_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> head_b_r <= head_a_r && head_a_r <= in_index_r);

  a_input_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_a_at_input_r == (head_a_r == in_index_r));

  a_flipped_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && take_b |-> 32'(head_b_next_r) < SPAN_B_MAX || head_b_next_r == in_index_r);

  a_flipped_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_b_next_r == head_b_r + 1'b1);

  a_flipped_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_first |-> head_b_r < in_index_r);

  // A stream is contiguous and follows an idle cycle.
  a_stream_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_first |-> $past(i_valid));

  a_idle_before_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_first |-> !$past(i_valid));

  a_first_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !$past(i_valid) |-> i_first);
`endif

endmodule
