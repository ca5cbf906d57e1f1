// VNU front of one lane: extrinsic list, mu rule and permutation by h
//
// The old message streams past the posterior two entries per cycle, and each posterior slot that
// finds its symbol picks up the message value, so after n_m / 2 cycles every slot has its raw
// extrinsic. Once the largest raw value is known, the slots enter the sorter normalized, two per
// cycle, with their symbols multiplied by h on the way and their values summed for the mean. The
// sorted cells drive both outputs, and the mu rule only sets the truncated list's length.
module irb_vnu_front
  import irb_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_flush,
    input  logic    i_valid,
    input  field_e  i_field,
    input  list_t   i_post,
    input  list_t   i_old,
    input  sym_t    i_h,
    input  offset_t i_offset,
    output logic    o_valid,
    output list_t   o_trunc,
    output list_t   o_ext
);

  localparam int unsigned PAIRS = NM_MAX / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned GROUPS = NM_MAX / 4;
  localparam int unsigned RAW_W = VAL_W + 1;
  localparam int unsigned SHIFT_W = VAL_W + 2;
  localparam int unsigned TOTAL_W = VAL_W + SYM_W;
  localparam int unsigned MU_W = TOTAL_W + 1;
  localparam int unsigned KEY_W = VAL_W + SYM_W;
  localparam int unsigned ITEM_W = KEY_W + SYM_W;

  // Steps counted from the cycle after the sort phase
  localparam int unsigned TOTAL_STEP = 0;
  localparam int unsigned MU_STEP = 1;
  localparam int unsigned TRUNC_STEP = 2;
  localparam int unsigned OUT_STEP = 7;

  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic signed [RAW_W-1:0] raw_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic signed [MU_W-1:0] mu_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [ITEM_W-1:0] item_t;

  function automatic pair_t last_pair_of(field_e field);
    return pair_t'((nm_of(field) >> 1) - 1);
  endfunction

  function automatic raw_t raw_of(val_t value);
    return raw_t'({1'b0, value});
  endfunction

  function automatic val_t clamp_shift(raw_t value, raw_t top, field_e field);
    shift_t shifted;
    shifted = shift_t'(value) - shift_t'(top) + shift_t'(vmax_of(field));
    return (shifted < 0) ? '0 : val_t'(shifted);
  endfunction

  function automatic raw_t raw_max(raw_t a, raw_t b);
    return (a > b) ? a : b;
  endfunction

  // Capture
  field_e               match_field_r;
  sym_t                 match_h_r;
  offset_t              match_offset_r;
  sym_t    [NM_MAX-1:0] post_sym_r;
  val_t    [NM_MAX-1:0] post_val_r;
  len_t                 post_len_r;
  val_t                 post_floor_r;
  sym_t    [NM_MAX-1:0] old_sym_r;
  val_t    [NM_MAX-1:0] old_val_r;
  logic    [NM_MAX-1:0] old_live_r;
  val_t                 old_floor_r;
  val_t    [NM_MAX-1:0] match_val_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      match_field_r <= i_field;
      match_h_r <= i_h;
      match_offset_r <= i_offset;
      post_len_r <= i_post.len;
      post_floor_r <= i_post.floor_val;
      old_floor_r <= i_old.floor_val;
      for (int i = 0; i < NM_MAX; i++) begin
        post_sym_r[i] <= i_post.entry[i].sym;
        post_val_r[i] <= i_post.entry[i].val;
      end
    end
  end

  // Match phase
  logic  match_busy_r;
  pair_t match_pair_r;
  logic  match_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      match_busy_r <= 1'b0;
      match_pair_r <= '0;
      match_done_r <= 1'b0;
    end else begin
      match_done_r <= match_busy_r && (match_pair_r == last_pair_of(match_field_r));
      if (i_valid) begin
        match_busy_r <= 1'b1;
        match_pair_r <= '0;
      end else if (match_busy_r) begin
        match_busy_r <= (match_pair_r != last_pair_of(match_field_r));
        match_pair_r <= match_pair_r + 1'b1;
      end
    end
  end

  // The old message shifts up two entries per cycle, and its head pair is compared with every
  // posterior slot. Symbols within one list are distinct, so each slot matches at most once.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int i = 0; i < NM_MAX; i++) begin
        old_sym_r[i]   <= i_old.entry[i].sym;
        old_val_r[i]   <= i_old.entry[i].val;
        old_live_r[i]  <= (LEN_W'(i) < i_old.len);
        match_val_r[i] <= i_old.floor_val;
      end
    end else if (match_busy_r) begin
      for (int i = 0; i < NM_MAX; i++) begin
        for (int k = 0; k < 2; k++) begin
          if (old_live_r[k] && old_sym_r[k] == post_sym_r[i]) match_val_r[i] <= old_val_r[k];
        end
      end
      for (int i = 0; i < NM_MAX - 2; i++) begin
        old_sym_r[i]  <= old_sym_r[i+2];
        old_val_r[i]  <= old_val_r[i+2];
        old_live_r[i] <= old_live_r[i+2];
      end
      old_live_r[NM_MAX-2] <= 1'b0;
      old_live_r[NM_MAX-1] <= 1'b0;
    end
  end

  // Raw extrinsic
  raw_t                 ext_floor_raw;
  field_e               sort_field_r;
  sym_t                 sort_h_r;
  offset_t              sort_offset_r;
  len_t                 sort_len_r;
  raw_t                 ext_floor_raw_r;
  sym_t    [NM_MAX-1:0] ext_sym_r;
  raw_t    [NM_MAX-1:0] ext_raw_r;
  logic    [NM_MAX-1:0] ext_live_r;
  logic                 sort_busy_r;

  assign ext_floor_raw = raw_of(post_floor_r) - raw_of(old_floor_r);

  always_ff @(posedge i_clk) begin
    if (match_done_r) begin
      sort_field_r <= match_field_r;
      sort_h_r <= match_h_r;
      sort_offset_r <= match_offset_r;
      sort_len_r <= post_len_r;
      ext_floor_raw_r <= ext_floor_raw;
    end
  end

  // The slots shift up two per cycle into the sorter, like the old message above
  always_ff @(posedge i_clk) begin
    if (match_done_r) begin
      for (int i = 0; i < NM_MAX; i++) begin
        ext_sym_r[i]  <= post_sym_r[i];
        ext_raw_r[i]  <= raw_max(raw_of(post_val_r[i]) - raw_of(match_val_r[i]), ext_floor_raw);
        ext_live_r[i] <= (LEN_W'(i) < post_len_r);
      end
    end else if (sort_busy_r) begin
      for (int i = 0; i < NM_MAX - 2; i++) begin
        ext_sym_r[i]  <= ext_sym_r[i+2];
        ext_raw_r[i]  <= ext_raw_r[i+2];
        ext_live_r[i] <= ext_live_r[i+2];
      end
      ext_live_r[NM_MAX-2] <= 1'b0;
      ext_live_r[NM_MAX-1] <= 1'b0;
    end
  end

  // Largest raw value, two cycles. Slots past the length count as the floor, which is below
  // every listed value and is the top of an empty list.
  logic              group_go_r;
  logic              top_go_r;
  raw_t [GROUPS-1:0] group_top_r;
  raw_t              top_nxt;
  raw_t              top_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      group_go_r <= 1'b0;
      top_go_r   <= 1'b0;
    end else begin
      group_go_r <= match_done_r;
      top_go_r   <= group_go_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_go_r) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_top_r[g] <= raw_max(
            raw_max(
                ext_live_r[4*g] ? ext_raw_r[4*g] : ext_floor_raw_r,
                ext_live_r[4*g+1] ? ext_raw_r[4*g+1] : ext_floor_raw_r
            ),
            raw_max(
                ext_live_r[4*g+2] ? ext_raw_r[4*g+2] : ext_floor_raw_r,
                ext_live_r[4*g+3] ? ext_raw_r[4*g+3] : ext_floor_raw_r)
        );
      end
    end
  end

  always_comb begin
    top_nxt = group_top_r[0];
    for (int g = 1; g < GROUPS; g++) top_nxt = raw_max(top_nxt, group_top_r[g]);
  end

  always_ff @(posedge i_clk) begin
    if (top_go_r) top_r <= top_nxt;
  end

  // Sort phase
  pair_t sort_pair_r;
  logic  sort_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sort_busy_r <= 1'b0;
      sort_pair_r <= '0;
      sort_done_r <= 1'b0;
    end else begin
      sort_done_r <= sort_busy_r && (sort_pair_r == last_pair_of(sort_field_r));
      if (top_go_r) begin
        sort_busy_r <= 1'b1;
        sort_pair_r <= '0;
      end else if (sort_busy_r) begin
        sort_busy_r <= (sort_pair_r != last_pair_of(sort_field_r));
        sort_pair_r <= sort_pair_r + 1'b1;
      end
    end
  end

  // Normalize the head pair
  val_t        ext_floor;
  val_t  [1:0] head_val;
  key_t  [1:0] head_key;
  logic        norm_go_r;
  logic        norm_start_r;
  logic  [1:0] norm_live_r;
  key_t  [1:0] norm_key_r;
  logic        delay_go_r;
  logic        delay_start_r;
  logic  [1:0] delay_live_r;
  key_t  [1:0] delay_key_r;
  sym_t  [1:0] perm_sym;
  logic  [1:0] sorter_item_valid;
  item_t [1:0] sorter_item;

  assign ext_floor = clamp_shift(ext_floor_raw_r, top_r, sort_field_r);

  // Ties go to the smaller symbol, so the symbol enters the key inverted
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      head_val[k] = clamp_shift(ext_raw_r[k], top_r, sort_field_r);
      head_key[k] = {head_val[k], ~ext_sym_r[k]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      norm_go_r <= 1'b0;
      norm_start_r <= 1'b0;
      delay_go_r <= 1'b0;
      delay_start_r <= 1'b0;
    end else begin
      norm_go_r <= sort_busy_r;
      norm_start_r <= sort_busy_r && (sort_pair_r == '0);
      delay_go_r <= norm_go_r;
      delay_start_r <= norm_start_r;
    end
  end

  // Wait for the products
  always_ff @(posedge i_clk) begin
    norm_live_r  <= ext_live_r[1:0];
    norm_key_r   <= head_key;
    delay_live_r <= norm_live_r;
    delay_key_r  <= norm_key_r;
  end

  for (genvar k = 0; k < 2; k++) begin : g_perm
    irb_gf_mul u_mul (
        .i_clk  (i_clk),
        .i_field(sort_field_r),
        .i_a    (ext_sym_r[k]),
        .i_b    (sort_h_r),
        .o_p    (perm_sym[k])
    );
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      sorter_item_valid[k] = delay_go_r && delay_live_r[k];
      sorter_item[k] = {delay_key_r[k], perm_sym[k]};
    end
  end

  // Sorted extrinsic
  logic  [NM_MAX-1:0] sorted_valid;
  item_t [NM_MAX-1:0] sorted;

  irb_list_sorter #(
      .CELLS (NM_MAX),
      .ITEM_W(ITEM_W),
      .KEY_W (KEY_W)
  ) u_sorter (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (delay_go_r && delay_start_r),
      .i_item_valid(sorter_item_valid),
      .i_item      (sorter_item),
      .o_cell_valid(sorted_valid),
      .o_cell      (sorted)
  );

  // Mean of the vector as held. Every slot up to n_m adds its value or the floor, and the
  // q - n_m symbols beyond add the floor through a constant multiple (48 or 232).
  total_t acc_r;
  val_t   ext_floor_r;
  total_t total_r;
  mu_t    mu_r;
  total_t slot_sum;
  total_t rest_sum;
  total_t mean;

  always_comb begin
    slot_sum = '0;
    for (int k = 0; k < 2; k++) begin
      slot_sum += norm_live_r[k] ? total_t'(norm_key_r[k][KEY_W-1-:VAL_W]) : total_t'(ext_floor_r);
    end
  end

  always_comb begin
    if (sort_field_r == FIELD_GF256) begin
      rest_sum = (total_t'(ext_floor_r) << 8) - (total_t'(ext_floor_r) << 4) -
          (total_t'(ext_floor_r) << 3);
    end else begin
      rest_sum = (total_t'(ext_floor_r) << 5) + (total_t'(ext_floor_r) << 4);
    end
  end

  assign mean = (sort_field_r == FIELD_GF256) ? (total_r >> MBITS_GF256) : (total_r >> MBITS_GF64);

  always_ff @(posedge i_clk) begin
    if (sort_busy_r) ext_floor_r <= ext_floor;
  end

  // Reset although every sum starts from zero, because the clear leaves a netlist that starts from X
  // with X in the sum's upper bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) acc_r <= '0;
    else if (norm_go_r) acc_r <= (norm_start_r ? '0 : acc_r) + slot_sum;
  end

  // Output timing
  logic [OUT_STEP:0] post_sr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      post_sr_r <= '0;
    end else begin
      post_sr_r <= {post_sr_r[OUT_STEP-1:0], sort_done_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (post_sr_r[TOTAL_STEP]) total_r <= acc_r + rest_sum;
    if (post_sr_r[MU_STEP]) begin
      mu_r <= mu_t'(mean) - mu_t'(sort_offset_r);
    end
  end

  // mu rule. The cells are in value order, so the kept entries are a prefix and counting the
  // cells at or above mu gives its length.
  len_t trunc_len_nxt;
  len_t trunc_len_r;
  len_t ext_len_r;
  val_t out_floor_r;

  always_comb begin
    trunc_len_nxt = '0;
    for (int i = 0; i < NM_MAX; i++) begin
      if (sorted_valid[i] && mu_t'(sorted[i][ITEM_W-1-:VAL_W]) >= mu_r) trunc_len_nxt += 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (post_sr_r[TRUNC_STEP]) begin
      trunc_len_r <= trunc_len_nxt;
      ext_len_r   <= sort_len_r;
      out_floor_r <= ext_floor_r;
    end
  end

  // The cells hold until the next edge's sort, well past o_valid
  always_comb begin
    o_trunc.len = trunc_len_r;
    o_trunc.floor_val = out_floor_r;
    o_ext.len = ext_len_r;
    o_ext.floor_val = out_floor_r;
    for (int i = 0; i < NM_MAX; i++) begin
      o_trunc.entry[i].val = sorted[i][ITEM_W-1-:VAL_W];
      o_trunc.entry[i].sym = sorted[i][SYM_W-1:0];
      o_ext.entry[i].val   = sorted[i][ITEM_W-1-:VAL_W];
      o_ext.entry[i].sym   = ~sorted[i][2*SYM_W-1-:SYM_W];
    end
  end

  assign o_valid = post_sr_r[OUT_STEP];

`ifndef SYNTHESIS
  localparam int unsigned LAT_GF64 = vnu_front_lat_of(FIELD_GF64);
  localparam int unsigned LAT_GF256 = vnu_front_lat_of(FIELD_GF256);

  // Edges at least T_row apart
  irb_trow_check #(
      .UNIT("irb_vnu_front")
  ) u_trow_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(i_valid),
      .i_field(i_field)
  );

  a_phases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_valid && match_busy_r) && !(top_go_r && sort_busy_r));

  a_latency_gf64 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid && i_field == FIELD_GF64 |-> ##(LAT_GF64) o_valid);

  a_latency_gf256 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid && i_field == FIELD_GF256 |-> ##(LAT_GF256) o_valid);

  // Nothing of a flushed edge comes out
  irb_flush_check #(
      .UNIT   ("irb_vnu_front"),
      .LAT_MIN(LAT_GF64)
  ) u_flush_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (i_valid),
      .i_out_valid(o_valid)
  );

  c_flush_match :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && match_busy_r);

  c_flush_sort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && sort_busy_r);

  c_flush_output :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && post_sr_r != '0);

  a_trunc_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_trunc.len <= o_ext.len);

  // mu above every entry but the maximum
  c_one_entry_gf64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    post_sr_r[TRUNC_STEP] && sort_field_r == FIELD_GF64 && sort_len_r > len_t'(1) &&
    trunc_len_nxt == len_t'(1));

  if (GF256_EN) begin : g_gf256_covers
    c_one_entry_gf256 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      post_sr_r[TRUNC_STEP] && sort_field_r == FIELD_GF256 && sort_len_r > len_t'(1) &&
      trunc_len_nxt == len_t'(1));
  end
`endif

endmodule
