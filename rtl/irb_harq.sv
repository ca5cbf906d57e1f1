// De-rate-matching of decode job samples into the decoder core, with HARQ combining
// We first write every column to the core with its starting record (the stored HARQ record or zero)
// and keep the column map on the way. Samples then arrive as bytes, m of them make a transmitted
// symbol, and each symbol is added into its column's running record and written to the core again,
// one symbol per cycle. The core keeps the last write of a column. The write-back reads the
// running records out in column order.
module irb_harq
  import irb_pkg::*;
  import irb_host_pkg::ERR_NONE;
  import irb_host_pkg::ERR_READ;
  import irb_host_pkg::ERR_WRITE;
  import irb_host_pkg::ERR_FIELD;
  import irb_host_pkg::ERR_LENGTH;
  import irb_host_pkg::ERR_STREAM_LENGTH;
  import irb_dma_pkg::*;
#(
    parameter  int unsigned CTX_N  = 2,
    localparam int unsigned POS_W  = COL_W + 1,
    localparam int unsigned STRM_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic             i_job_valid,
    output logic             o_job_ready,
    input  ctx_t             i_job_ctx,
    input  slot_t            i_job_slot,
    input  code_par_t        i_job_par,
    input  logic      [15:0] i_job_s,
    input  logic      [15:0] i_job_pn,
    input  logic      [ 1:0] i_job_rv,
    input  logic      [15:0] i_job_e,
    input  iter_t            i_job_max_iter,
    input  logic             i_job_src_stream,
    input  logic      [31:0] i_job_src_addr,
    input  logic      [31:0] i_job_src_len,
    input  logic             i_job_harq_en,
    input  logic             i_job_harq_combine,
    input  logic      [31:0] i_job_harq_base,

    // Samples complete
    output logic o_go_valid,
    output ctx_t o_go_ctx,

    // Result
    output logic       o_done_valid,
    input  logic       i_done_ready,
    output ctx_t       o_done_ctx,
    output logic [7:0] o_done_error,
    output logic [7:0] o_done_detail,

    // Column map
    output logic  o_col_req,
    input  logic  i_col_ack,
    output slot_t o_col_slot,
    output col_t  o_col_col,
    input  bank_t i_col_bank,
    input  addr_t i_col_addr,

    // Memory reads, one client per context
    output logic         [CTX_N-1:0] o_rd_req_valid,
    input  logic         [CTX_N-1:0] i_rd_req_ready,
    output dma_req_t     [CTX_N-1:0] o_rd_req,
    input  logic         [CTX_N-1:0] i_rd_rsp_valid,
    output logic         [CTX_N-1:0] o_rd_rsp_ready,
    input  dma_rd_beat_t [CTX_N-1:0] i_rd_rsp,

    // HARQ write-back, one client per context
    output logic     [CTX_N-1:0]                 o_wr_req_valid,
    input  logic     [CTX_N-1:0]                 i_wr_req_ready,
    output dma_req_t [CTX_N-1:0]                 o_wr_req,
    output logic     [CTX_N-1:0]                 o_wr_data_valid,
    input  logic     [CTX_N-1:0]                 i_wr_data_ready,
    output logic     [CTX_N-1:0][DMA_DATA_W-1:0] o_wr_data,
    input  logic     [CTX_N-1:0]                 i_wr_done,
    input  logic     [CTX_N-1:0]                 i_wr_done_err,

    // Input stream
    input  logic              i_strm_valid,
    output logic              o_strm_ready,
    input  logic [STRM_W-1:0] i_strm_data,
    input  logic              i_strm_last,
    input  logic              i_strm_hold_last,

    // Core sample load
    output logic         o_smp_valid,
    input  logic         i_smp_ready,
    output ctx_t         o_smp_ctx,
    output bank_t        o_smp_bank,
    output addr_t        o_smp_addr,
    output sym_samples_t o_smp_data,

    // Core channel hard decisions
    output logic             o_init_valid,
    input  logic [CTX_N-1:0] i_init_ready,
    output ctx_t             o_init_ctx,
    output col_t             o_init_col,
    output sym_t             o_init_sym,

    output logic o_busy
);

  localparam int unsigned COL_LAT = 2;
  localparam int unsigned MAP_DEPTH = 4;
  localparam int unsigned MAP_CNT_W = $clog2(MAP_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WB_DEPTH = 4;
  localparam int unsigned WB_CNT_W = $clog2(WB_DEPTH + 1);
  localparam int unsigned REC_W = SYM_W * SUM_W + COUNT_W;
  localparam int unsigned COUNT_AT_GF64 = 60;
  localparam int unsigned COUNT_AT_GF256 = 80;
  localparam int unsigned SMP_BITS_W = 20;
  localparam int unsigned STRM_BEATS_W = 18;
  localparam int unsigned STRM_BYTES = STRM_W / 8;

  localparam logic [7:0] DETAIL_READ_SAMPLES = 8'd3;
  localparam logic [7:0] DETAIL_READ_HARQ = 8'd4;
  localparam logic [7:0] DETAIL_WRITE_HARQ = 8'd2;

  typedef logic [POS_W-1:0] pos_t;

  typedef enum logic [3:0] {
    HQ_IDLE,
    HQ_CHECK,
    HQ_WAIT_CORE,
    HQ_INIT,
    HQ_SAMPLES,
    HQ_SETTLE,
    HQ_SKIP_STREAM,
    HQ_WB,
    HQ_WB_DONE,
    HQ_RESULT
  } harq_state_e;

  typedef struct packed {
    bank_t bank;
    addr_t addr;
  } place_t;

  typedef struct packed {
    sum_t [SYM_W-1:0] sums;
    count_t count;
  } rec_t;

  typedef struct packed {
    bank_t bank;
    addr_t addr;
    col_t col;
    sym_samples_t samples;
    sym_t hd;
  } core_wr_t;

  harq_state_e state_r;
  harq_state_e state_nxt;

  // Job registers
  ctx_t ctx_r;
  slot_t slot_r;
  field_e field_r;
  pos_t n_r;
  pos_t k_r;
  logic [ROW_W:0] m_r;
  logic [15:0] s_r;
  logic [15:0] pn_r;
  logic [1:0] rv_r;
  logic [15:0] e_r;
  iter_t max_iter_r;
  logic stream_r;
  logic [31:0] src_addr_r;
  logic [31:0] src_len_r;
  logic harq_en_r;
  logic combine_r;
  logic [31:0] base_r;
  pos_t info_r;
  logic [3:0] mbits;

  logic [7:0] error_r;
  logic [7:0] detail_r;
  logic [7:0] check_error;
  logic [7:0] check_detail;
  logic job_take;

  // Sizes
  logic [SMP_BITS_W-1:0] smp_bytes;
  logic [STRM_BEATS_W-1:0] strm_beats;
  logic [SMP_BITS_W-1:0] rec_bytes;

  // Read client of this job
  logic rd_req_pending_r;
  logic rd_samples_r;
  logic rd_valid;
  logic rd_ready;
  dma_rd_beat_t rd_beat;
  logic rd_take;
  logic rd_last_seen_r;
  logic rd_err_r;

  // Column map sweep
  pos_t col_req_idx_r;
  logic [COL_LAT-1:0] col_ack_r;
  logic [MAP_CNT_W-1:0] map_count;
  logic map_empty;
  logic map_full;
  place_t map_head;
  place_t map_resp;
  logic col_credit;
  place_t place_rd;

  // Stored records
  logic rec_half_r;
  logic [DMA_DATA_W/2-1:0] rec64;
  rec_t stored_rec;
  logic rec_avail;
  logic rec_pop_beat;

  // Operations into the accumulator
  pos_t init_idx_r;
  pos_t wb_idx_r;
  logic [15:0] sent_r;
  logic init_op;
  logic add_op;
  logic read_op;
  logic op_valid_r;
  logic op_add_r;
  logic op_write_r;
  col_t op_col_r;
  rec_t op_rec_r;
  logic [SYM_W-1:0][SAMPLE_W-1:0] op_samples_r;
  logic [SYM_W-1:0][SAMPLE_W-1:0] symbol_samples;
  logic acc_valid;
  col_t acc_col;
  logic [REC_W-1:0] acc_rec_raw;
  rec_t acc_rec;
  logic [1:0] in_flight;

  // Sample sources
  logic gear_in_valid;
  logic gear_in_ready;
  logic [DMA_DATA_W-1:0] gear_in_data;
  logic [DMA_CNT_W-1:0] gear_in_units;
  logic gear_out_valid;
  logic [MBITS_GF256*SAMPLE_W-1:0] gear_out;
  logic gear_take;
  logic gear_clear;

  logic [STRM_BEATS_W-1:0] strm_idx_r;
  logic strm_done_r;
  logic strm_last_seen_r;
  logic strm_beat;
  logic strm_is_last;
  logic strm_at_end;
  logic strm_take;

  // Rate-matching walk
  logic seq_init;
  logic seq_ready;
  col_t seq_col;
  logic [POS_W-1:0] seq_ncb;

  // Core writes
  core_wr_t out_entry;
  core_wr_t out_head;
  logic out_push;
  logic out_pop;
  logic out_empty;
  logic out_full;
  logic [OUT_CNT_W-1:0] out_count;
  logic smp_sent_r;
  logic init_sent_r;
  logic smp_fire;
  logic init_fire;
  logic op_credit;

  // Write-back
  logic wb_start;
  logic [WB_CNT_W-1:0] wb_count;
  logic wb_idle;
  logic wb_credit;

  assign mbits = (field_r == FIELD_GF256) ? 4'(MBITS_GF256) : 4'(MBITS_GF64);

  // Job intake
  assign o_job_ready = i_rst_n && state_r == HQ_IDLE;
  assign job_take = i_job_valid && o_job_ready;

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      ctx_r      <= i_job_ctx;
      slot_r     <= i_job_slot;
      field_r    <= i_job_par.field;
      n_r        <= pos_t'(i_job_par.n);
      k_r        <= pos_t'(i_job_par.k);
      m_r        <= i_job_par.m;
      s_r        <= i_job_s;
      pn_r       <= i_job_pn;
      rv_r       <= i_job_rv;
      e_r        <= i_job_e;
      max_iter_r <= i_job_max_iter;
      stream_r   <= i_job_src_stream;
      src_addr_r <= i_job_src_addr;
      src_len_r  <= i_job_src_len;
      harq_en_r  <= i_job_harq_en;
      combine_r  <= i_job_harq_combine;
      base_r     <= i_job_harq_base;
    end
  end

  // Sizes: E m sample bytes, stream beats and record bytes
  assign smp_bytes = (field_r == FIELD_GF256) ? {1'b0, e_r, 3'b000} :
      SMP_BITS_W'({e_r, 2'b00}) + SMP_BITS_W'({e_r, 1'b0});
  assign strm_beats = STRM_BEATS_W'((smp_bytes + SMP_BITS_W'(STRM_BYTES - 1)) >> 3);
  assign rec_bytes = (field_r == FIELD_GF256) ? SMP_BITS_W'({n_r, 4'b0000}) :
      SMP_BITS_W'({n_r, 3'b000});

  // Field and length checks
  always_comb begin
    check_error  = ERR_NONE;
    check_detail = '0;
    if (s_r >= 16'(k_r)) begin
      check_error  = ERR_FIELD;
      check_detail = 8'd1;
    end else if (pn_r >= 16'(m_r)) begin
      check_error  = ERR_FIELD;
      check_detail = 8'd2;
    end else if (e_r == '0) begin
      check_error  = ERR_FIELD;
      check_detail = 8'd3;
    end else if (max_iter_r == '0) begin
      check_error  = ERR_FIELD;
      check_detail = 8'd4;
    end else if (combine_r && !harq_en_r) begin
      check_error  = ERR_FIELD;
      check_detail = 8'd5;
    end else if (stream_r && ctx_r == ctx_t'(0)) begin
      check_error  = ERR_FIELD;
      check_detail = 8'd6;
    end else if (!stream_r && src_len_r != 32'(smp_bytes)) begin
      check_error  = ERR_LENGTH;
      check_detail = 8'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == HQ_CHECK) info_r <= pos_t'(16'(k_r) - s_r);
  end

  // Read client: records first when combining, then samples from memory
  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      o_rd_req_valid[c] = i_rst_n && rd_req_pending_r && ctx_r == ctx_t'(c);
      o_rd_req[c].addr  = rd_samples_r ? src_addr_r : base_r;
      o_rd_req[c].len   = rd_samples_r ? dma_len_t'(smp_bytes) : dma_len_t'(rec_bytes);
      o_rd_req[c].tag   = '0;
      o_rd_rsp_ready[c] = i_rst_n && rd_ready && ctx_r == ctx_t'(c);
    end
  end

  assign rd_valid = i_rd_rsp_valid[ctx_r];
  assign rd_beat  = i_rd_rsp[ctx_r];
  assign rd_take  = rd_valid && rd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_pending_r <= 1'b0;
      rd_samples_r     <= 1'b0;
      rd_last_seen_r   <= 1'b0;
      rd_err_r         <= 1'b0;
    end else begin
      if (state_r == HQ_WAIT_CORE && state_nxt == HQ_INIT && combine_r) begin
        rd_req_pending_r <= 1'b1;
        rd_samples_r     <= 1'b0;
        rd_last_seen_r   <= 1'b0;
      end else if (state_r == HQ_INIT && state_nxt == HQ_SAMPLES && !stream_r) begin
        rd_req_pending_r <= 1'b1;
        rd_samples_r     <= 1'b1;
        rd_last_seen_r   <= 1'b0;
      end else if (i_rd_req_ready[ctx_r]) begin
        rd_req_pending_r <= 1'b0;
      end
      if (state_r == HQ_CHECK) rd_err_r <= 1'b0;
      if (rd_take && rd_beat.last) begin
        rd_last_seen_r <= 1'b1;
        rd_err_r       <= rd_err_r || rd_beat.err;
      end
    end
  end

  // Column map of every column, in order, kept for the sample pass
  assign col_credit = 32'(map_count) + 32'($countones(col_ack_r)) < MAP_DEPTH;
  assign o_col_req  = i_rst_n && state_r == HQ_INIT && col_req_idx_r != n_r && col_credit;
  assign o_col_slot = slot_r;
  assign o_col_col  = col_t'(col_req_idx_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) col_ack_r <= '0;
    else col_ack_r <= {col_ack_r[COL_LAT-2:0], o_col_req && i_col_ack};
  end

  always_ff @(posedge i_clk) begin
    if (state_r == HQ_CHECK) col_req_idx_r <= '0;
    else if (o_col_req && i_col_ack) col_req_idx_r <= col_req_idx_r + 1'b1;
  end

  assign map_resp.bank = i_col_bank;
  assign map_resp.addr = i_col_addr;

  irb_dma_fifo #(
      .DEPTH(MAP_DEPTH),
      .WIDTH($bits(place_t))
  ) u_map_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (col_ack_r[COL_LAT-1]),
      .i_data (map_resp),
      .i_pop  (init_op),
      .o_data (map_head),
      .o_empty(map_empty),
      .o_full (map_full),
      .o_count(map_count)
  );

  irb_ram_ff #(
      .DEPTH(N_MAX),
      .WIDTH($bits(place_t))
  ) u_place (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n && init_op),
      .i_wr_addr(col_t'(init_idx_r)),
      .i_wr_data(map_head),
      .i_rd_addr(acc_col),
      .o_rd_data(place_rd)
  );

  // Stored records, two per beat for GF(64)
  assign rec64 = rec_half_r ? rd_beat.data[DMA_DATA_W-1:DMA_DATA_W/2] : rd_beat.data[DMA_DATA_W/2-1:0];

  always_comb begin
    stored_rec = '0;
    for (int i = 0; i < SYM_W; i++) begin
      if (i < int'(mbits)) stored_rec.sums[i] = rd_beat.data[SUM_W*i+:SUM_W];
    end
    if (field_r == FIELD_GF256) begin
      stored_rec.count = rd_beat.data[COUNT_AT_GF256+:COUNT_W];
    end else begin
      for (int i = 0; i < MBITS_GF64; i++) stored_rec.sums[i] = rec64[SUM_W*i+:SUM_W];
      stored_rec.count = rec64[COUNT_AT_GF64+:COUNT_W];
    end
  end

  assign rec_avail = !combine_r || (rd_valid && !rd_samples_r && !rd_req_pending_r);
  assign rec_pop_beat = init_op && combine_r &&
      (field_r == FIELD_GF256 || rec_half_r || init_idx_r == n_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (state_r == HQ_CHECK) rec_half_r <= 1'b0;
    else if (init_op && combine_r && field_r == FIELD_GF64) rec_half_r <= !rec_half_r;
  end

  // Accumulator operations, issued with room for their outputs
  assign in_flight = 2'(op_valid_r) + 2'(acc_valid);
  assign op_credit = 32'(out_count) + 32'(in_flight) < OUT_DEPTH;
  assign wb_credit = 32'(wb_count) + 32'(in_flight) < WB_DEPTH;

  assign init_op = state_r == HQ_INIT && init_idx_r != n_r && !map_empty && rec_avail && op_credit;
  assign add_op = state_r == HQ_SAMPLES && sent_r != e_r && gear_out_valid && seq_ready && op_credit &&
      !(stream_r && strm_done_r && error_r != ERR_NONE);
  assign read_op = state_r == HQ_WB && wb_idx_r != n_r && wb_credit;
  assign gear_take = add_op;

  always_ff @(posedge i_clk) begin
    if (state_r == HQ_CHECK) begin
      init_idx_r <= '0;
      wb_idx_r   <= '0;
      sent_r     <= '0;
    end else begin
      if (init_op) init_idx_r <= init_idx_r + 1'b1;
      if (read_op) wb_idx_r <= wb_idx_r + 1'b1;
      if (add_op) sent_r <= sent_r + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < SYM_W; i++) begin
      symbol_samples[i] = (i < int'(mbits)) ? gear_out[SAMPLE_W*i+:SAMPLE_W] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) op_valid_r <= 1'b0;
    else op_valid_r <= init_op || add_op || read_op;
  end

  always_ff @(posedge i_clk) begin
    op_add_r     <= add_op;
    op_write_r   <= init_op;
    op_col_r     <= add_op ? seq_col : (init_op ? col_t'(init_idx_r) : col_t'(wb_idx_r));
    op_rec_r     <= combine_r ? stored_rec : '0;
    op_samples_r <= symbol_samples;
  end

  irb_harq_acc u_acc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_field     (field_r),
      .i_op_valid  (op_valid_r),
      .i_op_add    (op_add_r),
      .i_op_write  (op_write_r),
      .i_op_col    (op_col_r),
      .i_op_rec    (op_rec_r),
      .i_op_samples(op_samples_r),
      .o_valid     (acc_valid),
      .o_col       (acc_col),
      .o_rec       (acc_rec_raw)
  );

  assign acc_rec = rec_t'(acc_rec_raw);

  // Sample bytes from memory or from the stream
  assign strm_at_end = strm_idx_r == strm_beats - 1'b1;
  assign strm_is_last = strm_at_end || i_strm_last;
  assign o_strm_ready = i_rst_n && ((state_r == HQ_SAMPLES && stream_r && !strm_done_r &&
      gear_in_ready && !(i_strm_hold_last && strm_is_last)) ||
      (state_r == HQ_SKIP_STREAM && !strm_last_seen_r));
  assign strm_beat = i_strm_valid && o_strm_ready;
  assign strm_take = strm_beat && state_r == HQ_SAMPLES;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strm_done_r      <= 1'b0;
      strm_last_seen_r <= 1'b0;
      strm_idx_r       <= '0;
    end else if (state_r == HQ_CHECK) begin
      strm_done_r      <= 1'b0;
      strm_last_seen_r <= 1'b0;
      strm_idx_r       <= '0;
    end else if (strm_beat) begin
      strm_idx_r <= strm_idx_r + 1'b1;
      if (i_strm_last) strm_last_seen_r <= 1'b1;
      if (strm_is_last) strm_done_r <= 1'b1;
    end
  end

  assign rd_ready = (state_r == HQ_INIT && rd_samples_r == 1'b0 && (rec_pop_beat ||
      init_idx_r == n_r)) || (state_r == HQ_SAMPLES && rd_samples_r && (gear_in_ready ||
      sent_r == e_r));

  assign gear_clear = state_r == HQ_CHECK;
  assign gear_in_valid = stream_r ? strm_take :
      (state_r == HQ_SAMPLES && rd_valid && rd_samples_r && sent_r != e_r);
  assign gear_in_data = stream_r ? DMA_DATA_W'(i_strm_data) : rd_beat.data;
  assign gear_in_units = stream_r ? DMA_CNT_W'(STRM_BYTES) : rd_beat.bytes;

  irb_gearbox #(
      .UNIT_W   (SAMPLE_W),
      .IN_UNITS (DMA_BYTES),
      .OUT_UNITS(MBITS_GF256)
  ) u_samples (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (gear_clear),
      .i_in_valid  (gear_in_valid),
      .o_in_ready  (gear_in_ready),
      .i_in_data   (gear_in_data),
      .i_in_units  (gear_in_units),
      .i_take_units(mbits),
      .o_out_valid (gear_out_valid),
      .i_out_take  (gear_take),
      .o_out_data  (gear_out)
  );

  // Only a job that passed its checks starts the walk, so its buffer is never empty
  assign seq_init = state_r == HQ_CHECK && check_error == ERR_NONE;

  irb_rm_seq u_seq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_init (seq_init),
      .i_k    (k_r),
      .i_m    (pos_t'(m_r)),
      .i_s    (pos_t'(s_r)),
      .i_pn   (pos_t'(pn_r)),
      .i_rv   (rv_r),
      .o_ready(seq_ready),
      .i_step (add_op),
      .o_col  (seq_col),
      .o_ncb  (seq_ncb)
  );

  // Core writes: samples and channel hard decision of each updated column
  always_comb begin
    logic shortened;
    sum_t [MBITS_GF256-1:0] sums;
    shortened = pos_t'(acc_col) >= info_r && pos_t'(acc_col) < k_r;
    sums = '0;
    out_entry.hd = '0;
    for (int i = 0; i < SYM_W; i++) begin
      sums[i] = acc_rec.sums[i];
      out_entry.hd[i] = i < int'(mbits) && $signed(acc_rec.sums[i]) > 0;
    end
    if (shortened || acc_rec.count == '0) out_entry.hd = '0;
    out_entry.bank = place_rd.bank;
    out_entry.addr = place_rd.addr;
    out_entry.col = acc_col;
    out_entry.samples = {sums, acc_rec.count, shortened};
  end

  assign out_push = acc_valid && state_r != HQ_WB && state_r != HQ_WB_DONE;

  irb_dma_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(core_wr_t))
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_data (out_entry),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_count(out_count)
  );

  assign o_smp_valid = i_rst_n && !out_empty && !smp_sent_r;
  assign o_smp_ctx = ctx_r;
  assign o_smp_bank = out_head.bank;
  assign o_smp_addr = out_head.addr;
  assign o_smp_data = out_head.samples;

  assign o_init_valid = i_rst_n && !out_empty && !init_sent_r && i_init_ready[ctx_r];
  assign o_init_ctx = ctx_r;
  assign o_init_col = out_head.col;
  assign o_init_sym = out_head.hd;

  assign smp_fire = o_smp_valid && i_smp_ready;
  assign init_fire = o_init_valid;
  assign out_pop = !out_empty && (smp_sent_r || smp_fire) && (init_sent_r || init_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || out_pop) begin
      smp_sent_r  <= 1'b0;
      init_sent_r <= 1'b0;
    end else begin
      if (smp_fire) smp_sent_r <= 1'b1;
      if (init_fire) init_sent_r <= 1'b1;
    end
  end

  // Write-back
  assign wb_start = state_r != HQ_WB && state_nxt == HQ_WB;

  irb_harq_wb #(
      .CTX_N(CTX_N),
      .DEPTH(WB_DEPTH)
  ) u_wb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_field        (field_r),
      .i_ctx          (ctx_r),
      .i_base         (base_r),
      .i_len          (dma_len_t'(rec_bytes)),
      .i_n            (n_r),
      .i_start        (wb_start),
      .i_valid        (acc_valid && state_r == HQ_WB),
      .i_col          (acc_col),
      .i_rec          (acc_rec_raw),
      .o_count        (wb_count),
      .o_idle         (wb_idle),
      .o_wr_req_valid (o_wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (o_wr_data)
  );

  // Job sequence
  logic pipe_empty;
  logic samples_in;

  assign pipe_empty = !op_valid_r && !acc_valid && out_empty;
  assign samples_in = stream_r ? (strm_done_r && (sent_r == e_r || error_r != ERR_NONE)) :
      (sent_r == e_r && rd_last_seen_r && !rd_req_pending_r);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      HQ_IDLE: if (job_take) state_nxt = HQ_CHECK;
      HQ_CHECK: begin
        if (check_error == ERR_NONE) state_nxt = HQ_WAIT_CORE;
        else state_nxt = (stream_r && ctx_r != ctx_t'(0)) ? HQ_SKIP_STREAM : HQ_RESULT;
      end
      HQ_WAIT_CORE: if (i_init_ready[ctx_r]) state_nxt = HQ_INIT;
      HQ_INIT: begin
        if (init_idx_r == n_r && (!combine_r || (rd_last_seen_r && !rd_req_pending_r))) begin
          if (!rd_err_r) state_nxt = HQ_SAMPLES;
          else state_nxt = stream_r ? HQ_SKIP_STREAM : HQ_RESULT;
        end
      end
      HQ_SAMPLES: if (samples_in) state_nxt = HQ_SETTLE;
      HQ_SETTLE: begin
        if (pipe_empty) begin
          if (error_r != ERR_NONE || rd_err_r) begin
            state_nxt = (stream_r && !strm_last_seen_r) ? HQ_SKIP_STREAM : HQ_RESULT;
          end else begin
            state_nxt = harq_en_r ? HQ_WB : HQ_RESULT;
          end
        end
      end
      HQ_SKIP_STREAM: if (strm_last_seen_r) state_nxt = HQ_RESULT;
      HQ_WB: if (wb_idx_r == n_r && pipe_empty && wb_idle) state_nxt = HQ_WB_DONE;
      HQ_WB_DONE: if (i_wr_done[ctx_r]) state_nxt = HQ_RESULT;
      HQ_RESULT: if (i_done_ready) state_nxt = HQ_IDLE;
      default: state_nxt = HQ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= HQ_IDLE;
    else state_r <= state_nxt;
  end

  // Error code: the first one found
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r  <= ERR_NONE;
      detail_r <= '0;
    end else if (state_r == HQ_CHECK) begin
      error_r  <= check_error;
      detail_r <= check_detail;
    end else if (error_r == ERR_NONE) begin
      if (state_r == HQ_INIT && state_nxt != HQ_INIT && rd_err_r) begin
        error_r  <= ERR_READ;
        detail_r <= DETAIL_READ_HARQ;
      end else if (state_r == HQ_SETTLE && state_nxt != HQ_SETTLE && rd_err_r) begin
        error_r  <= ERR_READ;
        detail_r <= DETAIL_READ_SAMPLES;
      end else if (strm_take && i_strm_last && !strm_at_end) begin
        error_r  <= ERR_STREAM_LENGTH;
        detail_r <= 8'd1;
      end else if (strm_take && !i_strm_last && strm_at_end) begin
        error_r  <= ERR_STREAM_LENGTH;
        detail_r <= 8'd2;
      end else if (state_r == HQ_WB_DONE && i_wr_done[ctx_r] && i_wr_done_err[ctx_r]) begin
        error_r  <= ERR_WRITE;
        detail_r <= DETAIL_WRITE_HARQ;
      end
    end
  end

  assign o_go_valid = i_rst_n && state_r == HQ_SETTLE && pipe_empty && error_r == ERR_NONE && !rd_err_r;
  assign o_go_ctx = ctx_r;

  assign o_done_valid = i_rst_n && state_r == HQ_RESULT;
  assign o_done_ctx = ctx_r;
  assign o_done_error = error_r;
  assign o_done_detail = detail_r;
  assign o_busy = state_r != HQ_IDLE;

  // Table constants and status bits we do not need
  logic unused_ok;
  assign unused_ok = ^{map_full, out_full, seq_ncb, rd_beat.tag, rd_beat.bytes,
                       i_job_par.dc_max, i_job_par.offset, i_job_par.scale, gear_out};

`ifndef SYNTHESIS
  for (genvar c = 0; c < CTX_N; c++) begin : g_sva
    a_rd_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rd_req_valid[c] && !i_rd_req_ready[c] |=> o_rd_req_valid[c] && $stable(
        o_rd_req[c]
    ));
  end

  a_col_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_req && !i_col_ack |=> o_col_req && $stable(
      o_col_col
  ));

  a_smp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_smp_valid && !i_smp_ready |=> o_smp_valid && $stable(
      o_smp_addr
  ) && $stable(
      o_smp_data
  ));

  a_map_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_ack_r[COL_LAT-1] |-> !map_full);

  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full);

  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({init_op, add_op, read_op}));

  a_go_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_go_valid |=> !o_go_valid);

  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done_error
  ));
`endif

endmodule
