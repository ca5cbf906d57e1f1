// Decisions, stop rule, final syndrome and output packing
// Every row's new decisions arrive two cycles before its write-back, together with the decisions its
// columns had before, which the pipeline took from the posteriors it read. We multiply the new ones by
// h and compare them with the old ones in those two cycles, so satisfied, changed and the run counter
// are known in the write-back cycle and the rows behind a converging row can be dropped. Decisions live
// in flip-flops indexed by column, two halves per context, written by the hard decisions and by kept
// rows and read whole by irb_dec_pass, which computes the final syndrome, and irb_dec_pack, which
// sends the first K columns.
module irb_dec
  import irb_pkg::*;
#(
    parameter int unsigned CTX_N      = 2,
    parameter int unsigned OUT_W      = 128,
    parameter int unsigned INIT_LANES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pipeline flush: rows whose write-back comes after this cycle are dropped
    input logic i_flush,

    // Channel hard decisions
    output logic [     CTX_N-1:0] o_init_ready,
    input  logic [INIT_LANES-1:0] i_init_valid,
    input  ctx_t                  i_init_ctx,
    input  col_t [INIT_LANES-1:0] i_init_col,
    input  sym_t [INIT_LANES-1:0] i_init_dec,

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
    input sym_t [PIPES-1:0][DC_MAX-1:0] i_row_old,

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

  typedef sym_t [N_MAX-1:0] store_t;
  typedef logic [REC_W-1:0] rec_t;
  typedef logic [ROW_W:0] rows_t;

  // A finished job, from its stop until its status is taken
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

  store_t [  RECS-1:0]          store_r;
  fin_t   [  RECS-1:0]          fin_r;

  // Per context job state
  logic   [ CTX_N-1:0]          act_half_r;
  field_e [ CTX_N-1:0]          act_field_r;
  rows_t  [ CTX_N-1:0]          act_m_r;
  logic   [ CTX_N-1:0][COL_W:0] act_info_r;
  slot_t  [ CTX_N-1:0]          act_slot_r;
  rows_t  [ CTX_N-1:0]          run_r;
  rows_t  [ CTX_N-1:0]          row_pos_r;
  iter_t  [ CTX_N-1:0]          row_iter_r;
  logic   [ CTX_N-1:0]          stopped_r;
  iter_t  [ CTX_N-1:0]          conv_iter_r;

  // Row check: select the row
  logic                         chk_valid;
  ctx_t                         chk_ctx;
  row_t                         chk_row;
  col_t   [DC_MAX-1:0]          chk_cols;
  sym_t   [DC_MAX-1:0]          chk_dec;
  sym_t   [DC_MAX-1:0]          chk_old;
  sym_t   [DC_MAX-1:0]          chk_prod;

  always_comb begin
    chk_valid = 1'b0;
    chk_ctx   = '0;
    chk_row   = '0;
    chk_cols  = '0;
    chk_dec   = '0;
    chk_old   = '0;
    for (int p = 0; p < PIPES; p++) begin
      if (i_row_valid[p]) begin
        chk_valid = 1'b1;
        chk_ctx   = i_row_ctx[p];
        chk_row   = i_row_row[p];
        chk_cols  = i_row_cols[p];
        chk_dec   = i_row_dec[p];
        chk_old   = i_row_old[p];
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

  // Row check: change flag against the decisions the row's posteriors carried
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

  // The two rows behind the one writing back in the flush cycle are dropped here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      chk1_valid_r <= 1'b0;
      chk2_valid_r <= 1'b0;
    end else begin
      chk1_valid_r <= chk_valid;
      chk2_valid_r <= chk1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    chk1_ctx_r     <= chk_ctx;
    chk1_dc_r      <= chk_row.dc;
    chk1_cols_r    <= chk_cols;
    chk1_dec_r     <= chk_dec;
    chk1_old_r     <= chk_old;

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
    // Lanes of one cycle name different columns
    for (int w = 0; w < INIT_LANES; w++) begin
      if (i_init_valid[w]) begin
        store_r[rec_of(i_init_ctx, !act_half_r[i_init_ctx])][i_init_col[w]] <= i_init_dec[w];
      end
    end
    if (chk_keep) begin
      for (int l = 0; l < DC_MAX; l++) begin
        if (dc_t'(l) < chk2_dc_r) begin
          store_r[rec_of(chk2_ctx_r, act_half_r[chk2_ctx_r])][chk2_cols_r[l]] <= chk2_dec_r[l];
        end
      end
    end
  end

  // Finished jobs
  // A converged job does not wait for the scheduler's drain. The rows behind its converging row are
  // dropped, so its decisions are final one cycle after that write-back, and the packet and the pass
  // start there. A job that stops at max iterations or at the deadline finishes at the scheduler's
  // done. The status always waits for done, because the kept row count comes with it.
  logic [ RECS-1:0] held_r;
  logic [ RECS-1:0] pack_pend_r;
  logic [ RECS-1:0] pass_pend_r;
  logic [ RECS-1:0] done_r;
  logic [CTX_N-1:0] older_half_r;
  logic [CTX_N-1:0] fin_conv;
  logic [CTX_N-1:0] fin_stop;
  logic [CTX_N-1:0] job_done;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      fin_conv[c] = o_conv_valid && o_conv_ctx == ctx_t'(c);
      job_done[c] = i_done_valid && i_done_ctx == ctx_t'(c);
      fin_stop[c] = job_done[c] && !stopped_r[c];
      o_init_ready[c] = !held_r[rec_of(ctx_t'(c), !act_half_r[c])];
    end
  end

  // Urgent context first, and the older half first within a context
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
  rec_t  pass_rec_r;
  rec_t  pass_pick;
  logic  pass_pick_valid;
  logic  pass_idle;
  logic  pass_done;
  rows_t pass_weight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pass_rec_r <= '0;
    else if (pass_pick_valid) pass_rec_r <= pass_pick;
  end

  irb_dec_pass u_pass (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start_valid(pass_pick_valid),
      .o_idle       (pass_idle),
      .i_start_slot (fin_r[pass_pick].slot),
      .i_start_field(fin_r[pass_pick].field),
      .i_start_m    (fin_r[pass_pick].m),
      .i_dec        (store_r[pass_rec_r]),
      .o_tab_req    (o_tab_req),
      .i_tab_ack    (i_tab_ack),
      .o_tab_slot   (o_tab_slot),
      .o_tab_pos    (o_tab_pos),
      .i_tab_rvalid (i_tab_rvalid),
      .i_tab_row    (i_tab_row),
      .i_tab_cols   (i_tab_cols),
      .o_done_valid (pass_done),
      .o_done_weight(pass_weight)
  );

  // Packer
  rec_t pack_rec_r;
  rec_t pack_pick;
  logic pack_pick_valid;
  logic pack_idle;
  logic pack_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pack_rec_r <= '0;
    else if (pack_pick_valid) pack_rec_r <= pack_pick;
  end

  irb_dec_pack #(
      .OUT_W(OUT_W)
  ) u_pack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start_valid(pack_pick_valid),
      .o_idle       (pack_idle),
      .i_start_ctx  (ctx_t'(pack_pick >> 1)),
      .i_start_field(fin_r[pack_pick].field),
      .i_start_info (fin_r[pack_pick].info),
      .i_dec        (store_r[pack_rec_r]),
      .o_out_valid  (o_out_valid),
      .i_out_ready  (i_out_ready),
      .o_out_data   (o_out_data),
      .o_out_last   (o_out_last),
      .o_out_ctx    (o_out_ctx),
      .o_done_valid (pack_done)
  );

  // Status
  rec_t            stat_rec_r;
  rec_t            stat_rec;
  logic            stat_found;
  logic            stat_load;
  logic            stat_take;
  logic [RECS-1:0] stat_ready;

  always_comb begin
    pack_pick_valid = pick(pack_pend_r, older_half_r, pack_pick) && pack_idle;
    pass_pick_valid = pick(pass_pend_r, older_half_r, pass_pick) && pass_idle;
    stat_ready = done_r & ~pack_pend_r & ~pass_pend_r;
    stat_found = pick(stat_ready, older_half_r, stat_rec);
  end

  assign stat_take = o_stat_valid && i_stat_ready;
  assign stat_load = !o_stat_valid && stat_found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= '0;
      pack_pend_r  <= '0;
      pass_pend_r  <= '0;
      done_r       <= '0;
      older_half_r <= '0;
      o_stat_valid <= 1'b0;
    end else begin
      for (int c = 0; c < CTX_N; c++) begin
        if (fin_conv[c] || fin_stop[c]) begin
          held_r[rec_of(ctx_t'(c), act_half_r[c])]      <= 1'b1;
          pack_pend_r[rec_of(ctx_t'(c), act_half_r[c])] <= 1'b1;
          pass_pend_r[rec_of(ctx_t'(c), act_half_r[c])] <= 1'b1;
          if (!held_r[rec_of(ctx_t'(c), !act_half_r[c])]) older_half_r[c] <= act_half_r[c];
        end
        if (job_done[c]) done_r[rec_of(ctx_t'(c), act_half_r[c])] <= 1'b1;
      end
      if (pack_done) pack_pend_r[pack_rec_r] <= 1'b0;
      if (pass_done) pass_pend_r[pass_rec_r] <= 1'b0;
      if (stat_take) begin
        held_r[stat_rec_r]       <= 1'b0;
        done_r[stat_rec_r]       <= 1'b0;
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
    for (int c = 0; c < CTX_N; c++) begin
      if (fin_conv[c] || fin_stop[c]) begin
        fin_r[rec_of(ctx_t'(c), act_half_r[c])].field <= act_field_r[c];
        fin_r[rec_of(ctx_t'(c), act_half_r[c])].m <= act_m_r[c];
        fin_r[rec_of(ctx_t'(c), act_half_r[c])].info <= act_info_r[c];
        fin_r[rec_of(ctx_t'(c), act_half_r[c])].slot <= act_slot_r[c];
        fin_r[rec_of(ctx_t'(c), act_half_r[c])].converged <= fin_conv[c];
        fin_r[rec_of(ctx_t'(c), act_half_r[c])].iter <= fin_conv[c] ? conv_iter_r[c] : i_done_iter;
        fin_r[rec_of(ctx_t'(c), act_half_r[c])].cut <= fin_stop[c] && i_done_deadline_cut;
      end
    end
    if (pass_done) fin_r[pass_rec_r].weight <= pass_weight;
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
                           i_start_par.scale, chk_row.row};

`ifndef SYNTHESIS
  // One row per cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_row_valid));

  // No row check of a flushed row reaches its write-back cycle
  irb_flush_check #(
      .UNIT   ("irb_dec"),
      .LAT_MIN(WRITE_LAT)
  ) u_flush_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (|i_row_valid),
      .i_out_valid(chk2_valid_r)
  );

  c_flush_row_check :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && chk1_valid_r && chk_valid);

  c_flush_write_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && chk2_valid_r);

  // Converged only with a zero syndrome
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stat_valid && o_stat_converged |-> o_stat_weight == '0);

  // Initial decisions only into a free half, and a job starts after its predecessor finished
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_init_valid |-> o_init_ready[i_init_ctx]);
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

  // A job stops once, and never in a converging row's write-back
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> !done_r[rec_of(
      i_done_ctx, act_half_r[i_done_ctx]
  )]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk_converged |-> !(i_done_valid && i_done_ctx == chk2_ctx_r));

  // A finished job's decisions never change, and a half is reused only after its status left
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_keep |-> !held_r[rec_of(
      chk2_ctx_r, act_half_r[chk2_ctx_r]
  )]);
  for (genvar c = 0; c < CTX_N; c++) begin : g_fin_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fin_conv[c] || fin_stop[c] |-> !held_r[rec_of(
        ctx_t'(c), act_half_r[c]
    )]);
  end

  // Packing and the pass work only on finished jobs
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pack_idle |-> held_r[pack_rec_r] && pack_pend_r[pack_rec_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pass_idle |-> held_r[pass_rec_r] && pass_pend_r[pass_rec_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stat_valid |-> done_r[stat_rec_r]);

  // Status handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stat_valid && !i_stat_ready |=> o_stat_valid && $stable(
      o_stat_weight
  ) && $stable(
      o_stat_ctx
  ));
`endif

endmodule
