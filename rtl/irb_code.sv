// Code table store: four slots in two banks, their loader and their read ports
// Every slot has its own row memory (one word per row record, in host order) and its own
// column map, so a load writes only its slot's memories and reads of the other slots go on.
// Both row ports enter registers and read the row memory in the next cycle. The scheduler's reads
// win it, and a pass read waits in a one-row hold until the scheduler leaves its slot alone.
module irb_code
  import irb_pkg::*;
  import irb_dma_pkg::*;
#(
    localparam int unsigned SLOTS = 1 << SLOT_W,
    localparam int unsigned CHAN_PARS = COUNT_MAX + 1,
    localparam int unsigned BYTES_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // Load job
    input  logic                i_load_valid,
    output logic                o_load_ready,
    input  slot_t               i_load_slot,
    input  logic  [BYTES_W-1:0] i_load_addr,
    input  logic  [BYTES_W-1:0] i_load_len,

    // Load result
    output logic        o_done_valid,
    input  logic        i_done_ready,
    output slot_t       o_done_slot,
    output logic  [7:0] o_done_error,
    output logic  [7:0] o_done_detail,
    output ts_t         o_done_start_ts,
    output ts_t         o_done_stop_ts,

    // Image reads
    output logic         o_rd_req_valid,
    input  logic         i_rd_req_ready,
    output dma_req_t     o_rd_req,
    input  logic         i_rd_rsp_valid,
    output logic         o_rd_rsp_ready,
    input  dma_rd_beat_t i_rd_rsp,

    // Slot state
    output logic      [SLOTS-1:0]                o_slot_valid,
    output code_par_t [SLOTS-1:0]                o_slot_par,
    output chan_par_t [SLOTS-1:0][CHAN_PARS-1:0] o_slot_chan,
    output logic      [SLOTS-1:0][         15:0] o_slot_span,

    // Channel constants of 16-QAM (1) and 64-QAM (2)
    output chan_par_t [SLOTS-1:0][MODS-1:1][CHAN_PARS-1:0] o_slot_chan_qam,

    // Scheduler rows
    input  logic                  i_tab_req,
    input  slot_t                 i_tab_slot,
    input  row_idx_t              i_tab_pos,
    output row_t                  o_tab_row,
    output col_t     [DC_MAX-1:0] o_tab_cols,

    // Syndrome pass rows
    input  logic                  i_pass_req,
    output logic                  o_pass_ack,
    input  slot_t                 i_pass_slot,
    input  row_idx_t              i_pass_pos,
    output logic                  o_pass_rvalid,
    output row_t                  o_pass_row,
    output col_t     [DC_MAX-1:0] o_pass_cols,

    // Column map
    input  logic  i_col_req,
    input  slot_t i_col_slot,
    input  col_t  i_col_col,
    output bank_t o_col_bank,
    output addr_t o_col_addr
);

  typedef struct packed {
    row_t row;
    col_t [DC_MAX-1:0] cols;
  } row_word_t;

  typedef struct packed {
    bank_t bank;
    addr_t addr;
  } col_word_t;

  localparam int unsigned ROW_WORD_W = $bits(row_word_t);
  localparam int unsigned COL_WORD_W = $bits(col_word_t);

  // Loader
  logic                                                 load_take;
  logic                                                 loading;
  slot_t                                                load_slot;
  logic                                                 commit;
  logic      [      15:0]                               span;
  logic                                                 par_wr;
  code_par_t                                            par;
  logic                                                 chan_wr;
  count_t                                               chan_count;
  chan_par_t                                            chan_par;
  logic                                                 colmap_wr;
  col_t                                                 colmap_wr_col;
  bank_t                                                colmap_wr_bank;
  addr_t                                                colmap_wr_addr;
  logic                                                 colmap_rd;
  col_t                                                 colmap_rd_col;
  logic                                                 row_wr;
  row_idx_t                                             row_wr_pos;
  row_t                                                 row_wr_row;
  col_t      [DC_MAX-1:0]                               row_wr_cols;

  logic      [  MODS-1:0]                               chan_mods;

  // Slot memories
  logic      [ SLOTS-1:0]                               slot_loading;
  logic      [ SLOTS-1:0]                               tab_hit;
  logic      [ SLOTS-1:0]                               pass_hit;
  row_word_t                                            row_rd_data    [SLOTS];
  col_word_t                                            col_rd_data    [SLOTS];

  // Read pipelines
  logic                                                 live_r;
  logic                                                 tab_req_r;
  row_idx_t                                             tab_pos_r;
  slot_t     [       1:0]                               tab_slot_r;
  logic                                                 hold_valid_r;
  slot_t                                                hold_slot_r;
  row_idx_t                                             hold_pos_r;
  logic                                                 hold_read;
  logic                                                 hold_free;
  logic                                                 pass_rd_r;
  slot_t                                                pass_slot_r;
  slot_t     [       1:0]                               col_slot_r;
  row_word_t                                            tab_word;
  row_word_t                                            pass_word;
  col_word_t                                            col_word;

  // Slot state
  logic      [ SLOTS-1:0]                               valid_r;
  code_par_t [ SLOTS-1:0]                               par_r;
  chan_par_t [ SLOTS-1:0][CHAN_PARS-1:1]                chan_r;
  logic      [ SLOTS-1:0][         15:0]                span_r;

  chan_par_t [ SLOTS-1:0][     MODS-1:1][CHAN_PARS-1:1] qam_r;

  irb_code_load u_load (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (i_now),
      .i_load_valid    (i_load_valid),
      .o_load_ready    (o_load_ready),
      .i_load_slot     (i_load_slot),
      .i_load_addr     (i_load_addr),
      .i_load_len      (i_load_len),
      .o_done_valid    (o_done_valid),
      .i_done_ready    (i_done_ready),
      .o_done_slot     (o_done_slot),
      .o_done_error    (o_done_error),
      .o_done_detail   (o_done_detail),
      .o_done_start_ts (o_done_start_ts),
      .o_done_stop_ts  (o_done_stop_ts),
      .o_commit        (commit),
      .o_span          (span),
      .o_rd_req_valid  (o_rd_req_valid),
      .i_rd_req_ready  (i_rd_req_ready),
      .o_rd_req        (o_rd_req),
      .i_rd_rsp_valid  (i_rd_rsp_valid),
      .o_rd_rsp_ready  (o_rd_rsp_ready),
      .i_rd_rsp        (i_rd_rsp),
      .o_loading       (loading),
      .o_slot          (load_slot),
      .o_par_wr        (par_wr),
      .o_par           (par),
      .o_chan_wr       (chan_wr),
      .o_chan_mods     (chan_mods),
      .o_chan_count    (chan_count),
      .o_chan_par      (chan_par),
      .o_colmap_wr     (colmap_wr),
      .o_colmap_wr_col (colmap_wr_col),
      .o_colmap_wr_bank(colmap_wr_bank),
      .o_colmap_wr_addr(colmap_wr_addr),
      .o_colmap_rd     (colmap_rd),
      .o_colmap_rd_col (colmap_rd_col),
      .i_colmap_bank   (col_rd_data[load_slot].bank),
      .i_colmap_addr   (col_rd_data[load_slot].addr),
      .o_row_wr        (row_wr),
      .o_row_wr_pos    (row_wr_pos),
      .o_row_wr_row    (row_wr_row),
      .o_row_wr_cols   (row_wr_cols)
  );

  assign load_take = i_load_valid && o_load_ready;

  // Read arbitration per slot, from registers only
  assign hold_read = hold_valid_r && !(tab_req_r && tab_slot_r[0] == hold_slot_r);
  assign hold_free = !hold_valid_r || hold_read;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic     row_rd_en;
    logic     row_wr_en;
    row_idx_t row_rd_addr;
    logic     col_rd_en;
    col_t     col_rd_addr;

    // The loader owns its slot's memories, so other reads of that slot are dropped. Loader writes
    // therefore never meet a read, and the row memory needs no write buffer.
    assign slot_loading[s] = loading && load_slot == slot_t'(s);
    assign tab_hit[s] = tab_req_r && tab_slot_r[0] == slot_t'(s);
    assign pass_hit[s] = hold_read && hold_slot_r == slot_t'(s);

    assign row_rd_en = (tab_hit[s] || pass_hit[s]) && !slot_loading[s];
    assign row_wr_en = row_wr && slot_loading[s];
    assign row_rd_addr = tab_hit[s] ? tab_pos_r : hold_pos_r;

    irb_ram_array #(
        .DEPTH(M_MAX),
        .WIDTH(ROW_WORD_W)
    ) u_rows (
        .i_clk    (i_clk),
        .i_en     (row_rd_en || row_wr_en),
        .i_we     (row_wr_en),
        .i_addr   (row_wr_en ? row_wr_pos : row_rd_addr),
        .i_wr_data({row_wr_row, row_wr_cols}),
        .o_rd_data(row_rd_data[s])
    );

    assign col_rd_en   = slot_loading[s] ? colmap_rd : i_col_req && i_col_slot == slot_t'(s);
    assign col_rd_addr = slot_loading[s] ? colmap_rd_col : i_col_col;

    irb_ram_sp #(
        .DEPTH(N_MAX),
        .WIDTH(COL_WORD_W)
    ) u_columns (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (col_rd_en),
        .i_rd_addr(col_rd_addr),
        .o_rd_data(col_rd_data[s]),
        .i_wr_en  (colmap_wr && slot_loading[s]),
        .i_wr_addr(colmap_wr_col),
        .i_wr_data({colmap_wr_bank, colmap_wr_addr})
    );
  end

  // Row reads. A request is registered here and reads the row memory in the next cycle, whose
  // output is the port, so the row still arrives two cycles after its request.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= 1'b0;
      tab_req_r    <= 1'b0;
      hold_valid_r <= 1'b0;
      pass_rd_r    <= 1'b0;
    end else begin
      live_r       <= 1'b1;
      tab_req_r    <= i_tab_req;
      hold_valid_r <= o_pass_ack || !hold_free;
      pass_rd_r    <= hold_read;
    end
  end

  always_ff @(posedge i_clk) begin
    tab_pos_r  <= i_tab_pos;
    tab_slot_r <= {tab_slot_r[0], i_tab_slot};
    col_slot_r <= {col_slot_r[0], i_col_slot};
    if (o_pass_ack) begin
      hold_slot_r <= i_pass_slot;
      hold_pos_r  <= i_pass_pos;
    end
    if (hold_read) pass_slot_r <= hold_slot_r;
  end

  // No ack in reset or in the first cycle after it, when the request input may be anything
  assign o_pass_ack = i_rst_n && live_r && i_pass_req && hold_free;

  assign tab_word = row_rd_data[tab_slot_r[1]];
  assign pass_word = row_rd_data[pass_slot_r];
  assign col_word = col_rd_data[col_slot_r[1]];

  assign o_tab_row = tab_word.row;
  assign o_tab_cols = tab_word.cols;
  assign o_pass_rvalid = i_rst_n && pass_rd_r;
  assign o_pass_row = pass_word.row;
  assign o_pass_cols = pass_word.cols;
  assign o_col_bank = col_word.bank;
  assign o_col_addr = col_word.addr;

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (load_take && i_load_slot == slot_t'(s)) valid_r[s] <= 1'b0;
        else if (commit && load_slot == slot_t'(s)) valid_r[s] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (par_wr) par_r[load_slot] <= par;
    if (chan_wr && chan_mods[MOD_BPSK]) chan_r[load_slot][chan_count] <= chan_par;
    for (int b = 1; b < MODS; b++) begin
      if (chan_wr && chan_mods[b]) qam_r[load_slot][b][chan_count] <= chan_par;
    end
    if (commit) span_r[load_slot] <= span;
  end

  assign o_slot_valid = i_rst_n ? valid_r : '0;
  assign o_slot_par   = par_r;
  assign o_slot_span  = span_r;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      o_slot_chan[s][0] = '0;
      o_slot_chan[s][CHAN_PARS-1:1] = chan_r[s];
      for (int b = 1; b < MODS; b++) begin
        o_slot_chan_qam[s][b][0] = '0;
        o_slot_chan_qam[s][b][CHAN_PARS-1:1] = qam_r[s][b];
      end
    end
  end

`ifndef SYNTHESIS
  a_tab_not_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tab_req |-> !slot_loading[i_tab_slot])
  else $error("irb_code: scheduler read of the slot being loaded");

  a_tab_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tab_req |-> 32'(i_tab_pos) < M_MAX);

  // The registered read of a request still finds its slot out of a load
  a_tab_read_not_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tab_req_r |-> !slot_loading[tab_slot_r[0]])
  else $error("irb_code: scheduler read of the slot being loaded");

  // No hold rule on the pass request here. irb_code_arb turns to the syndrome pass while an irb_enc
  // request waits, and it checks that each of its clients holds its own request.

  a_col_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_req |-> 32'(i_col_col) < N_MAX);

  a_load_slot_invalid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loading |-> !valid_r[load_slot]);

  a_commit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |=> !commit);

  // Every constant of every modulation is written during the load that makes its slot valid
  logic [SLOTS-1:0][MODS-1:0][CHAN_PARS-1:1] chan_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_written_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (load_take && i_load_slot == slot_t'(s)) chan_written_r[s] <= '0;
      end
      for (int b = 0; b < MODS; b++) begin
        if (chan_wr && chan_mods[b]) chan_written_r[load_slot][b][chan_count] <= 1'b1;
      end
    end
  end

  a_chan_write_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_wr |-> loading && chan_count != '0);

  for (genvar s = 0; s < SLOTS; s++) begin : g_chan_check
    a_chan_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[s] |-> chan_written_r[s] == '1)
    else $error("irb_code: slot %0d valid with a channel constant not written", s);

    // The 15-fold distance of every QAM modulation fits its 25 bits, as the PARAMS rule promises
    for (genvar b = 1; b < MODS; b++) begin : g_mod
      a_qam_dmax_fits :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          valid_r[s] |-> qam_r[s][b][1].dmax != '0 &&
          32'(qam_r[s][b][CHAN_PARS-1].dmax) == COUNT_MAX * COUNT_MAX * 32'(qam_r[s][b][1].dmax));
    end
  end
`endif

endmodule
