// Encode jobs: staircase encoding and rate matching
// We unpack the information symbols from memory into a copy banked like the posterior store and a
// column-indexed codeword array. Each row's information syndrome then takes one cycle, because the
// row's columns sit in different banks, and the staircase walk gives one parity symbol per cycle.
// Rate matching reads the codeword array in circular-buffer order and packs m bits per cycle.
module irb_enc
  import irb_pkg::*;
  import irb_host_pkg::ERR_NONE;
  import irb_host_pkg::ERR_READ;
  import irb_host_pkg::ERR_WRITE;
  import irb_host_pkg::ERR_FIELD;
  import irb_host_pkg::ERR_LENGTH;
  import irb_dma_pkg::*;
  import irb_rm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // Job
    input  logic             i_job_valid,
    output logic             o_job_ready,
    input  slot_t            i_job_slot,
    input  code_par_t        i_job_par,
    input  logic      [15:0] i_job_s,
    input  logic      [15:0] i_job_pn,
    input  logic      [ 1:0] i_job_rv,
    input  logic      [15:0] i_job_e,
    input  logic             i_job_dst_stream,
    input  logic      [31:0] i_job_src_addr,
    input  logic      [31:0] i_job_src_len,
    input  logic      [31:0] i_job_dst_addr,

    // Result
    output logic       o_done_valid,
    input  logic       i_done_ready,
    output logic [7:0] o_done_error,
    output logic [7:0] o_done_detail,
    output ts_t        o_done_start_ts,
    output ts_t        o_done_stop_ts,
    output ts_t        o_done_end_ts,

    // Row records
    output logic                  o_row_req,
    input  logic                  i_row_ack,
    output slot_t                 o_row_slot,
    output row_idx_t              o_row_pos,
    input  logic                  i_row_rvalid,
    input  row_t                  i_row_row,
    input  col_t     [DC_MAX-1:0] i_row_cols,

    // Column map
    output logic  o_col_req,
    input  logic  i_col_ack,
    output slot_t o_col_slot,
    output col_t  o_col_col,
    input  bank_t i_col_bank,
    input  addr_t i_col_addr,

    // Information symbols in
    output logic         o_rd_req_valid,
    input  logic         i_rd_req_ready,
    output dma_req_t     o_rd_req,
    input  logic         i_rd_rsp_valid,
    output logic         o_rd_rsp_ready,
    input  dma_rd_beat_t i_rd_rsp,

    // Encoded bits out
    output logic                      o_wr_req_valid,
    input  logic                      i_wr_req_ready,
    output dma_req_t                  o_wr_req,
    output logic                      o_wr_data_valid,
    input  logic                      i_wr_data_ready,
    output logic     [DMA_DATA_W-1:0] o_wr_data,
    input  logic                      i_wr_done,
    input  logic                      i_wr_done_err,

    output logic o_busy
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned E_BITS_W = 16 + 3;

  localparam logic [7:0] DETAIL_READ_INFO = 8'd5;
  localparam logic [7:0] DETAIL_WRITE_OUT = 8'd1;

  typedef logic [ROW_W:0] rows_t;

  typedef enum logic [3:0] {
    ENC_IDLE,
    ENC_CHECK,
    ENC_UNPACK,
    ENC_SYND,
    ENC_STAIR,
    ENC_RATE,
    ENC_FLUSH,
    ENC_WAIT_DONE,
    ENC_RESULT
  } enc_state_e;

  enc_state_e state_r;
  enc_state_e state_nxt;

  // Job registers
  slot_t slot_r;
  field_e field_r;
  pos_t k_r;
  rows_t m_r;
  logic [15:0] s_r;
  logic [15:0] pn_r;
  logic [1:0] rv_r;
  logic [15:0] e_r;
  logic dst_stream_r;
  logic [31:0] src_addr_r;
  logic [31:0] src_len_r;
  logic [31:0] dst_addr_r;
  pos_t info_r;
  logic [3:0] mbits;

  // Result
  logic [7:0] error_r;
  logic [7:0] error_nxt;
  logic [7:0] detail_r;
  logic [7:0] detail_nxt;
  ts_t start_ts_r;
  ts_t stop_ts_r;
  ts_t end_ts_r;

  // Checks
  rm_fault_t rm_fault;
  logic [15:0] info_sent;
  logic [18:0] info_bits;
  logic [31:0] info_bytes;

  // Read side
  logic rd_req_pending_r;
  logic rd_last_seen_r;
  logic rd_err_r;
  logic rd_beat;
  logic gear_in_ready;
  logic gear_out_valid;
  logic [MBITS_GF256-1:0] gear_out;
  logic gear_take;
  logic gear_clear;

  // Column map queue
  logic map_empty;
  bank_t map_head_bank;
  addr_t map_head_addr;

  // Unpack writes
  pos_t info_idx_r;
  logic unpack_write;
  sym_t unpack_sym;

  // Codeword array
  logic cw_wr_en;
  col_t cw_wr_addr;
  sym_t cw_wr_data;
  col_t cw_rd_addr;
  sym_t cw_rd_data;

  // Syndromes
  logic synd_done;

  // a and b per natural row
  sym_t ab_rd_a;
  sym_t ab_rd_b;

  // Staircase walk
  rows_t walk_idx_r;
  logic walk_valid_r;
  row_idx_t walk_row_r;
  logic stair_valid;
  row_idx_t stair_row;
  sym_t stair_p;
  rows_t stair_done_r;

  // Rate matching
  logic seq_init;
  logic seq_ready;
  logic seq_step;
  col_t seq_col;
  logic [POS_W-1:0] seq_ncb;
  logic [15:0] sent_r;
  logic sym_valid_r;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_idle;
  logic out_pop;
  logic wr_req_pending_r;
  logic [E_BITS_W-1:0] out_bits;

  logic job_take;

  assign mbits = (field_r == FIELD_GF256) ? 4'(MBITS_GF256) : 4'(MBITS_GF64);

  // Job intake
  assign o_job_ready = i_rst_n && state_r == ENC_IDLE;
  assign job_take = i_job_valid && o_job_ready;

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      slot_r       <= i_job_slot;
      field_r      <= i_job_par.field;
      k_r          <= pos_t'(i_job_par.k);
      m_r          <= i_job_par.m;
      s_r          <= i_job_s;
      pn_r         <= i_job_pn;
      rv_r         <= i_job_rv;
      e_r          <= i_job_e;
      dst_stream_r <= i_job_dst_stream;
      src_addr_r   <= i_job_src_addr;
      src_len_r    <= i_job_src_len;
      dst_addr_r   <= i_job_dst_addr;
    end
  end

  // Field and length checks
  assign info_sent = 16'(k_r) - s_r;
  assign info_bits = (field_r == FIELD_GF256) ? {info_sent, 3'b000} :
      19'({info_sent, 2'b00}) + 19'({info_sent, 1'b0});
  assign info_bytes = (32'(info_bits) + 32'd7) >> 3;

  assign rm_fault = rm_check(k_r, m_r, s_r, pn_r, e_r);

  always_comb begin
    error_nxt  = ERR_NONE;
    detail_nxt = '0;
    if (rm_fault.error != ERR_NONE) begin
      error_nxt  = rm_fault.error;
      detail_nxt = rm_fault.detail;
    end else if (dst_stream_r) begin
      error_nxt  = ERR_FIELD;
      detail_nxt = 8'd7;
    end else if (src_len_r != info_bytes) begin
      error_nxt  = ERR_LENGTH;
      detail_nxt = 8'd2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ENC_CHECK) info_r <= pos_t'(info_sent);
  end

  // Information read
  assign o_rd_req_valid = i_rst_n && rd_req_pending_r;
  assign o_rd_req.addr = src_addr_r;
  assign o_rd_req.len = dma_len_t'(src_len_r);
  assign o_rd_req.tag = '0;

  assign rd_beat = i_rd_rsp_valid && o_rd_rsp_ready;
  assign o_rd_rsp_ready = i_rst_n && state_r == ENC_UNPACK && (gear_in_ready || info_idx_r == info_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_pending_r <= 1'b0;
      rd_last_seen_r   <= 1'b0;
      rd_err_r         <= 1'b0;
    end else begin
      if (state_r == ENC_CHECK && error_nxt == ERR_NONE) rd_req_pending_r <= 1'b1;
      else if (i_rd_req_ready) rd_req_pending_r <= 1'b0;
      if (state_r == ENC_CHECK) begin
        rd_last_seen_r <= 1'b0;
        rd_err_r       <= 1'b0;
      end else if (rd_beat && i_rd_rsp.last) begin
        rd_last_seen_r <= 1'b1;
        rd_err_r       <= i_rd_rsp.err;
      end
    end
  end

  assign gear_clear = state_r == ENC_CHECK;

  irb_gearbox #(
      .UNIT_W   (1),
      .IN_UNITS (DMA_DATA_W),
      .OUT_UNITS(MBITS_GF256)
  ) u_unpack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (gear_clear),
      .i_in_valid  (i_rd_rsp_valid && state_r == ENC_UNPACK && info_idx_r != info_r),
      .o_in_ready  (gear_in_ready),
      .i_in_data   (i_rd_rsp.data),
      .i_in_units  ({i_rd_rsp.bytes, 3'b000}),
      .i_take_units(mbits),
      .o_out_valid (gear_out_valid),
      .i_out_take  (gear_take),
      .o_out_data  (gear_out)
  );

  // Column map of the information columns, in order
  irb_col_fetch u_map (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (state_r == ENC_CHECK),
      .i_run      (state_r == ENC_UNPACK),
      .i_slot     (slot_r),
      .i_n        (info_r),
      .o_col_req  (o_col_req),
      .i_col_ack  (i_col_ack),
      .o_col_slot (o_col_slot),
      .o_col_col  (o_col_col),
      .i_col_bank (i_col_bank),
      .i_col_addr (i_col_addr),
      .o_empty    (map_empty),
      .o_head_bank(map_head_bank),
      .o_head_addr(map_head_addr),
      .i_pop      (unpack_write)
  );

  // One information symbol per cycle into both copies
  assign unpack_write = state_r == ENC_UNPACK && gear_out_valid && !map_empty && info_idx_r != info_r;
  assign gear_take = unpack_write;
  assign unpack_sym = sym_t'(gear_out) & ((field_r == FIELD_GF256) ? sym_t'(8'hFF) : sym_t'(8'h3F));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ENC_CHECK) info_idx_r <= '0;
    else if (unpack_write) info_idx_r <= info_idx_r + 1'b1;
  end

  // No writes in reset, whose first edge still sees the power-up state
  assign cw_wr_en   = i_rst_n && (unpack_write || stair_valid);
  assign cw_wr_addr = unpack_write ? col_t'(info_idx_r) : col_t'(k_r + pos_t'(stair_row));
  assign cw_wr_data = unpack_write ? unpack_sym : stair_p;

  irb_ram_ff #(
      .DEPTH(N_MAX),
      .WIDTH(SYM_W)
  ) u_codeword (
      .i_clk    (i_clk),
      .i_wr_en  (cw_wr_en),
      .i_wr_addr(cw_wr_addr),
      .i_wr_data(cw_wr_data),
      .i_rd_addr(cw_rd_addr),
      .o_rd_data(cw_rd_data)
  );

  // Syndromes
  irb_enc_parity u_parity (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_field     (field_r),
      .i_clear     (state_r == ENC_CHECK),
      .i_slot      (slot_r),
      .i_k         (k_r),
      .i_info      (info_r),
      .i_m         (m_r),
      .i_synd_run  (state_r == ENC_SYND),
      .i_wr_en     (unpack_write),
      .i_wr_bank   (map_head_bank),
      .i_wr_addr   (map_head_addr),
      .i_wr_sym    (unpack_sym),
      .o_row_req   (o_row_req),
      .i_row_ack   (i_row_ack),
      .o_row_slot  (o_row_slot),
      .o_row_pos   (o_row_pos),
      .i_row_rvalid(i_row_rvalid),
      .i_row_row   (i_row_row),
      .i_row_cols  (i_row_cols),
      .o_done      (synd_done),
      .i_rd_row    (row_idx_t'(walk_idx_r)),
      .o_rd_a      (ab_rd_a),
      .o_rd_b      (ab_rd_b)
  );

  // Staircase walk in natural row order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ENC_CHECK) walk_idx_r <= '0;
    else if (state_r == ENC_STAIR && walk_idx_r != m_r) walk_idx_r <= walk_idx_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) walk_valid_r <= 1'b0;
    else walk_valid_r <= state_r == ENC_STAIR && walk_idx_r != m_r;
  end

  always_ff @(posedge i_clk) begin
    walk_row_r <= row_idx_t'(walk_idx_r);
  end

  sym_t walk_a_r;
  sym_t walk_b_r;

  always_ff @(posedge i_clk) begin
    walk_a_r <= ab_rd_a;
    walk_b_r <= ab_rd_b;
  end

  irb_enc_stair u_stair (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_field(field_r),
      .i_start(state_r == ENC_CHECK),
      .i_valid(walk_valid_r),
      .i_row  (walk_row_r),
      .i_a    (walk_a_r),
      .i_b    (walk_b_r),
      .o_valid(stair_valid),
      .o_row  (stair_row),
      .o_p    (stair_p)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ENC_CHECK) stair_done_r <= '0;
    else if (stair_valid) stair_done_r <= stair_done_r + 1'b1;
  end

  // Rate matching, started only for a job that passed its checks, whose buffer is never empty
  assign seq_init = state_r == ENC_CHECK && error_nxt == ERR_NONE;
  assign seq_step = state_r == ENC_RATE && seq_ready && sent_r != e_r &&
      32'(out_count) + 32'(sym_valid_r) + 1 < OUT_DEPTH;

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
      .i_step (seq_step),
      .o_col  (seq_col),
      .o_ncb  (seq_ncb)
  );

  assign cw_rd_addr = seq_col;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ENC_CHECK) sent_r <= '0;
    else if (seq_step) sent_r <= sent_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sym_valid_r <= 1'b0;
    else sym_valid_r <= seq_step;
  end

  // Bit packer, LSB first; the symbol read in the step cycle is appended one cycle later
  sym_t sym_r;

  always_ff @(posedge i_clk) begin
    sym_r <= cw_rd_data;
  end

  irb_enc_pack #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_pack (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (state_r == ENC_CHECK),
      .i_mbits        (mbits),
      .i_sym_valid    (sym_valid_r),
      .i_sym          (sym_r),
      .i_flush        (state_r == ENC_FLUSH),
      .o_count        (out_count),
      .o_idle         (out_idle),
      .o_wr_data_valid(o_wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (o_wr_data)
  );

  assign out_pop = o_wr_data_valid && i_wr_data_ready;

  // Output request
  assign out_bits = (field_r == FIELD_GF256) ? {e_r, 3'b000} :
      E_BITS_W'({e_r, 2'b00}) + E_BITS_W'({e_r, 1'b0});
  assign o_wr_req_valid = i_rst_n && wr_req_pending_r;
  assign o_wr_req.addr = dst_addr_r;
  assign o_wr_req.len = dma_len_t'((out_bits + E_BITS_W'(7)) >> 3);
  assign o_wr_req.tag = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_req_pending_r <= 1'b0;
    end else begin
      if (state_r == ENC_STAIR && state_nxt == ENC_RATE) wr_req_pending_r <= 1'b1;
      else if (i_wr_req_ready) wr_req_pending_r <= 1'b0;
    end
  end

  // Timestamps
  always_ff @(posedge i_clk) begin
    if (state_r == ENC_CHECK) begin
      start_ts_r <= i_now;
      stop_ts_r  <= i_now;
      end_ts_r   <= i_now;
    end
    if (o_rd_req_valid && i_rd_req_ready) start_ts_r <= i_now;
    if (state_r == ENC_UNPACK && state_nxt == ENC_RESULT) begin
      stop_ts_r <= i_now;
      end_ts_r  <= i_now;
    end
    if (out_pop) stop_ts_r <= i_now;
    if (state_r == ENC_WAIT_DONE && i_wr_done) end_ts_r <= i_now;
  end

  // Result out
  assign o_done_valid = i_rst_n && state_r == ENC_RESULT;
  assign o_done_error = error_r;
  assign o_done_detail = detail_r;
  assign o_done_start_ts = start_ts_r;
  assign o_done_stop_ts = stop_ts_r;
  assign o_done_end_ts = end_ts_r;
  assign o_busy = state_r != ENC_IDLE;

  // Job sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= ENC_IDLE;
    else state_r <= state_nxt;
  end

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ENC_IDLE: if (job_take) state_nxt = ENC_CHECK;
      ENC_CHECK: state_nxt = (error_nxt != ERR_NONE) ? ENC_RESULT : ENC_UNPACK;
      ENC_UNPACK: begin
        if (info_idx_r == info_r && rd_last_seen_r && !rd_req_pending_r) begin
          state_nxt = rd_err_r ? ENC_RESULT : ENC_SYND;
        end
      end
      ENC_SYND: if (synd_done) state_nxt = ENC_STAIR;
      ENC_STAIR: if (stair_done_r == m_r) state_nxt = ENC_RATE;
      ENC_RATE: if (sent_r == e_r && !sym_valid_r) state_nxt = ENC_FLUSH;
      ENC_FLUSH: if (out_idle && !wr_req_pending_r) state_nxt = ENC_WAIT_DONE;
      ENC_WAIT_DONE: if (i_wr_done) state_nxt = ENC_RESULT;
      ENC_RESULT: if (i_done_ready) state_nxt = ENC_IDLE;
      default: state_nxt = ENC_IDLE;
    endcase
  end

  // Result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r  <= ERR_NONE;
      detail_r <= '0;
    end else begin
      if (state_r == ENC_CHECK) begin
        error_r  <= error_nxt;
        detail_r <= detail_nxt;
      end else if (state_r == ENC_UNPACK && state_nxt == ENC_RESULT) begin
        error_r  <= ERR_READ;
        detail_r <= DETAIL_READ_INFO;
      end else if (state_r == ENC_WAIT_DONE && i_wr_done && i_wr_done_err) begin
        error_r  <= ERR_WRITE;
        detail_r <= DETAIL_WRITE_OUT;
      end
    end
  end

  // Table constants and status bits we do not need
  logic unused_ok;
  assign unused_ok = ^{seq_ncb, i_rd_rsp.tag, i_job_par.n, i_job_par.dc_max,
                       i_job_par.offset, i_job_par.scale, gear_out};

`ifndef SYNTHESIS

  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_wr_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_stair_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(unpack_write && stair_valid));

  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done_error
  ));
`endif

endmodule
