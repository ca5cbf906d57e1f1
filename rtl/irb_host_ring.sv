// Bulk ring fetch, job window and dispatch to the engines
//
// Descriptors are fetched in ring order into a window of JOBS entries, each tagged with its doorbell's sequence
// number and, for BULK_LOAD entries, with the pending load it belongs to. A two-stage dispatcher picks the oldest
// entry that the load rules do not hold and hands it to irb_code, irb_enc or irb_harq; later jobs only pass
// entries that are held. Engine results are written back into the window, and retirement takes the head entry
// once it is done.
module irb_host_ring
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // Configuration and doorbells
    input logic                              i_ctrl_en,
    input logic                              i_fatal,
    input logic       [          31:0]       i_bulk_base,
    input ring_size_t                        i_bulk_size,
    input ring_idx_t                         i_bulk_tail,
    input logic                              i_bulk_cfg,
    input logic       [HARQ_PROCS-1:0][31:0] i_harq_base,
    input logic                              i_db_valid,
    input ring_idx_t                         i_db_end,
    input seq_t                              i_db_seq,
    input logic                              i_db_load,
    input slot_t                             i_db_slot,
    input ring_idx_t                         i_db_index,

    output ring_idx_t                  o_bulk_head,
    output logic                       o_db_log_full,
    output logic      [LOAD_CNT_W-1:0] o_loads,
    output logic                       o_busy,

    // Descriptor read client
    output logic         o_desc_req_valid,
    input  logic         i_desc_req_ready,
    output dma_req_t     o_desc_req,
    input  logic         i_desc_rsp_valid,
    output logic         o_desc_rsp_ready,
    input  dma_rd_beat_t i_desc_rsp,

    // Code table slots
    input logic      [SLOTS-1:0]                i_slot_valid,
    input code_par_t [SLOTS-1:0]                i_slot_par,
    input chan_par_t [SLOTS-1:0][CHAN_PARS-1:0] i_slot_chan,

    // Load jobs
    output logic         o_load_valid,
    input  logic         i_load_ready,
    output slot_t        o_load_slot,
    output logic  [31:0] o_load_addr,
    output logic  [31:0] o_load_len,
    input  logic         i_load_done_valid,
    output logic         o_load_done_ready,
    input  slot_t        i_load_done_slot,
    input  logic  [ 7:0] i_load_done_error,
    input  logic  [ 7:0] i_load_done_detail,
    input  ts_t          i_load_done_start_ts,
    input  ts_t          i_load_done_stop_ts,

    // Encode jobs
    output logic             o_enc_valid,
    input  logic             i_enc_ready,
    output slot_t            o_enc_slot,
    output code_par_t        o_enc_par,
    output logic      [15:0] o_enc_s,
    output logic      [15:0] o_enc_pn,
    output logic      [ 1:0] o_enc_rv,
    output logic      [15:0] o_enc_e,
    output logic             o_enc_dst_stream,
    output logic      [31:0] o_enc_src_addr,
    output logic      [31:0] o_enc_src_len,
    output logic      [31:0] o_enc_dst_addr,
    input  logic             i_enc_done_valid,
    output logic             o_enc_done_ready,
    input  logic      [ 7:0] i_enc_done_error,
    input  logic      [ 7:0] i_enc_done_detail,
    input  ts_t              i_enc_done_start_ts,
    input  ts_t              i_enc_done_stop_ts,
    input  ts_t              i_enc_done_end_ts,

    // Decode jobs, sample side
    output logic             o_harq_valid,
    input  logic             i_harq_ready,
    output ctx_t             o_harq_ctx,
    output slot_t            o_harq_slot,
    output code_par_t        o_harq_par,
    output logic      [15:0] o_harq_s,
    output logic      [15:0] o_harq_pn,
    output logic      [ 1:0] o_harq_rv,
    output logic      [15:0] o_harq_e,
    output iter_t            o_harq_max_iter,
    output logic             o_harq_src_stream,
    output logic      [31:0] o_harq_src_addr,
    output logic      [31:0] o_harq_src_len,
    output logic             o_harq_harq_en,
    output logic             o_harq_harq_combine,
    output logic      [31:0] o_harq_harq_base,
    input  logic             i_harq_go_valid,
    input  ctx_t             i_harq_go_ctx,
    input  logic             i_harq_done_valid,
    output logic             o_harq_done_ready,
    input  ctx_t             i_harq_done_ctx,
    input  logic      [ 7:0] i_harq_done_error,
    input  logic      [ 7:0] i_harq_done_detail,

    // Decoder core
    output logic                      o_core_start_valid,
    input  logic      [    CTX_N-1:0] i_core_start_ready,
    output ctx_t                      o_core_start_ctx,
    output slot_t                     o_core_start_slot,
    output code_par_t                 o_core_start_par,
    output iter_t                     o_core_start_max_iter,
    output ts_t                       o_core_start_deadline,
    output logic      [      COL_W:0] o_core_start_info,
    output chan_par_t [CHAN_PARS-1:0] o_core_start_chan_par,
    output logic                      o_core_go_valid,
    output ctx_t                      o_core_go_ctx,
    input  logic                      i_core_stat_valid,
    output logic                      o_core_stat_ready,
    input  ctx_t                      i_core_stat_ctx,
    input  logic                      i_core_stat_converged,
    input  iter_t                     i_core_stat_iter,
    input  logic                      i_core_stat_deadline_cut,
    input  logic      [ WEIGHT_W-1:0] i_core_stat_weight,
    input  logic      [   ROWS_W-1:0] i_core_stat_rows,
    input  ts_t                       i_core_stat_start_ts,
    input  ts_t                       i_core_stat_stop_ts,

    // Output writer
    output logic            o_out_valid,
    input  logic            i_out_ready,
    output ctx_t            o_out_ctx,
    output logic            o_out_dst_stream,
    output logic     [31:0] o_out_dst_addr,
    output dma_len_t        o_out_len,
    output logic     [ 7:0] o_out_tag,
    input  logic            i_out_done_valid,
    output logic            o_out_done_ready,
    input  ctx_t            i_out_done_ctx,
    input  logic            i_out_done_err,
    input  ts_t             i_out_done_end_ts,

    // Retirement
    output logic      o_head_valid,
    output job_view_t o_head,
    input  logic      i_head_pop,
    input  logic      i_load_retired
);

  localparam ctx_t CTX_BULK = 1'b0;
  localparam int unsigned JOB_CNT_W = JOB_W + 1;
  localparam int unsigned LOG_CNT_W = DB_LOG_W + 1;
  localparam int unsigned DEC_CNT_W = DEC_FIFO_W + 1;
  localparam int unsigned WORDS_LOW = DMA_DATA_W;

  // Doorbell log
  ring_idx_t [DB_LOG_DEPTH-1:0] log_end_r;
  seq_t [DB_LOG_DEPTH-1:0] log_seq_r;
  logic [DB_LOG_W-1:0] log_wr_r;
  logic [DB_LOG_W-1:0] log_rd_r;
  logic [LOG_CNT_W-1:0] log_cnt_r;

  // Pending loads
  logic [LOADS_MAX-1:0] pl_valid_r;
  logic [LOADS_MAX-1:0] pl_fetched_r;
  logic [LOADS_MAX-1:0] pl_done_r;
  slot_t [LOADS_MAX-1:0] pl_slot_r;
  ring_idx_t [LOADS_MAX-1:0] pl_index_r;
  load_id_t pl_wr_r;
  load_id_t pl_rd_r;
  load_id_t pl_fetch_r;
  logic [LOAD_CNT_W-1:0] pl_cnt_r;

  // Fetch
  ring_idx_t fetch_idx_r;
  ring_idx_t head_idx_r;
  logic req_valid_r;
  dma_addr_t req_addr_r;
  logic [WORDS_LOW-1:0] beat0_r;

  // Job window
  logic [JOBS-1:0] ent_valid_r;
  logic [JOBS-1:0] ent_filled_r;
  logic [JOBS-1:0] ent_disp_r;
  logic [JOBS-1:0] ent_done_r;
  logic [JOBS-1:0] ent_announced_r;
  load_id_t [JOBS-1:0] ent_load_id_r;
  logic [JOBS-1:0][LOADS_MAX-1:0] ent_mask_r;
  desc_t [JOBS-1:0] ent_desc_r;
  ring_idx_t [JOBS-1:0] ent_index_r;
  seq_t [JOBS-1:0] ent_seq_r;
  result_t [JOBS-1:0] ent_res_r;
  logic [JOBS-1:0] ent_harq_r;
  logic [JOBS-1:0] ent_go_r;
  logic [JOBS-1:0] ent_core_r;
  logic [JOBS-1:0] ent_out_r;
  logic [JOBS-1:0] ent_out_err_r;
  job_idx_t alloc_ptr_r;
  job_idx_t fill_ptr_r;
  job_idx_t head_ptr_r;
  logic [JOB_CNT_W-1:0] ent_cnt_r;

  // Dispatch
  logic cand_valid_r;
  job_idx_t cand_idx_r;
  desc_t cand_desc_r;

  logic load_busy_r;
  job_idx_t load_idx_r;
  logic load_valid_r;
  logic enc_busy_r;
  job_idx_t enc_idx_r;
  logic enc_valid_r;
  logic harq_busy_r;
  job_idx_t harq_idx_r;
  logic harq_valid_r;
  logic harq_lock_en_r;
  proc_t harq_lock_proc_r;
  logic [HARQ_PROCS-1:0] lock_r;

  // Core start and the decode stages after it
  logic go_pend_r;
  job_idx_t go_idx_r;
  logic start_valid_r;
  job_idx_t start_idx_r;
  logic core_go_r;
  logic out_valid_r;
  job_idx_t [DEC_FIFO_DEPTH-1:0] core_fifo_r;
  logic [DEC_FIFO_W-1:0] core_wr_r;
  logic [DEC_FIFO_W-1:0] core_rd_r;
  logic [DEC_CNT_W-1:0] core_cnt_r;
  job_idx_t [DEC_FIFO_DEPTH-1:0] out_fifo_r;
  logic [DEC_FIFO_W-1:0] out_wr_r;
  logic [DEC_FIFO_W-1:0] out_rd_r;
  logic [DEC_CNT_W-1:0] out_cnt_r;

  // Engine job payloads
  slot_t load_slot_r;
  logic [31:0] load_addr_r;
  logic [31:0] load_len_r;
  // Each job register keeps the whole descriptor, and its engine takes only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t enc_desc_r;
  desc_t harq_desc_r;
  desc_t start_desc_r;
  /* verilator lint_on UNUSEDSIGNAL */
  code_par_t enc_par_r;
  code_par_t harq_par_r;
  logic [31:0] harq_base_r;
  code_par_t start_par_r;
  chan_par_t [CHAN_PARS-1:0] start_chan_r;
  logic [COL_W:0] start_info_r;
  dma_len_t out_len_r;

  // ------------------------------------------------------------------
  // Fetch
  // ------------------------------------------------------------------

  ring_idx_t ring_mask;
  ring_idx_t fetch_next;
  logic fetch_fire;
  logic pl_fetch_hit;
  logic rsp_take;
  logic rsp_last;
  desc_t fill_desc;
  logic fill_err;
  logic [7:0] fill_error;
  logic [7:0] fill_detail;
  logic fill_host_err;
  job_idx_t fill_ptr;

  assign ring_mask = size_mask(i_bulk_size);
  assign fetch_next = (fetch_idx_r + 1'b1) & ring_mask;
  assign fetch_fire = i_ctrl_en && !i_fatal && !req_valid_r && (fetch_idx_r != i_bulk_tail) &&
      (ent_cnt_r != JOB_CNT_W'(JOBS)) && (log_cnt_r != '0);
  assign pl_fetch_hit = pl_valid_r[pl_fetch_r] && !pl_fetched_r[pl_fetch_r] &&
      (pl_index_r[pl_fetch_r] == fetch_idx_r);

  assign o_desc_req_valid = req_valid_r;
  assign o_desc_req = '{addr: req_addr_r, len: DMA_LEN_W'(DESC_FETCH_BYTES), tag: '0};
  assign o_desc_rsp_ready = 1'b1;

  assign rsp_take = i_desc_rsp_valid;
  assign rsp_last = rsp_take && i_desc_rsp.last;
  assign fill_ptr = fill_ptr_r;
  assign fill_err = i_desc_rsp.err;
  assign fill_desc = fill_err ? '0 : desc_t'({i_desc_rsp.data[DESC_W-WORDS_LOW-1:0], beat0_r});

  // Checks made on the descriptor alone
  always_comb begin
    fill_error  = ERR_NONE;
    fill_detail = '0;
    if (fill_err) begin
      fill_error  = ERR_READ;
      fill_detail = DETAIL_READ_DESC;
    end else if ((fill_desc.job_type == JOB_NONE) || (fill_desc.job_type > JOB_LOAD)) begin
      fill_error  = ERR_JOB_TYPE;
      fill_detail = 8'(fill_desc.job_type);
    end else if (ent_announced_r[fill_ptr] && (fill_desc.job_type != JOB_LOAD)) begin
      fill_error  = ERR_LOAD_DOORBELL;
      fill_detail = DETAIL_LOAD_NOT_LOAD;
    end else if (ent_announced_r[fill_ptr] &&
                 (fill_desc.slot != pl_slot_r[ent_load_id_r[fill_ptr]])) begin
      fill_error  = ERR_LOAD_DOORBELL;
      fill_detail = DETAIL_LOAD_OTHER_SLOT;
    end else if (!ent_announced_r[fill_ptr] && (fill_desc.job_type == JOB_LOAD)) begin
      fill_error  = ERR_LOAD_DOORBELL;
      fill_detail = DETAIL_LOAD_BY_TAIL;
    end
  end

  assign fill_host_err = (fill_error != ERR_NONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_idx_r <= '0;
      head_idx_r  <= '0;
      req_valid_r <= 1'b0;
    end else begin
      if (req_valid_r && i_desc_req_ready) begin
        req_valid_r <= 1'b0;
      end
      if (fetch_fire) begin
        req_valid_r <= 1'b1;
        fetch_idx_r <= fetch_next;
      end
      if (rsp_last) begin
        head_idx_r <= (head_idx_r + 1'b1) & ring_mask;
      end
      if (i_bulk_cfg) begin
        fetch_idx_r <= '0;
        head_idx_r  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_fire) begin
      req_addr_r <= i_bulk_base + DMA_ADDR_W'({fetch_idx_r, DESC_SHIFT'(0)});
    end
    if (rsp_take && !i_desc_rsp.last) begin
      beat0_r <= i_desc_rsp.data;
    end
  end

  // Doorbell log: one entry per doorbell whose entries are not all fetched
  logic log_pop;
  assign log_pop = fetch_fire && (fetch_next == log_end_r[log_rd_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_wr_r  <= '0;
      log_rd_r  <= '0;
      log_cnt_r <= '0;
    end else if (i_bulk_cfg) begin
      log_wr_r  <= '0;
      log_rd_r  <= '0;
      log_cnt_r <= '0;
    end else begin
      if (i_db_valid) begin
        log_wr_r <= log_wr_r + 1'b1;
      end
      if (log_pop) begin
        log_rd_r <= log_rd_r + 1'b1;
      end
      log_cnt_r <= log_cnt_r + LOG_CNT_W'(i_db_valid) - LOG_CNT_W'(log_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_db_valid) begin
      log_end_r[log_wr_r] <= i_db_end;
      log_seq_r[log_wr_r] <= i_db_seq;
    end
  end

  assign o_bulk_head   = head_idx_r;
  assign o_db_log_full = (log_cnt_r == LOG_CNT_W'(DB_LOG_DEPTH));

  // ------------------------------------------------------------------
  // Pending loads
  // ------------------------------------------------------------------

  logic [LOADS_MAX-1:0] pl_done_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pl_valid_r <= '0;
      pl_fetched_r <= '0;
      pl_done_r <= '0;
      pl_wr_r <= '0;
      pl_rd_r <= '0;
      pl_fetch_r <= '0;
      pl_cnt_r <= '0;
    end else if (i_bulk_cfg) begin
      // Configuration is refused while busy, so only unfetched loads are dropped here
      pl_valid_r <= '0;
      pl_fetched_r <= '0;
      pl_done_r <= '0;
      pl_wr_r <= '0;
      pl_rd_r <= '0;
      pl_fetch_r <= '0;
      pl_cnt_r <= '0;
    end else begin
      pl_done_r <= pl_done_r | pl_done_set;
      if (i_db_valid && i_db_load) begin
        pl_valid_r[pl_wr_r] <= 1'b1;
        pl_fetched_r[pl_wr_r] <= 1'b0;
        pl_done_r[pl_wr_r] <= 1'b0;
        pl_wr_r <= pl_wr_r + 1'b1;
      end
      if (fetch_fire && pl_fetch_hit) begin
        pl_fetched_r[pl_fetch_r] <= 1'b1;
        pl_fetch_r <= pl_fetch_r + 1'b1;
      end
      if (i_load_retired) begin
        pl_valid_r[pl_rd_r] <= 1'b0;
        pl_rd_r <= pl_rd_r + 1'b1;
      end
      pl_cnt_r <= pl_cnt_r + LOAD_CNT_W'(i_db_valid && i_db_load) - LOAD_CNT_W'(i_load_retired);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_db_valid && i_db_load) begin
      pl_slot_r[pl_wr_r]  <= i_db_slot;
      pl_index_r[pl_wr_r] <= i_db_index;
    end
  end

  assign o_loads = pl_cnt_r;

  // ------------------------------------------------------------------
  // Window state
  // ------------------------------------------------------------------

  logic [JOBS-1:0] ent_done;
  logic [JOBS-1:0] ent_is_dec;
  logic [JOBS-1:0] ent_blocked;
  logic [JOBS-1:0][JOBS-1:0] ent_older;
  job_idx_t [JOBS-1:0] ent_age;

  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      ent_age[i] = job_idx_t'(i) - head_ptr_r;
      ent_is_dec[i] = (ent_desc_r[i].job_type == JOB_DECODE);
      ent_done[i] = ent_done_r[i] ||
          (ent_is_dec[i] && ent_harq_r[i] && (!ent_go_r[i] || (ent_core_r[i] && ent_out_r[i])));
    end
    for (int i = 0; i < JOBS; i++) begin
      for (int j = 0; j < JOBS; j++) begin
        ent_older[i][j] = ent_valid_r[j] && (ent_age[j] < ent_age[i]);
      end
    end
  end

  // Load rules: a load waits for every older job of its bank, a table job for older loads of its bank
  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      ent_blocked[i] = 1'b0;
      if (ent_desc_r[i].job_type == JOB_LOAD) begin
        for (int j = 0; j < JOBS; j++) begin
          if (ent_older[i][j] && !ent_done[j] &&
              (ent_desc_r[j].slot[BANK_BIT] == ent_desc_r[i].slot[BANK_BIT])) begin
            ent_blocked[i] = 1'b1;
          end
        end
      end else begin
        for (int k = 0; k < LOADS_MAX; k++) begin
          if (ent_mask_r[i][k] && pl_valid_r[k] && !pl_done_r[k] &&
              (pl_slot_r[k][BANK_BIT] == ent_desc_r[i].slot[BANK_BIT])) begin
            ent_blocked[i] = 1'b1;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Dispatch, stage 1: the oldest entry not held
  // ------------------------------------------------------------------

  logic disp_fire;
  logic [JOBS-1:0] ent_ready;
  logic cand_found;
  job_idx_t cand_idx;

  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      ent_ready[i] = ent_valid_r[i] && ent_filled_r[i] && !ent_disp_r[i] && !ent_done[i] &&
          !ent_blocked[i] && !(disp_fire && (cand_idx_r == job_idx_t'(i)));
    end
    cand_found = 1'b0;
    cand_idx   = head_ptr_r;
    for (int k = JOBS - 1; k >= 0; k--) begin
      if (ent_ready[head_ptr_r+job_idx_t'(k)]) begin
        cand_found = 1'b1;
        cand_idx   = head_ptr_r + job_idx_t'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= cand_found;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_idx_r  <= cand_idx;
    cand_desc_r <= ent_desc_r[cand_idx];
  end

  // ------------------------------------------------------------------
  // Dispatch, stage 2: engine checks
  // ------------------------------------------------------------------

  logic cand_slot_bad;
  logic disp_slot_err;
  logic disp_load;
  logic disp_enc;
  logic disp_harq;
  logic harq_free;

  assign cand_slot_bad = (cand_desc_r.job_type != JOB_LOAD) && !i_slot_valid[cand_desc_r.slot];
  assign harq_free = !harq_busy_r && !go_pend_r && !start_valid_r && !core_go_r &&
      !(cand_desc_r.harq_en && lock_r[cand_desc_r.harq_proc]);

  always_comb begin
    disp_slot_err = 1'b0;
    disp_load = 1'b0;
    disp_enc = 1'b0;
    disp_harq = 1'b0;
    if (cand_valid_r && !i_fatal) begin
      if (cand_slot_bad) begin
        disp_slot_err = 1'b1;
      end else begin
        unique case (cand_desc_r.job_type)
          JOB_LOAD: disp_load = !load_busy_r;
          JOB_ENCODE: disp_enc = !enc_busy_r;
          JOB_DECODE: disp_harq = harq_free;
          default: ;
        endcase
      end
    end
  end

  assign disp_fire = disp_slot_err || disp_load || disp_enc || disp_harq;

  // ------------------------------------------------------------------
  // Engine hand-off
  // ------------------------------------------------------------------

  logic load_done;
  logic enc_done;
  logic harq_done;
  logic harq_go;
  logic start_load;
  logic start_take;
  logic core_stat;
  logic out_done;
  logic harq_done_go;

  assign load_done = i_load_done_valid;
  assign enc_done = i_enc_done_valid;
  assign harq_done = i_harq_done_valid;
  assign harq_go = i_harq_go_valid;
  assign core_stat = i_core_stat_valid;
  assign out_done = i_out_done_valid;
  assign harq_done_go = ent_go_r[harq_idx_r] || harq_go;

  assign start_load = go_pend_r && !start_valid_r && !out_valid_r &&
      (core_cnt_r != DEC_CNT_W'(DEC_FIFO_DEPTH)) && (out_cnt_r != DEC_CNT_W'(DEC_FIFO_DEPTH));
  assign start_take = start_valid_r && i_core_start_ready[CTX_BULK];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_busy_r <= 1'b0;
      load_valid_r <= 1'b0;
      enc_busy_r <= 1'b0;
      enc_valid_r <= 1'b0;
      harq_busy_r <= 1'b0;
      harq_valid_r <= 1'b0;
      harq_lock_en_r <= 1'b0;
      lock_r <= '0;
      go_pend_r <= 1'b0;
      start_valid_r <= 1'b0;
      core_go_r <= 1'b0;
      out_valid_r <= 1'b0;
      core_wr_r <= '0;
      core_rd_r <= '0;
      core_cnt_r <= '0;
      out_wr_r <= '0;
      out_rd_r <= '0;
      out_cnt_r <= '0;
    end else begin
      // Loads
      if (load_valid_r && i_load_ready) begin
        load_valid_r <= 1'b0;
      end
      if (disp_load) begin
        load_busy_r  <= 1'b1;
        load_valid_r <= 1'b1;
      end else if (load_done) begin
        load_busy_r <= 1'b0;
      end

      // Encodes
      if (enc_valid_r && i_enc_ready) begin
        enc_valid_r <= 1'b0;
      end
      if (disp_enc) begin
        enc_busy_r  <= 1'b1;
        enc_valid_r <= 1'b1;
      end else if (enc_done) begin
        enc_busy_r <= 1'b0;
      end

      // Decodes and the HARQ process lock
      if (harq_valid_r && i_harq_ready) begin
        harq_valid_r <= 1'b0;
      end
      if (disp_harq) begin
        harq_busy_r <= 1'b1;
        harq_valid_r <= 1'b1;
        harq_lock_en_r <= cand_desc_r.harq_en;
        if (cand_desc_r.harq_en) begin
          lock_r[cand_desc_r.harq_proc] <= 1'b1;
        end
      end else if (harq_done) begin
        harq_busy_r <= 1'b0;
        harq_lock_en_r <= 1'b0;
        if (harq_lock_en_r) begin
          lock_r[harq_lock_proc_r] <= 1'b0;
        end
      end

      // Go from irb_harq becomes the core start, and go follows the accept
      if (harq_go) begin
        go_pend_r <= 1'b1;
      end else if (start_load) begin
        go_pend_r <= 1'b0;
      end
      if (start_load) begin
        start_valid_r <= 1'b1;
      end else if (start_take) begin
        start_valid_r <= 1'b0;
      end
      core_go_r <= start_take;
      if (start_take) begin
        out_valid_r <= 1'b1;
      end else if (i_out_ready) begin
        out_valid_r <= 1'b0;
      end

      // Decode jobs in the core and in the output writer, in start order
      if (start_take) begin
        core_wr_r <= core_wr_r + 1'b1;
        out_wr_r  <= out_wr_r + 1'b1;
      end
      if (core_stat) begin
        core_rd_r <= core_rd_r + 1'b1;
      end
      if (out_done) begin
        out_rd_r <= out_rd_r + 1'b1;
      end
      core_cnt_r <= core_cnt_r + DEC_CNT_W'(start_take) - DEC_CNT_W'(core_stat);
      out_cnt_r  <= out_cnt_r + DEC_CNT_W'(start_take) - DEC_CNT_W'(out_done);
    end
  end

  // Engine payloads
  logic [  COL_W:0] start_info;
  logic [COL_W+3:0] out_bits;
  logic [COL_W+3:0] out_bytes;

  assign start_info = i_slot_par[ent_desc_r[go_idx_r].slot].k - ent_desc_r[go_idx_r].s[COL_W:0];
  assign out_bits = (i_slot_par[ent_desc_r[go_idx_r].slot].field == FIELD_GF256) ?
      {start_info, 3'b000} : ({start_info, 2'b00} + {1'b0, start_info, 1'b0});
  assign out_bytes = (out_bits + (COL_W + 4)'(7)) >> 3;

  always_ff @(posedge i_clk) begin
    if (disp_load) begin
      load_idx_r  <= cand_idx_r;
      load_slot_r <= cand_desc_r.slot;
      load_addr_r <= cand_desc_r.src_addr;
      load_len_r  <= cand_desc_r.src_len;
    end
    if (disp_enc) begin
      enc_idx_r  <= cand_idx_r;
      enc_desc_r <= cand_desc_r;
      enc_par_r  <= i_slot_par[cand_desc_r.slot];
    end
    if (disp_harq) begin
      harq_idx_r <= cand_idx_r;
      harq_desc_r <= cand_desc_r;
      harq_par_r <= i_slot_par[cand_desc_r.slot];
      harq_base_r <= i_harq_base[cand_desc_r.harq_proc];
      harq_lock_proc_r <= cand_desc_r.harq_proc;
    end
    if (harq_go) begin
      go_idx_r <= harq_idx_r;
    end
    if (start_load) begin
      start_idx_r <= go_idx_r;
      start_desc_r <= ent_desc_r[go_idx_r];
      start_par_r <= i_slot_par[ent_desc_r[go_idx_r].slot];
      start_chan_r <= i_slot_chan[ent_desc_r[go_idx_r].slot];
      start_info_r <= start_info;
      out_len_r <= DMA_LEN_W'(out_bytes);
    end
    if (start_take) begin
      core_fifo_r[core_wr_r] <= start_idx_r;
      out_fifo_r[out_wr_r]   <= start_idx_r;
    end
  end

  assign o_load_valid = load_valid_r;
  assign o_load_slot = load_slot_r;
  assign o_load_addr = load_addr_r;
  assign o_load_len = load_len_r;
  assign o_load_done_ready = 1'b1;

  assign o_enc_valid = enc_valid_r;
  assign o_enc_slot = enc_desc_r.slot;
  assign o_enc_par = enc_par_r;
  assign o_enc_s = enc_desc_r.s;
  assign o_enc_pn = enc_desc_r.pn;
  assign o_enc_rv = enc_desc_r.rv;
  assign o_enc_e = enc_desc_r.e;
  assign o_enc_dst_stream = enc_desc_r.dst_stream;
  assign o_enc_src_addr = enc_desc_r.src_addr;
  assign o_enc_src_len = enc_desc_r.src_len;
  assign o_enc_dst_addr = enc_desc_r.dst_addr;
  assign o_enc_done_ready = 1'b1;

  assign o_harq_valid = harq_valid_r;
  assign o_harq_ctx = CTX_BULK;
  assign o_harq_slot = harq_desc_r.slot;
  assign o_harq_par = harq_par_r;
  assign o_harq_s = harq_desc_r.s;
  assign o_harq_pn = harq_desc_r.pn;
  assign o_harq_rv = harq_desc_r.rv;
  assign o_harq_e = harq_desc_r.e;
  assign o_harq_max_iter = harq_desc_r.max_iter;
  assign o_harq_src_stream = harq_desc_r.src_stream;
  assign o_harq_src_addr = harq_desc_r.src_addr;
  assign o_harq_src_len = harq_desc_r.src_len;
  assign o_harq_harq_en = harq_desc_r.harq_en;
  assign o_harq_harq_combine = harq_desc_r.harq_combine;
  assign o_harq_harq_base = harq_base_r;
  assign o_harq_done_ready = 1'b1;

  assign o_core_start_valid = start_valid_r;
  assign o_core_start_ctx = CTX_BULK;
  assign o_core_start_slot = start_desc_r.slot;
  assign o_core_start_par = start_par_r;
  assign o_core_start_max_iter = start_desc_r.max_iter;
  assign o_core_start_deadline = start_desc_r.deadline;
  assign o_core_start_info = start_info_r;
  assign o_core_start_chan_par = start_chan_r;
  assign o_core_go_valid = core_go_r;
  assign o_core_go_ctx = CTX_BULK;
  assign o_core_stat_ready = 1'b1;

  assign o_out_valid = out_valid_r;
  assign o_out_ctx = CTX_BULK;
  assign o_out_dst_stream = start_desc_r.dst_stream;
  assign o_out_dst_addr = start_desc_r.dst_addr;
  assign o_out_len = out_len_r;
  assign o_out_tag = start_desc_r.tag;
  assign o_out_done_ready = 1'b1;

  // ------------------------------------------------------------------
  // Window updates
  // ------------------------------------------------------------------

  job_idx_t core_head;
  job_idx_t out_head;
  logic head_pop;

  assign core_head = core_fifo_r[core_rd_r];
  assign out_head  = out_fifo_r[out_rd_r];
  assign head_pop  = i_head_pop;

  always_comb begin
    pl_done_set = '0;
    if (load_done) begin
      pl_done_set[ent_load_id_r[load_idx_r]] = 1'b1;
    end
    if (rsp_last && ent_announced_r[fill_ptr] && fill_host_err) begin
      pl_done_set[ent_load_id_r[fill_ptr]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_valid_r <= '0;
      ent_filled_r <= '0;
      ent_disp_r <= '0;
      ent_done_r <= '0;
      ent_harq_r <= '0;
      ent_go_r <= '0;
      ent_core_r <= '0;
      ent_out_r <= '0;
      ent_announced_r <= '0;
      ent_mask_r <= '0;
      alloc_ptr_r <= '0;
      fill_ptr_r <= '0;
      head_ptr_r <= '0;
      ent_cnt_r <= '0;
    end else begin
      // Allocate at the request
      if (fetch_fire) begin
        ent_valid_r[alloc_ptr_r] <= 1'b1;
        ent_filled_r[alloc_ptr_r] <= 1'b0;
        ent_disp_r[alloc_ptr_r] <= 1'b0;
        ent_done_r[alloc_ptr_r] <= 1'b0;
        ent_harq_r[alloc_ptr_r] <= 1'b0;
        ent_go_r[alloc_ptr_r] <= 1'b0;
        ent_core_r[alloc_ptr_r] <= 1'b0;
        ent_out_r[alloc_ptr_r] <= 1'b0;
        ent_announced_r[alloc_ptr_r] <= pl_fetch_hit;
        ent_mask_r[alloc_ptr_r] <= pl_valid_r & pl_fetched_r & ~pl_done_r;
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end

      // Fill at the last beat
      if (rsp_last) begin
        ent_filled_r[fill_ptr] <= 1'b1;
        ent_done_r[fill_ptr] <= fill_host_err;
        fill_ptr_r <= fill_ptr_r + 1'b1;
      end

      if (disp_fire) begin
        ent_disp_r[cand_idx_r] <= 1'b1;
      end
      if (disp_slot_err) begin
        ent_done_r[cand_idx_r] <= 1'b1;
      end
      if (load_done) begin
        ent_done_r[load_idx_r] <= 1'b1;
      end
      if (enc_done) begin
        ent_done_r[enc_idx_r] <= 1'b1;
      end
      if (harq_done) begin
        ent_harq_r[harq_idx_r] <= 1'b1;
      end
      if (harq_go) begin
        ent_go_r[harq_idx_r] <= 1'b1;
      end
      if (core_stat) begin
        ent_core_r[core_head] <= 1'b1;
      end
      if (out_done) begin
        ent_out_r[out_head] <= 1'b1;
      end

      // A retired load no longer holds anyone
      if (i_load_retired) begin
        for (int i = 0; i < JOBS; i++) begin
          ent_mask_r[i][pl_rd_r] <= 1'b0;
        end
      end

      if (head_pop) begin
        ent_valid_r[head_ptr_r] <= 1'b0;
        head_ptr_r <= head_ptr_r + 1'b1;
      end
      ent_cnt_r <= ent_cnt_r + JOB_CNT_W'(fetch_fire) - JOB_CNT_W'(head_pop);
    end
  end

  // Window payload and results
  always_ff @(posedge i_clk) begin
    if (fetch_fire) begin
      ent_load_id_r[alloc_ptr_r] <= pl_fetch_r;
      ent_index_r[alloc_ptr_r] <= fetch_idx_r;
      ent_seq_r[alloc_ptr_r] <= log_seq_r[log_rd_r];
      ent_res_r[alloc_ptr_r].error <= ERR_NONE;
      ent_res_r[alloc_ptr_r].detail <= '0;
      ent_out_err_r[alloc_ptr_r] <= 1'b0;
    end

    if (rsp_last) begin
      ent_desc_r[fill_ptr] <= fill_desc;
      if (fill_host_err) begin
        ent_res_r[fill_ptr].error <= fill_error;
        ent_res_r[fill_ptr].detail <= fill_detail;
        ent_res_r[fill_ptr].start_ts <= i_now;
        ent_res_r[fill_ptr].stop_ts <= i_now;
        ent_res_r[fill_ptr].end_ts <= i_now;
      end
    end

    if (disp_slot_err) begin
      ent_res_r[cand_idx_r].error <= ERR_SLOT_INVALID;
      ent_res_r[cand_idx_r].detail <= 8'(cand_desc_r.slot);
      ent_res_r[cand_idx_r].start_ts <= i_now;
      ent_res_r[cand_idx_r].stop_ts <= i_now;
      ent_res_r[cand_idx_r].end_ts <= i_now;
    end

    if (load_done) begin
      ent_res_r[load_idx_r].error <= i_load_done_error;
      ent_res_r[load_idx_r].detail <= i_load_done_detail;
      ent_res_r[load_idx_r].start_ts <= i_load_done_start_ts;
      ent_res_r[load_idx_r].stop_ts <= i_load_done_stop_ts;
      ent_res_r[load_idx_r].end_ts <= i_load_done_stop_ts;
    end

    if (enc_done) begin
      ent_res_r[enc_idx_r].error <= i_enc_done_error;
      ent_res_r[enc_idx_r].detail <= i_enc_done_detail;
      ent_res_r[enc_idx_r].start_ts <= i_enc_done_start_ts;
      ent_res_r[enc_idx_r].stop_ts <= i_enc_done_stop_ts;
      ent_res_r[enc_idx_r].end_ts <= i_enc_done_end_ts;
    end

    if (harq_done) begin
      ent_res_r[harq_idx_r].error  <= i_harq_done_error;
      ent_res_r[harq_idx_r].detail <= i_harq_done_detail;
      if (!harq_done_go) begin
        ent_res_r[harq_idx_r].start_ts <= i_now;
        ent_res_r[harq_idx_r].stop_ts  <= i_now;
        ent_res_r[harq_idx_r].end_ts   <= i_now;
      end
    end

    if (core_stat) begin
      ent_res_r[core_head].converged <= i_core_stat_converged;
      ent_res_r[core_head].deadline_cut <= i_core_stat_deadline_cut;
      ent_res_r[core_head].iter <= i_core_stat_iter;
      ent_res_r[core_head].rows <= i_core_stat_rows;
      ent_res_r[core_head].weight <= i_core_stat_weight;
      ent_res_r[core_head].start_ts <= i_core_stat_start_ts;
      ent_res_r[core_head].stop_ts <= i_core_stat_stop_ts;
    end

    if (out_done) begin
      ent_res_r[out_head].end_ts <= i_out_done_end_ts;
      ent_out_err_r[out_head] <= i_out_done_err;
    end
  end

  // Head of the window for retirement
  assign o_head_valid = ent_valid_r[head_ptr_r] && ent_filled_r[head_ptr_r] && ent_done[head_ptr_r];
  assign o_head = '{
          desc: ent_desc_r[head_ptr_r],
          index: ent_index_r[head_ptr_r],
          seq: ent_seq_r[head_ptr_r],
          urgent: 1'b0,
          announced: ent_announced_r[head_ptr_r],
          out_err: ent_out_err_r[head_ptr_r],
          result: ent_res_r[head_ptr_r]
      };

  assign o_busy = (ent_cnt_r != '0) || req_valid_r;

  // Descriptor requests are whole beats with tag 0
  logic unused;
  assign unused = ^{i_desc_rsp.bytes, i_desc_rsp.tag};

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_req_valid && !i_desc_req_ready |=> o_desc_req_valid && $stable(
      o_desc_req
  ));

  a_fill_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_take |-> ent_valid_r[fill_ptr] && !ent_filled_r[fill_ptr]);

  a_log_covers_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fetch_idx_r != i_bulk_tail) |-> (log_cnt_r != '0));

  a_log_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_db_valid |-> !o_db_log_full);

  a_loads_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_db_valid && i_db_load |-> (pl_cnt_r != LOAD_CNT_W'(LOADS_MAX)));

  a_cfg_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bulk_cfg |-> !o_busy);

  a_pop_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_pop |-> o_head_valid);

  a_load_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      o_load_addr
  ));

  a_enc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_enc_valid && !i_enc_ready |=> o_enc_valid && $stable(
      o_enc_src_addr
  ));

  a_harq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_harq_valid && !i_harq_ready |=> o_harq_valid && $stable(
      o_harq_src_addr
  ));

  a_start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_start_valid && !i_core_start_ready[CTX_BULK] |=> o_core_start_valid);

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_dst_addr
  ));

  a_done_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load_done |-> load_busy_r) and (enc_done |-> enc_busy_r) and (harq_done |-> harq_busy_r));

  a_load_done_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_done |-> (i_load_done_slot == load_slot_r));

  a_bulk_context_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (harq_go |-> i_harq_go_ctx == CTX_BULK) and (harq_done |-> i_harq_done_ctx == CTX_BULK) and
      (core_stat |-> i_core_stat_ctx == CTX_BULK) and (out_done |-> i_out_done_ctx == CTX_BULK));

  a_go_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) harq_go |-> !go_pend_r && harq_busy_r);

  a_stat_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (core_stat |-> core_cnt_r != '0) and (out_done |-> out_cnt_r != '0));

  a_lock_free_at_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      disp_harq && cand_desc_r.harq_en |-> !lock_r[cand_desc_r.harq_proc]);
`endif

endmodule
