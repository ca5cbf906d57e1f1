// Proof bench of the completion ring writer
//
// The environment offers job heads, answers record writes like the DMA write port (address, two data beats,
// then one B response, possibly an error) and plays software, which reads records and advances CPL_HEAD up to
// CPL_TAIL. We check that no record is written while the ring is full, that each popped head leaves as exactly
// one record at CPL_TAIL with its index and sequence number, and that CPL_TAIL moves only on a good response.
module irb_fv_retire
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_cpl_cfg,
    input ring_idx_t         i_cpl_head_next,
    input logic              i_head_valid,
    input job_view_t         i_head,
    input logic              i_cpl_req_ready,
    input logic              i_cpl_data_ready,
    input logic              i_cpl_done,
    input logic              i_cpl_done_err,
    input ring_size_t        i_size,
    input logic       [31:0] i_base
);

  // Reset in the first cycle
  logic started = 1'b0;
  logic check;

  always_ff @(posedge i_clk) started <= 1'b1;
  assign check = started && i_rst_n;

  // Ring size and base, taken in the first cycle and then held
  ring_size_t size;
  logic [31:0] base;

  always_ff @(posedge i_clk) begin
    if (!started) begin
      size <= i_size;
      base <= i_base;
    end
  end

  ring_idx_t mask;
  assign mask = size_mask(size);

  // Software's CPL_HEAD
  ring_idx_t                  head_r;

  logic                       head_pop;
  logic                       load_retired;
  logic                       req_valid;
  dma_req_t                   req;
  logic                       data_valid;
  logic      [DMA_DATA_W-1:0] data;
  ring_idx_t                  tail;
  logic                       full;
  logic                       fatal;
  logic                       busy;
  logic                       record;
  logic                       write_err;
  logic                       job_err;
  logic                       cut;

  irb_host_retire u_retire (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cpl_base      (base),
      .i_cpl_size      (size),
      .i_cpl_head      (head_r),
      .i_cpl_cfg       (i_cpl_cfg),
      .i_head_valid    (i_head_valid),
      .i_head          (i_head),
      .o_head_pop      (head_pop),
      .o_load_retired  (load_retired),
      .o_cpl_req_valid (req_valid),
      .i_cpl_req_ready (i_cpl_req_ready),
      .o_cpl_req       (req),
      .o_cpl_data_valid(data_valid),
      .i_cpl_data_ready(i_cpl_data_ready),
      .o_cpl_data      (data),
      .i_cpl_done      (i_cpl_done),
      .i_cpl_done_err  (i_cpl_done_err),
      .o_cpl_tail      (tail),
      .o_cpl_full      (full),
      .o_fatal         (fatal),
      .o_busy          (busy),
      .o_record        (record),
      .o_cpl_write_err (write_err),
      .o_job_err       (job_err),
      .o_cut           (cut)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cpl_cfg) head_r <= '0;
    else head_r <= i_cpl_head_next;
  end

  // The record in flight: its ring entry, index and number, and how far its write has gone
  logic            open_r;
  logic            req_done_r;
  logic      [1:0] beats_r;
  ring_idx_t       entry_r;
  ring_idx_t       index_r;
  seq_t            seq_r;
  logic            urgent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      if (head_pop) begin
        open_r     <= 1'b1;
        req_done_r <= 1'b0;
        beats_r    <= '0;
        entry_r    <= tail;
        index_r    <= i_head.index;
        seq_r      <= i_head.seq;
        urgent_r   <= i_head.urgent;
      end else begin
        if (req_valid && i_cpl_req_ready) req_done_r <= 1'b1;
        if (data_valid && i_cpl_data_ready) beats_r <= beats_r + 1'b1;
        if (i_cpl_done) open_r <= 1'b0;
      end
    end
  end

  ring_idx_t written;
  assign written = (tail - head_r) & mask;

  // Environment
  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (size == '0 || (size >= ring_size_t'(RING_SIZE_MIN) && size <= ring_size_t'(RING_SIZE_MAX)));
    assume ((i_cpl_head_next & ~mask) == '0);
    assume (((i_cpl_head_next - head_r) & mask) <= written);
    if (i_cpl_cfg) assume (!busy && !i_head_valid);
    if (i_cpl_done) assume (open_r && req_done_r && beats_r == 2'd2);
  end

  // Properties
  logic      p_not_full;
  logic      p_one_open;
  logic      p_tail_range;
  logic      p_tail_step;
  logic      p_req_addr;
  logic      p_word0;
  logic      p_word6;
  logic      p_no_req_idle;
  logic      p_fatal_quiet;

  ring_idx_t tail_prev_r;
  logic      good_done_r;
  logic      cfg_r;

  always_ff @(posedge i_clk) begin
    tail_prev_r <= tail;
    good_done_r <= i_cpl_done && !i_cpl_done_err;
    cfg_r       <= i_cpl_cfg || !i_rst_n;
  end

  assign p_not_full = !head_pop || ((tail + 1'b1) & mask) != head_r;
  assign p_one_open = !head_pop || !open_r;
  assign p_tail_range = (tail & ~mask) == '0;
  assign p_tail_step   = cfg_r ||
      (good_done_r ? tail == ((tail_prev_r + 1'b1) & mask) : tail == tail_prev_r);
  assign p_req_addr = !req_valid || req.addr == base + {entry_r, 5'd0};
  assign p_word0       = !(data_valid && beats_r == 2'd0) ||
      (data[27:16] == index_r && data[6] == urgent_r);
  assign p_word6 = !(data_valid && beats_r == 2'd1) || data[79:64] == seq_r;
  assign p_no_req_idle = (!req_valid || (open_r && !req_done_r)) && (!data_valid || (open_r && beats_r < 2'd2));
  assign p_fatal_quiet = !fatal || !head_pop;

`ifdef FORMAL
  always_comb begin
    if (check) begin
      h_open : assert (!open_r || entry_r == tail);
      h_busy : assert (busy == open_r);
      h_range : assert ((head_r & ~mask) == '0);
      h_req : assert (!open_r || u_retire.req_valid_r == !req_done_r);
      h_beats :
      assert (!open_r || (beats_r <= 2'd2 && u_retire.data_valid_r == (beats_r < 2'd2) &&
                                    (u_retire.beat_r == (beats_r != '0))));
      h_wait : assert (u_retire.state_r != 2'd2 || (req_done_r && beats_r == 2'd2));
      h_send : assert (u_retire.state_r != 2'd1 || !(req_done_r && beats_r == 2'd2));
      h_addr : assert (!open_r || u_retire.addr_r == base + {entry_r, 5'd0});
      h_record :
      assert (!open_r || (u_retire.rec_r[0][27:16] == index_r && u_retire.rec_r[0][6] == urgent_r &&
                                     u_retire.rec_r[1][79:64] == seq_r));
      h_state : assert (u_retire.state_r != 2'd3);
    end
  end

  always_comb begin
    if (check) begin
      a_not_full : assert (p_not_full);
      a_one_open : assert (p_one_open);
      a_tail_range : assert (p_tail_range);
      a_req_addr : assert (p_req_addr);
      a_word0 : assert (p_word0);
      a_word6 : assert (p_word6);
      a_no_req_idle : assert (p_no_req_idle);
      a_fatal_quiet : assert (p_fatal_quiet);
    end
  end

  always_ff @(posedge i_clk) begin
    if (check && started) a_tail_step : assert (p_tail_step);
  end
`else
  a_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_pop |-> ((tail + 1'b1) & mask) != head_r);
  a_one_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_pop |-> !open_r);
  a_tail_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tail & ~mask) == '0);
  a_tail_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_cpl_cfg |=> (tail == (good_done_r ? ((tail_prev_r + 1'b1) & mask) : tail_prev_r)));
  a_req_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid |-> req.addr == base + {entry_r, 5'd0});
  a_word0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_valid && beats_r == 2'd0 |-> data[27:16] == index_r && data[6] == urgent_r);
  a_word6 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_valid && beats_r == 2'd1 |-> data[79:64] == seq_r);
  a_no_req_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (req_valid |-> open_r && !req_done_r) and (data_valid |-> open_r && beats_r < 2'd2));
  a_fatal_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fatal |-> !head_pop);
`endif

  logic unused;
  assign unused = ^{load_retired, full, record, write_err, job_err, cut};

endmodule
