// Decisions, stop rule, final syndrome and output packing
// Every row's new decisions arrive two cycles before its write-back. We multiply them by h and
// read the stored decisions in those two cycles, so satisfied, changed and the run counter are
// known in the write-back cycle and the rows behind a converging row can be dropped. Decisions live
// in flip-flops indexed by column, two halves per context, and the first K columns double as the
// information-order copy that the packer reads one 128-bit beat at a time.
module irb_dec
  import irb_pkg::*;
#(
    parameter int unsigned CTX_N = 2,
    parameter int unsigned OUT_W = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // Channel hard decisions
    output logic [CTX_N-1:0] o_init_ready,
    input  logic             i_init_valid,
    input  ctx_t             i_init_ctx,
    input  col_t             i_init_col,
    input  sym_t             i_init_dec,

    // Job start
    input logic                i_start_valid,
    input ctx_t                i_start_ctx,
    input slot_t               i_start_slot,
    input code_par_t           i_start_par,
    input logic      [COL_W:0] i_start_info,

    // Row decisions, WRITE_LAT cycles before write-back
    input logic [PIPES-1:0]             i_row_valid,
    input ctx_t [PIPES-1:0]             i_row_ctx,
    input row_t [PIPES-1:0]             i_row_row,
    input col_t [PIPES-1:0][DC_MAX-1:0] i_row_cols,
    input sym_t [PIPES-1:0][DC_MAX-1:0] i_row_dec,

    // Discard and convergence
    output logic [CTX_N-1:0] o_discard,
    output logic             o_conv_valid,
    output ctx_t             o_conv_ctx,

    // Job stop
    input logic  i_done_valid,
    input ctx_t  i_done_ctx,
    input iter_t i_done_iter,
    input logic  i_done_deadline_cut,

    // Code table rows for the syndrome pass
    output logic                  o_tab_req,
    input  logic                  i_tab_ack,
    output slot_t                 o_tab_slot,
    output row_idx_t              o_tab_pos,
    input  logic                  i_tab_rvalid,
    input  row_t                  i_tab_row,
    input  col_t     [DC_MAX-1:0] i_tab_cols,

    // Packed information symbols
    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [OUT_W-1:0] o_out_data,
    output logic             o_out_last,
    output ctx_t             o_out_ctx,

    // Status
    output logic            o_stat_valid,
    input  logic            i_stat_ready,
    output ctx_t            o_stat_ctx,
    output logic            o_stat_converged,
    output iter_t           o_stat_iter,
    output logic            o_stat_deadline_cut,
    output logic  [ROW_W:0] o_stat_weight
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned RECS = CTX_N * HALVES;
  localparam int unsigned REC_W = $clog2(RECS);
  localparam int unsigned STREAM_W = N_MAX * SYM_W;
  localparam int unsigned BEATS_MAX = (STREAM_W + OUT_W - 1) / OUT_W;
  localparam int unsigned BEAT_W = $clog2(BEATS_MAX + 1);
  localparam int unsigned BITS_W = $clog2(STREAM_W + 1) + 1;
  localparam int unsigned STREAM_PAD = BEATS_MAX * OUT_W;
  localparam int unsigned GF_LAT = 2;

  typedef sym_t [N_MAX-1:0] store_t;
  typedef logic [REC_W-1:0] rec_t;
  typedef logic [ROW_W:0] rows_t;

  // A finished job waiting for its packet and its syndrome pass
  typedef struct packed {
    field_e         field;
    rows_t          m;
    logic [COL_W:0] info;
    slot_t          slot;
    logic           converged;
    iter_t          iter;
    logic           cut;
    rows_t          weight;
  } fin_t;

  function automatic rec_t rec_of(ctx_t ctx, logic half);
    return rec_t'({ctx, half});
  endfunction

  store_t [RECS-1:0] store_r;
  fin_t [RECS-1:0] fin_r;
  logic [RECS-1:0] pack_pend_r;
  logic [RECS-1:0] pass_pend_r;
  logic [RECS-1:0] stat_pend_r;

  // Per context job state
  logic [CTX_N-1:0] act_half_r;
  field_e [CTX_N-1:0] act_field_r;
  rows_t [CTX_N-1:0] act_m_r;
  logic [CTX_N-1:0][COL_W:0] act_info_r;
  slot_t [CTX_N-1:0] act_slot_r;
  rows_t [CTX_N-1:0] run_r;
  rows_t [CTX_N-1:0] row_pos_r;
  iter_t [CTX_N-1:0] row_iter_r;
  logic [CTX_N-1:0] stopped_r;
  iter_t [CTX_N-1:0] conv_iter_r;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      o_init_ready[c] = !stat_pend_r[rec_of(ctx_t'(c), !act_half_r[c])];
    end
  end

  // Row check: select the row
  logic              chk_valid;
  ctx_t              chk_ctx;
  row_t              chk_row;
  col_t [DC_MAX-1:0] chk_cols;
  sym_t [DC_MAX-1:0] chk_dec;
  sym_t [DC_MAX-1:0] chk_prod;

  always_comb begin
    chk_valid = 1'b0;
    chk_ctx   = '0;
    chk_row   = '0;
    chk_cols  = '0;
    chk_dec   = '0;
    for (int p = 0; p < PIPES; p++) begin
      if (i_row_valid[p]) begin
        chk_valid = 1'b1;
        chk_ctx   = i_row_ctx[p];
        chk_row   = i_row_row[p];
        chk_cols  = i_row_cols[p];
        chk_dec   = i_row_dec[p];
      end
    end
  end

  for (genvar l = 0; l < DC_MAX; l++) begin : g_chk_mul
    irb_gf_mul u_mul (
        .i_clk  (i_clk),
        .i_field(act_field_r[chk_ctx]),
        .i_a    (chk_row.edges[l].h),
        .i_b    (chk_dec[l]),
        .o_p    (chk_prod[l])
    );
  end

  // Row check: stored decisions and change flag
  logic              chk1_valid_r;
  ctx_t              chk1_ctx_r;
  dc_t               chk1_dc_r;
  col_t [DC_MAX-1:0] chk1_cols_r;
  sym_t [DC_MAX-1:0] chk1_dec_r;
  sym_t [DC_MAX-1:0] chk1_old_r;

  logic              chk2_valid_r;
  ctx_t              chk2_ctx_r;
  dc_t               chk2_dc_r;
  col_t [DC_MAX-1:0] chk2_cols_r;
  sym_t [DC_MAX-1:0] chk2_dec_r;
  logic              chk2_changed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk1_valid_r <= 1'b0;
      chk2_valid_r <= 1'b0;
    end else begin
      chk1_valid_r <= chk_valid;
      chk2_valid_r <= chk1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    chk1_ctx_r  <= chk_ctx;
    chk1_dc_r   <= chk_row.dc;
    chk1_cols_r <= chk_cols;
    chk1_dec_r  <= chk_dec;
    for (int l = 0; l < DC_MAX; l++) begin
      chk1_old_r[l] <= store_r[rec_of(chk_ctx, act_half_r[chk_ctx])][chk_cols[l]];
    end

    chk2_ctx_r     <= chk1_ctx_r;
    chk2_dc_r      <= chk1_dc_r;
    chk2_cols_r    <= chk1_cols_r;
    chk2_dec_r     <= chk1_dec_r;
    chk2_changed_r <= 1'b0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < chk1_dc_r && chk1_old_r[l] != chk1_dec_r[l]) chk2_changed_r <= 1'b1;
    end
  end

  // Row check: syndrome and stop rule, in the write-back cycle
  sym_t  chk_syndrome;
  logic  chk_keep;
  logic  chk_clean;
  rows_t chk_run;
  logic  chk_converged;

  always_comb begin
    chk_syndrome = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < chk2_dc_r) chk_syndrome ^= chk_prod[l];
    end
    chk_keep      = chk2_valid_r && !stopped_r[chk2_ctx_r];
    chk_clean     = chk_syndrome == '0 && !chk2_changed_r;
    chk_run       = chk_clean ? run_r[chk2_ctx_r] + 1'b1 : '0;
    chk_converged = chk_keep && chk_run == act_m_r[chk2_ctx_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r    <= '0;
      run_r        <= '0;
      row_pos_r    <= '0;
      row_iter_r   <= '0;
      o_conv_valid <= 1'b0;
    end else begin
      o_conv_valid <= chk_converged;
      for (int c = 0; c < CTX_N; c++) begin
        if (i_start_valid && i_start_ctx == ctx_t'(c)) begin
          stopped_r[c]  <= 1'b0;
          run_r[c]      <= '0;
          row_pos_r[c]  <= '0;
          row_iter_r[c] <= iter_t'(1);
        end else if (chk_keep && chk2_ctx_r == ctx_t'(c)) begin
          run_r[c] <= chk_run;
          if (row_pos_r[c] == act_m_r[c] - 1'b1) begin
            row_pos_r[c]  <= '0;
            row_iter_r[c] <= row_iter_r[c] + 1'b1;
          end else begin
            row_pos_r[c] <= row_pos_r[c] + 1'b1;
          end
          if (chk_converged) stopped_r[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (chk_converged) begin
      o_conv_ctx <= chk2_ctx_r;
      conv_iter_r[chk2_ctx_r] <= row_iter_r[chk2_ctx_r];
    end
  end

  assign o_discard = stopped_r;

  // Job start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_half_r <= '0;
    end else if (i_start_valid) begin
      act_half_r[i_start_ctx] <= !act_half_r[i_start_ctx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_valid) begin
      act_field_r[i_start_ctx] <= i_start_par.field;
      act_m_r[i_start_ctx]     <= i_start_par.m;
      act_info_r[i_start_ctx]  <= i_start_info;
      act_slot_r[i_start_ctx]  <= i_start_slot;
    end
  end

  // Decision store writes: initial decisions into the load half, row decisions into the active half
  always_ff @(posedge i_clk) begin
    if (i_init_valid) begin
      store_r[rec_of(i_init_ctx, !act_half_r[i_init_ctx])][i_init_col] <= i_init_dec;
    end
    if (chk_keep) begin
      for (int l = 0; l < DC_MAX; l++) begin
        if (dc_t'(l) < chk2_dc_r) begin
          store_r[rec_of(chk2_ctx_r, act_half_r[chk2_ctx_r])][chk2_cols_r[l]] <= chk2_dec_r[l];
        end
      end
    end
  end

  // Finished jobs: urgent context first, and the older half first within a context
  logic [CTX_N-1:0] older_half_r;
  rec_t pack_pick;
  logic pack_pick_valid;
  rec_t pass_pick;
  logic pass_pick_valid;

  function automatic logic pick(input logic [RECS-1:0] pend, input logic [CTX_N-1:0] older,
                                output rec_t rec);
    pick = 1'b0;
    rec  = '0;
    for (int c = 0; c < CTX_N; c++) begin
      for (int k = HALVES - 1; k >= 0; k--) begin
        logic half;
        half = (k == 0) ? older[c] : !older[c];
        if (pend[rec_of(ctx_t'(c), half)]) begin
          pick = 1'b1;
          rec  = rec_of(ctx_t'(c), half);
        end
      end
    end
  endfunction

  // Syndrome pass
  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_RUN,
    PASS_DRAIN
  } pass_state_e;

  pass_state_e              pass_state_r;
  rec_t                     pass_rec_r;
  row_idx_t                 pass_req_pos_r;
  rows_t                    pass_resp_r;
  rows_t                    pass_weight_r;
  logic        [GF_LAT-1:0] pass_pipe_r;
  dc_t         [GF_LAT-1:0] pass_dc_r;
  sym_t        [DC_MAX-1:0] pass_dec;
  sym_t        [DC_MAX-1:0] pass_prod;
  sym_t                     pass_syndrome;
  logic                     pass_done;

  always_comb begin
    for (int l = 0; l < DC_MAX; l++) begin
      pass_dec[l] = store_r[pass_rec_r][i_tab_cols[l]];
    end
  end

  for (genvar l = 0; l < DC_MAX; l++) begin : g_pass_mul
    irb_gf_mul u_mul (
        .i_clk  (i_clk),
        .i_field(fin_r[pass_rec_r].field),
        .i_a    (i_tab_row.edges[l].h),
        .i_b    (pass_dec[l]),
        .o_p    (pass_prod[l])
    );
  end

  always_comb begin
    pass_syndrome = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < pass_dc_r[GF_LAT-1]) pass_syndrome ^= pass_prod[l];
    end
  end

  assign o_tab_req = pass_state_r == PASS_RUN;
  assign o_tab_slot = fin_r[pass_rec_r].slot;
  assign o_tab_pos = pass_req_pos_r;
  assign pass_done  = pass_state_r == PASS_DRAIN && pass_resp_r == fin_r[pass_rec_r].m &&
      pass_pipe_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_state_r   <= PASS_IDLE;
      pass_rec_r     <= '0;
      pass_req_pos_r <= '0;
      pass_resp_r    <= '0;
      pass_weight_r  <= '0;
      pass_pipe_r    <= '0;
    end else begin
      pass_pipe_r <= {pass_pipe_r[GF_LAT-2:0], i_tab_rvalid && pass_state_r != PASS_IDLE};
      if (i_tab_rvalid && pass_state_r != PASS_IDLE) pass_resp_r <= pass_resp_r + 1'b1;
      if (pass_pipe_r[GF_LAT-1] && pass_syndrome != '0) pass_weight_r <= pass_weight_r + 1'b1;
      case (pass_state_r)
        PASS_IDLE: begin
          if (pass_pick_valid) begin
            pass_state_r   <= PASS_RUN;
            pass_rec_r     <= pass_pick;
            pass_req_pos_r <= '0;
            pass_resp_r    <= '0;
            pass_weight_r  <= '0;
          end
        end
        PASS_RUN: begin
          if (i_tab_ack) begin
            pass_req_pos_r <= pass_req_pos_r + 1'b1;
            if (rows_t'(pass_req_pos_r) == fin_r[pass_rec_r].m - 1'b1) pass_state_r <= PASS_DRAIN;
          end
        end
        PASS_DRAIN: if (pass_done) pass_state_r <= PASS_IDLE;
        default: pass_state_r <= PASS_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    pass_dc_r[0] <= i_tab_row.dc;
    for (int s = 1; s < GF_LAT; s++) pass_dc_r[s] <= pass_dc_r[s-1];
  end

  // Packer: the stream is every symbol's m bits back to back, so a beat is a fixed slice
  typedef enum logic {
    PACK_IDLE,
    PACK_RUN
  } pack_state_e;

  pack_state_e                  pack_state_r;
  rec_t                         pack_rec_r;
  logic        [    BEAT_W-1:0] pack_beat_r;
  logic        [    BITS_W-1:0] pack_left_r;
  logic        [STREAM_PAD-1:0] pack_stream;
  logic        [     OUT_W-1:0] pack_data;
  logic                         pack_last;
  logic                         pack_fire;
  logic                         out_free;
  logic        [    BITS_W-1:0] pack_bits;

  always_comb begin
    pack_stream = '0;
    for (int j = 0; j < N_MAX; j++) begin
      if (fin_r[pack_rec_r].field == FIELD_GF256) begin
        pack_stream[j*MBITS_GF256+:MBITS_GF256] = MBITS_GF256'(store_r[pack_rec_r][j]);
      end else begin
        pack_stream[j*MBITS_GF64+:MBITS_GF64] = store_r[pack_rec_r][j][MBITS_GF64-1:0];
      end
    end
    pack_data = pack_stream[pack_beat_r*OUT_W+:OUT_W];
    for (int b = 0; b < OUT_W; b++) begin
      if (BITS_W'(b) >= pack_left_r) pack_data[b] = 1'b0;
    end
    pack_last = pack_left_r <= BITS_W'(OUT_W);
  end

  // Information bits of a job: info * m, by shifts
  always_comb begin
    logic [BITS_W-1:0] info;
    info = BITS_W'(fin_r[pack_pick].info);
    if (fin_r[pack_pick].field == FIELD_GF256) pack_bits = info << 3;
    else pack_bits = (info << 2) + (info << 1);
  end

  assign out_free  = !o_out_valid || i_out_ready;
  assign pack_fire = pack_state_r == PACK_RUN && out_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_state_r <= PACK_IDLE;
      pack_rec_r   <= '0;
      pack_beat_r  <= '0;
      pack_left_r  <= '0;
      o_out_valid  <= 1'b0;
    end else begin
      if (out_free) o_out_valid <= pack_fire;
      case (pack_state_r)
        PACK_IDLE: begin
          if (pack_pick_valid) begin
            pack_state_r <= PACK_RUN;
            pack_rec_r   <= pack_pick;
            pack_beat_r  <= '0;
            pack_left_r  <= pack_bits;
          end
        end
        PACK_RUN: begin
          if (pack_fire) begin
            pack_beat_r <= pack_beat_r + 1'b1;
            pack_left_r <= pack_left_r - BITS_W'(OUT_W);
            if (pack_last) pack_state_r <= PACK_IDLE;
          end
        end
        default: pack_state_r <= PACK_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (pack_fire) begin
      o_out_data <= pack_data;
      o_out_last <= pack_last;
      o_out_ctx  <= ctx_t'(pack_rec_r >> 1);
    end
  end

  // Finish records
  rec_t stat_rec_r;
  logic stat_load;
  logic stat_take;
  rec_t stat_rec;
  logic stat_found;

  always_comb begin
    pack_pick_valid = pick(pack_pend_r, older_half_r, pack_pick) && pack_state_r == PACK_IDLE;
    pass_pick_valid = pick(pass_pend_r, older_half_r, pass_pick) && pass_state_r == PASS_IDLE;
    stat_found = 1'b0;
    stat_rec = '0;
    for (int r = RECS - 1; r >= 0; r--) begin
      if (stat_pend_r[r] && !pack_pend_r[r] && !pass_pend_r[r]) begin
        stat_found = 1'b1;
        stat_rec   = rec_t'(r);
      end
    end
  end

  assign stat_take = o_stat_valid && i_stat_ready;
  assign stat_load = !o_stat_valid && stat_found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_pend_r  <= '0;
      pass_pend_r  <= '0;
      stat_pend_r  <= '0;
      older_half_r <= '0;
      o_stat_valid <= 1'b0;
    end else begin
      if (i_done_valid) begin
        pack_pend_r[rec_of(i_done_ctx, act_half_r[i_done_ctx])] <= 1'b1;
        pass_pend_r[rec_of(i_done_ctx, act_half_r[i_done_ctx])] <= 1'b1;
        stat_pend_r[rec_of(i_done_ctx, act_half_r[i_done_ctx])] <= 1'b1;
        if (!stat_pend_r[rec_of(i_done_ctx, !act_half_r[i_done_ctx])]) begin
          older_half_r[i_done_ctx] <= act_half_r[i_done_ctx];
        end
      end
      if (pack_fire && pack_last) pack_pend_r[pack_rec_r] <= 1'b0;
      if (pass_done) pass_pend_r[pass_rec_r] <= 1'b0;
      if (stat_take) begin
        stat_pend_r[stat_rec_r]  <= 1'b0;
        older_half_r[o_stat_ctx] <= !older_half_r[o_stat_ctx];
      end
      if (stat_load) begin
        o_stat_valid <= 1'b1;
      end else if (stat_take) begin
        o_stat_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_done_valid) begin
      fin_r[rec_of(i_done_ctx, act_half_r[i_done_ctx])].field <= act_field_r[i_done_ctx];
      fin_r[rec_of(i_done_ctx, act_half_r[i_done_ctx])].m <= act_m_r[i_done_ctx];
      fin_r[rec_of(i_done_ctx, act_half_r[i_done_ctx])].info <= act_info_r[i_done_ctx];
      fin_r[rec_of(i_done_ctx, act_half_r[i_done_ctx])].slot <= act_slot_r[i_done_ctx];
      fin_r[rec_of(i_done_ctx, act_half_r[i_done_ctx])].converged <= stopped_r[i_done_ctx];
      fin_r[rec_of(
          i_done_ctx, act_half_r[i_done_ctx]
      )].iter <= stopped_r[i_done_ctx] ? conv_iter_r[i_done_ctx] : i_done_iter;
      fin_r[rec_of(
          i_done_ctx, act_half_r[i_done_ctx]
      )].cut <= i_done_deadline_cut && !stopped_r[i_done_ctx];
    end
    if (pass_done) fin_r[pass_rec_r].weight <= pass_weight_r;
    if (stat_load) begin
      stat_rec_r          <= stat_rec;
      o_stat_ctx          <= ctx_t'(stat_rec >> 1);
      o_stat_converged    <= fin_r[stat_rec].converged;
      o_stat_iter         <= fin_r[stat_rec].iter;
      o_stat_deadline_cut <= fin_r[stat_rec].cut;
      o_stat_weight       <= fin_r[stat_rec].weight;
    end
  end

  // Sizes, list parameters and row indices belong to other units
  logic unused_inputs;
  assign unused_inputs = ^{i_start_par.n, i_start_par.k, i_start_par.dc_max, i_start_par.offset,
                           i_start_par.scale, i_tab_row.row, chk_row.row};

`ifndef SYNTHESIS
  // One row per cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_row_valid));

  // Converged only with a zero syndrome
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stat_valid && o_stat_converged |-> o_stat_weight == '0);

  // Initial decisions only into a free half, and a job starts after its predecessor finished
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_valid |-> o_init_ready[i_init_ctx]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> o_init_ready[i_start_ctx]);

  // A context starts its next job only after the previous one stopped
  logic [CTX_N-1:0] job_open_q;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) job_open_q <= '0;
    else begin
      if (i_done_valid) job_open_q[i_done_ctx] <= 1'b0;
      if (i_start_valid) job_open_q[i_start_ctx] <= 1'b1;
    end
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> !job_open_q[i_start_ctx] || (i_done_valid && i_done_ctx == i_start_ctx));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> job_open_q[i_done_ctx]);

  // Table responses only for requests
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tab_rvalid |-> pass_state_r != PASS_IDLE);

  // Output handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_data
  ) && $stable(
      o_out_last
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stat_valid && !i_stat_ready |=> o_stat_valid && $stable(
      o_stat_weight
  ));
`endif

endmodule
