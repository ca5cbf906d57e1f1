// Proof bench of the job window of one submission ring
//
// The environment allocates entries in ring order with the fetch's ring index and sequence number while the
// window has room, fills them in request order, reports any progress on any entry and pops the head once it
// is filled and done. We check that the window holds exactly the entries allocated and not popped, in ring
// order from the head with rising sequence numbers, that the filled ones are the oldest, and that a job once
// done stays done until it leaves.
module irb_fv_window
  import irb_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    input logic       i_alloc,
    input seq_t       i_alloc_seq,
    input logic       i_alloc_announced,
    input load_id_t   i_alloc_load_id,
    input logic       i_fill,
    input logic       i_fill_err,
    input desc_t      i_fill_desc,
    input ring_size_t i_size,

    input logic                i_disp,
    input logic                i_disp_harq,
    input logic                i_disp_slot_err,
    input job_idx_t            i_disp_idx,
    input logic                i_load_done,
    input job_idx_t            i_load_idx,
    input logic                i_enc_done,
    input job_idx_t            i_enc_idx,
    input logic                i_harq_done,
    input logic                i_harq_go,
    input logic                i_harq_passed,
    input job_idx_t            i_harq_idx,
    input logic                i_core_stat,
    input job_idx_t            i_core_idx,
    input logic                i_out_done,
    input job_idx_t            i_out_idx,
    input logic                i_match,
    input job_idx_t            i_match_idx,
    input logic     [JOBS-1:0] i_missing,
    input logic                i_head_pop
);

  localparam int unsigned CNT_W = JOB_W + 1;

  // Reset in the first cycle
  logic started = 1'b0;
  logic check;

  always_ff @(posedge i_clk) started <= 1'b1;
  assign check = started && i_rst_n;

  // Ring size, taken in the first cycle and then held
  ring_size_t size;
  ring_idx_t  mask;

  always_ff @(posedge i_clk) begin
    if (!started) size <= i_size;
  end

  assign mask = size_mask(size);

  // Entries allocated and filled, and the ring index of the head
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] filled_r;
  ring_idx_t head_index_r;
  seq_t last_seq_r;

  logic [JOBS-1:0] valid;
  logic [JOBS-1:0] filled;
  logic [JOBS-1:0] checked;
  logic [JOBS-1:0] disp;
  logic [JOBS-1:0] done;
  logic [JOBS-1:0] sent;
  logic [JOBS-1:0] announced;
  logic [JOBS-1:0] stream;
  logic [JOBS-1:0] queued;
  logic [JOBS-1:0] expired;
  logic [JOBS-1:0] passed;
  desc_t [JOBS-1:0] desc;
  ring_idx_t [JOBS-1:0] index;
  seq_t [JOBS-1:0] seq;
  load_id_t [JOBS-1:0] load_id;
  job_idx_t alloc_ptr;
  job_idx_t fill_ptr;
  job_idx_t head_ptr;
  logic full;
  logic empty;
  logic queue_full;
  logic queue_busy;
  ring_idx_t alloc_index;

  assign alloc_index = (head_index_r + ring_idx_t'(count_r)) & mask;

  irb_host_window #(
      .URGENT(1'b1)
  ) u_window (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (i_now),
      .i_alloc          (i_alloc),
      .i_alloc_index    (alloc_index),
      .i_alloc_seq      (i_alloc_seq),
      .i_alloc_announced(i_alloc_announced),
      .i_alloc_load_id  (i_alloc_load_id),
      .i_fill           (i_fill),
      .i_fill_err       (i_fill_err),
      .i_fill_desc      (i_fill_desc),
      .i_disp           (i_disp),
      .i_disp_harq      (i_disp_harq),
      .i_disp_slot_err  (i_disp_slot_err),
      .i_disp_idx       (i_disp_idx),
      .i_load_done      (i_load_done),
      .i_load_idx       (i_load_idx),
      .i_enc_done       (i_enc_done),
      .i_enc_idx        (i_enc_idx),
      .i_harq_done      (i_harq_done),
      .i_harq_go        (i_harq_go),
      .i_harq_passed    (i_harq_passed),
      .i_harq_idx       (i_harq_idx),
      .i_core_stat      (i_core_stat),
      .i_core_idx       (i_core_idx),
      .i_out_done       (i_out_done),
      .i_out_idx        (i_out_idx),
      .i_match          (i_match),
      .i_match_idx      (i_match_idx),
      .i_missing        (i_missing),
      .i_head_pop       (i_head_pop),
      .o_valid          (valid),
      .o_filled         (filled),
      .o_checked        (checked),
      .o_disp           (disp),
      .o_done           (done),
      .o_sent           (sent),
      .o_announced      (announced),
      .o_stream         (stream),
      .o_queued         (queued),
      .o_expired        (expired),
      .o_passed         (passed),
      .o_desc           (desc),
      .o_index          (index),
      .o_seq            (seq),
      .o_load_id        (load_id),
      .o_alloc_ptr      (alloc_ptr),
      .o_fill_ptr       (fill_ptr),
      .o_head_ptr       (head_ptr),
      .o_full           (full),
      .o_empty          (empty),
      .o_queue_full     (queue_full),
      .o_queue_busy     (queue_busy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      filled_r <= '0;
      head_index_r <= '0;
      last_seq_r <= '0;
    end else begin
      count_r  <= count_r + CNT_W'(i_alloc) - CNT_W'(i_head_pop);
      filled_r <= filled_r + CNT_W'(i_fill) - CNT_W'(i_head_pop);
      if (i_head_pop) head_index_r <= (head_index_r + 1'b1) & mask;
      if (i_alloc) last_seq_r <= i_alloc_seq;
    end
  end

  // Environment: the fetch allocates while the window has room and fills in request order, and retirement
  // pops a filled head that is done. Sequence numbers rise by 0 to 3 from one entry to the next, and irb_harq
  // gives a job's go before the end of its sample stage.
  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (size >= ring_size_t'(RING_SIZE_MIN) && size <= ring_size_t'(RING_SIZE_MAX));
    if (i_alloc) assume (!full && (i_alloc_seq - last_seq_r) < 16'd4);
    if (i_fill) assume (filled_r < count_r);
    if (i_head_pop) assume (valid[head_ptr] && filled[head_ptr] && done[head_ptr]);
    if (i_harq_go) assume (!u_window.harq_r[i_harq_idx]);
  end

  // Position of each slot from the head
  job_idx_t [JOBS-1:0] age;

  always_comb begin
    for (int i = 0; i < JOBS; i++) age[i] = job_idx_t'(i) - head_ptr;
  end

  // A filled job once done stays done until it is popped
  logic [JOBS-1:0] done_before_r;
  logic pop_before_r;
  job_idx_t head_before_r;

  always_ff @(posedge i_clk) begin
    done_before_r <= valid & filled & done;
    pop_before_r  <= i_head_pop;
    head_before_r <= head_ptr;
  end

`ifdef FORMAL
  logic checked_before = 1'b0;

  always_ff @(posedge i_clk) checked_before <= check;

  always_comb begin
    if (check) begin
      a_count_range : assert (count_r <= CNT_W'(JOBS) && filled_r <= count_r);
      a_full : assert (full == (count_r == CNT_W'(JOBS)));
      a_empty : assert (empty == (count_r == '0));
      a_alloc_ptr : assert (alloc_ptr == head_ptr + job_idx_t'(count_r));
      a_fill_ptr : assert (fill_ptr == head_ptr + job_idx_t'(filled_r));
      h_head_range : assert ((head_index_r & ~mask) == '0);
      h_count : assert (u_window.cnt_r == count_r);
      h_last_seq : assert (count_r == '0 || seq[head_ptr+job_idx_t'(count_r-1'b1)] == last_seq_r);
    end
  end

  for (genvar i = 0; i < JOBS; i++) begin : g_slot
    localparam job_idx_t SLOT = job_idx_t'(i);

    always_comb begin
      if (check) begin
        a_valid : assert (valid[i] == ({1'b0, age[i]} < count_r));
        if (valid[i]) begin
          a_filled : assert (filled[i] == ({1'b0, age[i]} < filled_r));
          a_index : assert (index[i] == ((head_index_r + ring_idx_t'(age[i])) & mask));
          if (age[i] != '0) begin
            a_seq : assert ((seq[i] - seq[SLOT-1'b1]) < 16'd4);
          end
        end
        if (checked_before && done_before_r[i] && !(pop_before_r && head_before_r == SLOT)) begin
          a_done_kept : assert (valid[i] && done[i]);
        end
      end
    end
  end
`endif

  logic unused;
  assign unused = ^{checked, disp, sent, announced, stream, queued, expired, passed, desc, load_id, queue_full,
                    queue_busy};

endmodule
