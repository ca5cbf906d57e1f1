// One write queue (urgent or bulk) of the memory port. It takes whole requests from its clients in
// round-robin order, shifts each client beat to the destination's byte offset and stores it with
// its strobes. A burst is offered to the write channel only once all of its beats are stored.
// Each client port has a one-request buffer, and its ready is that buffer's empty flag.
module irb_dma_wr_queue
  import irb_dma_pkg::*;
#(
    parameter logic [WR_PORTS-1:0] PORT_MASK = '1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Client requests and data
    input  logic      [WR_PORTS-1:0] i_req_valid,
    output logic      [WR_PORTS-1:0] o_req_ready,
    input  dma_req_t  [WR_PORTS-1:0] i_req,
    input  logic      [WR_PORTS-1:0] i_data_valid,
    output logic      [WR_PORTS-1:0] o_data_ready,
    input  dma_data_t [WR_PORTS-1:0] i_data,

    // Stored bursts, oldest first
    output logic                       o_burst_valid,
    input  logic                       i_burst_take,
    output beat_addr_t                 o_burst_addr,
    output burst_len_t                 o_burst_last_beat,
    output logic       [WR_PORT_W-1:0] o_burst_port,
    output logic                       o_burst_req_last,
    output dma_tag_t                   o_burst_tag,

    // Stored beats, oldest first
    input  logic      i_beat_pop,
    output dma_data_t o_beat_data,
    output dma_strb_t o_beat_strb,

    output logic o_busy
);

  localparam int unsigned BUF_PTR_W = $clog2(WR_BUF_DEPTH);
  localparam int unsigned BUF_COUNT_W = BUF_PTR_W + 1;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned HEAD_DEPTH = 3;
  localparam int unsigned HEAD_W = $clog2(HEAD_DEPTH);

  typedef logic [WR_PORT_W-1:0] port_idx_t;
  typedef logic [HEAD_W-1:0] head_idx_t;

  typedef struct packed {
    dma_data_t data;
    dma_strb_t strb;
  } beat_t;

  typedef struct packed {
    beat_addr_t addr;
    burst_len_t last_beat;
    port_idx_t  port;
    logic       req_last;
    dma_tag_t   tag;
  } burst_desc_t;

  function automatic dma_data_t byte_window(dma_data_t high, dma_data_t low, dma_ofs_t ofs);
    dma_data_t window;
    for (int b = 0; b < DMA_BYTES; b++) begin
      logic [DMA_OFS_W:0] pick;
      pick = (DMA_OFS_W + 1)'(b) + (DMA_OFS_W + 1)'(ofs);
      if (pick[DMA_OFS_W]) window[8*b+:8] = high[8*pick[DMA_OFS_W-1:0]+:8];
      else window[8*b+:8] = low[8*pick[DMA_OFS_W-1:0]+:8];
    end
    return window;
  endfunction

  function automatic head_idx_t head_next(head_idx_t slot);
    return (32'(slot) == HEAD_DEPTH - 1) ? '0 : slot + 1'b1;
  endfunction

  // Request in progress
  logic                                   active_r;
  port_idx_t                              port_r;
  port_idx_t                              rr_r;
  dma_ofs_t                               ofs_r;
  dma_ofs_t                               end_ofs_r;
  beats_t                                 mem_left_r;
  beats_t                                 client_left_r;
  logic                                   first_r;
  dma_tag_t                               tag_r;
  dma_data_t                              hold_r;

  // Burst being stored
  logic                                   burst_open_r;
  beat_addr_t                             burst_addr_r;
  logic        [               BURST_W:0] burst_beats_r;
  logic        [               BURST_W:0] burst_left_r;
  logic        [               BURST_W:0] burst_beats;
  logic        [               BURST_W:0] burst_left;

  // Beat buffer: every stored beat, in the RAM or in the head
  logic        [         BUF_COUNT_W-1:0] buf_count_r;

  logic                                   desc_full;
  logic                                   desc_empty;
  burst_desc_t                            desc_head;
  logic                                   desc_push;
  logic        [$clog2(DESC_DEPTH+1)-1:0] unused_desc_count;
  burst_desc_t                            desc_tail;

  logic                                   room;
  logic                                   need_client;
  logic                                   step;
  logic                                   take_client;
  logic                                   burst_end;
  dma_data_t                              step_data;
  dma_strb_t                              step_strb;

  logic                                   accept;
  port_idx_t                              accept_port;
  dma_req_t                               accept_req;

  // ---------------------------------------------------------------------------------------------
  // Request buffers
  // A port's ready comes straight from its buffer's empty flag, so no client valid reaches a ready
  // through the arbiter. A request taken while the queue is idle and the port wins starts at once
  // and is not stored, so a request starts in the same cycle as it would from the port itself.

  logic        [            WR_PORTS-1:0] pend_valid_r;
  dma_req_t    [            WR_PORTS-1:0] pend_req_r;
  logic        [            WR_PORTS-1:0] cand_valid;
  dma_req_t    [            WR_PORTS-1:0] cand_req;

  always_comb begin
    for (int p = 0; p < WR_PORTS; p++) begin
      o_req_ready[p] = i_rst_n && PORT_MASK[p] && !pend_valid_r[p];
      cand_valid[p]  = PORT_MASK[p] && (pend_valid_r[p] || i_req_valid[p]);
      cand_req[p]    = pend_valid_r[p] ? pend_req_r[p] : i_req[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
    end else begin
      for (int p = 0; p < WR_PORTS; p++) begin
        if (accept && accept_port == port_idx_t'(p)) pend_valid_r[p] <= 1'b0;
        else if (i_req_valid[p] && o_req_ready[p]) pend_valid_r[p] <= 1'b1;
      end
    end

    for (int p = 0; p < WR_PORTS; p++) begin
      if (i_req_valid[p] && o_req_ready[p]) pend_req_r[p] <= i_req[p];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request arbitration, round robin over this queue's ports

  always_comb begin
    accept_port = '0;
    for (int k = WR_PORTS; k >= 1; k--) begin
      int unsigned p;
      p = 32'(rr_r) + k;
      if (p >= WR_PORTS) p = p - WR_PORTS;
      if (cand_valid[p]) accept_port = port_idx_t'(p);
    end
    accept = i_rst_n && !active_r && |cand_valid;
    accept_req = cand_req[accept_port];
  end

  // ---------------------------------------------------------------------------------------------
  // Beat step: one destination beat a cycle while there is room

  assign room = buf_count_r < BUF_COUNT_W'(WR_BUF_DEPTH) && !desc_full;
  assign need_client = client_left_r != '0;

  always_comb begin
    o_data_ready = '0;
    if (i_rst_n && active_r && room && need_client) o_data_ready[port_r] = 1'b1;
  end

  assign take_client = o_data_ready[port_r] && i_data_valid[port_r];
  assign step = active_r && room && (!need_client || take_client);

  assign burst_beats = burst_open_r ? burst_beats_r : next_burst_beats(
      burst_addr_r[PAGE_W-1:0], mem_left_r
  );
  assign burst_left = burst_open_r ? burst_left_r : burst_beats;
  assign burst_end = burst_left == (BURST_W + 1)'(1);
  assign desc_push = step && burst_end;

  // The flush beat after the last client beat carries only bytes from the hold register.
  always_comb begin
    if (ofs_r == '0) step_data = i_data[port_r];
    else step_data = byte_window(i_data[port_r], hold_r, dma_ofs_t'(DMA_BYTES) - ofs_r);

    step_strb = '1;
    for (int b = 0; b < DMA_BYTES; b++) begin
      if (first_r && DMA_OFS_W'(b) < ofs_r) step_strb[b] = 1'b0;
      if (mem_left_r == BEATS_W'(1) && DMA_OFS_W'(b) > end_ofs_r) step_strb[b] = 1'b0;
    end

    // Bytes outside the buffer go out as zero, never as stale hold data
    for (int b = 0; b < DMA_BYTES; b++) begin
      if (!step_strb[b]) step_data[8*b+:8] = 8'h00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      rr_r         <= '0;
      first_r      <= 1'b0;
      burst_open_r <= 1'b0;
      buf_count_r  <= '0;
    end else begin
      if (accept) begin
        logic [DMA_LEN_W:0] span;
        span = (DMA_LEN_W + 1)'(accept_req.addr[DMA_OFS_W-1:0]) +
            (DMA_LEN_W + 1)'(accept_req.len) + (DMA_LEN_W + 1)'(DMA_BYTES - 1);
        active_r <= 1'b1;
        port_r <= accept_port;
        rr_r <= accept_port;
        ofs_r <= accept_req.addr[DMA_OFS_W-1:0];
        end_ofs_r <= accept_req.addr[DMA_OFS_W-1:0] + accept_req.len[DMA_OFS_W-1:0] - 1'b1;
        mem_left_r <= BEATS_W'(span >> DMA_OFS_W);
        client_left_r <= BEATS_W'(((DMA_LEN_W + 1)'(accept_req.len) +
                                   (DMA_LEN_W + 1)'(DMA_BYTES - 1)) >> DMA_OFS_W);
        first_r <= 1'b1;
        tag_r <= accept_req.tag;
        burst_open_r <= 1'b0;
        burst_addr_r <= accept_req.addr[DMA_ADDR_W-1:DMA_OFS_W];
      end

      if (step) begin
        mem_left_r <= mem_left_r - 1'b1;
        first_r    <= 1'b0;
        if (take_client) client_left_r <= client_left_r - 1'b1;
        if (mem_left_r == BEATS_W'(1)) active_r <= 1'b0;

        if (burst_end) begin
          burst_open_r <= 1'b0;
          burst_addr_r <= burst_addr_r + BEAT_ADDR_W'(burst_beats);
        end else begin
          burst_open_r  <= 1'b1;
          burst_beats_r <= burst_beats;
          burst_left_r  <= burst_left - 1'b1;
        end

      end

      if (step && !i_beat_pop) buf_count_r <= buf_count_r + 1'b1;
      else if (!step && i_beat_pop) buf_count_r <= buf_count_r - 1'b1;
    end

    if (take_client) hold_r <= i_data[port_r];
  end

  // ---------------------------------------------------------------------------------------------
  // Stored beats and bursts

  // Stored beats wait in the RAM and move to a head of three registers, from which the write
  // channel takes one a cycle. A beat goes straight to the head when the RAM holds nothing
  // for it, so a burst can leave as soon as its last beat is stored, as with a flip-flop buffer.
  // Three head entries cover the two cycles of a RAM read, so a backed-up queue still gives a
  // beat every cycle.
  logic      [  BUF_PTR_W-1:0] ram_wr_r;
  logic      [  BUF_PTR_W-1:0] ram_rd_r;
  logic      [BUF_COUNT_W-1:0] ram_count_r;
  beat_t                       ram_rd_data;

  beat_t                       head_beat_r   [HEAD_DEPTH];
  logic      [ HEAD_DEPTH-1:0] head_valid_r;
  head_idx_t                   head_rd_r;
  head_idx_t                   head_alloc_r;
  logic      [       HEAD_W:0] head_used_r;
  logic      [            1:0] fetch_valid_r;
  head_idx_t                   fetch_slot_r  [         2];

  logic                        head_free;
  logic                        bypass;
  logic                        ram_write;
  logic                        fetch;

  assign head_free = 32'(head_used_r) < HEAD_DEPTH || i_beat_pop;
  assign bypass = step && ram_count_r == '0 && head_free;
  assign ram_write = step && !bypass;
  assign fetch = ram_count_r != '0 && head_free;

  irb_ram_1r1w #(
      .DEPTH(WR_BUF_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (fetch),
      .i_rd_addr(ram_rd_r),
      .o_rd_data(ram_rd_data),
      .i_wr_en  (ram_write),
      .i_wr_addr(ram_wr_r),
      .i_wr_data({step_data, step_strb})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_wr_r      <= '0;
      ram_rd_r      <= '0;
      ram_count_r   <= '0;
      head_valid_r  <= '0;
      head_rd_r     <= '0;
      head_alloc_r  <= '0;
      head_used_r   <= '0;
      fetch_valid_r <= '0;
    end else begin
      if (ram_write) ram_wr_r <= ram_wr_r + 1'b1;
      if (fetch) ram_rd_r <= ram_rd_r + 1'b1;
      if (ram_write && !fetch) ram_count_r <= ram_count_r + 1'b1;
      else if (!ram_write && fetch) ram_count_r <= ram_count_r - 1'b1;

      // Head slots are taken in beat order, by a bypass or by a RAM read
      if (bypass || fetch) head_alloc_r <= head_next(head_alloc_r);
      if ((bypass || fetch) && !i_beat_pop) head_used_r <= head_used_r + 1'b1;
      else if (!(bypass || fetch) && i_beat_pop) head_used_r <= head_used_r - 1'b1;

      // A full head bypasses into the slot it empties in the same cycle, so the pop goes first.
      fetch_valid_r <= {fetch_valid_r[0], fetch};
      if (i_beat_pop) begin
        head_valid_r[head_rd_r] <= 1'b0;
        head_rd_r <= head_next(head_rd_r);
      end
      if (bypass) head_valid_r[head_alloc_r] <= 1'b1;
      if (fetch_valid_r[1]) head_valid_r[fetch_slot_r[1]] <= 1'b1;
    end

    fetch_slot_r[0] <= head_alloc_r;
    fetch_slot_r[1] <= fetch_slot_r[0];
    if (bypass) head_beat_r[head_alloc_r] <= '{data: step_data, strb: step_strb};
    if (fetch_valid_r[1]) head_beat_r[fetch_slot_r[1]] <= ram_rd_data;
  end

  assign o_beat_data = head_beat_r[head_rd_r].data;
  assign o_beat_strb = head_beat_r[head_rd_r].strb;

  // Fields in burst_desc_t order
  assign desc_tail = {
    burst_addr_r, burst_len_t'(burst_beats - 1'b1), port_r, mem_left_r == BEATS_W'(1), tag_r
  };

  irb_dma_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH($bits(burst_desc_t))
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (desc_push),
      .i_data (desc_tail),
      .i_pop  (i_burst_take),
      .o_data (desc_head),
      .o_empty(desc_empty),
      .o_full (desc_full),
      .o_count(unused_desc_count)
  );

  assign o_burst_valid     = !desc_empty;
  assign o_burst_addr      = desc_head.addr;
  assign o_burst_last_beat = desc_head.last_beat;
  assign o_burst_port      = desc_head.port;
  assign o_burst_req_last  = desc_head.req_last;
  assign o_burst_tag       = desc_head.tag;

  assign o_busy            = active_r || |pend_valid_r || buf_count_r != '0 || !desc_empty;

`ifndef SYNTHESIS
  for (genvar p = 0; p < WR_PORTS; p++) begin : g_port_sva
    if (PORT_MASK[p]) begin : g_own
      a_req_stable :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_req_valid[p] && !o_req_ready[p] |=> $stable(
          i_req[p]
      ) && i_req_valid[p]);
      a_req_len :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_req_valid[p] |-> i_req[p].len != '0 &&
              {1'b0, i_req[p].addr} + (DMA_ADDR_W + 1)'(i_req[p].len) <= {1'b1, {DMA_ADDR_W{1'b0}}});
    end
  end

  for (genvar p = 0; p < WR_PORTS; p++) begin : g_pend_sva
    a_pend_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pend_valid_r[p] && !(accept && accept_port == port_idx_t'(p)) |=> pend_valid_r[p] && $stable(
        pend_req_r[p]
    ));
  end

  a_idle_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r && |pend_valid_r |-> accept);

  a_beat_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_pop |-> buf_count_r != '0);
  a_beat_in_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_pop |-> head_valid_r[head_rd_r])
  else $error("irb_dma_wr_queue: beat taken before it reached the head");
  a_beats_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(ram_count_r) + 32'(head_used_r) == 32'(buf_count_r));
  a_buf_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(buf_count_r) <= WR_BUF_DEPTH);
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst_take |-> o_burst_valid);
  a_burst_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid |-> 32'(o_burst_addr[PAGE_W-1:0]) + 32'(o_burst_last_beat) < PAGE_BEATS);
  a_client_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> client_left_r <= mem_left_r);
`endif

endmodule
