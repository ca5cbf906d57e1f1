// Code table loader: image parse and validation for one slot at a time
// We read the eight header words first and check them in sub-code order, and only a header
// that passes makes us read the rest of the image. The body is parsed one word per cycle:
// column words fill the slot's column map, and each edge word of a row record looks up its
// column's bank and address, multiplies h by h^-1 and lands in a row accumulator that is
// written to the slot's row memory when the record ends. The reciprocal divider and the
// first-iteration span run beside it.
module irb_code_load
  import irb_pkg::*;
  import irb_host_pkg::ERR_NONE;
  import irb_host_pkg::ERR_READ;
  import irb_host_pkg::ERR_TABLE;
  import irb_dma_pkg::*;
#(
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
    output logic         o_done_valid,
    input  logic         i_done_ready,
    output slot_t        o_done_slot,
    output logic  [ 7:0] o_done_error,
    output logic  [ 7:0] o_done_detail,
    output ts_t          o_done_start_ts,
    output ts_t          o_done_stop_ts,
    output logic         o_commit,
    output logic  [15:0] o_span,

    // Image read requests and beats
    output logic         o_rd_req_valid,
    input  logic         i_rd_req_ready,
    output dma_req_t     o_rd_req,
    input  logic         i_rd_rsp_valid,
    output logic         o_rd_rsp_ready,
    input  dma_rd_beat_t i_rd_rsp,

    // Slot being written
    output logic  o_loading,
    output slot_t o_slot,

    // Header and channel parameters
    output logic                 o_par_wr,
    output code_par_t            o_par,
    output logic                 o_chan_wr,
    output logic      [MODS-1:0] o_chan_mods,
    output count_t               o_chan_count,
    output chan_par_t            o_chan_par,

    // Column map of the slot
    output logic  o_colmap_wr,
    output col_t  o_colmap_wr_col,
    output bank_t o_colmap_wr_bank,
    output addr_t o_colmap_wr_addr,
    output logic  o_colmap_rd,
    output col_t  o_colmap_rd_col,
    input  bank_t i_colmap_bank,
    input  addr_t i_colmap_addr,

    // Row records of the slot
    output logic                  o_row_wr,
    output row_idx_t              o_row_wr_pos,
    output row_t                  o_row_wr_row,
    output col_t     [DC_MAX-1:0] o_row_wr_cols
);

  // Limits that irb_pkg does not re-export
  import irb_cfg_pkg::DV_MAX;
  import irb_cfg_pkg::E_MAX;

  localparam int unsigned WORD_W = 32;
  localparam int unsigned BEAT_WORDS = DMA_DATA_W / WORD_W;
  localparam int unsigned HDR_WORDS = 8;
  localparam int unsigned HDR_BYTES = HDR_WORDS * WORD_W / 8;
  localparam int unsigned HDR_USED = 7;
  localparam int unsigned CAPACITY = HDR_WORDS + N_MAX + M_MAX + E_MAX;
  localparam int unsigned BANKS = DC_MAX;
  localparam int unsigned SLOTS_USED = BANKS * BANK_DEPTH;
  localparam int unsigned USED_W = $clog2(SLOTS_USED);
  localparam int unsigned WEIGHT_W = $clog2(DV_MAX + 2);
  localparam int unsigned P_MAX_GF64 = $clog2(VMAX_GF64 + 1);
  localparam int unsigned P_MAX_GF256 = $clog2(VMAX_GF256 + 1);
  localparam int unsigned SCALE_MAX = 1 << SCALE_FRAC;
  localparam logic [WORD_W-1:0] MAGIC = 32'h3142_5249;
  localparam logic [7:0] READ_DETAIL_IMAGE = 8'h02;

  // Largest dmax whose 15-fold distance still fits DIST_W bits
  localparam int unsigned DMAX_LIMIT = (1 << DIST_W) / (COUNT_MAX * COUNT_MAX * CHAN_AMP * CHAN_AMP);

  // recip_1 = floor((2^p - 1) 2^RECIP_FRAC / (dmax A^2)) fits RECIP_W bits exactly when
  // 2^p - 1 < dmax 2^DMAX_SHIFT
  localparam int unsigned DMAX_SHIFT = RECIP_W + 2 * $clog2(CHAN_AMP) - RECIP_FRAC;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [15:0] half_t;
  typedef logic [LANE_W-1:0] lane_t;

  typedef enum logic [3:0] {
    LD_IDLE,
    LD_HDR_REQ,
    LD_HDR,
    LD_HDR_CHECK,
    LD_BODY_REQ,
    LD_COLS,
    LD_ROW_HEAD,
    LD_ROW_EDGE,
    LD_PAD,
    LD_DRAIN,
    LD_FINISH,
    LD_DONE
  } state_e;

  typedef enum logic [7:0] {
    TAB_OK         = 8'h00,
    TAB_MAGIC      = 8'h01,
    TAB_WORD_COUNT = 8'h02,
    TAB_FIELD      = 8'h03,
    TAB_N_RANGE    = 8'h04,
    TAB_M_RANGE    = 8'h05,
    TAB_K_VALUE    = 8'h06,
    TAB_DC_MAX     = 8'h07,
    TAB_DV_MAX     = 8'h08,
    TAB_PARAMS     = 8'h09,
    TAB_ROW_WEIGHT = 8'h10,
    TAB_COLUMN     = 8'h11,
    TAB_COL_WEIGHT = 8'h12,
    TAB_BANK       = 8'h13,
    TAB_ADDRESS    = 8'h14,
    TAB_BANK_ADDR  = 8'h15,
    TAB_ROW_BANK   = 8'h16,
    TAB_ROW_ORDER  = 8'h17,
    TAB_STAIRCASE  = 8'h18,
    TAB_INVERSE    = 8'h19,
    TAB_LENGTH     = 8'h1A
  } sub_e;

  state_e state_r;
  state_e state_nxt;

  // Job
  slot_t slot_r;
  logic [BYTES_W-1:0] addr_r;
  logic [BYTES_W-1:0] len_r;
  ts_t start_ts_r;
  ts_t stop_ts_r;

  logic load_ready_r;
  logic load_take;

  // Result
  logic read_err_r;
  logic table_err_r;
  sub_e sub_r;
  logic fail;
  sub_e fail_sub;
  logic records_end;
  logic length_bad;

  // Header
  word_t [HDR_USED-1:0] hdr_r;
  logic hdr_beat_r;
  sub_e hdr_sub;
  code_par_t par;
  half_t hdr_n;
  half_t hdr_k;
  half_t hdr_m;
  logic [3:0] hdr_p;
  logic [7:0] hdr_dmax;
  logic [MODS-1:0][DMAX_W-1:0] mod_dmax;
  logic [MODS-1:0] mod_dmax_bad;
  logic [3:0] hdr_dc_max;
  logic [3:0] hdr_dv_max;
  logic [7:0] hdr_offset;
  logic [5:0] hdr_scale;
  half_t hdr_words;
  logic hdr_gf256;

  // Beat and word front end
  logic img_take;
  logic stream_done_r;
  logic [DMA_DATA_W-1:0] beat_r;
  logic beat_valid_r;
  logic beat_last_r;
  logic [1:0] word_sel_r;
  logic body_run;
  logic word_step;
  logic word_valid_r;
  word_t word_r;
  logic word_beat_last_r;
  logic word_last_r;

  // Parse state
  logic [COL_W:0] col_idx_r;
  logic [ROW_W:0] rec_count_r;
  row_idx_t rec_row_r;
  dc_t rec_dc_r;
  dc_t lane_r;
  half_t par_col_r;
  logic has_par_r;
  logic has_prev_r;
  col_t [DC_MAX-1:0] rec_cols_r;
  logic [SLOTS_USED-1:0] used_r;
  logic [M_MAX-1:0] seen_r;

  // Word fields
  bank_t word_bank;
  addr_t word_addr;
  half_t word_row;
  logic [3:0] word_dc;
  half_t word_col;
  logic [7:0] word_h;
  logic [7:0] word_hinv;
  logic [7:0] field_q_mask;
  logic [USED_W-1:0] used_index;

  // Checks on the current word
  logic col_bank_bad;
  logic col_addr_bad;
  logic col_pair_used;
  logic head_order_bad;
  logic head_weight_bad;
  logic edge_range_bad;
  logic edge_repeat;
  logic edge_parity;
  logic edge_is_par;
  logic edge_is_prev;
  logic edge_stair_bad;
  logic edge_coef_bad;
  logic edge_last;
  logic rec_stair_bad;
  logic word_fail;
  sub_e word_sub;

  // Edge pipeline and span
  logic edge_push;
  logic col_new;
  logic e1_fail;
  logic e2_inverse_bad;
  logic e2_bank_bad;
  logic edge_busy;
  logic span_busy;

  // Divider
  logic div_start;
  logic div_busy;

  // Header fields and rules

  assign hdr_gf256 = hdr_r[1][0];
  assign hdr_p = hdr_r[1][11:8];
  assign hdr_dmax = hdr_r[1][23:16];
  assign hdr_n = hdr_r[2][15:0];
  assign hdr_k = hdr_r[2][31:16];
  assign hdr_m = hdr_r[3][15:0];
  assign hdr_dc_max = hdr_r[3][19:16];
  assign hdr_dv_max = hdr_r[3][23:20];
  assign hdr_offset = hdr_r[4][7:0];
  assign hdr_scale = hdr_r[4][13:8];
  assign hdr_words = hdr_r[5][15:0];

  // dmax of each modulation, where a QAM dmax of 0 takes BPSK's
  assign mod_dmax[MOD_BPSK] = hdr_dmax;
  assign mod_dmax[MOD_QAM16] = (hdr_r[6][7:0] == '0) ? hdr_dmax : hdr_r[6][7:0];
  assign mod_dmax[MOD_QAM64] = (hdr_r[6][15:8] == '0) ? hdr_dmax : hdr_r[6][15:8];

  always_comb begin
    for (int b = 0; b < MODS; b++) begin
      mod_dmax_bad[b] = mod_dmax[b] == '0 || 32'(mod_dmax[b]) > DMAX_LIMIT ||
          (32'(1) << hdr_p) - 1 >= 32'(mod_dmax[b]) << DMAX_SHIFT;
    end
  end

  always_comb begin
    int unsigned p_max;
    p_max   = hdr_gf256 ? P_MAX_GF256 : P_MAX_GF64;
    hdr_sub = TAB_OK;
    if (hdr_r[0] != MAGIC) hdr_sub = TAB_MAGIC;
    else if (len_r < BYTES_W'(HDR_BYTES) || len_r[3:0] != '0 ||
             len_r[BYTES_W-1:2] != (BYTES_W - 2)'(hdr_words) || 32'(hdr_words) > CAPACITY)
      hdr_sub = TAB_WORD_COUNT;
    else if (hdr_gf256 && !GF256_EN) hdr_sub = TAB_FIELD;
    else if (hdr_n < 16'd2 || 32'(hdr_n) > N_MAX) hdr_sub = TAB_N_RANGE;
    else if (hdr_m == '0 || 32'(hdr_m) > M_MAX || 17'(hdr_m) << 1 > 17'(hdr_n))
      hdr_sub = TAB_M_RANGE;
    else if (hdr_k != hdr_n - hdr_m) hdr_sub = TAB_K_VALUE;
    else if (32'(hdr_dc_max) < DC_MIN || 32'(hdr_dc_max) > DC_MAX) hdr_sub = TAB_DC_MAX;
    else if (hdr_dv_max == '0 || 32'(hdr_dv_max) > DV_MAX) hdr_sub = TAB_DV_MAX;
    else if (hdr_p == '0 || 32'(hdr_p) > p_max || mod_dmax_bad != '0 || 32'(hdr_scale) > SCALE_MAX)
      hdr_sub = TAB_PARAMS;
  end

  always_comb begin
    par.field = hdr_gf256 ? FIELD_GF256 : FIELD_GF64;
    par.n = (COL_W + 1)'(hdr_n);
    par.k = (COL_W + 1)'(hdr_k);
    par.m = (ROW_W + 1)'(hdr_m);
    par.dc_max = dc_t'(hdr_dc_max);
    par.offset = offset_t'(hdr_offset);
    par.scale = scale_t'(hdr_scale);
  end

  // Beat and word front end

  // The header beats go straight into the header words. Body beats wait in the beat
  // register and leave one word per cycle, and after a failure we take every beat.
  assign body_run  = state_r inside {LD_COLS, LD_ROW_HEAD, LD_ROW_EDGE, LD_PAD};
  assign word_step = body_run && beat_valid_r;

  always_comb begin
    o_rd_rsp_ready = 1'b0;
    if (i_rst_n && !stream_done_r) begin
      case (state_r)
        LD_HDR, LD_DRAIN: o_rd_rsp_ready = 1'b1;
        LD_COLS, LD_ROW_HEAD, LD_ROW_EDGE, LD_PAD:
        o_rd_rsp_ready = !beat_valid_r || word_sel_r == 2'(BEAT_WORDS - 1);
        default: o_rd_rsp_ready = 1'b0;
      endcase
    end
  end

  assign img_take = i_rd_rsp_valid && o_rd_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_done_r <= 1'b0;
      beat_valid_r  <= 1'b0;
      word_sel_r    <= '0;
      word_valid_r  <= 1'b0;
      hdr_beat_r    <= 1'b0;
    end else begin
      if (state_r == LD_HDR_REQ || state_r == LD_BODY_REQ) begin
        stream_done_r <= 1'b0;
        beat_valid_r  <= 1'b0;
        word_sel_r    <= '0;
        hdr_beat_r    <= 1'b0;
      end else begin
        if (img_take && i_rd_rsp.last) stream_done_r <= 1'b1;
        if (state_r == LD_HDR && img_take) hdr_beat_r <= 1'b1;
        if (body_run && img_take) begin
          beat_valid_r <= 1'b1;
        end else if (word_step && word_sel_r == 2'(BEAT_WORDS - 1)) begin
          beat_valid_r <= 1'b0;
        end
        if (word_step) word_sel_r <= word_sel_r + 1'b1;
      end
      word_valid_r <= word_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (body_run && img_take) begin
      beat_r      <= i_rd_rsp.data;
      beat_last_r <= i_rd_rsp.last;
    end
    if (word_step) begin
      word_r           <= beat_r[word_sel_r*WORD_W+:WORD_W];
      word_beat_last_r <= beat_last_r;
      word_last_r      <= beat_last_r && word_sel_r == 2'(BEAT_WORDS - 1);
    end
    if (state_r == LD_HDR && img_take) begin
      if (!hdr_beat_r) hdr_r[BEAT_WORDS-1:0] <= i_rd_rsp.data;
      else hdr_r[HDR_USED-1:BEAT_WORDS] <= i_rd_rsp.data[(HDR_USED-BEAT_WORDS)*WORD_W-1:0];
    end
  end

  // Word checks

  assign word_bank = bank_t'(word_r[7:0]);
  assign word_addr = addr_t'(word_r[15:8]);
  assign word_row = word_r[15:0];
  assign word_dc = word_r[19:16];
  assign word_col = word_r[15:0];
  assign word_h = word_r[23:16];
  assign word_hinv = word_r[31:24];
  assign field_q_mask = hdr_gf256 ? 8'h00 : 8'hC0;
  assign used_index = USED_W'(32'(word_bank) * BANK_DEPTH + 32'(word_addr));

  // Column words
  assign col_bank_bad = 32'(word_r[7:0]) >= BANKS;
  assign col_addr_bad = 32'(word_r[15:8]) >= BANK_DEPTH;
  assign col_pair_used = used_r[used_index];

  // Row header words
  assign head_order_bad = word_row >= hdr_m || seen_r[row_idx_t'(word_row)];
  assign head_weight_bad = 32'(word_dc) < DC_MIN || word_dc > hdr_dc_max;

  // Edge words
  assign edge_last = lane_r == rec_dc_r - 1'b1;
  assign edge_range_bad = word_col >= hdr_n;
  assign edge_parity = word_col >= hdr_k;
  assign edge_is_par = word_col == par_col_r;
  assign edge_is_prev = rec_row_r != '0 && word_col == par_col_r - 1'b1;
  assign edge_stair_bad = edge_parity && !edge_is_par && !edge_is_prev;
  assign edge_coef_bad = word_h == '0 || (word_h & field_q_mask) != '0 ||
      (word_hinv & field_q_mask) != '0;
  assign rec_stair_bad = edge_last && (!(has_par_r || edge_is_par) ||
                                       (rec_row_r != '0 && !(has_prev_r || edge_is_prev)));

  always_comb begin
    edge_repeat = 1'b0;
    for (int l = 0; l < DC_MAX - 1; l++) begin
      if (dc_t'(l) < lane_r && rec_cols_r[l] == col_t'(word_col)) edge_repeat = 1'b1;
    end
  end

  always_comb begin
    word_fail = 1'b0;
    word_sub  = TAB_OK;
    if (word_valid_r) begin
      case (state_r)
        LD_COLS: begin
          word_fail = col_bank_bad || col_addr_bad || col_pair_used;
          if (col_bank_bad) word_sub = TAB_BANK;
          else if (col_addr_bad) word_sub = TAB_ADDRESS;
          else word_sub = TAB_BANK_ADDR;
        end
        LD_ROW_HEAD: begin
          word_fail = head_order_bad || head_weight_bad;
          word_sub  = head_weight_bad ? TAB_ROW_WEIGHT : TAB_ROW_ORDER;
        end
        LD_ROW_EDGE: begin
          word_fail = edge_range_bad || edge_repeat || edge_stair_bad || rec_stair_bad ||
              edge_coef_bad;
          if (edge_range_bad || edge_repeat) word_sub = TAB_COLUMN;
          else if (edge_coef_bad) word_sub = TAB_INVERSE;
          else word_sub = TAB_STAIRCASE;
        end
        default: word_fail = 1'b0;
      endcase
    end
  end

  // Control

  // The oldest failing word wins when several stages fail in one cycle
  always_comb begin
    fail = 1'b1;
    fail_sub = TAB_OK;
    if (e2_inverse_bad) fail_sub = TAB_INVERSE;
    else if (e2_bank_bad) fail_sub = TAB_ROW_BANK;
    else if (e1_fail) fail_sub = TAB_COL_WEIGHT;
    else if (word_fail) fail_sub = word_sub;
    else if (length_bad) fail_sub = TAB_LENGTH;
    else fail = 1'b0;
  end

  // The records must end in the last beat of the image
  assign records_end = state_r == LD_ROW_EDGE && edge_last && rec_count_r == hdr_m[ROW_W:0] - 1'b1;
  assign length_bad = word_valid_r && body_run &&
      (records_end ? !word_beat_last_r : (word_last_r && state_r != LD_PAD));

  assign edge_push = word_valid_r && state_r == LD_ROW_EDGE && !word_fail;

  always_comb begin
    state_nxt = state_r;
    div_start = 1'b0;
    case (state_r)
      LD_IDLE: begin
        if (load_take) state_nxt = (i_load_len < BYTES_W'(4)) ? LD_DONE : LD_HDR_REQ;
      end
      LD_HDR_REQ: if (i_rd_req_ready) state_nxt = LD_HDR;
      LD_HDR: if (img_take && i_rd_rsp.last) state_nxt = LD_HDR_CHECK;
      LD_HDR_CHECK: begin
        if (read_err_r || hdr_sub != TAB_OK) begin
          state_nxt = LD_DONE;
        end else begin
          div_start = 1'b1;
          state_nxt = (len_r == BYTES_W'(HDR_BYTES)) ? LD_FINISH : LD_BODY_REQ;
        end
      end
      LD_BODY_REQ: if (i_rd_req_ready) state_nxt = LD_COLS;
      LD_COLS, LD_ROW_HEAD, LD_ROW_EDGE, LD_PAD: begin
        if (fail || (img_take && i_rd_rsp.err)) state_nxt = LD_DRAIN;
        else if (word_valid_r && word_last_r) state_nxt = LD_FINISH;
        else if (word_valid_r) begin
          case (state_r)
            LD_COLS: if (col_idx_r == hdr_n[COL_W:0] - 1'b1) state_nxt = LD_ROW_HEAD;
            LD_ROW_HEAD: state_nxt = LD_ROW_EDGE;
            LD_ROW_EDGE: if (edge_last) state_nxt = records_end ? LD_PAD : LD_ROW_HEAD;
            default: state_nxt = state_r;
          endcase
        end
      end
      LD_DRAIN: if (stream_done_r) state_nxt = LD_FINISH;
      LD_FINISH: begin
        if (!edge_busy && !span_busy && !div_busy) state_nxt = LD_DONE;
      end
      LD_DONE: if (i_done_ready) state_nxt = LD_IDLE;
      default: state_nxt = LD_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= LD_IDLE;
      load_ready_r <= 1'b0;
      read_err_r   <= 1'b0;
      table_err_r  <= 1'b0;
      sub_r        <= TAB_OK;
    end else begin
      state_r      <= state_nxt;
      load_ready_r <= state_nxt == LD_IDLE;

      if (load_take) begin
        read_err_r  <= 1'b0;
        table_err_r <= i_load_len < BYTES_W'(4);
        sub_r       <= (i_load_len < BYTES_W'(4)) ? TAB_WORD_COUNT : TAB_OK;
      end

      if (img_take && i_rd_rsp.err) read_err_r <= 1'b1;

      if (state_r == LD_HDR_CHECK && !read_err_r) begin
        if (hdr_sub != TAB_OK) begin
          table_err_r <= 1'b1;
          sub_r <= hdr_sub;
        end else if (len_r == BYTES_W'(HDR_BYTES)) begin
          table_err_r <= 1'b1;
          sub_r <= TAB_LENGTH;
        end
      end

      // Keep the first body failure
      if (fail && !table_err_r) begin
        table_err_r <= 1'b1;
        sub_r <= fail_sub;
      end
    end
  end

  // Job registers
  always_ff @(posedge i_clk) begin
    if (load_take) begin
      slot_r     <= i_load_slot;
      addr_r     <= i_load_addr;
      len_r      <= i_load_len;
      start_ts_r <= i_now;
    end
    if (state_r == LD_HDR_REQ && i_rd_req_ready) start_ts_r <= i_now;
    if (state_nxt == LD_DONE && state_r != LD_DONE) stop_ts_r <= i_now;
  end

  // Body parse

  // Reset as well as cleared, because a netlist that starts from X keeps lane_r in X through its
  // clear (x & ~x in the clear-and-enable logic), and lane_r selects the record checks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_idx_r   <= '0;
      rec_count_r <= '0;
      rec_row_r   <= '0;
      rec_dc_r    <= '0;
      lane_r      <= '0;
      par_col_r   <= '0;
      has_par_r   <= 1'b0;
      has_prev_r  <= 1'b0;
      rec_cols_r  <= '0;
      used_r      <= '0;
      seen_r      <= '0;
    end else if (state_r == LD_BODY_REQ) begin
      col_idx_r   <= '0;
      rec_count_r <= '0;
      used_r      <= '0;
      seen_r      <= '0;
    end else if (word_valid_r) begin
      case (state_r)
        LD_COLS: begin
          col_idx_r <= col_idx_r + 1'b1;
          if (!col_bank_bad && !col_addr_bad) used_r[used_index] <= 1'b1;
        end
        LD_ROW_HEAD: begin
          rec_row_r  <= row_idx_t'(word_row);
          rec_dc_r   <= dc_t'(word_dc);
          lane_r     <= '0;
          par_col_r  <= hdr_k + word_row;
          has_par_r  <= 1'b0;
          has_prev_r <= 1'b0;
          if (word_row < hdr_m) seen_r[row_idx_t'(word_row)] <= 1'b1;
        end
        LD_ROW_EDGE: begin
          lane_r <= lane_r + 1'b1;
          rec_cols_r[lane_t'(lane_r)] <= col_t'(word_col);
          if (edge_is_par) has_par_r <= 1'b1;
          if (edge_is_prev) has_prev_r <= 1'b1;
          if (edge_last) rec_count_r <= rec_count_r + 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Column map writes
  assign o_colmap_wr = word_valid_r && state_r == LD_COLS && !word_fail;
  assign o_colmap_wr_col = col_t'(col_idx_r);
  assign o_colmap_wr_bank = word_bank;
  assign o_colmap_wr_addr = word_addr;

  // Column map lookup and h x h^-1, both two cycles
  assign o_colmap_rd = edge_push;
  assign o_colmap_rd_col = col_t'(word_col);

  irb_code_edge u_edge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (state_r == LD_BODY_REQ),
      .i_field         (par.field),
      .i_dv_max        (WEIGHT_W'(hdr_dv_max)),
      .i_push          (edge_push),
      .i_first         (lane_r == '0),
      .i_last          (edge_last),
      .i_lane          (lane_r),
      .i_col           (col_t'(word_col)),
      .i_h             (sym_t'(word_h)),
      .i_hinv          (sym_t'(word_hinv)),
      .i_row           (rec_row_r),
      .i_dc            (rec_dc_r),
      .i_colmap_bank   (i_colmap_bank),
      .i_colmap_addr   (i_colmap_addr),
      .o_col_new       (col_new),
      .o_col_weight_bad(e1_fail),
      .o_inverse_bad   (e2_inverse_bad),
      .o_row_bank_bad  (e2_bank_bad),
      .o_busy          (edge_busy),
      .o_row_wr        (o_row_wr),
      .o_row_wr_pos    (o_row_wr_pos),
      .o_row_wr_row    (o_row_wr_row),
      .o_row_wr_cols   (o_row_wr_cols)
  );

  irb_code_span u_span (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (state_r == LD_BODY_REQ),
      .i_field    (par.field),
      .i_dc_max   (par.dc_max),
      .i_edge     (edge_push),
      .i_edge_col (col_t'(word_col)),
      .i_edge_pos (row_idx_t'(rec_count_r)),
      .i_edge_last(edge_last),
      .i_col_new  (col_new),
      .o_busy     (span_busy),
      .o_span     (o_span)
  );

  // Reciprocals

  irb_recip_div u_recip_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (div_start),
      .i_p       (hdr_p),
      .i_dmax    (mod_dmax),
      .o_busy    (div_busy),
      .o_wr      (o_chan_wr),
      .o_wr_mods (o_chan_mods),
      .o_wr_count(o_chan_count),
      .o_wr_par  (o_chan_par)
  );

  // Outputs

  // Registered so that it stays low in the first cycle after reset
  assign o_load_ready = i_rst_n && load_ready_r;
  assign load_take = i_load_valid && load_ready_r;
  assign o_loading = !(state_r inside {LD_IDLE, LD_DONE});
  assign o_slot = slot_r;

  assign o_rd_req_valid = i_rst_n && state_r inside {LD_HDR_REQ, LD_BODY_REQ};
  assign o_rd_req.addr = (state_r == LD_BODY_REQ) ? addr_r + BYTES_W'(HDR_BYTES) : addr_r;
  assign o_rd_req.len = (state_r == LD_BODY_REQ) ? DMA_LEN_W'(len_r - BYTES_W'(HDR_BYTES)) :
      DMA_LEN_W'(len_r < BYTES_W'(HDR_BYTES) ? len_r : BYTES_W'(HDR_BYTES));
  assign o_rd_req.tag = '0;

  // Body beats are whole because SRC_LEN is a multiple of 16 by then, and the tag is ours
  logic unused_rsp;
  assign unused_rsp = ^{i_rd_rsp.bytes, i_rd_rsp.tag};

  assign o_par_wr = state_r == LD_HDR_CHECK && !read_err_r && hdr_sub == TAB_OK;
  assign o_par = par;

  assign o_done_valid = i_rst_n && state_r == LD_DONE;
  assign o_done_slot = slot_r;
  assign o_done_error = read_err_r ? ERR_READ : (table_err_r ? ERR_TABLE : ERR_NONE);
  assign o_done_detail = read_err_r ? READ_DETAIL_IMAGE : (table_err_r ? 8'(sub_r) : 8'h00);
  assign o_done_start_ts = start_ts_r;
  assign o_done_stop_ts = stop_ts_r;
  // Commit at the edge that raises o_done_valid, so the slot turns valid in the same cycle
  assign o_commit = state_r == LD_FINISH && state_nxt == LD_DONE && !read_err_r && !table_err_r;

`ifndef SYNTHESIS
  a_rd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done_error
  ) && $stable(
      o_done_detail
  ));

  a_no_beat_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_done_r |-> !o_rd_rsp_ready);

  a_lane_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) edge_push |-> 32'(lane_r) < DC_MAX);

  a_commit_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit |=> o_done_valid && o_done_error == ERR_NONE && 32'(o_row_wr_pos) == 32'(hdr_m));

  a_divider_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> !div_busy);
`endif

endmodule
