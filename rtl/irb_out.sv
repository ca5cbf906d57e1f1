// Decoder output: packed information symbols to memory or to the output stream
// The host queues one output job per core start, and the core's packed beats follow in job order per
// context. A memory job's beats go through the context's beat buffer to its DMA write client, with the
// request raised only once the first beat is buffered so that it never holds a write queue while the core
// still decodes. A stream job's beats are split into two 64-bit beats each. Jobs report done in order per
// context, a memory job after its write's B responses and a stream job when its TLAST beat is taken.
module irb_out
  import irb_pkg::*;
  import irb_dma_pkg::*;
#(
    localparam int unsigned CTX_N  = 2,
    localparam int unsigned JOBS   = 4,
    localparam int unsigned STRM_W = 64,
    localparam int unsigned TAG_W  = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // Output jobs from the host
    input  logic                 i_job_valid,
    output logic                 o_job_ready,
    input  ctx_t                 i_job_ctx,
    input  logic                 i_job_dst_stream,
    input  logic     [     31:0] i_job_dst_addr,
    input  dma_len_t             i_job_len,
    input  logic     [TAG_W-1:0] i_job_tag,

    // Packed beats from the core
    input  logic                  i_beat_valid,
    output logic                  o_beat_ready,
    input  logic [DMA_DATA_W-1:0] i_beat_data,
    input  logic                  i_beat_last,
    input  ctx_t                  i_beat_ctx,

    // DMA write clients, one per context
    output logic      [CTX_N-1:0] o_wr_req_valid,
    input  logic      [CTX_N-1:0] i_wr_req_ready,
    output dma_req_t  [CTX_N-1:0] o_wr_req,
    output logic      [CTX_N-1:0] o_wr_data_valid,
    input  logic      [CTX_N-1:0] i_wr_data_ready,
    output dma_data_t [CTX_N-1:0] o_wr_data,
    input  logic      [CTX_N-1:0] i_wr_done,
    input  logic      [CTX_N-1:0] i_wr_done_err,

    // Output stream
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [STRM_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast,
    output logic [ TAG_W-1:0] m_axis_tid,

    // Job done, to the host
    output logic o_done_valid,
    input  logic i_done_ready,
    output ctx_t o_done_ctx,
    output logic o_done_err,
    output ts_t  o_done_end_ts,

    output logic o_busy
);

  localparam int unsigned JOB_W = $clog2(JOBS);
  localparam int unsigned HALF_BYTES = STRM_W / 8;

  typedef logic [JOB_W-1:0] job_ptr_t;

  typedef struct packed {
    logic             dst_stream;
    logic [31:0]      dst_addr;
    dma_len_t         len;
    logic [TAG_W-1:0] tag;
  } job_t;

  function automatic job_ptr_t next_ptr(job_ptr_t ptr);
    return (32'(ptr) == JOBS - 1) ? '0 : ptr + 1'b1;
  endfunction

  typedef struct packed {
    dma_data_t data;
    logic      last;
    job_ptr_t  job;
  } buf_beat_t;

  // Job slots per context
  // A job is sent when its last beat is taken and retired when the host takes its done, so the slots
  // between retire and send wait for a B response or a TLAST.
  job_t     [CTX_N-1:0][JOBS-1:0] job_r;
  logic     [CTX_N-1:0][JOBS-1:0] job_done_r;
  logic     [CTX_N-1:0][JOBS-1:0] job_err_r;
  ts_t      [CTX_N-1:0][JOBS-1:0] job_end_r;
  job_ptr_t [CTX_N-1:0]           push_ptr_r;
  job_ptr_t [CTX_N-1:0]           send_ptr_r;
  job_ptr_t [CTX_N-1:0]           retire_ptr_r;
  logic     [CTX_N-1:0][ JOB_W:0] count_r;
  logic     [CTX_N-1:0][ JOB_W:0] unsent_r;

  // Memory jobs whose beats have all gone, oldest first per context
  job_ptr_t [CTX_N-1:0][JOBS-1:0] mem_ptr_r;
  job_ptr_t [CTX_N-1:0]           mem_head_r;
  job_ptr_t [CTX_N-1:0]           mem_tail_r;
  logic     [CTX_N-1:0][ JOB_W:0] mem_count_r;

  logic     [CTX_N-1:0]           req_sent_r;

  // Job intake
  logic                           job_fire;

  assign o_job_ready = i_rst_n && (32'(count_r[i_job_ctx]) < JOBS);
  assign job_fire    = i_job_valid && o_job_ready;

  // Beat routing
  job_ptr_t head_ptr;
  logic     head_stream;
  dma_len_t head_len;
  logic     head_here;
  logic     beat_to_mem;
  logic     beat_to_strm;
  logic     beat_fire;
  logic     strm_take;
  logic     strm_free;

  assign head_ptr     = send_ptr_r[i_beat_ctx];
  assign head_stream  = job_r[i_beat_ctx][head_ptr].dst_stream;
  assign head_len     = job_r[i_beat_ctx][head_ptr].len;
  assign head_here    = unsent_r[i_beat_ctx] != '0;
  assign beat_to_mem  = i_beat_valid && head_here && !head_stream;
  assign beat_to_strm = i_beat_valid && head_here && head_stream;

  // Memory beats are buffered per context. The bulk buffer holds a whole packet, so a bulk packet that
  // waits for its write queue (behind a bulk HARQ write-back, for example) never holds up the core's
  // urgent packets behind it.
  localparam int unsigned PACKET_BEATS = (N_MAX * SYM_W + DMA_DATA_W - 1) / DMA_DATA_W;
  localparam int unsigned URGENT_BEATS = 2;

  logic      [CTX_N-1:0] buf_push;
  logic      [CTX_N-1:0] buf_pop;
  logic      [CTX_N-1:0] buf_empty;
  logic      [CTX_N-1:0] buf_full;
  buf_beat_t             buf_in;
  buf_beat_t [CTX_N-1:0] buf_head;

  assign buf_in.data = i_beat_data;
  assign buf_in.last = i_beat_last;
  assign buf_in.job  = head_ptr;

  for (genvar c = 0; c < CTX_N; c++) begin : g_buf
    localparam int unsigned DEPTH = (c == 0) ? PACKET_BEATS : URGENT_BEATS;

    logic [$clog2(DEPTH+1)-1:0] count;
    logic                       unused_count;

    assign buf_push[c] = beat_to_mem && i_beat_ctx == ctx_t'(c) && !buf_full[c];
    assign buf_pop[c]  = o_wr_data_valid[c] && i_wr_data_ready[c];

    irb_dma_fifo #(
        .DEPTH(DEPTH),
        .WIDTH($bits(buf_beat_t))
    ) u_buf (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (buf_push[c]),
        .i_data (buf_in),
        .i_pop  (buf_pop[c]),
        .o_data (buf_head[c]),
        .o_empty(buf_empty[c]),
        .o_full (buf_full[c]),
        .o_count(count)
    );

    assign unused_count = ^count;
    assign o_wr_data[c] = buf_head[c].data;
    // Beats wait for their request, so a ready that falls before the request is taken cannot strand it
    assign o_wr_data_valid[c] = i_rst_n && !buf_empty[c] && req_sent_r[c];
    assign o_wr_req[c].addr = job_r[c][buf_head[c].job].dst_addr;
    assign o_wr_req[c].len = job_r[c][buf_head[c].job].len;
    assign o_wr_req[c].tag = '0;
    assign o_wr_req_valid[c] = i_rst_n && !buf_empty[c] && !req_sent_r[c];
  end

  // Each context's ready comes from its own head job and buffer, so the beat's context only selects it
  logic [CTX_N-1:0] ctx_ready;

  for (genvar c = 0; c < CTX_N; c++) begin : g_ctx_ready
    assign ctx_ready[c] = (unsent_r[c] != '0) &&
        (job_r[c][send_ptr_r[c]].dst_stream ? strm_free : !buf_full[c]);
  end

  assign strm_take = beat_to_strm && strm_free;
  assign o_beat_ready = i_beat_valid && ctx_ready[i_beat_ctx];
  assign beat_fire = i_beat_valid && o_beat_ready;

  // Stream beat register, one core beat as two stream beats
  logic                      strm_valid_r;
  logic     [DMA_DATA_W-1:0] strm_data_r;
  logic                      strm_high_r;
  logic                      strm_two_r;
  logic                      strm_last_r;
  logic     [     TAG_W-1:0] strm_tag_r;
  ctx_t                      strm_ctx_r;
  job_ptr_t                  strm_job_r;
  logic                      strm_mid_r;
  logic                      strm_final;
  logic                      strm_fire;
  logic                      strm_end;
  logic                      beat_two;
  logic     [ DMA_OFS_W-1:0] len_tail;

  // The last core beat carries 1 to 16 bytes, and its high half goes out only past byte 8
  assign len_tail   = head_len[DMA_OFS_W-1:0];
  assign beat_two   = !i_beat_last || len_tail == '0 || 32'(len_tail) > HALF_BYTES;
  assign strm_final = strm_high_r || !strm_two_r;
  assign strm_fire  = m_axis_tvalid && m_axis_tready;
  assign strm_end   = strm_fire && strm_final && strm_last_r;
  assign strm_free  = !strm_valid_r || (m_axis_tready && strm_final);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strm_valid_r <= 1'b0;
      strm_high_r  <= 1'b0;
      strm_mid_r   <= 1'b0;
    end else begin
      if (strm_take) begin
        strm_valid_r <= 1'b1;
        strm_high_r  <= 1'b0;
        strm_mid_r   <= !i_beat_last;
      end else if (strm_fire) begin
        strm_valid_r <= !strm_final;
        strm_high_r  <= !strm_final;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (strm_take) begin
      strm_data_r <= i_beat_data;
      strm_two_r  <= beat_two;
      strm_last_r <= i_beat_last;
      strm_tag_r  <= job_r[i_beat_ctx][head_ptr].tag;
      strm_ctx_r  <= i_beat_ctx;
      strm_job_r  <= head_ptr;
    end
  end

  assign m_axis_tvalid = i_rst_n && strm_valid_r;
  assign m_axis_tdata  = strm_high_r ? strm_data_r[DMA_DATA_W-1:STRM_W] : strm_data_r[STRM_W-1:0];
  assign m_axis_tlast  = strm_last_r && strm_final;
  assign m_axis_tid    = strm_tag_r;
  assign o_busy        = strm_valid_r || strm_mid_r || !(&buf_empty);

  // Done to the host, urgent context first
  logic     [CTX_N-1:0] ready_done;
  ctx_t                 done_ctx;
  job_ptr_t             done_ptr;
  logic                 done_fire;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      ready_done[c] = (32'(count_r[c]) - 32'(unsent_r[c]) != 0) && job_done_r[c][retire_ptr_r[c]];
    end
    done_ctx = '0;
    for (int c = 0; c < CTX_N; c++) begin
      if (ready_done[c]) done_ctx = ctx_t'(c);
    end
  end

  assign done_ptr      = retire_ptr_r[done_ctx];
  assign o_done_valid  = |ready_done;
  assign o_done_ctx    = done_ctx;
  assign o_done_err    = job_err_r[done_ctx][done_ptr];
  assign o_done_end_ts = job_end_r[done_ctx][done_ptr];
  assign done_fire     = o_done_valid && i_done_ready;

  // Job state
  logic [CTX_N-1:0] push;
  logic [CTX_N-1:0] sent;
  logic [CTX_N-1:0] retire;
  logic [CTX_N-1:0] mem_push;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      push[c]     = job_fire && i_job_ctx == ctx_t'(c);
      sent[c]     = beat_fire && i_beat_ctx == ctx_t'(c) && i_beat_last;
      retire[c]   = done_fire && done_ctx == ctx_t'(c);
      mem_push[c] = buf_pop[c] && buf_head[c].last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_ptr_r   <= '0;
      send_ptr_r   <= '0;
      retire_ptr_r <= '0;
      count_r      <= '0;
      unsent_r     <= '0;
      mem_head_r   <= '0;
      mem_tail_r   <= '0;
      mem_count_r  <= '0;
      req_sent_r   <= '0;
      job_done_r   <= '0;
    end else begin
      for (int c = 0; c < CTX_N; c++) begin
        if (push[c]) begin
          push_ptr_r[c] <= next_ptr(push_ptr_r[c]);
          job_done_r[c][push_ptr_r[c]] <= 1'b0;
        end
        if (sent[c]) send_ptr_r[c] <= next_ptr(send_ptr_r[c]);
        if (retire[c]) retire_ptr_r[c] <= next_ptr(retire_ptr_r[c]);
        count_r[c]  <= count_r[c] + (JOB_W + 1)'(push[c]) - (JOB_W + 1)'(retire[c]);
        unsent_r[c] <= unsent_r[c] + (JOB_W + 1)'(push[c]) - (JOB_W + 1)'(sent[c]);

        // Write request goes with the job's first beat
        if (o_wr_req_valid[c] && i_wr_req_ready[c]) req_sent_r[c] <= 1'b1;
        if (mem_push[c]) req_sent_r[c] <= 1'b0;

        if (mem_push[c]) mem_tail_r[c] <= next_ptr(mem_tail_r[c]);
        if (i_wr_done[c]) begin
          job_done_r[c][mem_ptr_r[c][mem_head_r[c]]] <= 1'b1;
          mem_head_r[c] <= next_ptr(mem_head_r[c]);
        end
        mem_count_r[c] <= mem_count_r[c] + (JOB_W + 1)'(mem_push[c]) - (JOB_W + 1)'(i_wr_done[c]);
        if (strm_end && strm_ctx_r == ctx_t'(c)) job_done_r[c][strm_job_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (mem_push[c]) mem_ptr_r[c][mem_tail_r[c]] <= buf_head[c].job;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (job_fire && i_job_ctx == ctx_t'(c)) begin
        job_r[c][push_ptr_r[c]].dst_stream <= i_job_dst_stream;
        job_r[c][push_ptr_r[c]].dst_addr   <= i_job_dst_addr;
        job_r[c][push_ptr_r[c]].len        <= i_job_len;
        job_r[c][push_ptr_r[c]].tag        <= i_job_tag;
      end
      if (i_wr_done[c]) begin
        job_err_r[c][mem_ptr_r[c][mem_head_r[c]]] <= i_wr_done_err[c];
        job_end_r[c][mem_ptr_r[c][mem_head_r[c]]] <= i_now;
      end
      if (strm_end && strm_ctx_r == ctx_t'(c)) begin
        job_err_r[c][strm_job_r] <= 1'b0;
        job_end_r[c][strm_job_r] <= i_now;
      end
    end
  end

`ifndef SYNTHESIS
  // Beats of a packet match its byte count
  logic [CTX_N-1:0][DMA_LEN_W-1:0] beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_r <= '0;
    end else if (beat_fire) begin
      beats_r[i_beat_ctx] <= i_beat_last ? '0 : beats_r[i_beat_ctx] + 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_fire |-> i_beat_last == (32'(beats_r[i_beat_ctx]) + 1 == (32'(head_len) + DMA_BYTES - 1) / DMA_BYTES));

  // A memory done always has a job waiting for it
  for (genvar c = 0; c < CTX_N; c++) begin : g_ctx_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_done[c] |-> mem_count_r[c] != '0);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) unsent_r[c] <= count_r[c]);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_req_valid[c] && !i_wr_req_ready[c] |=> o_wr_req_valid[c] && $stable(
        o_wr_req[c]
    ));
  end

  // Handshakes hold until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tid
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> head_here);
`endif

endmodule
