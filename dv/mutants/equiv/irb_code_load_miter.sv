// irb_code_load against a mutant that changes the reset value of one parse register.
// Both copies take the same inputs from the same power-up state, and their edge unit, span unit
// and divider are cut points whose outputs are free but the same in both copies, which holds as
// long as their inputs are the same (asserted below). Every register of the two copies must stay
// equal, except the mutated one outside the state that reads it, so that k-induction closes.
module irb_code_load_miter
  import irb_pkg::*;
  import irb_dma_pkg::*;
#(
    // The mutated register: 0 has_prev_r, 1 used_r, 2 col_idx_r
    parameter int unsigned MUTATED = 0,
    // Zero, for the control run, checks the outputs alone and assumes the other registers equal,
    // which only narrows the search for a difference and keeps it short
    parameter bit STATE_RULES = 1'b1
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input ts_t                 i_now,
    input logic                i_load_valid,
    input slot_t               i_load_slot,
    input logic         [31:0] i_load_addr,
    input logic         [31:0] i_load_len,
    input logic                i_done_ready,
    input logic                i_rd_req_ready,
    input logic                i_rd_rsp_valid,
    input dma_rd_beat_t        i_rd_rsp,
    input bank_t               i_colmap_bank,
    input addr_t               i_colmap_addr
);

  localparam int unsigned HAS_PREV = 0;
  localparam int unsigned USED = 1;
  localparam int unsigned COL_IDX = 2;

  // Parse states, from the original's own state type
  localparam BODY_REQ = u_orig.LD_BODY_REQ;
  localparam COLS = u_orig.LD_COLS;
  localparam ROW_EDGE = u_orig.LD_ROW_EDGE;

  // Outputs of one copy, in port order
  typedef struct packed {
    logic load_ready;
    logic done_valid;
    slot_t done_slot;
    logic [7:0] done_error;
    logic [7:0] done_detail;
    ts_t done_start_ts;
    ts_t done_stop_ts;
    logic commit;
    logic [15:0] span;
    logic rd_req_valid;
    dma_req_t rd_req;
    logic rd_rsp_ready;
    logic loading;
    slot_t slot;
    logic par_wr;
    code_par_t par;
    logic chan_wr;
    logic [MODS-1:0] chan_mods;
    count_t chan_count;
    chan_par_t chan_par;
    logic colmap_wr;
    col_t colmap_wr_col;
    bank_t colmap_wr_bank;
    addr_t colmap_wr_addr;
    logic colmap_rd;
    col_t colmap_rd_col;
    logic row_wr;
    row_idx_t row_wr_pos;
    row_t row_wr_row;
    col_t [DC_MAX-1:0] row_wr_cols;
  } outputs_t;

  outputs_t orig;
  outputs_t mutant;

  irb_code_load u_orig (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (i_now),
      .i_load_valid    (i_load_valid),
      .o_load_ready    (orig.load_ready),
      .i_load_slot     (i_load_slot),
      .i_load_addr     (i_load_addr),
      .i_load_len      (i_load_len),
      .o_done_valid    (orig.done_valid),
      .i_done_ready    (i_done_ready),
      .o_done_slot     (orig.done_slot),
      .o_done_error    (orig.done_error),
      .o_done_detail   (orig.done_detail),
      .o_done_start_ts (orig.done_start_ts),
      .o_done_stop_ts  (orig.done_stop_ts),
      .o_commit        (orig.commit),
      .o_span          (orig.span),
      .o_rd_req_valid  (orig.rd_req_valid),
      .i_rd_req_ready  (i_rd_req_ready),
      .o_rd_req        (orig.rd_req),
      .i_rd_rsp_valid  (i_rd_rsp_valid),
      .o_rd_rsp_ready  (orig.rd_rsp_ready),
      .i_rd_rsp        (i_rd_rsp),
      .o_loading       (orig.loading),
      .o_slot          (orig.slot),
      .o_par_wr        (orig.par_wr),
      .o_par           (orig.par),
      .o_chan_wr       (orig.chan_wr),
      .o_chan_mods     (orig.chan_mods),
      .o_chan_count    (orig.chan_count),
      .o_chan_par      (orig.chan_par),
      .o_colmap_wr     (orig.colmap_wr),
      .o_colmap_wr_col (orig.colmap_wr_col),
      .o_colmap_wr_bank(orig.colmap_wr_bank),
      .o_colmap_wr_addr(orig.colmap_wr_addr),
      .o_colmap_rd     (orig.colmap_rd),
      .o_colmap_rd_col (orig.colmap_rd_col),
      .i_colmap_bank   (i_colmap_bank),
      .i_colmap_addr   (i_colmap_addr),
      .o_row_wr        (orig.row_wr),
      .o_row_wr_pos    (orig.row_wr_pos),
      .o_row_wr_row    (orig.row_wr_row),
      .o_row_wr_cols   (orig.row_wr_cols)
  );

  irb_code_load_mutant u_mutant (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (i_now),
      .i_load_valid    (i_load_valid),
      .o_load_ready    (mutant.load_ready),
      .i_load_slot     (i_load_slot),
      .i_load_addr     (i_load_addr),
      .i_load_len      (i_load_len),
      .o_done_valid    (mutant.done_valid),
      .i_done_ready    (i_done_ready),
      .o_done_slot     (mutant.done_slot),
      .o_done_error    (mutant.done_error),
      .o_done_detail   (mutant.done_detail),
      .o_done_start_ts (mutant.done_start_ts),
      .o_done_stop_ts  (mutant.done_stop_ts),
      .o_commit        (mutant.commit),
      .o_span          (mutant.span),
      .o_rd_req_valid  (mutant.rd_req_valid),
      .i_rd_req_ready  (i_rd_req_ready),
      .o_rd_req        (mutant.rd_req),
      .i_rd_rsp_valid  (i_rd_rsp_valid),
      .o_rd_rsp_ready  (mutant.rd_rsp_ready),
      .i_rd_rsp        (i_rd_rsp),
      .o_loading       (mutant.loading),
      .o_slot          (mutant.slot),
      .o_par_wr        (mutant.par_wr),
      .o_par           (mutant.par),
      .o_chan_wr       (mutant.chan_wr),
      .o_chan_mods     (mutant.chan_mods),
      .o_chan_count    (mutant.chan_count),
      .o_chan_par      (mutant.chan_par),
      .o_colmap_wr     (mutant.colmap_wr),
      .o_colmap_wr_col (mutant.colmap_wr_col),
      .o_colmap_wr_bank(mutant.colmap_wr_bank),
      .o_colmap_wr_addr(mutant.colmap_wr_addr),
      .o_colmap_rd     (mutant.colmap_rd),
      .o_colmap_rd_col (mutant.colmap_rd_col),
      .i_colmap_bank   (i_colmap_bank),
      .i_colmap_addr   (i_colmap_addr),
      .o_row_wr        (mutant.row_wr),
      .o_row_wr_pos    (mutant.row_wr_pos),
      .o_row_wr_row    (mutant.row_wr_row),
      .o_row_wr_cols   (mutant.row_wr_cols)
  );

  // Outputs as irb_code reads them
  logic outputs_same;

  // irb_code takes o_colmap_wr_col only as the column RAM's write address, which irb_ram_sp
  // reads only with its write enable, o_colmap_wr
  always_comb begin
    outputs_same = orig.colmap_wr == mutant.colmap_wr;
    if (orig.colmap_wr) outputs_same &= orig.colmap_wr_col == mutant.colmap_wr_col;
    outputs_same &= (orig.load_ready == mutant.load_ready);
    outputs_same &= (orig.done_valid == mutant.done_valid);
    outputs_same &= (orig.done_slot == mutant.done_slot);
    outputs_same &= (orig.done_error == mutant.done_error);
    outputs_same &= (orig.done_detail == mutant.done_detail);
    outputs_same &= (orig.done_start_ts == mutant.done_start_ts);
    outputs_same &= (orig.done_stop_ts == mutant.done_stop_ts);
    outputs_same &= (orig.commit == mutant.commit);
    outputs_same &= (orig.span == mutant.span);
    outputs_same &= (orig.rd_req_valid == mutant.rd_req_valid);
    outputs_same &= (orig.rd_req == mutant.rd_req);
    outputs_same &= (orig.rd_rsp_ready == mutant.rd_rsp_ready);
    outputs_same &= (orig.loading == mutant.loading);
    outputs_same &= (orig.slot == mutant.slot);
    outputs_same &= (orig.par_wr == mutant.par_wr);
    outputs_same &= (orig.par == mutant.par);
    outputs_same &= (orig.chan_wr == mutant.chan_wr);
    outputs_same &= (orig.chan_mods == mutant.chan_mods);
    outputs_same &= (orig.chan_count == mutant.chan_count);
    outputs_same &= (orig.chan_par == mutant.chan_par);
    outputs_same &= (orig.colmap_wr_bank == mutant.colmap_wr_bank);
    outputs_same &= (orig.colmap_wr_addr == mutant.colmap_wr_addr);
    outputs_same &= (orig.colmap_rd == mutant.colmap_rd);
    outputs_same &= (orig.colmap_rd_col == mutant.colmap_rd_col);
    outputs_same &= (orig.row_wr == mutant.row_wr);
    outputs_same &= (orig.row_wr_pos == mutant.row_wr_pos);
    outputs_same &= (orig.row_wr_row == mutant.row_wr_row);
    outputs_same &= (orig.row_wr_cols == mutant.row_wr_cols);
  end

  // Registers of the two copies, the mutated one apart
  logic registers_same;
  logic mutated_same;
  logic mutated_read;

  always_comb begin
    registers_same = u_orig.state_r == u_mutant.state_r;
    registers_same &= (u_orig.slot_r == u_mutant.slot_r);
    registers_same &= (u_orig.addr_r == u_mutant.addr_r);
    registers_same &= (u_orig.len_r == u_mutant.len_r);
    registers_same &= (u_orig.start_ts_r == u_mutant.start_ts_r);
    registers_same &= (u_orig.stop_ts_r == u_mutant.stop_ts_r);
    registers_same &= (u_orig.load_ready_r == u_mutant.load_ready_r);
    registers_same &= (u_orig.read_err_r == u_mutant.read_err_r);
    registers_same &= (u_orig.table_err_r == u_mutant.table_err_r);
    registers_same &= (u_orig.sub_r == u_mutant.sub_r);
    registers_same &= (u_orig.hdr_r == u_mutant.hdr_r);
    registers_same &= (u_orig.hdr_beat_r == u_mutant.hdr_beat_r);
    registers_same &= (u_orig.stream_done_r == u_mutant.stream_done_r);
    registers_same &= (u_orig.beat_r == u_mutant.beat_r);
    registers_same &= (u_orig.beat_valid_r == u_mutant.beat_valid_r);
    registers_same &= (u_orig.beat_last_r == u_mutant.beat_last_r);
    registers_same &= (u_orig.word_sel_r == u_mutant.word_sel_r);
    registers_same &= (u_orig.word_valid_r == u_mutant.word_valid_r);
    registers_same &= (u_orig.word_r == u_mutant.word_r);
    registers_same &= (u_orig.word_beat_last_r == u_mutant.word_beat_last_r);
    registers_same &= (u_orig.word_last_r == u_mutant.word_last_r);
    registers_same &= (u_orig.rec_count_r == u_mutant.rec_count_r);
    registers_same &= (u_orig.rec_row_r == u_mutant.rec_row_r);
    registers_same &= (u_orig.rec_dc_r == u_mutant.rec_dc_r);
    registers_same &= (u_orig.lane_r == u_mutant.lane_r);
    registers_same &= (u_orig.par_col_r == u_mutant.par_col_r);
    registers_same &= (u_orig.has_par_r == u_mutant.has_par_r);
    registers_same &= (u_orig.rec_cols_r == u_mutant.rec_cols_r);
    registers_same &= (u_orig.seen_r == u_mutant.seen_r);
    if (MUTATED != HAS_PREV) registers_same &= (u_orig.has_prev_r == u_mutant.has_prev_r);
    if (MUTATED != USED) registers_same &= (u_orig.used_r == u_mutant.used_r);
    if (MUTATED != COL_IDX) registers_same &= (u_orig.col_idx_r == u_mutant.col_idx_r);

    // Only edge words read has_prev_r, and only column words read used_r and col_idx_r
    case (MUTATED)
      HAS_PREV: begin
        mutated_same = u_orig.has_prev_r == u_mutant.has_prev_r;
        mutated_read = u_orig.state_r == ROW_EDGE;
      end
      USED: begin
        mutated_same = u_orig.used_r == u_mutant.used_r;
        mutated_read = u_orig.state_r == COLS;
      end
      default: begin
        mutated_same = u_orig.col_idx_r == u_mutant.col_idx_r;
        mutated_read = u_orig.state_r == COLS;
      end
    endcase
  end

  // A row header word indexes seen_r with its row below M, which must be in range for the read to
  // be defined, and the header check before LD_BODY_REQ keeps M within M_MAX
  logic header_passed;

  assign header_passed = u_orig.hdr_m != '0 && 32'(u_orig.hdr_m) <= M_MAX;

  // Inputs of the cut units, which must match for their outputs to match
  logic units_in_same;

  always_comb begin
    units_in_same = u_orig.u_edge.i_clear == u_mutant.u_edge.i_clear;
    units_in_same &= (u_orig.u_edge.i_field == u_mutant.u_edge.i_field);
    units_in_same &= (u_orig.u_edge.i_dv_max == u_mutant.u_edge.i_dv_max);
    units_in_same &= (u_orig.u_edge.i_push == u_mutant.u_edge.i_push);
    units_in_same &= (u_orig.u_edge.i_first == u_mutant.u_edge.i_first);
    units_in_same &= (u_orig.u_edge.i_last == u_mutant.u_edge.i_last);
    units_in_same &= (u_orig.u_edge.i_lane == u_mutant.u_edge.i_lane);
    units_in_same &= (u_orig.u_edge.i_col == u_mutant.u_edge.i_col);
    units_in_same &= (u_orig.u_edge.i_h == u_mutant.u_edge.i_h);
    units_in_same &= (u_orig.u_edge.i_hinv == u_mutant.u_edge.i_hinv);
    units_in_same &= (u_orig.u_edge.i_row == u_mutant.u_edge.i_row);
    units_in_same &= (u_orig.u_edge.i_dc == u_mutant.u_edge.i_dc);
    units_in_same &= (u_orig.u_span.i_clear == u_mutant.u_span.i_clear);
    units_in_same &= (u_orig.u_span.i_field == u_mutant.u_span.i_field);
    units_in_same &= (u_orig.u_span.i_dc_max == u_mutant.u_span.i_dc_max);
    units_in_same &= (u_orig.u_span.i_edge == u_mutant.u_span.i_edge);
    units_in_same &= (u_orig.u_span.i_edge_col == u_mutant.u_span.i_edge_col);
    units_in_same &= (u_orig.u_span.i_edge_pos == u_mutant.u_span.i_edge_pos);
    units_in_same &= (u_orig.u_span.i_edge_last == u_mutant.u_span.i_edge_last);
    units_in_same &= (u_orig.u_span.i_col_new == u_mutant.u_span.i_col_new);
    units_in_same &= (u_orig.u_recip_div.i_start == u_mutant.u_recip_div.i_start);
    units_in_same &= (u_orig.u_recip_div.i_p == u_mutant.u_recip_div.i_p);
    units_in_same &= (u_orig.u_recip_div.i_dmax == u_mutant.u_recip_div.i_dmax);
  end

  // The initial value is for the solver only
  logic power_up_r = 1'b1;

  always_ff @(posedge i_clk) power_up_r <= 1'b0;

  // Same power-up state, reset first, and the same outputs of the cut units
  always_comb begin
    if (power_up_r) assume (!i_rst_n && registers_same && mutated_same);
    assume (u_orig.u_edge.o_col_new == u_mutant.u_edge.o_col_new);
    assume (u_orig.u_edge.o_col_weight_bad == u_mutant.u_edge.o_col_weight_bad);
    assume (u_orig.u_edge.o_inverse_bad == u_mutant.u_edge.o_inverse_bad);
    assume (u_orig.u_edge.o_row_bank_bad == u_mutant.u_edge.o_row_bank_bad);
    assume (u_orig.u_edge.o_busy == u_mutant.u_edge.o_busy);
    assume (u_orig.u_edge.o_row_wr == u_mutant.u_edge.o_row_wr);
    assume (u_orig.u_edge.o_row_wr_pos == u_mutant.u_edge.o_row_wr_pos);
    assume (u_orig.u_edge.o_row_wr_row == u_mutant.u_edge.o_row_wr_row);
    assume (u_orig.u_edge.o_row_wr_cols == u_mutant.u_edge.o_row_wr_cols);
    assume (u_orig.u_span.o_busy == u_mutant.u_span.o_busy);
    assume (u_orig.u_span.o_span == u_mutant.u_span.o_span);
    assume (u_orig.u_recip_div.o_busy == u_mutant.u_recip_div.o_busy);
    assume (u_orig.u_recip_div.o_wr == u_mutant.u_recip_div.o_wr);
    assume (u_orig.u_recip_div.o_wr_mods == u_mutant.u_recip_div.o_wr_mods);
    assume (u_orig.u_recip_div.o_wr_count == u_mutant.u_recip_div.o_wr_count);
    assume (u_orig.u_recip_div.o_wr_par == u_mutant.u_recip_div.o_wr_par);
  end

  always_comb begin
    assert (outputs_same);
    if (!STATE_RULES) assume (registers_same);
    if (STATE_RULES) begin
      assert (units_in_same);
      assert (registers_same);
      assert (mutated_same || !mutated_read);
      if (!power_up_r && (u_orig.body_run || u_orig.state_r == BODY_REQ)) assert (header_passed);
    end
  end

endmodule
