// Proof bench of the scheduler's column interlock
//
// The environment is a fixed, valid code table of up to M_MAX rows read with the table port's latency, row
// pipelines that write every issued row back exactly L_row cycles after its issue unless a flush drops it, and
// a job source that starts, gives the go to and aborts jobs on both contexts as irb_core does. A shadow of the
// rows in flight, built from the issue, write-back and flush ports alone, gives the busy columns of each
// context. The scheduler runs at small timing parameters (SMALL_T_ROW, SMALL_L_ROW, SMALL_START_LAT).
module irb_fv_sched
  import irb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    input logic              i_start_valid,
    input ctx_t              i_start_ctx,
    input slot_t             i_start_slot,
    input iter_t             i_start_max_iter,
    input pipe_t             i_start_offset,
    input logic              i_go_req,
    input ctx_t              i_go_ctx,
    input logic  [      1:0] i_abort_req,
    input logic  [      1:0] i_done_hold,
    input logic              i_conv_req,
    input row_t  [M_MAX-1:0] i_table,
    input logic  [  ROW_W:0] i_m
);

  localparam int unsigned CTX_N = 2;
  localparam int unsigned SMALL_T_ROW = 2;
  localparam int unsigned SMALL_L_ROW = 5;
  localparam int unsigned SMALL_START_LAT = 3;
  localparam int unsigned SMALL_L_ROW_STEP = 1;
  localparam int unsigned T_ROW = SMALL_T_ROW;
  localparam int unsigned L_ROW = SMALL_L_ROW + SMALL_L_ROW_STEP * (DC_MAX - DC_MIN);
  localparam int unsigned RECORD_DEPTH = PIPES * ((L_ROW + T_ROW - 1) / T_ROW);
  localparam int unsigned RECORD_W = $clog2(RECORD_DEPTH);
  localparam int unsigned QUEUE_DEPTH = 2 * PIPES + 4;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned DEPTH_W = $clog2(DEPTH);
  localparam int unsigned CYC_W = 5;
  localparam int unsigned SINCE_W = 3;
  localparam int unsigned SINCE_MAX = 2 ** SINCE_W - 1;

  typedef logic [DC_MAX-1:0][BANK_DEPTH-1:0] col_mask_t;
  typedef logic [CYC_W-1:0] cyc_t;

  typedef struct packed {
    logic               valid;
    ctx_t               ctx;
    cyc_t               issued;
    addr_t [DC_MAX-1:0] addr;
    logic [RECORD_W-1:0] record_slot;
  } flight_t;

  function automatic col_mask_t mask_of_row(row_t row);
    mask_of_row = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < row.dc) mask_of_row[row.edges[l].bank][row.edges[l].addr] = 1'b1;
    end
  endfunction

  // A valid row of full weight has one column in every bank, so its columns are an address per bank
  function automatic logic row_valid(row_t row);
    row_valid = row.dc == dc_t'(DC_MAX);
    for (int l = 0; l < DC_MAX; l++) begin
      row_valid &= row.edges[l].bank < bank_t'(DC_MAX);
      for (int j = 0; j < DC_MAX; j++) begin
        if (j < l && row.edges[l].bank == row.edges[j].bank) row_valid = 1'b0;
      end
    end
  endfunction

  function automatic addr_t [DC_MAX-1:0] addrs_of_row(row_t row);
    addrs_of_row = '0;
    for (int l = 0; l < DC_MAX; l++) addrs_of_row[row.edges[l].bank] = row.edges[l].addr;
  endfunction

  function automatic row_t row_of_addrs(addr_t [DC_MAX-1:0] addrs);
    row_of_addrs = '0;
    row_of_addrs.dc = dc_t'(DC_MAX);
    for (int b = 0; b < DC_MAX; b++) begin
      row_of_addrs.edges[b].bank = bank_t'(b);
      row_of_addrs.edges[b].addr = addrs[b];
    end
  endfunction

  function automatic col_mask_t mask_of_addrs(addr_t [DC_MAX-1:0] addrs);
    mask_of_addrs = '0;
    for (int b = 0; b < DC_MAX; b++) mask_of_addrs[b][addrs[b]] = 1'b1;
  endfunction

  function automatic col_t [DC_MAX-1:0] cols_of_row(row_t row);
    for (int l = 0; l < DC_MAX; l++)
    cols_of_row[l] = col_t'({row.edges[l].bank, row.edges[l].addr});
  endfunction

  // Reset in the first cycle
  logic started = 1'b0;
  logic check;

  always_ff @(posedge i_clk) started <= 1'b1;
  assign check = started && i_rst_n;

  // Code table and row count, taken in the first cycle and then held
  row_t [M_MAX-1:0] table_r;
  logic [  ROW_W:0] m_r;

  always_ff @(posedge i_clk) begin
    if (!started) begin
      table_r <= i_table;
      m_r     <= i_m;
    end
  end

  // Scheduler
  logic      [ CTX_N-1:0] start_ready;
  code_par_t              start_par;
  logic                   go_valid;
  ctx_t                   go_ctx;
  logic      [ CTX_N-1:0] abort;
  logic                   tab_req;
  slot_t                  tab_slot;
  row_idx_t               tab_pos;
  row_t                   tab_row;
  col_t      [DC_MAX-1:0] tab_cols;
  logic                   launch_valid;
  ctx_t                   launch_ctx;
  logic                   prep_valid;
  pipe_t                  prep_pipe;
  ctx_t                   prep_ctx;
  row_t                   prep_row;
  col_t      [DC_MAX-1:0] prep_cols;
  row_idx_t               prep_pos;
  logic                   flush;
  logic                   iss_valid;
  pipe_t                  iss_pipe;
  ctx_t                   iss_ctx;
  row_t                   iss_row;
  col_t      [DC_MAX-1:0] iss_cols;
  row_idx_t               iss_pos;
  prow_t                  iss_slot;
  iter_t                  iss_iter;
  logic                   iss_first_iter;
  logic      [DC_MAX-1:0] iss_first_touch;
  logic      [ PIPES-1:0] wb_valid;
  logic                   conv_valid;
  ctx_t                   conv_ctx;
  ctx_t      [ PIPES-1:0] wb_ctx;
  row_t      [ PIPES-1:0] wb_row;
  logic      [ CTX_N-1:0] stop;
  logic                   done_valid;
  ctx_t                   done_ctx;
  iter_t                  done_iter;
  logic                   done_converged;
  logic                   done_deadline_cut;
  logic      [      15:0] done_rows;
  logic      [      15:0] done_discarded;
  logic      [ CTX_N-1:0] busy;
  logic                   plan_valid;
  ctx_t                   plan_ctx;
  iter_t                  plan_iter;
  logic      [      15:0] plan_start;
  logic      [      15:0] plan_last_wb;

  always_comb begin
    start_par        = '0;
    start_par.field  = FIELD_GF64;
    start_par.m      = m_r;
    start_par.n      = (COL_W + 1)'(2 * m_r);
    start_par.k      = (COL_W + 1)'(m_r);
    start_par.dc_max = dc_t'(DC_MAX);
    start_par.scale  = scale_t'(29);
  end

  irb_sched #(
      .T_ROW_GF64     (SMALL_T_ROW),
      .T_ROW_GF256    (SMALL_T_ROW),
      .START_LAT_GF64 (SMALL_START_LAT),
      .START_LAT_GF256(SMALL_START_LAT),
      .L_ROW_GF64     (SMALL_L_ROW),
      .L_ROW_GF256    (SMALL_L_ROW),
      .L_ROW_STEP     (SMALL_L_ROW_STEP),
      .BODY_DEPTH     (QUEUE_DEPTH),
      .FLIGHT_DEPTH   (RECORD_DEPTH)
  ) u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_now              (i_now),
      .i_start_valid      (i_start_valid),
      .o_start_ready      (start_ready),
      .i_start_ctx        (i_start_ctx),
      .i_start_slot       (i_start_slot),
      .i_start_par        (start_par),
      .i_start_max_iter   (i_start_max_iter),
      .i_start_deadline   ('0),
      .i_start_offset     (i_start_offset),
      .i_go_valid         (go_valid),
      .i_go_ctx           (go_ctx),
      .i_abort            (abort),
      .i_slot_span        ('1),
      .o_tab_req          (tab_req),
      .o_tab_slot         (tab_slot),
      .o_tab_pos          (tab_pos),
      .i_tab_row          (tab_row),
      .i_tab_cols         (tab_cols),
      .o_launch_valid     (launch_valid),
      .o_launch_ctx       (launch_ctx),
      .o_prep_valid       (prep_valid),
      .o_prep_pipe        (prep_pipe),
      .o_prep_ctx         (prep_ctx),
      .o_prep_row         (prep_row),
      .o_prep_cols        (prep_cols),
      .o_prep_pos         (prep_pos),
      .o_flush            (flush),
      .o_iss_valid        (iss_valid),
      .o_iss_pipe         (iss_pipe),
      .o_iss_ctx          (iss_ctx),
      .o_iss_row          (iss_row),
      .o_iss_cols         (iss_cols),
      .o_iss_pos          (iss_pos),
      .o_iss_slot         (iss_slot),
      .o_iss_iter         (iss_iter),
      .o_iss_first_iter   (iss_first_iter),
      .o_iss_first_touch  (iss_first_touch),
      .i_wb_valid         (wb_valid),
      .i_wb_ctx           (wb_ctx),
      .i_wb_row           (wb_row),
      .i_conv_valid       (conv_valid),
      .i_conv_ctx         (conv_ctx),
      .o_stop             (stop),
      .i_done_hold        (i_done_hold),
      .o_done_valid       (done_valid),
      .o_done_ctx         (done_ctx),
      .o_done_iter        (done_iter),
      .o_done_converged   (done_converged),
      .o_done_deadline_cut(done_deadline_cut),
      .o_done_rows        (done_rows),
      .o_done_discarded   (done_discarded),
      .o_busy             (busy),
      .o_plan_valid       (plan_valid),
      .o_plan_ctx         (plan_ctx),
      .o_plan_iter        (plan_iter),
      .o_plan_start       (plan_start),
      .o_plan_last_wb     (plan_last_wb)
  );

  // Table port, TAB_LAT = 2 cycles from request to row
  row_idx_t tab_pos_d1_r;
  row_idx_t tab_pos_d2_r;

  always_ff @(posedge i_clk) begin
    tab_pos_d1_r <= tab_pos;
    tab_pos_d2_r <= tab_pos_d1_r;
  end

  assign tab_row  = table_r[tab_pos_d2_r];
  assign tab_cols = cols_of_row(table_r[tab_pos_d2_r]);

  // Job source: one go per job, with its start or after it, and an abort only before the go
  logic start_fire;
  logic [CTX_N-1:0] go_seen_r;

  assign start_fire = i_start_valid && start_ready[i_start_ctx];
  assign go_ctx = i_go_ctx;
  assign go_valid = i_go_req && ((start_fire && i_start_ctx == i_go_ctx) ||
      (busy[i_go_ctx] && !go_seen_r[i_go_ctx]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_seen_r <= '0;
    end else begin
      for (int c = 0; c < CTX_N; c++) begin
        if (go_valid && go_ctx == ctx_t'(c)) go_seen_r[c] <= 1'b1;
        else if (start_fire && i_start_ctx == ctx_t'(c)) go_seen_r[c] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      abort[c] = i_abort_req[c] && busy[c] && !go_seen_r[c] && !(go_valid && go_ctx == ctx_t'(c)) &&
          !(start_fire && i_start_ctx == ctx_t'(c));
    end
  end

  // Row pipelines: every issued row writes back exactly L_ROW cycles later on its pipeline
  cyc_t cyc_r;
  flight_t [PIPES-1:0][DEPTH-1:0] flight_r;
  logic [PIPES-1:0][DEPTH_W-1:0] rd_r;
  logic [PIPES-1:0][DEPTH_W-1:0] wr_r;
  logic [PIPES-1:0][SINCE_W-1:0] since_r;
  logic [PIPES-1:0] wb_now;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      wb_now[p] = flight_r[p][rd_r[p]].valid &&
          cyc_t'(cyc_r - flight_r[p][rd_r[p]].issued) == cyc_t'(L_ROW);
      wb_valid[p] = wb_now[p];
      wb_ctx[p] = flight_r[p][rd_r[p]].ctx;
      wb_row[p] = row_of_addrs(flight_r[p][rd_r[p]].addr);
    end
  end

  // The record entry that takes each issued row, kept beside the row for the helper invariants alone
  logic [RECORD_W-1:0] record_slot;

`ifdef FORMAL
  assign record_slot = u_sched.u_record.fq_wr_r;
`else
  assign record_slot = '0;
`endif

  // The flush cycle f is the cycle after o_flush: rows that write back in f complete, the rest are dropped
  logic flush_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flush_cycle_r <= 1'b0;
    else flush_cycle_r <= flush;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cyc_r    <= '0;
      flight_r <= '0;
      rd_r     <= '0;
      wr_r     <= '0;
      since_r  <= '1;
    end else begin
      cyc_r <= cyc_r + 1'b1;
      for (int p = 0; p < PIPES; p++) begin
        if (wb_now[p]) begin
          flight_r[p][rd_r[p]].valid <= 1'b0;
          rd_r[p] <= rd_r[p] + 1'b1;
        end
        if (iss_valid && iss_pipe == pipe_t'(p)) begin
          flight_r[p][wr_r[p]] <= '{
              valid: 1'b1,
              ctx: iss_ctx,
              issued: cyc_r,
              addr: addrs_of_row(iss_row),
              record_slot: record_slot
          };
          wr_r[p] <= wr_r[p] + 1'b1;
          since_r[p] <= SINCE_W'(1);
        end else if (since_r[p] != SINCE_W'(SINCE_MAX)) begin
          since_r[p] <= since_r[p] + 1'b1;
        end
        if (flush_cycle_r) begin
          for (int k = 0; k < DEPTH; k++) flight_r[p][k].valid <= 1'b0;
          rd_r[p] <= wr_r[p];
        end
      end
    end
  end

  // Convergence: irb_dec reports it in the cycle after the converging write-back, which can be any
  // write-back
  logic wb_any_d1_r;
  ctx_t wb_ctx_d1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wb_any_d1_r <= 1'b0;
    else wb_any_d1_r <= wb_valid != '0;
  end

  always_ff @(posedge i_clk) begin
    wb_ctx_d1_r <= '0;
    for (int p = 0; p < PIPES; p++) if (wb_valid[p]) wb_ctx_d1_r <= wb_ctx[p];
  end

  assign conv_valid = i_conv_req && wb_any_d1_r;
  assign conv_ctx   = wb_ctx_d1_r;

  // Shadow busy columns of each context: rows in flight, less those writing back in this cycle
  col_mask_t [CTX_N-1:0] shadow_busy;
  col_mask_t [CTX_N-1:0] shadow_held;

  always_comb begin
    shadow_busy = '0;
    shadow_held = '0;
    for (int p = 0; p < PIPES; p++) begin
      for (int s = 0; s < DEPTH; s++) begin
        if (flight_r[p][s].valid) begin
          shadow_held[flight_r[p][s].ctx] |= mask_of_addrs(flight_r[p][s].addr);
          if (!(wb_now[p] && DEPTH_W'(s) == rd_r[p]))
            shadow_busy[flight_r[p][s].ctx] |= mask_of_addrs(flight_r[p][s].addr);
        end
      end
    end
  end

  // Valid rows: full weight, one column per bank
  logic table_ok;

  always_comb begin
    table_ok = 1'b1;
    for (int r = 0; r < M_MAX; r++) table_ok &= row_valid(table_r[r]);
  end

  // Environment
  always_comb begin
    assume (table_ok);
    if (!started) assume (!i_rst_n);
    assume (m_r >= (ROW_W + 1)'(1) && m_r <= (ROW_W + 1)'(M_MAX));
    for (int r = 0; r < M_MAX; r++) begin
      assume (table_r[r].dc == dc_t'(DC_MAX));
      assume (table_r[r].row == row_idx_t'(r));
      for (int l = 0; l < DC_MAX; l++) begin
        assume (table_r[r].edges[l].bank < bank_t'(DC_MAX));
        assume (table_r[r].edges[l].h == '0 && table_r[r].edges[l].hinv == '0);
      end
    end
    if (i_start_valid) assume (i_start_max_iter != '0);
  end

  // Properties
  logic p_hazard;
  logic p_t_row;
  logic p_wb_own;
  logic p_room;
  logic p_one_ctx;

  always_comb begin
    p_one_ctx = 1'b1;
    for (int p = 0; p < PIPES; p++) begin
      for (int s = 0; s < DEPTH; s++) begin
        if (iss_valid && flight_r[p][s].valid && flight_r[p][s].ctx != iss_ctx) p_one_ctx = 1'b0;
      end
    end
  end

  always_comb begin
    p_hazard = !iss_valid || (mask_of_row(iss_row) & shadow_busy[iss_ctx]) == '0;
    p_t_row  = !iss_valid || since_r[iss_pipe] >= SINCE_W'(T_ROW);
    p_wb_own = !iss_valid || busy[iss_ctx];
    p_room   = !iss_valid || !flight_r[iss_pipe][wr_r[iss_pipe]].valid;
  end

`ifdef FORMAL
  // Helper invariants on the shadow alone: its rows in flight are laid out as the pipelines hold them, and the
  // rows of one context in flight read disjoint columns. None names a register inside irb_sched.
  logic shadow_ok;
  logic disjoint_ok;

  always_comb begin
    logic [DEPTH_W-1:0] count;
    logic [DEPTH_W-1:0] slot;
    logic [DEPTH_W-1:0] newer;
    cyc_t age;
    cyc_t age_newer;
    shadow_ok = 1'b1;
    for (int p = 0; p < PIPES; p++) begin
      count = wr_r[p] - rd_r[p];
      shadow_ok &= count <= DEPTH_W'((L_ROW + T_ROW - 1) / T_ROW);
      for (int k = 0; k < DEPTH; k++) begin
        slot = rd_r[p] + DEPTH_W'(k);
        newer = slot + 1'b1;
        age = cyc_t'(cyc_r - flight_r[p][slot].issued);
        age_newer = cyc_t'(cyc_r - flight_r[p][newer].issued);
        shadow_ok &= flight_r[p][slot].valid == (DEPTH_W'(k) < count);
        if (DEPTH_W'(k) < count) begin
          shadow_ok &= age <= cyc_t'(L_ROW);
          if (DEPTH_W'(k + 1) < count) shadow_ok &= age >= age_newer + cyc_t'(T_ROW);
          else shadow_ok &= SINCE_W'(age) == since_r[p];
        end
      end
    end
  end

  always_comb begin
    col_mask_t seen;
    disjoint_ok = 1'b1;
    for (int c = 0; c < CTX_N; c++) begin
      seen = '0;
      for (int p = 0; p < PIPES; p++) begin
        for (int s = 0; s < DEPTH; s++) begin
          if (flight_r[p][s].valid && flight_r[p][s].ctx == ctx_t'(c)) begin
            disjoint_ok &= (seen & mask_of_addrs(flight_r[p][s].addr)) == '0;
            seen |= mask_of_addrs(flight_r[p][s].addr);
          end
        end
      end
    end
  end

  // Helper invariants that tie the scheduler to the shadow. The write-back record names the rows in
  // flight that have not reached their write-back cycle, oldest first, and the row writing back now.
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef logic [RECORD_W-1:0] record_ptr_t;

  function automatic record_ptr_t record_at(record_ptr_t base, int k);
    logic [RECORD_W:0] sum;
    sum = (RECORD_W + 1)'(base) + (RECORD_W + 1)'(k);
    if (sum >= (RECORD_W + 1)'(RECORD_DEPTH)) sum = sum - (RECORD_W + 1)'(RECORD_DEPTH);
    return record_ptr_t'(sum);
  endfunction

  logic [CTX_N-1:0] job_ok;
  logic             go_ok;
  logic [PIPES-1:0] wait_ok;
  logic             queue_ok;
  logic [CTX_N-1:0] flight_ok;
  logic             flush_ok;
  logic [CTX_N-1:0] busy_ok;
  logic [CTX_N-1:0] clear_ok;
  logic             record_ok;
  logic             record_order_ok;
  logic             wb_now_ok;
  logic             ages_ok;
  logic             conv_ok;
  logic             unit_ok;
  logic             record_ptr_ok;
  logic             flight_count_ok;

  // Job registers, the go of the active job, and each pipeline's T_row count against the shadow
  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      job_ok[c] = !u_sched.present[c] || (u_sched.job[c].field == FIELD_GF64 &&
          u_sched.job[c].m == m_r && u_sched.job[c].dc_max == dc_t'(DC_MAX) &&
          u_sched.job[c].t_row == lrow_t'(T_ROW) && u_sched.job[c].l_row == lrow_t'(L_ROW) &&
          u_sched.job[c].start_lat == lrow_t'(SMALL_START_LAT));
    end
    go_ok = u_sched.go_r == go_seen_r &&
        (u_sched.state_r == irb_sched_pkg::ISS_IDLE || go_seen_r[u_sched.act_r]);
    for (int p = 0; p < PIPES; p++) begin
      wait_ok[p] = since_r[p] != '0 && 32'(u_sched.pipe_wait_r[p]) ==
          ((since_r[p] >= SINCE_W'(T_ROW)) ? 0 : T_ROW - 32'(since_r[p]));
    end
  end

  // Rows queued for issue are rows of the table
  always_comb begin
    logic [QUEUE_W-1:0] at;
    queue_ok = !u_sched.head_valid || row_valid(u_sched.head.row);
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      at = QUEUE_W'(u_sched.u_fetch.body_rd_r + QUEUE_W'(k));
      if (32'(k) < 32'(u_sched.u_fetch.body_cnt_r))
        queue_ok &= row_valid(u_sched.u_fetch.body_q[at].row);
    end
  end

  // Rows in flight per context, and the flush cycle
  always_comb begin
    logic [DEPTH_W+PIPES-1:0] count;
    for (int c = 0; c < CTX_N; c++) begin
      count = '0;
      for (int p = 0; p < PIPES; p++) begin
        for (int s = 0; s < DEPTH; s++) begin
          if (flight_r[p][s].valid && flight_r[p][s].ctx == ctx_t'(c)) count = count + 1'b1;
        end
      end
      flight_ok[c] = 32'(u_sched.flight[c]) == 32'(count);
      busy_ok[c]   = u_sched.busy[c] == shadow_held[c];
      clear_ok[c]  = u_sched.clear_mask[c] == (shadow_held[c] & ~shadow_busy[c]);
    end
    flush_ok = flush == u_sched.flush_d1_r && flush_cycle_r == u_sched.flush_f_r;
  end

  // Every shadow row short of its write-back is in the record entry that took it at its issue, with its
  // context, columns and cycles left, the counts agree, and the row writing back is the record's write-back
  always_comb begin
    logic [DEPTH_W+PIPES-1:0] young;
    logic [RECORD_W:0] rank;
    record_ptr_t at;
    cyc_t age;
    record_ok = 1'b1;
    wb_now_ok = !u_sched.u_record.wb_now_r;
    young = '0;
    for (int p = 0; p < PIPES; p++) begin
      for (int s = 0; s < DEPTH; s++) begin
        age = cyc_t'(cyc_r - flight_r[p][s].issued);
        at = flight_r[p][s].record_slot;
        rank = (RECORD_W + 1)'(at) - (RECORD_W + 1)'(u_sched.u_record.fq_rd_r);
        if (at < record_ptr_t'(u_sched.u_record.fq_rd_r)) rank = rank + (RECORD_W + 1)'(RECORD_DEPTH);
        if (flight_r[p][s].valid && age < cyc_t'(L_ROW)) begin
          young = young + 1'b1;
          record_ok &= 32'(at) < RECORD_DEPTH && 32'(rank) < 32'(u_sched.u_record.fq_cnt_r) &&
              u_sched.u_record.fq_r[at].ctx == flight_r[p][s].ctx &&
              lrow_t'(u_sched.u_record.fq_r[at].due - u_sched.u_record.fq_cycle_r) ==
              lrow_t'(cyc_t'(L_ROW - 1) - age) &&
              u_sched.u_record.flight_mask_of(u_sched.u_record.fq_r[at].cols) ==
              mask_of_addrs(flight_r[p][s].addr);
        end
        if (flight_r[p][s].valid && age == cyc_t'(L_ROW)) begin
          wb_now_ok = u_sched.u_record.wb_now_r && u_sched.u_record.wb_now_ctx_r == flight_r[p][s].ctx &&
              u_sched.u_record.wb_now_mask_r == mask_of_addrs(flight_r[p][s].addr);
        end
      end
    end
    record_ok &= 32'(young) == 32'(u_sched.u_record.fq_cnt_r);
  end

  // The record's rows are due in issue order, each less than L_row - 1 cycles ahead, because a row
  // enters the record in the cycle after its issue
  always_comb begin
    lrow_t left;
    lrow_t left_before;
    record_order_ok = 1'b1;
    left_before = '0;
    for (int k = 0; k < RECORD_DEPTH; k++) begin
      left = lrow_t'(u_sched.u_record.fq_r[record_at(u_sched.u_record.fq_rd_r, k)].due -
                     u_sched.u_record.fq_cycle_r);
      if (32'(k) < 32'(u_sched.u_record.fq_cnt_r)) begin
        record_order_ok &= left < lrow_t'(L_ROW - 1);
        if (k > 0) record_order_ok &= left > left_before;
      end
      left_before = left;
    end
  end

  // The registered convergence names the context of the write-back two cycles before, and each context
  // knows whether it wrote back in the cycle before
  logic wb_any_d2_r;
  ctx_t wb_ctx_d2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wb_any_d2_r <= 1'b0;
    else wb_any_d2_r <= wb_any_d1_r;
    wb_ctx_d2_r <= wb_ctx_d1_r;
  end

  always_comb begin
    conv_ok = (!u_sched.conv_valid_r || (wb_any_d2_r && u_sched.conv_ctx_r == wb_ctx_d2_r)) &&
        u_sched.g_ctx[0].u_ctx.wb_last_r == (wb_any_d1_r && wb_ctx_d1_r == ctx_t'(0)) &&
        u_sched.g_ctx[1].u_ctx.wb_last_r == (wb_any_d1_r && wb_ctx_d1_r == ctx_t'(1));
  end

  // The unit's own invariants once more, on this cycle's values. Yosys checks a clocked assertion on
  // the values of the cycle before, so without these the induction would need one step more.
  always_comb begin
    logic [QUEUE_W:0] queue_end;
    unit_ok = u_sched.state_r == irb_sched_pkg::ISS_IDLE || u_sched.act_r != ctx_t'(0) ||
        (u_sched.present[0] && !u_sched.g_ctx[0].u_ctx.stopped_r);
    unit_ok &= u_sched.state_r == irb_sched_pkg::ISS_IDLE || u_sched.act_r != ctx_t'(1) ||
        (u_sched.present[1] && !u_sched.g_ctx[1].u_ctx.stopped_r);
    unit_ok &= !u_sched.g_ctx[0].u_ctx.done_pend_r || u_sched.g_ctx[0].u_ctx.stopped_r;
    unit_ok &= !u_sched.g_ctx[1].u_ctx.done_pend_r || u_sched.g_ctx[1].u_ctx.stopped_r;
    unit_ok &= !u_sched.g_ctx[0].u_ctx.stopped_r || u_sched.present[0];
    unit_ok &= !u_sched.g_ctx[1].u_ctx.stopped_r || u_sched.present[1];

    queue_end = (QUEUE_W + 1)'(u_sched.u_fetch.body_rd_r) + (QUEUE_W + 1)'(u_sched.u_fetch.body_cnt_r);
    if (queue_end >= (QUEUE_W + 1)'(QUEUE_DEPTH)) queue_end = queue_end - (QUEUE_W + 1)'(QUEUE_DEPTH);
    unit_ok &= 32'(u_sched.u_fetch.pf_pending) <= QUEUE_DEPTH + 1 &&
        32'(u_sched.u_fetch.body_cnt_r) <= QUEUE_DEPTH &&
        32'(u_sched.u_fetch.body_rd_r) < QUEUE_DEPTH && 32'(u_sched.u_fetch.body_wr_r) < QUEUE_DEPTH &&
        32'(u_sched.u_fetch.body_wr_r) == 32'(queue_end);
    unit_ok &= !u_sched.u_fetch.head_valid_r ||
        u_sched.u_fetch.head_mask_r == mask_of_row(u_sched.u_fetch.head_r.row);
  end

  // The record's own pointers, the launched job having the pipelines to itself and the issuer staying
  // out of LAUNCH and RUN from a flush decision to its flush cycle, as for the unit's invariants above
  always_comb begin
    logic [RECORD_W+1:0] record_end;
    record_end = (RECORD_W + 2)'(u_sched.u_record.fq_rd_r) + (RECORD_W + 2)'(u_sched.u_record.fq_cnt_r);
    if (record_end >= (RECORD_W + 2)'(RECORD_DEPTH)) record_end = record_end - (RECORD_W + 2)'(RECORD_DEPTH);
    record_ptr_ok = (!(u_sched.state_r == irb_sched_pkg::ISS_LAUNCH ||
                       u_sched.state_r == irb_sched_pkg::ISS_RUN) || u_sched.flight[~u_sched.act_r] == '0) &&
        (!(u_sched.flush_d1_r || u_sched.flush_f_r) ||
         u_sched.state_r == irb_sched_pkg::ISS_IDLE || u_sched.state_r == irb_sched_pkg::ISS_WAIT) &&
        32'(u_sched.u_record.fq_cnt_r) <= RECORD_DEPTH &&
        32'(u_sched.u_record.fq_rd_r) < RECORD_DEPTH && 32'(u_sched.u_record.fq_wr_r) < RECORD_DEPTH &&
        32'(u_sched.u_record.fq_wr_r) == 32'(record_end);
  end

  // Rows in flight of each context, as the unit counts them: the record's rows and the row writing back
  always_comb begin
    logic [RECORD_W+1:0] count;
    flight_count_ok = 1'b1;
    for (int c = 0; c < CTX_N; c++) begin
      count = (RECORD_W + 2)'(u_sched.u_record.wb_now_r && u_sched.u_record.wb_now_ctx_r == ctx_t'(c));
      for (int k = 0; k < RECORD_DEPTH; k++) begin
        if (32'(k) < 32'(u_sched.u_record.fq_cnt_r) &&
            u_sched.u_record.fq_r[record_at(u_sched.u_record.fq_rd_r, k)].ctx == ctx_t'(c))
          count = count + 1'b1;
      end
      flight_count_ok &= 32'(u_sched.flight[c]) == 32'(count);
    end
  end

  // One issue per cycle, so no two rows in flight have the same age
  always_comb begin
    ages_ok = 1'b1;
    for (int p = 0; p < PIPES; p++) begin
      for (int s = 0; s < DEPTH; s++) begin
        for (int q = p + 1; q < PIPES; q++) begin
          for (int t = 0; t < DEPTH; t++) begin
            if (flight_r[p][s].valid && flight_r[q][t].valid)
              ages_ok &= flight_r[p][s].issued != flight_r[q][t].issued;
          end
        end
      end
    end
  end

  // The proofs run in a chain: spacing, context, record and the interlock. Each proves its own group and
  // assumes the groups that the proofs before it prove. Every proof has the same environment and its cut
  // points only add behaviour, so each group holds in every reachable state of the whole scheduler.
`ifdef FV_SPACING
  `define FV_SPACING_CHECK assert
`elsif FV_CONTEXT
  `define FV_SPACING_CHECK assume
  `define FV_CONTEXT_CHECK assert
`elsif FV_RECORD
  `define FV_SPACING_CHECK assume
  `define FV_CONTEXT_CHECK assume
  `define FV_RECORD_CHECK assert
`else
  `define FV_SPACING_CHECK assume
  `define FV_CONTEXT_CHECK assume
  `define FV_RECORD_CHECK assume
  `define FV_HAZARD_CHECK assert
`endif

  // T_row and the job registers
  always_comb begin
    if (check) begin
      h_job : `FV_SPACING_CHECK (job_ok == '1);
      h_go : `FV_SPACING_CHECK (go_ok);
      h_wait : `FV_SPACING_CHECK (wait_ok == '1);
      a_t_row : `FV_SPACING_CHECK (p_t_row);
      a_issue_own_job : `FV_SPACING_CHECK (p_wb_own);
    end
  end

  // Rows in flight per pipeline and per context, the flush and the unit's own invariants
`ifdef FV_CONTEXT_CHECK
  always_comb begin
    if (check) begin
      h_shadow : `FV_CONTEXT_CHECK (shadow_ok);
      h_ages : `FV_CONTEXT_CHECK (ages_ok);
      h_flush : `FV_CONTEXT_CHECK (flush_ok);
      h_queue : `FV_CONTEXT_CHECK (queue_ok);
      h_unit : `FV_CONTEXT_CHECK (unit_ok);
      h_record_pointers : `FV_CONTEXT_CHECK (record_ptr_ok);
      h_record_order : `FV_CONTEXT_CHECK (record_order_ok);
      h_flight_count : `FV_CONTEXT_CHECK (flight_count_ok);
      a_room : `FV_CONTEXT_CHECK (p_room);
    end
  end
`endif

  // Write-back record
`ifdef FV_RECORD_CHECK
  always_comb begin
    if (check) begin
      h_record : `FV_RECORD_CHECK (record_ok);
      h_flight : `FV_RECORD_CHECK (flight_ok == '1);
      h_conv : `FV_RECORD_CHECK (conv_ok);
      a_one_context : `FV_RECORD_CHECK (p_one_ctx);
      h_wb_now : `FV_RECORD_CHECK (wb_now_ok);
    end
  end
`endif

  // Busy bits and the interlock
`ifdef FV_HAZARD_CHECK
  always_comb begin
    if (check) begin
      h_busy : `FV_HAZARD_CHECK (busy_ok == '1);
      h_clear : `FV_HAZARD_CHECK (clear_ok == '1);
      h_disjoint : `FV_HAZARD_CHECK (disjoint_ok);
      a_hazard : `FV_HAZARD_CHECK (p_hazard);
    end
  end
`endif

`ifdef FV_COVER
  // Reach of the convergence cases: a flush behind a converging row, and an issue after it
  logic conv_flush;
  logic conv_flush_seen_r;

  assign conv_flush = u_sched.flush_req && !u_sched.flush_go && !u_sched.flush_block;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) conv_flush_seen_r <= 1'b0;
    else if (conv_flush) conv_flush_seen_r <= 1'b1;
  end

  always_comb begin
    if (check) begin
      c_flush_at_convergence : cover (conv_flush);
      c_issue_after_convergence_flush : cover (conv_flush_seen_r && iss_valid);
    end
  end
`endif

  `undef FV_SPACING_CHECK
  `undef FV_CONTEXT_CHECK
  `undef FV_RECORD_CHECK
  `undef FV_HAZARD_CHECK
`else
  a_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) iss_valid |-> (mask_of_row(
      iss_row
  ) & shadow_busy[iss_ctx]) == '0);
  a_t_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iss_valid |-> since_r[iss_pipe] >= SINCE_W'(T_ROW));
  a_issue_own_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) iss_valid |-> busy[iss_ctx]);
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iss_valid |-> !flight_r[iss_pipe][wr_r[iss_pipe]].valid);
  a_one_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_one_ctx);
`endif

  logic unused;
  assign unused = ^{tab_req, tab_slot, launch_valid, launch_ctx, prep_valid, prep_pipe, prep_ctx, prep_row,
                    prep_cols, prep_pos,  iss_cols, iss_pos, iss_slot, iss_iter,
                    iss_first_iter, iss_first_touch,
                    stop, done_valid, done_ctx, done_iter, done_converged, done_deadline_cut, done_rows,
                    done_discarded, plan_valid, plan_ctx, plan_iter, plan_start, plan_last_wb, shadow_held,
                    i_start_slot};

endmodule
