// Proof bench of one submission ring's descriptor fetch
//
// The environment posts entries the way irb_host_regs and software do (TAIL follows each accepted doorbell,
// no more than 2^SIZE - 1 entries posted and not fetched, no doorbell while the log is full) and answers each
// descriptor read with two beats in request order. We check that entries are read in ring order from HEAD to
// TAIL, once each and only after their doorbell, and that each one carries its own doorbell's sequence number.
module irb_fv_fetch
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_enable,
    input logic                i_cfg,
    input logic                i_db_valid,
    input ring_idx_t           i_db_end,
    input seq_t                i_db_seq,
    input logic                i_req_ready,
    input logic                i_rsp_valid,
    input dma_rd_beat_t        i_rsp,
    input logic                i_pick,
    input ring_size_t          i_size,
    input logic         [31:0] i_base
);

  localparam int unsigned OUT_W = 4;
  localparam int unsigned OUT_MAX = 8;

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

  ring_idx_t tail_r;
  logic      req_valid;
  dma_req_t  req;
  logic      rsp_ready;
  logic      fire;
  ring_idx_t fire_idx;
  seq_t      fire_seq;
  logic      fill;
  logic      fill_err;
  desc_t     fill_desc;
  ring_idx_t head;
  logic      log_full;
  logic      log_valid;
  seq_t      log_seq;
  logic      all_fetched;
  logic      busy;

  irb_host_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (i_enable),
      .i_base       (base),
      .i_size       (size),
      .i_tail       (tail_r),
      .i_cfg        (i_cfg),
      .i_db_valid   (i_db_valid),
      .i_db_end     (i_db_end),
      .i_db_seq     (i_db_seq),
      .o_req_valid  (req_valid),
      .i_req_ready  (i_req_ready),
      .o_req        (req),
      .i_rsp_valid  (i_rsp_valid),
      .o_rsp_ready  (rsp_ready),
      .i_rsp        (i_rsp),
      .o_fire       (fire),
      .o_fire_idx   (fire_idx),
      .o_fire_seq   (fire_seq),
      .o_fill       (fill),
      .o_fill_err   (fill_err),
      .o_fill_desc  (fill_desc),
      .o_head       (head),
      .o_log_full   (log_full),
      .o_log_valid  (log_valid),
      .o_log_seq    (log_seq),
      .o_all_fetched(all_fetched),
      .o_busy       (busy)
  );

  ring_idx_t mask;
  assign mask = size_mask(size);

  // TAIL register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg) tail_r <= '0;
    else if (i_db_valid) tail_r <= i_db_end;
  end

  // Read responses, two beats per request in request order
  logic [OUT_W-1:0] out_r;
  logic second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r    <= '0;
      second_r <= 1'b0;
    end else begin
      out_r <= out_r + OUT_W'(req_valid && i_req_ready) - OUT_W'(i_rsp_valid && i_rsp.last);
      if (i_rsp_valid) second_r <= !i_rsp.last;
    end
  end

  // Entry ledger: next entry to request, next to come back
  ring_idx_t next_fire_r;
  ring_idx_t next_fill_r;
  ring_idx_t req_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg) begin
      next_fire_r <= '0;
      next_fill_r <= '0;
    end else begin
      if (fire) next_fire_r <= (next_fire_r + 1'b1) & mask;
      if (fill) next_fill_r <= (next_fill_r + 1'b1) & mask;
    end
    if (fire) req_idx_r <= fire_idx;
  end

  ring_idx_t posted;
  ring_idx_t unread;
  ring_idx_t in_flight;

  assign posted    = (tail_r - next_fire_r) & mask;
  assign unread    = (tail_r - next_fill_r) & mask;
  assign in_flight = (next_fire_r - next_fill_r) & mask;

  // One watched doorbell: its entries ahead and its own entries still to be requested
  logic      watch_r;
  seq_t      watch_seq_r;
  ring_idx_t watch_ahead_r;
  ring_idx_t watch_left_r;
  logic      watch_start;

  assign watch_start = i_db_valid && i_pick && !watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cfg) begin
      watch_r <= 1'b0;
    end else if (watch_start) begin
      watch_r       <= 1'b1;
      watch_seq_r   <= i_db_seq;
      watch_ahead_r <= posted - ring_idx_t'(fire);
      watch_left_r  <= (i_db_end - tail_r) & mask;
    end else if (watch_r && fire) begin
      if (watch_ahead_r != '0) begin
        watch_ahead_r <= watch_ahead_r - 1'b1;
      end else begin
        watch_left_r <= watch_left_r - 1'b1;
        if (watch_left_r == ring_idx_t'(1)) watch_r <= 1'b0;
      end
    end
  end

  // Log slot of the watched doorbell
  logic [DB_LOG_W-1:0] watch_slot_r;

  always_ff @(posedge i_clk) begin
    if (watch_start) watch_slot_r <= u_fetch.log_wr_r;
  end

  // Environment
  logic quiet;
  assign quiet = !req_valid && out_r == '0 && !i_enable;

  always_comb begin
    if (!started) assume (!i_rst_n);
    assume (base[5:0] == '0);
    assume (size >= ring_size_t'(RING_SIZE_MIN) && size <= ring_size_t'(RING_SIZE_MAX));
    if (i_cfg) assume (quiet && !i_db_valid);
    if (i_db_valid) begin
      assume (!log_full);
      assume ((i_db_end & ~mask) == '0);
      assume (((i_db_end - head) & mask) > ((tail_r - head) & mask));
    end
    if (i_rsp_valid) assume (out_r != '0);
    if (req_valid && i_req_ready) assume (out_r < OUT_W'(OUT_MAX));
    if (i_rsp_valid) assume (i_rsp.last == second_r);
  end

  // Doorbell numbers rise by at least one, as the other ring also takes numbers
  seq_t last_seq_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_seq_r <= '0;
    else if (i_db_valid) last_seq_r <= i_db_seq;
  end

  always_comb begin
    if (i_db_valid) assume (i_db_seq - last_seq_r > 16'd0 && i_db_seq - last_seq_r < 16'd4);
  end

  // Properties
  logic p_head_range;
  logic p_fire_range;
  logic p_fire_posted;
  logic p_fire_order;
  logic p_fill_order;
  logic p_fill_requested;
  logic p_req_addr;
  logic p_seq;
  logic p_all_fetched;

  assign p_head_range     = (head & ~mask) == '0;
  assign p_fire_range     = !fire || (fire_idx & ~mask) == '0;
  assign p_fire_posted    = !fire || posted != '0;
  assign p_fire_order     = !fire || fire_idx == next_fire_r;
  assign p_fill_order     = head == next_fill_r;
  assign p_fill_requested = !fill || in_flight != '0;
  assign p_req_addr       = !req_valid || req.addr == base + {req_idx_r, 6'd0};
  assign p_seq            = !(watch_r && fire && watch_ahead_r == '0) || fire_seq == watch_seq_r;
  assign p_all_fetched    = !all_fetched || (unread == '0 && !req_valid);

`ifdef FORMAL
  // Helper invariants for the induction; the first one names the fetch pointer inside the unit
  always_comb begin
    if (check) begin
      h_fetch_idx : assert (u_fetch.fetch_idx_r == next_fire_r);
      h_flight : assert (in_flight == ring_idx_t'(out_r) + ring_idx_t'(req_valid));
      h_second : assert (!second_r || out_r != '0);
      h_unread : assert ({1'b0, unread} == {1'b0, in_flight} + {1'b0, posted});
      h_out : assert (out_r <= OUT_W'(OUT_MAX));
      h_range : assert (((tail_r | next_fire_r | next_fill_r) & ~mask) == '0);
    end
  end

  // The log holds, oldest first, every doorbell whose entries are not all requested. Its ends lie strictly
  // ahead of the fetch pointer in ring order and the newest one is TAIL. We state this per physical slot to keep
  // the solver away from indexed reads.
  logic [DB_LOG_W:0] log_cnt;
  logic [DB_LOG_W-1:0] log_rd;
  logic [DB_LOG_W-1:0] log_last;
  logic [DB_LOG_DEPTH-1:0] kept;
  ring_idx_t [DB_LOG_DEPTH-1:0] log_dist;

  assign log_cnt  = u_fetch.log_cnt_r;
  assign log_rd   = u_fetch.log_rd_r;
  assign log_last = u_fetch.log_wr_r - 1'b1;

  always_comb begin
    for (int j = 0; j < DB_LOG_DEPTH; j++) begin
      kept[j] = {1'b0, DB_LOG_W'(j) - log_rd} < log_cnt;
      log_dist[j] = (u_fetch.log_end_r[j] - next_fire_r) & mask;
    end
  end

  always_comb begin
    if (check) begin
      h_log_cnt : assert (log_cnt <= (DB_LOG_W + 1)'(DB_LOG_DEPTH));
      h_log_wr : assert (u_fetch.log_wr_r == DB_LOG_W'(log_rd + log_cnt));
      h_log_empty : assert ((log_cnt == '0) == (posted == '0));
      if (watch_r) begin
        h_watch_kept : assert (kept[watch_slot_r]);
        h_watch_seq : assert (u_fetch.log_seq_r[watch_slot_r] == watch_seq_r);
        h_watch_ahead :
        assert (watch_ahead_r == ((watch_slot_r == log_rd) ? '0 : log_dist[watch_slot_r-1'b1]));
        h_watch_left : assert (watch_left_r == log_dist[watch_slot_r] - watch_ahead_r);
      end
    end
  end

  for (genvar j = 0; j < DB_LOG_DEPTH; j++) begin : g_log
    always_comb begin
      if (check && kept[j]) begin
        h_range : assert ((u_fetch.log_end_r[j] & ~mask) == '0);
        if (DB_LOG_W'(j) == log_rd) begin
          h_first : assert (log_dist[j] != '0);
        end else begin
          h_rising : assert (log_dist[j] > log_dist[(j+DB_LOG_DEPTH-1)%DB_LOG_DEPTH]);
        end
        if (DB_LOG_W'(j) == log_last) begin
          h_last : assert (log_dist[j] == posted);
        end
      end
    end
  end

  always_comb begin
    if (check) begin
      a_head_range : assert (p_head_range);
      a_fire_range : assert (p_fire_range);
      a_fire_posted : assert (p_fire_posted);
      a_fire_order : assert (p_fire_order);
      a_fill_order : assert (p_fill_order);
      a_fill_requested : assert (p_fill_requested);
      a_req_addr : assert (p_req_addr);
      a_seq : assert (p_seq);
      a_all_fetched : assert (p_all_fetched);
    end
  end
`else
  a_head_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head & ~mask) == '0);
  a_fire_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> (fire_idx & ~mask) == '0);
  a_fire_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> posted != '0);
  a_fire_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> fire_idx == next_fire_r);
  a_fill_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head == next_fill_r);
  a_fill_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill |-> in_flight != '0);
  a_req_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid |-> req.addr == base + {req_idx_r, 6'd0});
  a_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_r && fire && watch_ahead_r == '0 |-> fire_seq == watch_seq_r);
  a_all_fetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      all_fetched |-> unread == '0 && !req_valid);
`endif

  logic unused;
  assign unused = ^{rsp_ready, fill_err, fill_desc, log_valid, log_seq, busy};

endmodule
