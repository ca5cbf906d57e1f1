// Insertion sorter for list entries, two new items per cycle
//
// The cells hold items in descending key order with the live cells first, and every cycle up to two
// new items go in. We put the pair in order one cycle ahead, so in the insert cycle each cell only
// compares the two items with its own key and takes its own item, one of the pair, or the item of the
// cell one or two places up. Items pushed past the last cell are lost, so the cells keep the best
// CELLS items seen since the last i_start.
module irb_list_sorter #(
    parameter int unsigned CELLS  = 16,
    parameter int unsigned ITEM_W = 18,
    parameter int unsigned KEY_W  = 18
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  logic [      1:0]             i_item_valid,
    input  logic [      1:0][ITEM_W-1:0] i_item,
    output logic [CELLS-1:0]             o_cell_valid,
    output logic [CELLS-1:0][ITEM_W-1:0] o_cell
);

  typedef logic [ITEM_W-1:0] item_t;
  typedef logic [KEY_W-1:0] key_t;

  typedef enum logic [2:0] {
    PICK_KEEP,
    PICK_FIRST,
    PICK_UP_ONE,
    PICK_SECOND,
    PICK_UP_TWO
  } pick_e;

  // Pair order. Items carry their key in the upper bits.
  key_t  [1:0] in_key;
  logic        second_first;
  logic        pair_start_r;
  logic  [1:0] pair_valid_r;
  item_t [1:0] pair_r;
  key_t  [1:0] pair_key;

  for (genvar k = 0; k < 2; k++) begin : g_key
    assign in_key[k]   = i_item[k][ITEM_W-1-:KEY_W];
    assign pair_key[k] = pair_r[k][ITEM_W-1-:KEY_W];
  end

  assign second_first = i_item_valid[1] && (!i_item_valid[0] || in_key[1] > in_key[0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_start_r <= 1'b0;
      pair_valid_r <= '0;
    end else begin
      pair_start_r <= i_start;
      pair_valid_r <= {&i_item_valid, |i_item_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r[0] <= second_first ? i_item[1] : i_item[0];
    pair_r[1] <= second_first ? i_item[0] : i_item[1];
  end

  // Insert
  logic  [CELLS-1:0] live;
  logic  [CELLS-1:0] first_ahead;
  logic  [CELLS-1:0] second_ahead;
  pick_e [CELLS-1:0] pick;
  logic  [CELLS-1:0] cell_valid_nxt;
  logic  [CELLS-1:0] cell_valid_r;
  item_t [CELLS-1:0] cell_r;
  key_t  [CELLS-1:0] cell_key;

  for (genvar i = 0; i < CELLS; i++) begin : g_cell_key
    assign cell_key[i] = cell_r[i][ITEM_W-1-:KEY_W];
  end

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      live[i] = cell_valid_r[i] && !pair_start_r;
      first_ahead[i] = pair_valid_r[0] && (!live[i] || pair_key[0] > cell_key[i]);
      second_ahead[i] = pair_valid_r[1] && (!live[i] || pair_key[1] > cell_key[i]);
    end
  end

  // Both flag vectors are thermometer codes and second_ahead implies first_ahead, so the two
  // items land at the first set bit of each and the cells between them move down by one.
  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      if (!first_ahead[i]) begin
        pick[i] = PICK_KEEP;
      end else if (i == 0 || !first_ahead[i-1]) begin
        pick[i] = PICK_FIRST;
      end else if (!second_ahead[i-1]) begin
        pick[i] = PICK_UP_ONE;
      end else if (i == 1 || !second_ahead[i-2]) begin
        pick[i] = PICK_SECOND;
      end else begin
        pick[i] = PICK_UP_TWO;
      end
    end
  end

  // Neighbours one and two places up
  logic  [CELLS-1:0] live_up_one;
  logic  [CELLS-1:0] live_up_two;
  item_t [CELLS-1:0] cell_up_one;
  item_t [CELLS-1:0] cell_up_two;

  assign live_up_one = {live[CELLS-2:0], 1'b0};
  assign live_up_two = {live[CELLS-3:0], 2'b0};
  assign cell_up_one = {cell_r[CELLS-2:0], item_t'(0)};
  assign cell_up_two = {cell_r[CELLS-3:0], item_t'(0), item_t'(0)};

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      unique case (pick[i])
        PICK_FIRST, PICK_SECOND: cell_valid_nxt[i] = 1'b1;
        PICK_UP_ONE: cell_valid_nxt[i] = live_up_one[i];
        PICK_UP_TWO: cell_valid_nxt[i] = live_up_two[i];
        default: cell_valid_nxt[i] = live[i];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_valid_r <= '0;
    end else begin
      cell_valid_r <= cell_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < CELLS; i++) begin
      unique case (pick[i])
        PICK_FIRST: cell_r[i] <= pair_r[0];
        PICK_SECOND: cell_r[i] <= pair_r[1];
        PICK_UP_ONE: cell_r[i] <= cell_up_one[i];
        PICK_UP_TWO: cell_r[i] <= cell_up_two[i];
        default: cell_r[i] <= cell_r[i];
      endcase
    end
  end

  assign o_cell_valid = cell_valid_r;
  assign o_cell = cell_r;

`ifndef SYNTHESIS
  initial begin
    assert (KEY_W >= 1 && KEY_W <= ITEM_W && CELLS >= 3)
    else $error("irb_list_sorter: bad parameters");
  end

  // Live cells form a prefix in non-increasing key order
  for (genvar i = 0; i + 1 < CELLS; i++) begin : g_order
    a_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cell_valid_r[i+1] |-> cell_valid_r[i]);
    a_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cell_valid_r[i+1] |-> cell_key[i] >= cell_key[i+1]);
  end

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pair_valid_r[1] |-> pair_valid_r[0] && pair_key[0] >= pair_key[1]);
`endif

endmodule
