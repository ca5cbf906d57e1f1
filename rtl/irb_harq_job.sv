// De-rate-matching engine of one decoding context, with HARQ combining and write-back
// Every column is first written to the core with its starting record (the stored HARQ record or
// zero) and its place in the core's sample buffer. Samples then arrive as bytes, D of them make a
// transmitted symbol, and up to SMP_LANES symbols per cycle are added into their columns' running
// records and written to the core again, so the core keeps the last write of a column. The write-back
// reads the running records out in column order.
module irb_harq_job
  import irb_pkg::*;
  import irb_host_pkg::ERR_NONE;
  import irb_host_pkg::ERR_READ;
  import irb_host_pkg::ERR_WRITE;
  import irb_host_pkg::ERR_FIELD;
  import irb_host_pkg::ERR_LENGTH;
  import irb_host_pkg::ERR_STREAM_LENGTH;
  import irb_host_pkg::ERR_MISSING_PACKET;
  import irb_host_pkg::DETAIL_MISSING_DEADLINE;
  import irb_host_pkg::proc_t;
  import irb_dma_pkg::*;
  import irb_rm_pkg::*;
#(
    parameter  logic        URGENT = 1'b0,
    localparam int unsigned STRM_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic             i_job_valid,
    output logic             o_job_ready,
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
    input  proc_t            i_job_proc,
    input  mod_e             i_job_mod,
    input  logic             i_expire,

    // Modulation state of the job's process, and the end of the job's write-back
    input  logic  i_proc_known,
    input  mod_e  i_proc_mod,
    output proc_t o_proc,
    output mod_e  o_mod,
    output logic  o_wb_end,
    output logic  o_wb_ok,

    // Samples complete
    output logic o_go_valid,
    input  logic i_go_ready,

    // Result
    output logic       o_done_valid,
    input  logic       i_done_ready,
    output logic [7:0] o_done_error,
    output logic [7:0] o_done_detail,

    // Column map
    output logic  o_col_req,
    input  logic  i_col_ack,
    output slot_t o_col_slot,
    output col_t  o_col_col,
    input  bank_t i_col_bank,
    input  addr_t i_col_addr,

    // Memory reads
    output logic         o_rd_req_valid,
    input  logic         i_rd_req_ready,
    output dma_req_t     o_rd_req,
    input  logic         i_rd_rsp_valid,
    output logic         o_rd_rsp_ready,
    input  dma_rd_beat_t i_rd_rsp,

    // HARQ write-back
    output logic                      o_wr_req_valid,
    input  logic                      i_wr_req_ready,
    output dma_req_t                  o_wr_req,
    output logic                      o_wr_data_valid,
    input  logic                      i_wr_data_ready,
    output logic     [DMA_DATA_W-1:0] o_wr_data,
    input  logic                      i_wr_done,
    input  logic                      i_wr_done_err,

    // Input stream
    input  logic              i_strm_valid,
    output logic              o_strm_ready,
    input  logic [STRM_W-1:0] i_strm_data,
    input  logic              i_strm_last,
    input  logic              i_strm_hold_last,

    // Core write of updated columns: samples and channel hard decisions
    output logic                         o_smp_valid,
    input  logic                         i_smp_ready,
    output logic         [SMP_LANES-1:0] o_smp_lanes,
    output bank_t        [SMP_LANES-1:0] o_smp_bank,
    output addr_t        [SMP_LANES-1:0] o_smp_addr,
    output sym_samples_t [SMP_LANES-1:0] o_smp_data,
    output col_t         [SMP_LANES-1:0] o_smp_col,
    output sym_t         [SMP_LANES-1:0] o_smp_hd,

    // The core's decision store half for the next job is free
    input logic i_init_ready,

    output logic o_busy
);

  localparam int unsigned OUT_DEPTH = irb_cfg_pkg::HARQ_WORD_QUEUE_DEPTH;
  localparam int unsigned ACC_BANK_W = irb_cfg_pkg::HARQ_ACCUMULATOR_BANK_W;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WB_DEPTH = irb_cfg_pkg::HARQ_WRITE_BACK_DEPTH;
  localparam int unsigned WB_CNT_W = $clog2(WB_DEPTH + 1);
  localparam int unsigned REC_W = SYM_W * SUM_W + COUNT_W;
  localparam int unsigned SMP_BITS_W = 20;
  localparam int unsigned STRM_BEATS_W = 18;
  localparam int unsigned STRM_BYTES = STRM_W / 8;
  localparam int unsigned HELD_W = $clog2(DMA_BYTES + SMP_LANES * MBITS_GF256 + 1);

  localparam logic [7:0] DETAIL_READ_SAMPLES = 8'd3;
  localparam logic [7:0] DETAIL_READ_HARQ = 8'd4;
  localparam logic [7:0] DETAIL_WRITE_HARQ = 8'd2;

  typedef enum logic [3:0] {
    HQ_IDLE,
    HQ_CHECK,
    HQ_WAIT_CORE,
    HQ_INIT,
    HQ_SAMPLES,
    HQ_SETTLE,
    HQ_DRAIN,
    HQ_SKIP_STREAM,
    HQ_WB,
    HQ_WB_DONE,
    HQ_RESULT
  } harq_state_e;

  harq_state_e state_r;
  harq_state_e state_nxt;

  // Job registers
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
  proc_t proc_r;
  mod_e mod_r;
  logic [DIM_W-1:0] dims_r;
  pos_t info_r;

  logic [7:0] error_r;
  logic [7:0] detail_r;
  logic passed_r;
  logic passed;
  logic [7:0] check_error;
  logic [7:0] check_detail;
  rm_fault_t rm_fault;
  logic job_take;

  // Sizes
  logic [SMP_BITS_W-1:0] smp_bytes;
  logic [STRM_BEATS_W-1:0] strm_beats;
  logic [SMP_BITS_W-1:0] rec_bytes;

  // Read client of this job
  logic rd_idle;
  logic rd_err;
  logic mem_valid;
  logic [DMA_DATA_W-1:0] mem_data;
  logic [DMA_CNT_W-1:0] mem_bytes;

  // Column map
  logic map_empty;
  bank_t place_bank;
  addr_t place_addr;

  // Stored records
  harq_rec_t stored_rec;
  logic rec_avail;

  // Operations into the accumulator
  pos_t init_idx_r;
  pos_t wb_idx_r;
  logic [15:0] sent_r;
  logic init_op;
  logic add_op;
  logic read_op;
  logic [SMP_LANE_W-1:0] add_count;
  logic [SMP_LANE_W-1:0] step;
  logic [SMP_LANE_W-1:0] left_cap;
  logic [SMP_LANES-1:0] add_lanes;
  logic op_valid;
  logic [SMP_LANES-1:0] op_lanes;
  col_t [SMP_LANES-1:0] op_col;
  logic [SMP_LANES-1:0][SYM_W-1:0][SAMPLE_W-1:0] symbol_samples;
  logic acc_valid;
  logic [SMP_LANES-1:0] acc_lanes;
  col_t [SMP_LANES-1:0] acc_col;
  logic [SMP_LANES-1:0][REC_W-1:0] acc_rec_raw;
  bank_t [SMP_LANES-1:0] acc_bank;
  addr_t [SMP_LANES-1:0] acc_addr;
  logic [1:0] in_flight;

  // Sample source
  logic mem_ready;
  logic [HELD_W-1:0] smp_held;
  logic [SMP_LANE_W-1:0] smp_avail;
  logic strm_done;
  logic strm_last_seen;
  logic strm_early_last;
  logic strm_missing_last;

  // Rate-matching walk
  logic seq_init;
  logic seq_ready;
  col_t [SMP_LANES-1:0] seq_cols;
  logic [SMP_LANE_W-1:0] seq_run;

  // Core writes
  logic out_push;
  logic out_empty;
  logic [OUT_CNT_W-1:0] out_count;
  logic op_credit;

  // Write-back
  logic wb_start;
  logic [WB_CNT_W-1:0] wb_count;
  logic wb_idle;
  logic wb_credit;

  // Job intake
  assign o_job_ready = state_r == HQ_IDLE;
  assign job_take = i_job_valid && o_job_ready;

  always_ff @(posedge i_clk) begin
    if (job_take) begin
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
      proc_r     <= i_job_proc;
      mod_r      <= i_job_mod;
      dims_r     <= DIM_W'(dims_of(i_job_par.field, i_job_mod));
    end
  end

  // Sizes: E D sample bytes, stream beats and record bytes
  always_comb begin
    unique case (dims_r)
      DIM_W'(8): smp_bytes = {1'b0, e_r, 3'b000};
      DIM_W'(6): smp_bytes = SMP_BITS_W'({e_r, 2'b00}) + SMP_BITS_W'({e_r, 1'b0});
      DIM_W'(4): smp_bytes = SMP_BITS_W'({e_r, 2'b00});
      DIM_W'(3): smp_bytes = SMP_BITS_W'({e_r, 1'b0}) + SMP_BITS_W'(e_r);
      default:   smp_bytes = SMP_BITS_W'({e_r, 1'b0});
    endcase
  end
  assign strm_beats = STRM_BEATS_W'((smp_bytes + SMP_BITS_W'(STRM_BYTES - 1)) >> 3);
  assign rec_bytes = (field_r == FIELD_GF256) ? SMP_BITS_W'({n_r, 4'b0000}) :
      SMP_BITS_W'({n_r, 3'b000});

  // Field and length checks
  assign rm_fault = rm_check(k_r, m_r, s_r, pn_r, e_r);

  always_comb begin
    check_error  = ERR_NONE;
    check_detail = '0;
    if (rm_fault.error != ERR_NONE) begin
      check_error  = rm_fault.error;
      check_detail = rm_fault.detail;
    end else if (max_iter_r == '0) begin
      check_error  = ERR_FIELD;
      check_detail = 8'd4;
    end else if (combine_r && !harq_en_r) begin
      check_error  = ERR_FIELD;
      check_detail = 8'd5;
    end else if (stream_r && !URGENT) begin
      check_error  = ERR_FIELD;
      check_detail = 8'd6;
    end else if (!mod_supported(field_r, mod_r)) begin
      check_error  = ERR_FIELD;
      check_detail = 8'd8;
    end else if (combine_r && i_proc_known && i_proc_mod != mod_r) begin
      check_error  = ERR_FIELD;
      check_detail = 8'd9;
    end else if (!stream_r && src_len_r != 32'(smp_bytes)) begin
      check_error  = ERR_LENGTH;
      check_detail = 8'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == HQ_CHECK) info_r <= pos_t'(16'(k_r) - s_r);
  end

  // Read client: records first when combining, then samples from memory
  irb_harq_rd #(
      .BYTES_W(SMP_BITS_W),
      .HELD_W (HELD_W)
  ) u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (state_r == HQ_CHECK),
      .i_field        (field_r),
      .i_combine      (combine_r),
      .i_base         (base_r),
      .i_rec_bytes    (rec_bytes),
      .i_src_addr     (src_addr_r),
      .i_smp_bytes    (smp_bytes),
      .i_pace         (mod_r != MOD_BPSK),
      .i_dims         (dims_r),
      .i_stop         (passed),
      .i_held         (smp_held),
      .i_read_records (state_r == HQ_WAIT_CORE && state_nxt == HQ_INIT && combine_r),
      .i_read_samples (state_r == HQ_INIT && state_nxt == HQ_SAMPLES && !stream_r),
      .i_pass         (state_r == HQ_INIT),
      .i_pass_done    (init_idx_r == n_r),
      .i_samples      (state_r == HQ_SAMPLES),
      .i_samples_ready(mem_ready || sent_r == e_r),
      .i_drain        (state_r == HQ_DRAIN),
      .i_rec_pop      (init_op),
      .i_rec_last     (init_idx_r == n_r - 1'b1),
      .o_rec_avail    (rec_avail),
      .o_rec          (stored_rec),
      .o_mem_valid    (mem_valid),
      .o_mem_data     (mem_data),
      .o_mem_bytes    (mem_bytes),
      .o_idle         (rd_idle),
      .o_err          (rd_err),
      .o_rd_req_valid (o_rd_req_valid),
      .i_rd_req_ready (i_rd_req_ready),
      .o_rd_req       (o_rd_req),
      .i_rd_rsp_valid (i_rd_rsp_valid),
      .o_rd_rsp_ready (o_rd_rsp_ready),
      .i_rd_rsp       (i_rd_rsp)
  );

  // Column map of every column in order, each place written into its column's starting record
  irb_col_fetch u_map (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (state_r == HQ_CHECK),
      .i_run      (state_r == HQ_INIT),
      .i_slot     (slot_r),
      .i_n        (n_r),
      .o_col_req  (o_col_req),
      .i_col_ack  (i_col_ack),
      .o_col_slot (o_col_slot),
      .o_col_col  (o_col_col),
      .i_col_bank (i_col_bank),
      .i_col_addr (i_col_addr),
      .o_empty    (map_empty),
      .o_head_bank(place_bank),
      .o_head_addr(place_addr),
      .i_pop      (init_op)
  );

  // Accumulator operations, issued with room for their outputs
  assign op_credit = 32'(out_count) + 32'(in_flight) < OUT_DEPTH;
  assign wb_credit = 32'(wb_count) + 32'(in_flight) < WB_DEPTH;

  // Symbols added this cycle: as many as the source holds, the walk's run allows and the job has left
  always_comb begin
    logic [15:0] left;
    left = e_r - sent_r;
    left_cap = (left >= 16'(SMP_LANES)) ? SMP_LANE_W'(SMP_LANES) : SMP_LANE_W'(left);
    add_count = smp_avail;
    if (seq_run < add_count) add_count = seq_run;
    if (left_cap < add_count) add_count = left_cap;
    for (int l = 0; l < SMP_LANES; l++) add_lanes[l] = SMP_LANE_W'(l) < add_count;
  end

  assign init_op = state_r == HQ_INIT && init_idx_r != n_r && !map_empty && rec_avail && op_credit;
  assign add_op = state_r == HQ_SAMPLES && add_count != '0 && seq_ready && op_credit &&
      !(stream_r && error_r != ERR_NONE);
  assign read_op = state_r == HQ_WB && wb_idx_r != n_r && wb_credit;
  assign step = add_op ? add_count : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == HQ_CHECK) begin
      init_idx_r <= '0;
      wb_idx_r   <= '0;
      sent_r     <= '0;
    end else begin
      if (init_op) init_idx_r <= init_idx_r + 1'b1;
      if (read_op) wb_idx_r <= wb_idx_r + 1'b1;
      if (add_op) sent_r <= sent_r + 16'(add_count);
    end
  end

  assign op_valid = init_op || add_op || read_op;
  assign op_lanes = add_op ? add_lanes : SMP_LANES'(op_valid);

  always_comb begin
    op_col = seq_cols;
    if (state_r == HQ_INIT) op_col[0] = col_t'(init_idx_r);
    else if (state_r != HQ_SAMPLES) op_col[0] = col_t'(wb_idx_r);
  end

  irb_harq_acc #(
      .ACC_BANK_W(ACC_BANK_W)
  ) u_acc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_field     (field_r),
      .i_mod       (mod_r),
      .i_dims      (dims_r),
      .i_op_valid  (op_valid),
      .i_op_add    (add_op),
      .i_op_write  (init_op),
      .i_op_lanes  (op_lanes),
      .i_op_col    (op_col),
      .i_op_rec    (combine_r ? stored_rec : '0),
      .i_op_bank   (place_bank),
      .i_op_addr   (place_addr),
      .i_op_samples(symbol_samples),
      .o_in_flight (in_flight),
      .o_valid     (acc_valid),
      .o_lanes     (acc_lanes),
      .o_col       (acc_col),
      .o_rec       (acc_rec_raw),
      .o_bank      (acc_bank),
      .o_addr      (acc_addr)
  );


  // Sample bytes from memory or from the stream
  irb_harq_src #(
      .PKT_BEATS_W(STRM_BEATS_W)
  ) u_src (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (state_r == HQ_CHECK),
      .i_dims          (dims_r),
      .i_run           (state_r == HQ_SAMPLES),
      .i_skip          (state_r == HQ_SKIP_STREAM),
      .i_stream        (stream_r),
      .i_beats         (strm_beats),
      .i_strm_valid    (i_strm_valid),
      .o_strm_ready    (o_strm_ready),
      .i_strm_data     (i_strm_data),
      .i_strm_last     (i_strm_last),
      .i_strm_hold_last(i_strm_hold_last),
      .o_done          (strm_done),
      .o_last_seen     (strm_last_seen),
      .o_early_last    (strm_early_last),
      .o_missing_last  (strm_missing_last),
      .i_mem_valid     (state_r == HQ_SAMPLES && mem_valid && sent_r != e_r),
      .o_mem_ready     (mem_ready),
      .i_mem_data      (mem_data),
      .i_mem_bytes     (mem_bytes),
      .o_held          (smp_held),
      .o_avail         (smp_avail),
      .i_take          (step),
      .o_samples       (symbol_samples)
  );

  // Only a job that passed its checks starts the walk, so its buffer is never empty
  assign seq_init = state_r == HQ_CHECK && check_error == ERR_NONE;

  irb_harq_walk #(
      .ACC_BANK_W(ACC_BANK_W)
  ) u_walk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_init (seq_init),
      .i_k    (k_r),
      .i_m    (pos_t'(m_r)),
      .i_s    (pos_t'(s_r)),
      .i_pn   (pos_t'(pn_r)),
      .i_rv   (rv_r),
      .o_ready(seq_ready),
      .i_step (step),
      .o_cols (seq_cols),
      .o_run  (seq_run)
  );

  // Core writes: samples and channel hard decision of each updated column
  assign out_push = acc_valid && state_r != HQ_WB && state_r != HQ_WB_DONE;

  irb_harq_load #(
      .DEPTH(OUT_DEPTH)
  ) u_load (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_field    (field_r),
      .i_mod      (mod_r),
      .i_dims     (dims_r),
      .i_info     (info_r),
      .i_k        (k_r),
      .i_valid    (out_push),
      .i_lanes    (acc_lanes),
      .i_col      (acc_col),
      .i_bank     (acc_bank),
      .i_addr     (acc_addr),
      .i_rec      (acc_rec_raw),
      .o_count    (out_count),
      .o_empty    (out_empty),
      .o_smp_valid(o_smp_valid),
      .i_smp_ready(i_smp_ready),
      .o_smp_lanes(o_smp_lanes),
      .o_smp_bank (o_smp_bank),
      .o_smp_addr (o_smp_addr),
      .o_smp_data (o_smp_data),
      .o_smp_col  (o_smp_col),
      .o_smp_hd   (o_smp_hd)
  );

  // Write-back
  assign wb_start = state_r != HQ_WB && state_nxt == HQ_WB;

  irb_harq_wb #(
      .DEPTH(WB_DEPTH)
  ) u_wb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_field        (field_r),
      .i_base         (base_r),
      .i_len          (dma_len_t'(rec_bytes)),
      .i_n            (n_r),
      .i_start        (wb_start),
      .i_valid        (acc_valid && state_r == HQ_WB),
      .i_col          (acc_col[0]),
      .i_rec          (acc_rec_raw[0]),
      .o_count        (wb_count),
      .o_idle         (wb_idle),
      .o_wr_req_valid (o_wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (o_wr_req),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (o_wr_data)
  );

  // A memory job that irb_host has ended with DEADLINE_PASSED before its go stops at once
  // The column pass and the stored record read of an engine in HQ_INIT still finish, because the column
  // queue and a request already made cannot be withdrawn. The engine then takes and drops every beat still
  // due, lets its pipeline empty and gives its result with no go and no write-back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_take) begin
      passed_r <= 1'b0;
    end else if (!stream_r && i_expire && (state_r == HQ_CHECK || state_r == HQ_WAIT_CORE ||
        state_r == HQ_INIT || state_r == HQ_SAMPLES || state_r == HQ_SETTLE)) begin
      passed_r <= 1'b1;
    end
  end

  assign passed = passed_r || (!stream_r && i_expire);

  // Job sequence
  logic pipe_empty;
  logic samples_in;
  logic expired;

  assign pipe_empty = in_flight == '0 && out_empty;
  assign expired = error_r == ERR_MISSING_PACKET;
  // A paced read that fails stops requesting, so its job leaves the sample pass short of E symbols
  assign samples_in = stream_r ? ((strm_done && sent_r == e_r) || error_r != ERR_NONE) :
      ((sent_r == e_r || (rd_err && mod_r != MOD_BPSK)) && rd_idle);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      HQ_IDLE: if (job_take) state_nxt = HQ_CHECK;
      HQ_CHECK: begin
        if (check_error == ERR_NONE) state_nxt = HQ_WAIT_CORE;
        else state_nxt = (stream_r && URGENT) ? HQ_SKIP_STREAM : HQ_RESULT;
      end
      HQ_WAIT_CORE: begin
        if (passed) state_nxt = HQ_DRAIN;
        else if (i_init_ready) state_nxt = HQ_INIT;
      end
      HQ_INIT: begin
        if (init_idx_r == n_r && (!combine_r || rd_idle)) begin
          if (passed) state_nxt = HQ_DRAIN;
          else if (!rd_err) state_nxt = HQ_SAMPLES;
          else state_nxt = stream_r ? HQ_SKIP_STREAM : HQ_RESULT;
        end
      end
      HQ_SAMPLES: begin
        if (passed) state_nxt = HQ_DRAIN;
        else if (samples_in) state_nxt = HQ_SETTLE;
      end
      HQ_SETTLE: begin
        if (passed) begin
          state_nxt = HQ_DRAIN;
        end else if (pipe_empty) begin
          if (error_r != ERR_NONE || rd_err) begin
            state_nxt = (stream_r && !strm_last_seen && !expired) ? HQ_SKIP_STREAM : HQ_RESULT;
          end else if (i_go_ready) begin
            state_nxt = harq_en_r ? HQ_WB : HQ_RESULT;
          end
        end
      end
      HQ_DRAIN: if (rd_idle && pipe_empty) state_nxt = HQ_RESULT;
      HQ_SKIP_STREAM: if (strm_last_seen) state_nxt = expired ? HQ_IDLE : HQ_RESULT;
      HQ_WB: if (wb_idx_r == n_r && pipe_empty && wb_idle) state_nxt = HQ_WB_DONE;
      HQ_WB_DONE: if (i_wr_done) state_nxt = HQ_RESULT;
      HQ_RESULT: begin
        if (i_done_ready) state_nxt = (expired && !strm_last_seen) ? HQ_SKIP_STREAM : HQ_IDLE;
      end
      default: state_nxt = HQ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= HQ_IDLE;
    else state_r <= state_nxt;
  end

  // A stream job's deadline counts until its last beat is in. The job still runs through its HARQ read and
  // column pass, so no read response is left behind, and leaves its sample pass at once. We give its result
  // before the rest of the packet is drained, so the record is not late by the packet's tail.
  logic strm_expire;

  assign strm_expire = URGENT && stream_r && i_expire && !strm_done &&
      (state_r == HQ_WAIT_CORE || state_r == HQ_INIT || state_r == HQ_SAMPLES);

  // Error code: the first one found
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r  <= ERR_NONE;
      detail_r <= '0;
    end else if (state_r == HQ_CHECK) begin
      error_r  <= check_error;
      detail_r <= check_detail;
    end else if (error_r == ERR_NONE) begin
      if (state_r == HQ_INIT && state_nxt != HQ_INIT && state_nxt != HQ_DRAIN && rd_err) begin
        error_r  <= ERR_READ;
        detail_r <= DETAIL_READ_HARQ;
      end else if (state_r == HQ_SETTLE && state_nxt != HQ_SETTLE && state_nxt != HQ_DRAIN &&
          rd_err) begin
        error_r  <= ERR_READ;
        detail_r <= DETAIL_READ_SAMPLES;
      end else if (strm_early_last) begin
        error_r  <= ERR_STREAM_LENGTH;
        detail_r <= 8'd1;
      end else if (strm_missing_last) begin
        error_r  <= ERR_STREAM_LENGTH;
        detail_r <= 8'd2;
      end else if (strm_expire) begin
        error_r  <= ERR_MISSING_PACKET;
        detail_r <= DETAIL_MISSING_DEADLINE;
      end else if (state_r == HQ_WB_DONE && i_wr_done && i_wr_done_err) begin
        error_r  <= ERR_WRITE;
        detail_r <= DETAIL_WRITE_HARQ;
      end
    end
  end

  assign o_go_valid = state_r == HQ_SETTLE && pipe_empty && error_r == ERR_NONE && !rd_err &&
      !passed;

  // Write-back end, which sets the process's modulation state
  assign o_proc = proc_r;
  assign o_mod = mod_r;
  assign o_wb_end = state_r == HQ_WB_DONE && i_wr_done;
  assign o_wb_ok = !i_wr_done_err;

  assign o_done_valid = state_r == HQ_RESULT;
  assign o_done_error = error_r;
  assign o_done_detail = detail_r;
  assign o_busy = state_r != HQ_IDLE;

  // Table constants and status bits we do not need
  logic unused_ok;
  assign unused_ok = ^{i_job_par.dc_max, i_job_par.offset, i_job_par.scale};

`ifndef SYNTHESIS
  a_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({init_op, add_op, read_op}));

  a_go_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_go_valid && !i_go_ready |=> o_go_valid || passed);

  a_passed_no_sample_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      passed_r && state_r == HQ_INIT |=> state_r != HQ_SAMPLES);

  a_drain_no_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == HQ_DRAIN |-> !op_valid);

  a_passed_no_write_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r |-> state_r != HQ_WB);

  a_go_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_go_valid && i_go_ready |=> !o_go_valid);

  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done_error
  ));

  // FIELD 8 and 9 end a job in its check, before it has asked for any read
  logic read_asked_r;
  logic mod_fault;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_take) read_asked_r <= 1'b0;
    else if (o_rd_req_valid) read_asked_r <= 1'b1;
  end

  assign mod_fault = error_r == ERR_FIELD && (detail_r == 8'd8 || detail_r == 8'd9);

  a_mod_fault_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mod_fault && state_r != HQ_IDLE |-> !read_asked_r && !o_rd_req_valid && state_r != HQ_SAMPLES);

  a_mod_fault_from_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != HQ_CHECK && !mod_fault |=> !mod_fault);

  a_wb_end_after_write_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_end |-> harq_en_r && error_r == ERR_NONE);

  a_mod_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == HQ_SAMPLES |-> mod_supported(
      field_r, mod_r
  ) && 32'(dims_r) == dims_of(
      field_r, mod_r
  ));

  c_intake_bpsk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) add_op && mod_r == MOD_BPSK);

  c_intake_qam16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) add_op && mod_r == MOD_QAM16);

  c_intake_qam64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) add_op && mod_r == MOD_QAM64);

  c_intake_qam_stream :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) add_op && mod_r != MOD_BPSK && stream_r);

  c_field_mod :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == HQ_CHECK && check_error == ERR_FIELD && check_detail == 8'd8);

  c_field_mod_state :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == HQ_CHECK && check_error == ERR_FIELD && check_detail == 8'd9);

  a_expired_result_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == HQ_SETTLE && pipe_empty && expired |=> state_r == HQ_RESULT);
`endif

endmodule
