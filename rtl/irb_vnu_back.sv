// VNU back of one lane: new message and posterior merge
//
// The check node's symbols go through two multipliers by h^-1, and each product is looked up in the
// extrinsic as it arrives, which gives its union value and marks the extrinsic entry it meets. After
// the message, the extrinsic entries that no message symbol met follow with the message floor, so
// the sorter sees every union symbol once, two per cycle, for n_m cycles. Its cells keep the best
// n_m raw sums, which we normalize by the first one.
module irb_vnu_back
  import irb_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_flush,
    input  logic   i_valid,
    input  field_e i_field,
    input  list_t  i_ext,
    input  list_t  i_msg,
    input  sym_t   i_hinv,
    output logic   o_valid,
    output list_t  o_post,
    output list_t  o_msg,
    output sym_t   o_dec
);

  localparam int unsigned PAIRS = NM_MAX / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned UNION_W = VAL_W + 1;
  localparam int unsigned SHIFT_W = VAL_W + 3;
  localparam int unsigned KEY_W = UNION_W + SYM_W;

  // Steps after the last candidate, counted from the cycle after it
  localparam int unsigned NORM_STEP = 1;
  localparam int unsigned OUT_STEP = 6;

  typedef enum logic {
    HALF_MSG = 1'b0,
    HALF_EXT = 1'b1
  } half_e;

  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic [UNION_W-1:0] union_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic [KEY_W-1:0] key_t;

  function automatic pair_t last_pair_of(field_e field);
    return pair_t'((nm_of(field) >> 1) - 1);
  endfunction

  function automatic val_t clamp_shift(union_t value, union_t top, field_e field);
    shift_t shifted;
    shifted = shift_t'(value) - shift_t'(top) + shift_t'(vmax_of(field));
    return (shifted < 0) ? '0 : val_t'(shifted);
  endfunction

  // Capture. The message symbols are overwritten in place by their products.
  field_e              field_r;
  sym_t                hinv_r;
  sym_t   [NM_MAX-1:0] ext_sym_r;
  val_t   [NM_MAX-1:0] ext_val_r;
  logic   [NM_MAX-1:0] ext_live_r;
  val_t                ext_floor_r;
  sym_t   [NM_MAX-1:0] msg_sym_r;
  val_t   [NM_MAX-1:0] msg_val_r;
  logic   [NM_MAX-1:0] msg_live_r;
  len_t                msg_len_r;
  val_t                msg_floor_r;
  logic   [NM_MAX-1:0] used_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      field_r <= i_field;
      hinv_r <= i_hinv;
      ext_floor_r <= i_ext.floor_val;
      msg_len_r <= i_msg.len;
      msg_floor_r <= i_msg.floor_val;
      for (int i = 0; i < NM_MAX; i++) begin
        ext_sym_r[i]  <= i_ext.entry[i].sym;
        ext_val_r[i]  <= i_ext.entry[i].val;
        ext_live_r[i] <= (LEN_W'(i) < i_ext.len);
        msg_val_r[i]  <= i_msg.entry[i].val;
        msg_live_r[i] <= (LEN_W'(i) < i_msg.len);
      end
    end
  end

  // Multiply phase
  logic        mul_busy_r;
  pair_t       mul_pair_r;
  sym_t  [1:0] mul_sym;
  sym_t  [1:0] perm_sym;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mul_busy_r <= 1'b0;
      mul_pair_r <= '0;
    end else if (i_valid) begin
      mul_busy_r <= 1'b1;
      mul_pair_r <= '0;
    end else if (mul_busy_r) begin
      mul_busy_r <= (mul_pair_r != last_pair_of(field_r));
      mul_pair_r <= mul_pair_r + 1'b1;
    end
  end

  always_comb begin
    mul_sym = '0;
    for (int p = 0; p < PAIRS; p++) begin
      if (mul_pair_r == pair_t'(p)) mul_sym = {msg_sym_r[2*p+1], msg_sym_r[2*p]};
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_perm
    irb_gf_mul u_mul (
        .i_clk  (i_clk),
        .i_field(field_r),
        .i_a    (mul_sym[k]),
        .i_b    (hinv_r),
        .o_p    (perm_sym[k])
    );
  end

  // Candidate phase, two cycles behind the multipliers: the message half, then the extrinsic half
  logic  [1:0] start_sr_r;
  logic        cand_busy_r;
  half_e       cand_half_r;
  pair_t       cand_pair_r;
  logic        cand_last;
  logic        cand_done_r;

  assign cand_last = (cand_half_r == HALF_EXT) && (cand_pair_r == last_pair_of(field_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      start_sr_r  <= '0;
      cand_busy_r <= 1'b0;
      cand_half_r <= HALF_MSG;
      cand_pair_r <= '0;
      cand_done_r <= 1'b0;
    end else begin
      start_sr_r  <= {start_sr_r[0], i_valid};
      cand_done_r <= cand_busy_r && cand_last;
      if (start_sr_r[1]) begin
        cand_busy_r <= 1'b1;
        cand_half_r <= HALF_MSG;
        cand_pair_r <= '0;
      end else if (cand_busy_r) begin
        cand_busy_r <= !cand_last;
        if (cand_pair_r == last_pair_of(field_r)) begin
          cand_half_r <= HALF_EXT;
          cand_pair_r <= '0;
        end else begin
          cand_pair_r <= cand_pair_r + 1'b1;
        end
      end
    end
  end

  // Head pairs of both lists
  val_t [1:0] msg_head_val;
  logic [1:0] msg_head_live;
  sym_t [1:0] ext_head_sym;
  val_t [1:0] ext_head_val;
  logic [1:0] ext_head_live;

  always_comb begin
    msg_head_val  = '0;
    msg_head_live = '0;
    ext_head_sym  = '0;
    ext_head_val  = '0;
    ext_head_live = '0;
    for (int p = 0; p < PAIRS; p++) begin
      if (cand_pair_r == pair_t'(p)) begin
        msg_head_val  = {msg_val_r[2*p+1], msg_val_r[2*p]};
        msg_head_live = msg_live_r[2*p+:2];
        ext_head_sym  = {ext_sym_r[2*p+1], ext_sym_r[2*p]};
        ext_head_val  = {ext_val_r[2*p+1], ext_val_r[2*p]};
        ext_head_live = ext_live_r[2*p+:2] & ~used_r[2*p+:2];
      end
    end
  end

  // Look the products up in the extrinsic
  logic   [1:0][NM_MAX-1:0] hit_vector;
  val_t   [1:0]             hit_val;
  union_t [1:0]             msg_union;
  union_t [1:0]             ext_union;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      hit_val[k] = '0;
      for (int i = 0; i < NM_MAX; i++) begin
        hit_vector[k][i] = ext_live_r[i] && (ext_sym_r[i] == perm_sym[k]);
        if (hit_vector[k][i]) hit_val[k] |= ext_val_r[i];
      end
      msg_union[k] = (|hit_vector[k] ? union_t'(hit_val[k]) : union_t'(ext_floor_r)) +
          union_t'(msg_head_val[k]);
      ext_union[k] = union_t'(ext_head_val[k]) + union_t'(msg_floor_r);
    end
  end

  // Mark the extrinsic entries that a message symbol met
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_valid) begin
      used_r <= '0;
    end else if (cand_busy_r && cand_half_r == HALF_MSG) begin
      used_r <= used_r | (msg_head_live[0] ? hit_vector[0] : '0) |
          (msg_head_live[1] ? hit_vector[1] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int i = 0; i < NM_MAX; i++) msg_sym_r[i] <= i_msg.entry[i].sym;
    end else if (cand_busy_r && cand_half_r == HALF_MSG) begin
      for (int p = 0; p < PAIRS; p++) begin
        if (cand_pair_r == pair_t'(p)) begin
          msg_sym_r[2*p]   <= perm_sym[0];
          msg_sym_r[2*p+1] <= perm_sym[1];
        end
      end
    end
  end

  // Candidates. Ties go to the smaller symbol, so the symbol enters the key inverted.
  logic       cand_start_r;
  logic [1:0] cand_live_r;
  key_t [1:0] cand_key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cand_start_r <= 1'b0;
      cand_live_r  <= '0;
    end else begin
      cand_start_r <= cand_busy_r && cand_half_r == HALF_MSG && cand_pair_r == '0;
      if (!cand_busy_r) cand_live_r <= '0;
      else if (cand_half_r == HALF_MSG) cand_live_r <= msg_head_live;
      else cand_live_r <= ext_head_live;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      if (cand_half_r == HALF_MSG) cand_key_r[k] <= {msg_union[k], ~perm_sym[k]};
      else cand_key_r[k] <= {ext_union[k], ~ext_head_sym[k]};
    end
  end

  logic [NM_MAX-1:0] sorted_valid;
  key_t [NM_MAX-1:0] sorted;

  irb_list_sorter #(
      .CELLS (NM_MAX),
      .ITEM_W(KEY_W),
      .KEY_W (KEY_W)
  ) u_sorter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (cand_start_r),
      .i_item_valid(cand_live_r),
      .i_item      (cand_key_r),
      .o_cell_valid(sorted_valid),
      .o_cell      (sorted)
  );

  // New message, once every product is in place
  field_e out_field_r;
  union_t floor_raw_r;
  list_t  msg_out_r;

  always_ff @(posedge i_clk) begin
    if (cand_busy_r && cand_half_r == HALF_EXT && cand_pair_r == '0) begin
      out_field_r <= field_r;
      floor_raw_r <= union_t'(ext_floor_r) + union_t'(msg_floor_r);
      msg_out_r.len <= msg_len_r;
      msg_out_r.floor_val <= msg_floor_r;
      for (int i = 0; i < NM_MAX; i++) begin
        msg_out_r.entry[i].sym <= msg_sym_r[i];
        msg_out_r.entry[i].val <= msg_val_r[i];
      end
    end
  end

  // Output timing
  logic [OUT_STEP:0] post_sr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      post_sr_r <= '0;
    end else begin
      post_sr_r <= {post_sr_r[OUT_STEP-1:0], cand_done_r};
    end
  end

  // Normalize by the first cell
  union_t top;
  len_t   post_len_nxt;
  list_t  post_out_r;
  sym_t   dec_r;

  assign top = sorted[0][KEY_W-1-:UNION_W];

  always_comb begin
    post_len_nxt = '0;
    for (int i = 0; i < NM_MAX; i++) begin
      if (sorted_valid[i] && i < nm_of(out_field_r)) post_len_nxt += 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (post_sr_r[NORM_STEP]) begin
      post_out_r.len <= post_len_nxt;
      post_out_r.floor_val <= clamp_shift(floor_raw_r, top, out_field_r);
      for (int i = 0; i < NM_MAX; i++) begin
        post_out_r.entry[i].sym <= ~sorted[i][SYM_W-1:0];
        post_out_r.entry[i].val <= clamp_shift(sorted[i][KEY_W-1-:UNION_W], top, out_field_r);
      end
      dec_r <= (floor_raw_r == top) ? '0 : ~sorted[0][SYM_W-1:0];
    end
  end

  assign o_valid = post_sr_r[OUT_STEP];
  assign o_post  = post_out_r;
  assign o_msg   = msg_out_r;
  assign o_dec   = dec_r;

`ifndef SYNTHESIS
  localparam int unsigned LAT_GF64 = vnu_back_lat_of(FIELD_GF64);
  localparam int unsigned LAT_GF256 = vnu_back_lat_of(FIELD_GF256);

  // Edges at least T_row apart
  irb_trow_check #(
      .UNIT("irb_vnu_back")
  ) u_trow_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(i_valid),
      .i_field(i_field)
  );

  a_phases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid && mul_busy_r) && !(start_sr_r[1] && cand_busy_r));

  a_latency_gf64 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid && i_field == FIELD_GF64 |-> ##(LAT_GF64) o_valid);

  a_latency_gf256 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid && i_field == FIELD_GF256 |-> ##(LAT_GF256) o_valid);

  // Nothing of a flushed edge comes out
  irb_flush_check #(
      .UNIT   ("irb_vnu_back"),
      .LAT_MIN(LAT_GF64)
  ) u_flush_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (i_valid),
      .i_out_valid(o_valid)
  );

  c_flush_multiply :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && mul_busy_r);

  c_flush_candidates :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && cand_busy_r);

  c_flush_output :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && post_sr_r != '0);
`endif

endmodule
