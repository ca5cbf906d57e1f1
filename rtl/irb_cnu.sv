// Forward-backward check node of one row pipeline.
// The ECNs sit on DC_MAX - 2 levels, four per level at most: a forward unit, a backward unit and the
// merges that finish on that level. A row of weight d_c is shifted by dc_max - d_c levels so that its
// last level is always the deepest one in use, which keeps every unit on a fixed level and the latency
// a function of dc_max only. Each level keeps its own copy of the row's input lists, which moves down
// a level with the row, each ECN streams into its consumers through banked output lists and bounds,
// and the output ECNs write scaled lists that are read out at o_valid.
module irb_cnu
  import irb_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush,
    input  logic                i_valid,
    input  field_e              i_field,
    input  dc_t                 i_dc,
    input  dc_t                 i_dc_max,
    input  scale_t              i_scale,
    input  list_t  [DC_MAX-1:0] i_lists,
    output logic                o_valid,
    output list_t  [DC_MAX-1:0] o_lists
);

  localparam int unsigned LEVELS = DC_MAX - 2;
  localparam int unsigned LOW_MERGES = (DC_MAX - 3) / 2 + 1;
  localparam int unsigned HIGH_MERGES = (DC_MAX - 4) / 2 + 1;
  localparam int unsigned T_ROW_MIN = NM_GF64 + 2;

  // Output banks per ECN: a bank must outlive its slowest reader, which is a merge up to DC_MAX - 4
  // levels below its producer, or the o_valid read of the shallowest output unit.
  function automatic int unsigned banks_needed();
    int unsigned banks;
    banks = 2;
    while (banks * T_ROW_MIN + 3 < ECN_LAG * (DC_MAX - 4) + NM_GF64 + 1 ||
           banks * T_ROW_MIN < ECN_LAG * ((DC_MAX - 3) / 2) + NM_GF64 + 6) begin
      banks++;
    end
    return banks;
  endfunction

  localparam int unsigned BANKS = banks_needed();
  localparam int unsigned BANK_SEL_W = $clog2(BANKS);

  localparam int unsigned DELAY = ECN_LAG * (DC_MAX - DC_MIN) + NM_MAX + CNU_EXTRA;

  typedef logic [BANK_SEL_W-1:0] bank_sel_t;

  typedef struct packed {
    logic      valid;
    field_e    field;
    dc_t       dc;
    dc_t       dc_max;
    scale_t    scale;
    bank_sel_t bank;
  } row_desc_t;

  typedef list_t [BANKS-1:0] banks_t;
  typedef val_t [BANKS-1:0] bounds_t;

  // An ECN input: a list and the bound that stands in for its floor
  typedef struct packed {
    list_t list;
    val_t  bound;
  } link_t;

  // Row intake
  row_desc_t in_desc;
  bank_sel_t bank_r;

  assign in_desc = '{
          valid: i_valid,
          field: i_field,
          dc: i_dc,
          dc_max: i_dc_max,
          scale: i_scale,
          bank: bank_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bank_r <= '0;
    end else if (i_valid) begin
      bank_r <= (bank_r == bank_sel_t'(BANKS - 1)) ? '0 : bank_r + bank_sel_t'(1);
    end
  end

  // Row delay line
  row_desc_t desc_r[DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int k = 0; k < DELAY; k++) begin
        desc_r[k].valid <= 1'b0;
      end
    end else begin
      desc_r[0].valid <= in_desc.valid;
      for (int k = 1; k < DELAY; k++) begin
        desc_r[k].valid <= desc_r[k-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    desc_r[0].field  <= in_desc.field;
    desc_r[0].dc     <= in_desc.dc;
    desc_r[0].dc_max <= in_desc.dc_max;
    desc_r[0].scale  <= in_desc.scale;
    desc_r[0].bank   <= in_desc.bank;
    for (int k = 1; k < DELAY; k++) begin
      desc_r[k].field  <= desc_r[k-1].field;
      desc_r[k].dc     <= desc_r[k-1].dc;
      desc_r[k].dc_max <= desc_r[k-1].dc_max;
      desc_r[k].scale  <= desc_r[k-1].scale;
      desc_r[k].bank   <= desc_r[k-1].bank;
    end
  end

  // Level start: physical level p of a row starts ECN_LAG * (p - DC_MAX + dc_max) cycles after the
  // first one, and the first one a cycle after i_valid
  row_desc_t level_tap[LEVELS];

  assign level_tap[0] = in_desc;
  for (genvar k = 1; k < LEVELS; k++) begin : g_tap
    assign level_tap[k] = desc_r[ECN_LAG*k-1];
  end

  row_desc_t level_r[LEVELS];
  row_desc_t level_nxt[LEVELS];
  logic [LEVELS-1:0] level_hits[LEVELS];

  for (genvar p = 0; p < LEVELS; p++) begin : g_level
    always_comb begin
      level_nxt[p] = level_r[p];
      level_nxt[p].valid = 1'b0;
      level_hits[p] = '0;
      for (int k = 0; k <= p; k++) begin
        if (level_tap[k].valid && int'(level_tap[k].dc_max) == DC_MAX - p + k) begin
          level_nxt[p] = level_tap[k];
          level_hits[p][k] = 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        level_r[p].valid <= 1'b0;
      end else begin
        level_r[p].valid <= level_nxt[p].valid;
      end
    end

    always_ff @(posedge i_clk) begin
      level_r[p].field  <= level_nxt[p].field;
      level_r[p].dc     <= level_nxt[p].dc;
      level_r[p].dc_max <= level_nxt[p].dc_max;
      level_r[p].scale  <= level_nxt[p].scale;
      level_r[p].bank   <= level_nxt[p].bank;
    end
  end

  // Level copies of the input lists. A row's first level takes them from the intake and every
  // later level from the level above, which still holds the row because a level takes a new row
  // only every T_row and the next level follows ECN_LAG later.
  list_t [LEVELS-1:0][DC_MAX-1:0] level_lists_r;

  for (genvar p = 0; p < LEVELS; p++) begin : g_level_lists
    if (p == 0) begin : g_intake
      always_ff @(posedge i_clk) begin
        if (level_nxt[p].valid) level_lists_r[p] <= i_lists;
      end
    end else begin : g_move
      always_ff @(posedge i_clk) begin
        if (level_nxt[p].valid) begin
          level_lists_r[p] <= level_hits[p][0] ? i_lists : level_lists_r[p-1];
        end
      end
    end
  end

  // The check node's own inputs take their floor as the bound
  function automatic link_t raw(int unsigned level, int unsigned lane);
    return '{list: level_lists_r[level][lane], bound: level_lists_r[level][lane].floor_val};
  endfunction

  function automatic link_t chained(banks_t lists, bounds_t bounds, bank_sel_t bank);
    return '{list: lists[bank], bound: bounds[bank]};
  endfunction

  // ECN outputs, by unit
  banks_t  forward_out   [     LEVELS];
  banks_t  backward_out  [     LEVELS];
  bounds_t forward_bound [     LEVELS];
  bounds_t backward_bound[     LEVELS];
  banks_t  low_out       [ LOW_MERGES];
  banks_t  high_out      [HIGH_MERGES];

  // The ECNs' entry stream and row-done outputs serve their own testbench, the CNU reads the banks.
  // Merges feed no other ECN, so their bounds stay open.
  /* verilator lint_off PINCONNECTEMPTY */

  // Forward and backward chains
  for (genvar p = 0; p < LEVELS; p++) begin : g_chain
    localparam bit OUTPUT_ONLY = (p == LEVELS - 1);

    int unsigned dc;
    link_t forward_a;
    link_t forward_b;
    link_t backward_a;
    link_t backward_b;
    link_t forward_chain;
    link_t backward_chain;

    assign dc = int'(level_r[p].dc);

    if (p == 0) begin : g_head
      assign forward_chain  = raw(p, 0);
      assign backward_chain = raw(p, 0);
    end else begin : g_tail
      assign forward_chain  = chained(forward_out[p-1], forward_bound[p-1], level_r[p].bank);
      assign backward_chain = chained(backward_out[p-1], backward_bound[p-1], level_r[p].bank);
    end

    // The first level of a row takes U_0 and U_{dc-1}, later ones the chain
    always_comb begin
      forward_a  = forward_chain;
      forward_b  = raw(p, 0);
      backward_a = backward_chain;
      for (int d = DC_MAX - p; d <= DC_MAX; d++) begin
        if (dc == d) begin
          if (p + d == DC_MAX) begin
            forward_a  = raw(p, 0);
            backward_a = raw(p, d - 1);
          end
          forward_b = raw(p, p + 1 + d - DC_MAX);
        end
      end
    end

    assign backward_b = raw(p, DC_MAX - 2 - p);

    irb_ecn #(
        .BANKS (BANKS),
        .SCALED(OUTPUT_ONLY)
    ) u_forward (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush),
        .i_start    (level_r[p].valid && p + dc >= DC_MAX),
        .i_field    (level_r[p].field),
        .i_bank     (level_r[p].bank),
        .i_scale    (level_r[p].scale),
        .i_a        (forward_a.list),
        .i_a_bound  (forward_a.bound),
        .i_b        (forward_b.list),
        .i_b_bound  (forward_b.bound),
        .o_list     (forward_out[p]),
        .o_bound    (forward_bound[p]),
        .o_ent_valid(),
        .o_ent_idx  (),
        .o_ent      (),
        .o_done     (),
        .o_done_bank()
    );

    irb_ecn #(
        .BANKS (BANKS),
        .SCALED(OUTPUT_ONLY)
    ) u_backward (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush),
        .i_start    (level_r[p].valid && p + dc >= DC_MAX),
        .i_field    (level_r[p].field),
        .i_bank     (level_r[p].bank),
        .i_scale    (level_r[p].scale),
        .i_a        (backward_a.list),
        .i_a_bound  (backward_a.bound),
        .i_b        (backward_b.list),
        .i_b_bound  (backward_b.bound),
        .o_list     (backward_out[p]),
        .o_bound    (backward_bound[p]),
        .o_ent_valid(),
        .o_ent_idx  (),
        .o_ent      (),
        .o_done     (),
        .o_done_bank()
    );
  end

  // Low merges O_{j+1} = ECN(F_j, B_{j+2}) and high merges O_{dc-2-j} = ECN(F_{dc-3-j}, B_{dc-1-j}),
  // both finishing j levels above the deepest
  for (genvar j = 0; j < LOW_MERGES; j++) begin : g_low
    localparam int unsigned P = LEVELS - 1 - j;

    int unsigned dc;
    link_t merge_a;
    link_t merge_b;

    assign dc = int'(level_r[P].dc);

    always_comb begin
      merge_a = raw(P, 0);
      merge_b = raw(P, 0);
      for (int d = 2 * j + 3; d <= DC_MAX; d++) begin
        if (dc == d) begin
          if (j > 0) begin
            merge_a =
                chained(forward_out[j+DC_MAX-d-1], forward_bound[j+DC_MAX-d-1], level_r[P].bank);
          end
          if (d == j + 3) begin
            merge_b = raw(P, d - 1);
          end else begin
            merge_b =
                chained(backward_out[DC_MAX-4-j], backward_bound[DC_MAX-4-j], level_r[P].bank);
          end
        end
      end
    end

    irb_ecn #(
        .BANKS (BANKS),
        .SCALED(1'b1)
    ) u_merge (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush),
        .i_start    (level_r[P].valid && dc >= 2 * j + 3),
        .i_field    (level_r[P].field),
        .i_bank     (level_r[P].bank),
        .i_scale    (level_r[P].scale),
        .i_a        (merge_a.list),
        .i_a_bound  (merge_a.bound),
        .i_b        (merge_b.list),
        .i_b_bound  (merge_b.bound),
        .o_list     (low_out[j]),
        .o_bound    (),
        .o_ent_valid(),
        .o_ent_idx  (),
        .o_ent      (),
        .o_done     (),
        .o_done_bank()
    );
  end

  for (genvar j = 0; j < HIGH_MERGES; j++) begin : g_high
    localparam int unsigned P = LEVELS - 1 - j;

    int unsigned dc;
    link_t merge_a;
    link_t merge_b;

    assign dc = int'(level_r[P].dc);
    assign merge_a = chained(forward_out[P-1], forward_bound[P-1], level_r[P].bank);

    always_comb begin
      merge_b = raw(P, 0);
      for (int d = 2 * j + 4; d <= DC_MAX; d++) begin
        if (dc == d) begin
          if (j == 0) begin
            merge_b = raw(P, d - 1);
          end else begin
            merge_b =
                chained(backward_out[DC_MAX-1-d+j], backward_bound[DC_MAX-1-d+j], level_r[P].bank);
          end
        end
      end
    end

    irb_ecn #(
        .BANKS (BANKS),
        .SCALED(1'b1)
    ) u_merge (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (i_flush),
        .i_start    (level_r[P].valid && dc >= 2 * j + 4),
        .i_field    (level_r[P].field),
        .i_bank     (level_r[P].bank),
        .i_scale    (level_r[P].scale),
        .i_a        (merge_a.list),
        .i_a_bound  (merge_a.bound),
        .i_b        (merge_b.list),
        .i_b_bound  (merge_b.bound),
        .o_list     (high_out[j]),
        .o_bound    (),
        .o_ent_valid(),
        .o_ent_idx  (),
        .o_ent      (),
        .o_done     (),
        .o_done_bank()
    );
  end

  /* verilator lint_on PINCONNECTEMPTY */

  // Output: exactly cnu_lat_of(field, dc_max) cycles after i_valid
  logic out_valid;
  dc_t out_dc;
  bank_sel_t out_bank;
  logic [1:0] out_hits;

  always_comb begin
    out_valid = 1'b0;
    out_dc = desc_r[0].dc;
    out_bank = desc_r[0].bank;
    out_hits = '0;
    for (int d = DC_MIN; d <= DC_MAX; d++) begin
      if (desc_r[cnu_lat_of(
              FIELD_GF64, d
          )-1].valid && desc_r[cnu_lat_of(
              FIELD_GF64, d
          )-1].field == FIELD_GF64 && int'(desc_r[cnu_lat_of(
              FIELD_GF64, d
          )-1].dc_max) == d) begin
        out_valid = 1'b1;
        out_dc = desc_r[cnu_lat_of(FIELD_GF64, d)-1].dc;
        out_bank = desc_r[cnu_lat_of(FIELD_GF64, d)-1].bank;
        out_hits[0] = 1'b1;
      end
      if (GF256_EN && desc_r[cnu_lat_of(
              FIELD_GF256, d
          )-1].valid && desc_r[cnu_lat_of(
              FIELD_GF256, d
          )-1].field == FIELD_GF256 && int'(desc_r[cnu_lat_of(
              FIELD_GF256, d
          )-1].dc_max) == d) begin
        out_valid = 1'b1;
        out_dc = desc_r[cnu_lat_of(FIELD_GF256, d)-1].dc;
        out_bank = desc_r[cnu_lat_of(FIELD_GF256, d)-1].bank;
        out_hits[1] = 1'b1;
      end
    end
  end

  assign o_valid = out_valid;

  // Lane sources: O_0 = B_1 and O_{dc-1} = F_{dc-2} from the deepest chain units, the lanes
  // between from the merges
  always_comb begin
    o_lists = '0;
    for (int d = DC_MIN; d <= DC_MAX; d++) begin
      if (int'(out_dc) == d) begin
        o_lists[0]   = backward_out[LEVELS-1][out_bank];
        o_lists[d-1] = forward_out[LEVELS-1][out_bank];
        for (int k = 1; 2 * k <= d - 1; k++) begin
          o_lists[k] = low_out[k-1][out_bank];
        end
        for (int k = (d + 1) / 2; k <= d - 2; k++) begin
          o_lists[k] = high_out[d-2-k][out_bank];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Rows at least T_row apart
  irb_trow_check #(
      .UNIT("irb_cnu")
  ) u_trow_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(i_valid),
      .i_field(i_field)
  );

  // Nothing of a flushed row leaves
  irb_flush_check #(
      .UNIT   ("irb_cnu"),
      .LAT_MIN(cnu_lat_of(FIELD_GF64, DC_MIN))
  ) u_flush_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (i_valid),
      .i_out_valid(o_valid)
  );

  logic [DELAY-1:0] flush_rows;
  always_comb begin
    for (int k = 0; k < DELAY; k++) flush_rows[k] = desc_r[k].valid;
  end

  c_flush_one_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && $onehot(flush_rows));

  c_flush_rows :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && !$onehot0(flush_rows));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_dc >= dc_t'(DC_MIN) && i_dc <= i_dc_max && i_dc_max <= dc_t'(DC_MAX))
  else $error("irb_cnu: row weight outside 3 to dc_max");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !GF256_EN |-> i_field == FIELD_GF64)
  else $error("irb_cnu: GF(256) row in a GF(64) build");

  // Rows of different jobs must not meet inside the check node
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(out_hits))
  else $error("irb_cnu: two rows leave in one cycle");

  for (genvar p = 0; p < LEVELS; p++) begin : g_level_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(level_hits[p]))
    else $error("irb_cnu: two rows start on one level");
  end
`endif

endmodule
