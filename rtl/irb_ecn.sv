// Elementary check node of the bubble check node.
// Four bubbles walk rows 0 and 1 and columns 0 and 1 of the candidate matrix of lists A and B, and
// one candidate is popped per step for n_m + 2 steps. We compute every bubble's sum for its current
// and its next position a cycle ahead, so the pop is one compare of four registered sums. Popped
// symbols go through a two-stage lookup in a q-bit flag vector, with the previous decision forwarded
// around it, and accepted entries are written to one of BANKS output lists that consumers read while
// the row is still running. Consumers use the row's bound, held beside each bank, in place of its
// floor, because the floor is only known when the row ends. We keep the floor as the least per-entry
// cut max(v - CN_FLOOR_OFFSET, b), which equals max(least v - CN_FLOOR_OFFSET, b) without a subtract
// at the row end.
module irb_ecn
  import irb_pkg::*;
#(
    parameter int unsigned BANKS = 2,
    parameter bit SCALED = 1'b0,
    localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_start,
    input  field_e                  i_field,
    input  logic   [BANK_SEL_W-1:0] i_bank,
    input  scale_t                  i_scale,
    input  list_t                   i_a,
    input  val_t                    i_a_bound,
    input  list_t                   i_b,
    input  val_t                    i_b_bound,
    output list_t  [     BANKS-1:0] o_list,
    output val_t   [     BANKS-1:0] o_bound,
    output logic                    o_ent_valid,
    output len_t                    o_ent_idx,
    output entry_t                  o_ent,
    output logic                    o_done,
    output logic   [BANK_SEL_W-1:0] o_done_bank
);

  localparam int unsigned BUBBLES = 4;
  localparam int unsigned TOTAL_W = VAL_W + 1;
  localparam int unsigned STEP_W = $clog2(NM_MAX + 2);
  localparam int unsigned IDX_W = $clog2(NM_MAX);
  localparam int unsigned Q_MAX = 1 << SYM_W;
  localparam int unsigned LOW_W = SYM_W / 2;
  localparam int unsigned HIGH_W = SYM_W - LOW_W;
  localparam int unsigned GROUPS = 1 << HIGH_W;

  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic [TOTAL_W:0] cut_total_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [BANK_SEL_W-1:0] bank_sel_t;
  typedef logic [Q_MAX-1:0] flags_t;
  typedef logic [GROUPS-1:0] group_bits_t;

  typedef struct packed {
    logic   valid;
    total_t total;
    sym_t   sym;
  } cand_t;

  // One step of a row on its way from the pop to the output write
  typedef struct packed {
    logic      run;
    logic      pop;
    step_t     step;
    logic      last;
    bank_sel_t bank;
    field_e    field;
    scale_t    scale;
    sym_t      sym;
  } slot_t;

  // Bubble walks: bubbles 0 and 1 walk B beside A[0] and A[1], bubbles 2 and 3 walk A from row 2
  localparam logic [BUBBLES-1:0] WALKS_A = 4'b1100;
  localparam int unsigned FIXED_IDX[BUBBLES] = '{0, 1, 0, 1};
  localparam int unsigned START_POS[BUBBLES] = '{0, 0, 2, 2};

  function automatic entry_t entry_at(entry_t [NM_MAX-1:0] entries, len_t idx);
    logic [IDX_W-1:0] safe_idx;
    safe_idx = (idx < len_t'(NM_MAX)) ? idx[IDX_W-1:0] : '0;
    return entries[safe_idx];
  endfunction

  function automatic cand_t make_cand(entry_t [NM_MAX-1:0] walk, len_t walk_len, entry_t fixed,
                                      logic fixed_visible, len_t pos);
    entry_t walk_entry;
    cand_t  cand;
    walk_entry = entry_at(walk, pos);
    cand.valid = (pos < walk_len) && fixed_visible;
    cand.total = total_t'(walk_entry.val) + total_t'(fixed.val);
    cand.sym   = walk_entry.sym ^ fixed.sym;
    return cand;
  endfunction

  function automatic step_t last_step_of(field_e field);
    return step_t'(nm_of(field) + 1);
  endfunction

  // Row control
  logic running_r;
  logic running_nxt;
  step_t step_r;
  step_t step_nxt;
  logic step_last;
  field_e field_r;
  bank_sel_t bank_r;
  scale_t scale_r;
  total_t base_r;
  total_t base_nxt;

  assign step_last = (step_r == last_step_of(field_r));

  always_comb begin
    running_nxt = running_r;
    step_nxt = step_r;
    if (i_start) begin
      running_nxt = 1'b1;
      step_nxt = '0;
    end else if (running_r) begin
      running_nxt = !step_last;
      step_nxt = step_r + step_t'(1);
    end
  end

  assign base_nxt = (total_t'(i_a.entry[0].val) + total_t'(i_b_bound) >
                     total_t'(i_a_bound) + total_t'(i_b.entry[0].val)) ?
      total_t'(i_a.entry[0].val) + total_t'(i_b_bound) :
      total_t'(i_a_bound) + total_t'(i_b.entry[0].val);

  // The input floors are not used: inside the check node the bound stands in for them
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_floor;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_floor = ^{i_a.floor_val, i_b.floor_val};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      running_r <= 1'b0;
      step_r <= '0;
      field_r <= FIELD_GF64;
      bank_r <= '0;
    end else begin
      running_r <= running_nxt;
      step_r <= step_nxt;
      if (i_start) begin
        field_r <= i_field;
        bank_r  <= i_bank;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      scale_r <= i_scale;
      base_r  <= base_nxt;
    end
  end

  // Bubbles
  len_t                pos_r     [BUBBLES];
  len_t                pos_nxt   [BUBBLES];
  cand_t               cand_r    [BUBBLES];
  cand_t               cand_nxt  [BUBBLES];
  cand_t               cand_here [BUBBLES];
  cand_t               cand_ahead[BUBBLES];
  cand_t               cand_first[BUBBLES];
  logic  [BUBBLES-1:0] win;

  for (genvar b = 0; b < BUBBLES; b++) begin : g_bubble
    entry_t [NM_MAX-1:0] walk;
    len_t                walk_len;
    entry_t              fixed;
    logic                fixed_visible;

    if (WALKS_A[b]) begin : g_walk_a
      assign walk = i_a.entry;
      assign walk_len = i_a.len;
      assign fixed = i_b.entry[FIXED_IDX[b]];
      assign fixed_visible = i_b.len > len_t'(FIXED_IDX[b]);
    end else begin : g_walk_b
      assign walk = i_b.entry;
      assign walk_len = i_b.len;
      assign fixed = i_a.entry[FIXED_IDX[b]];
      assign fixed_visible = i_a.len > len_t'(FIXED_IDX[b]);
    end

    assign cand_here[b]  = make_cand(walk, walk_len, fixed, fixed_visible, pos_r[b]);
    assign cand_ahead[b] = make_cand(walk, walk_len, fixed, fixed_visible, pos_r[b] + len_t'(1));
    assign cand_first[b] = make_cand(walk, walk_len, fixed, fixed_visible, len_t'(START_POS[b]));

    // The pop selects between precomputed candidates, so the loop is one compare and a mux
    always_comb begin
      if (i_start) begin
        pos_nxt[b]  = len_t'(START_POS[b]);
        cand_nxt[b] = cand_first[b];
      end else if (win[b]) begin
        pos_nxt[b]  = pos_r[b] + len_t'(1);
        cand_nxt[b] = cand_ahead[b];
      end else begin
        pos_nxt[b]  = pos_r[b];
        cand_nxt[b] = cand_here[b];
      end
      cand_nxt[b].valid = cand_nxt[b].valid && running_nxt;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        pos_r[b] <= '0;
        cand_r[b].valid <= 1'b0;
      end else begin
        pos_r[b] <= pos_nxt[b];
        cand_r[b].valid <= cand_nxt[b].valid;
      end
    end

    always_ff @(posedge i_clk) begin
      cand_r[b].total <= cand_nxt[b].total;
      cand_r[b].sym   <= cand_nxt[b].sym;
    end
  end

  // Pop: largest sum, ties to the lower bubble
  always_comb begin
    for (int b = 0; b < BUBBLES; b++) begin
      win[b] = cand_r[b].valid;
      for (int other = 0; other < BUBBLES; other++) begin
        if (other < b) begin
          win[b] = win[b] && !(cand_r[other].valid && cand_r[other].total >= cand_r[b].total);
        end else if (other > b) begin
          win[b] = win[b] && !(cand_r[other].valid && cand_r[other].total > cand_r[b].total);
        end
      end
    end
  end

  slot_t  pop_slot;
  total_t pop_total;

  always_comb begin
    pop_slot.run = running_r;
    pop_slot.pop = |win;
    pop_slot.step = step_r;
    pop_slot.last = step_last;
    pop_slot.bank = bank_r;
    pop_slot.field = field_r;
    pop_slot.scale = scale_r;
    pop_slot.sym = '0;
    pop_total = '0;
    for (int b = 0; b < BUBBLES; b++) begin
      pop_slot.sym = pop_slot.sym | (win[b] ? cand_r[b].sym : '0);
      pop_total = pop_total | (win[b] ? cand_r[b].total : '0);
    end
  end

  // Stage 1: first half of the flag lookup, value clamp, floor cut
  slot_t stage1_r;
  total_t stage1_total_r;
  total_t stage1_base_r;
  cut_total_t stage1_cut_base_r;
  group_bits_t group_bits;
  val_t stage1_val;
  val_t stage1_bound;
  val_t stage1_cut;
  val_t stage1_vmax;
  cut_total_t stage1_cut_drop;
  flags_t flags_r;
  flags_t flags_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage1_r.run <= 1'b0;
      stage1_r.pop <= 1'b0;
    end else begin
      stage1_r.run <= pop_slot.run;
      stage1_r.pop <= pop_slot.pop;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_r.step <= pop_slot.step;
    stage1_r.last <= pop_slot.last;
    stage1_r.bank <= pop_slot.bank;
    stage1_r.field <= pop_slot.field;
    stage1_r.scale <= pop_slot.scale;
    stage1_r.sym <= pop_slot.sym;
    stage1_total_r <= pop_total;
    stage1_base_r <= base_r;
    stage1_cut_base_r <= cut_total_t'(base_r) + cut_total_t'(cn_floor_offset_of(field_r));
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_bits[g] = flags_r[{g[HIGH_W-1:0], stage1_r.sym[LOW_W-1:0]}];
    end
  end

  assign stage1_vmax = val_t'(vmax_of(stage1_r.field));
  assign stage1_val = (stage1_total_r > stage1_base_r) ?
      val_t'(stage1_total_r - total_t'(stage1_vmax)) : val_t'(stage1_base_r - total_t'(stage1_vmax));
  assign stage1_bound = val_t'(stage1_base_r - total_t'(stage1_vmax));

  // max(v - CN_FLOOR_OFFSET, b) is the clamped sum less VMAX + CN_FLOOR_OFFSET, or b itself
  assign stage1_cut_drop = cut_total_t'(stage1_vmax) + cut_total_t'(cn_floor_offset_of(
      stage1_r.field
  ));
  assign stage1_cut = (cut_total_t'(stage1_total_r) > stage1_cut_base_r) ?
      val_t'(cut_total_t'(stage1_total_r) - stage1_cut_drop) : stage1_bound;

  // Stage 2: duplicate decision, output cap, flag update
  slot_t stage2_r;
  val_t stage2_val_r;
  val_t stage2_bound_r;
  val_t stage2_cut_r;
  group_bits_t stage2_groups_r;
  logic stage2_same_r;
  logic accept;
  logic accept_r;
  logic hit_flags;
  logic hit_previous;
  len_t count_r;
  len_t count_base;
  len_t count_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage2_r.run <= 1'b0;
      stage2_r.pop <= 1'b0;
    end else begin
      stage2_r.run <= stage1_r.run;
      stage2_r.pop <= stage1_r.pop;
    end
  end

  always_ff @(posedge i_clk) begin
    stage2_r.step   <= stage1_r.step;
    stage2_r.last   <= stage1_r.last;
    stage2_r.bank   <= stage1_r.bank;
    stage2_r.field  <= stage1_r.field;
    stage2_r.scale  <= stage1_r.scale;
    stage2_r.sym    <= stage1_r.sym;
    stage2_val_r    <= stage1_val;
    stage2_bound_r  <= stage1_bound;
    stage2_cut_r    <= stage1_cut;
    stage2_groups_r <= group_bits;
    stage2_same_r   <= (stage1_r.sym == stage2_r.sym);
  end

  // The flag vector seen by a lookup misses the decision made one cycle before it, which we forward.
  // Step 0 rewrites the whole vector, so the lookups of steps 0 and 1 still see the previous row and
  // are ignored.
  assign hit_flags = stage2_groups_r[stage2_r.sym[SYM_W-1:LOW_W]] && (stage2_r.step > step_t'(1));
  assign hit_previous = stage2_same_r && accept_r && (stage2_r.step != '0);
  assign count_base = (stage2_r.step == '0) ? '0 : count_r;
  assign accept = stage2_r.run && stage2_r.pop && !hit_flags && !hit_previous &&
      (count_base < len_t'(nm_of(
      stage2_r.field
  )));
  assign count_nxt = stage2_r.run ? count_base + len_t'(accept) : count_r;

  always_comb begin
    flags_nxt = flags_r;
    if (stage2_r.run && stage2_r.step == '0) begin
      flags_nxt = '0;
    end
    if (accept) begin
      flags_nxt[stage2_r.sym] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      accept_r <= 1'b0;
      count_r  <= '0;
    end else begin
      accept_r <= accept;
      count_r  <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flags_r <= '0;
    else flags_r <= flags_nxt;
  end

  // Output write port, after the scaler when the outputs are scaled
  logic      write_run;
  logic      write_accept;
  logic      write_first;
  logic      write_last;
  bank_sel_t write_bank;
  len_t      write_idx;
  len_t      write_len;
  entry_t    write_entry;
  val_t      write_bound;
  val_t      write_cut;

  if (SCALED) begin : g_scaled
    logic      delay_run_r   [2];
    logic      delay_accept_r[2];
    logic      delay_first_r [2];
    logic      delay_last_r  [2];
    bank_sel_t delay_bank_r  [2];
    len_t      delay_idx_r   [2];
    len_t      delay_len_r   [2];
    sym_t      delay_sym_r   [2];
    val_t      delay_bound_r [2];
    val_t      scaled_val;
    val_t      scaled_cut;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        delay_run_r[0] <= 1'b0;
        delay_run_r[1] <= 1'b0;
        delay_accept_r[0] <= 1'b0;
        delay_accept_r[1] <= 1'b0;
      end else begin
        delay_run_r[0] <= stage2_r.run;
        delay_run_r[1] <= delay_run_r[0];
        delay_accept_r[0] <= accept;
        delay_accept_r[1] <= delay_accept_r[0];
      end
    end

    always_ff @(posedge i_clk) begin
      delay_first_r[0] <= (stage2_r.step == '0);
      delay_first_r[1] <= delay_first_r[0];
      delay_last_r[0]  <= stage2_r.last;
      delay_last_r[1]  <= delay_last_r[0];
      delay_bank_r[0]  <= stage2_r.bank;
      delay_bank_r[1]  <= delay_bank_r[0];
      delay_idx_r[0]   <= count_base;
      delay_idx_r[1]   <= delay_idx_r[0];
      delay_len_r[0]   <= count_nxt;
      delay_len_r[1]   <= delay_len_r[0];
      delay_sym_r[0]   <= stage2_r.sym;
      delay_sym_r[1]   <= delay_sym_r[0];
      delay_bound_r[0] <= stage2_bound_r;
      delay_bound_r[1] <= delay_bound_r[0];
    end

    irb_cnu_scale u_scale_entry (
        .i_clk  (i_clk),
        .i_field(stage2_r.field),
        .i_scale(stage2_r.scale),
        .i_val  (stage2_val_r),
        .o_val  (scaled_val)
    );

    // Scaling is monotonic, so the least scaled cut is the scaled floor
    irb_cnu_scale u_scale_cut (
        .i_clk  (i_clk),
        .i_field(stage2_r.field),
        .i_scale(stage2_r.scale),
        .i_val  (stage2_cut_r),
        .o_val  (scaled_cut)
    );

    assign write_run = delay_run_r[1];
    assign write_accept = delay_accept_r[1];
    assign write_first = delay_first_r[1];
    assign write_last = delay_last_r[1];
    assign write_bank = delay_bank_r[1];
    assign write_idx = delay_idx_r[1];
    assign write_len = delay_len_r[1];
    assign write_entry = '{sym: delay_sym_r[1], val: scaled_val};
    assign write_bound = delay_bound_r[1];
    assign write_cut = scaled_cut;
  end else begin : g_plain
    // The scale travels with every step but is only used by the scaled variant
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_scale;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_scale = ^stage2_r.scale;

    assign write_run = stage2_r.run;
    assign write_accept = accept;
    assign write_first = (stage2_r.step == '0);
    assign write_last = stage2_r.last;
    assign write_bank = stage2_r.bank;
    assign write_idx = count_base;
    assign write_len = count_nxt;
    assign write_entry = '{sym: stage2_r.sym, val: stage2_val_r};
    assign write_bound = stage2_bound_r;
    assign write_cut = stage2_cut_r;
  end

  // Floor: least cut of the accepted entries
  val_t least_r;
  val_t least_base;
  val_t least_nxt;
  val_t write_floor;

  assign least_base  = write_first ? '1 : least_r;
  assign least_nxt   = (write_accept && write_cut < least_base) ? write_cut : least_base;
  assign write_floor = least_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      least_r <= '1;
    end else if (write_run) begin
      least_r <= least_nxt;
    end
  end

  // Output banks
  list_t [BANKS-1:0] banks_r;
  val_t  [BANKS-1:0] bounds_r;

  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        banks_r[k].len <= '0;
      end else if (write_run && write_bank == bank_sel_t'(k)) begin
        banks_r[k].len <= write_len;
      end
    end

    always_ff @(posedge i_clk) begin
      if (write_run && write_bank == bank_sel_t'(k)) begin
        if (write_first) begin
          bounds_r[k] <= write_bound;
        end
        if (write_first || write_last) begin
          banks_r[k].floor_val <= write_floor;
        end
        if (write_accept) begin
          banks_r[k].entry[write_idx[IDX_W-1:0]] <= write_entry;
        end
      end
    end
  end

  assign o_list  = banks_r;
  assign o_bound = bounds_r;

  // Entry stream and row end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_ent_valid <= 1'b0;
      o_done <= 1'b0;
    end else begin
      o_ent_valid <= write_accept;
      o_done <= write_run && write_last;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ent_idx <= write_idx;
    o_ent <= write_entry;
    o_done_bank <= write_bank;
  end

`ifndef SYNTHESIS
  // A row starts only when the previous one is at its last step
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r || step_last)
  else $error("irb_ecn: row started while the previous row is mid-way");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(win))
  else $error("irb_ecn: more than one bubble popped");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) win != '0 |-> running_r)
  else $error("irb_ecn: pop outside a row");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   running_r |-> i_a.len <= len_t'(NM_MAX) && i_b.len <= len_t'(NM_MAX))
  else $error("irb_ecn: input list longer than NM_MAX");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_a.len != '0 && i_b.len != '0)
  else $error("irb_ecn: entry 0 of an input is not visible at the row start");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= len_t'(NM_MAX))
  else $error("irb_ecn: output count above the cap");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_run && write_accept |-> write_entry.val >= write_cut)
  else $error("irb_ecn: output value below its floor cut");

  // Floor against the smallest listed value, tracked apart from the cuts
  val_t listed_least_r;
  val_t listed_least_nxt;
  val_t listed_least_base;

  assign listed_least_base = write_first ? '1 : listed_least_r;
  assign listed_least_nxt = (write_accept && write_entry.val < listed_least_base) ?
      write_entry.val : listed_least_base;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_least_r <= '1;
    end else if (write_run) begin
      listed_least_r <= listed_least_nxt;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_run && write_last |-> write_floor <= listed_least_nxt)
  else $error("irb_ecn: floor above a listed value");

  // A flush ends the row at once, and the banks keep what was written. Nothing of the flushed row
  // leaves after it.
  localparam int unsigned ENTRY_LAT = SCALED ? 6 : 4;

  irb_flush_check #(
      .UNIT   ("irb_ecn"),
      .LAT_MIN(ENTRY_LAT)
  ) u_flush_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (i_start),
      .i_out_valid(o_ent_valid || o_done)
  );

  c_flush_running :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && running_r && !step_last);

  c_flush_writing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && write_run);

  if (!SCALED) begin : g_plain_checks
    int floor_expected;

    assign floor_expected = (int'(listed_least_nxt) - int'(cn_floor_offset_of(
        stage2_r.field
    )) > int'(write_bound)) ? int'(listed_least_nxt) - int'(cn_floor_offset_of(
        stage2_r.field
    )) : int'(write_bound);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     write_run && write_accept |-> write_entry.val >= write_bound)
    else $error("irb_ecn: output value below the bound");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     write_run && write_last |-> int'(write_floor) == floor_expected)
    else $error("irb_ecn: floor is not max(least value - CN_FLOOR_OFFSET, bound)");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_start || int'(i_bank) < BANKS)
  else $error("irb_ecn: bank index out of range");

  // Two bubbles of one step holding the same symbol
  logic round_duplicate;

  always_comb begin
    round_duplicate = 1'b0;
    for (int b = 0; b < BUBBLES; b++) begin
      for (int other = b + 1; other < BUBBLES; other++) begin
        if (cand_r[b].valid && cand_r[other].valid && cand_r[b].sym == cand_r[other].sym) begin
          round_duplicate = 1'b1;
        end
      end
    end
  end

  c_duplicate_in_round :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) running_r && round_duplicate);

  // Duplicates dropped by the forwarded decision and by the flag vector
  c_duplicate_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  stage2_r.run && stage2_r.pop && hit_previous && !hit_flags);

  c_duplicate_flagged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stage2_r.run && stage2_r.pop && hit_flags);
`endif

endmodule
