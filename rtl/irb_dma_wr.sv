// Write engine of the memory port. The urgent and the bulk queue each store whole bursts, and at
// every burst boundary of the write channel we commit the next stored burst, urgent first, pushing
// its AW and its B record together. B responses come back in AW order (one AWID), so the B record
// FIFO tells which request each response closes.
module irb_dma_wr
  import irb_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Client requests and data
    input  logic      [WR_PORTS-1:0] i_req_valid,
    output logic      [WR_PORTS-1:0] o_req_ready,
    input  dma_req_t  [WR_PORTS-1:0] i_req,
    input  logic      [WR_PORTS-1:0] i_data_valid,
    output logic      [WR_PORTS-1:0] o_data_ready,
    input  dma_data_t [WR_PORTS-1:0] i_data,

    // Request completion
    output logic     [WR_PORTS-1:0] o_done,
    output logic     [WR_PORTS-1:0] o_done_err,
    output dma_tag_t [WR_PORTS-1:0] o_done_tag,
    output logic     [WR_PORTS-1:0] o_idle,

    // AXI write address
    output logic                      o_aw_valid,
    input  logic                      i_aw_ready,
    output dma_addr_t                 o_aw_addr,
    output logic      [AXI_LEN_W-1:0] o_aw_len,

    // AXI write data
    output logic      o_w_valid,
    input  logic      i_w_ready,
    output dma_data_t o_w_data,
    output dma_strb_t o_w_strb,
    output logic      o_w_last,

    // AXI write response
    input  logic                  i_b_valid,
    output logic                  o_b_ready,
    input  logic [AXI_RESP_W-1:0] i_b_resp,

    output logic o_err_burst,
    output logic o_busy
);

  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned AW_W = DMA_ADDR_W + AXI_LEN_W;
  localparam int unsigned OPEN_W = $clog2(WR_BURSTS_OPEN + 1);
  localparam int unsigned REQS_W = 6;

  typedef logic [WR_PORT_W-1:0] port_idx_t;

  // What a B response closes
  typedef struct packed {
    wr_queue_e source;
    port_idx_t port;
    logic      req_last;
    dma_tag_t  tag;
  } b_rec_t;

  function automatic logic [WR_PORTS-1:0] queue_mask(wr_queue_e queue);
    logic [WR_PORTS-1:0] mask;
    for (int p = 0; p < WR_PORTS; p++) mask[p] = wr_port_queue(p) == queue;
    return mask;
  endfunction

  logic       [ WR_PORTS-1:0] q_ready          [WR_QUEUES];
  logic       [ WR_PORTS-1:0] q_data_ready     [WR_QUEUES];
  logic       [WR_QUEUES-1:0] q_burst_valid;
  logic       [WR_QUEUES-1:0] q_burst_take;
  beat_addr_t                 q_burst_addr     [WR_QUEUES];
  burst_len_t                 q_burst_last     [WR_QUEUES];
  port_idx_t                  q_burst_port     [WR_QUEUES];
  logic       [WR_QUEUES-1:0] q_burst_req_last;
  dma_tag_t                   q_burst_tag      [WR_QUEUES];
  logic       [WR_QUEUES-1:0] q_beat_pop;
  dma_data_t                  q_beat_data      [WR_QUEUES];
  dma_strb_t                  q_beat_strb      [WR_QUEUES];
  logic       [WR_QUEUES-1:0] q_busy;

  for (genvar q = 0; q < WR_QUEUES; q++) begin : g_queue
    irb_dma_wr_queue #(
        .PORT_MASK(queue_mask(wr_queue_e'(q)))
    ) u_queue (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_req_valid      (i_req_valid),
        .o_req_ready      (q_ready[q]),
        .i_req            (i_req),
        .i_data_valid     (i_data_valid),
        .o_data_ready     (q_data_ready[q]),
        .i_data           (i_data),
        .o_burst_valid    (q_burst_valid[q]),
        .i_burst_take     (q_burst_take[q]),
        .o_burst_addr     (q_burst_addr[q]),
        .o_burst_last_beat(q_burst_last[q]),
        .o_burst_port     (q_burst_port[q]),
        .o_burst_req_last (q_burst_req_last[q]),
        .o_burst_tag      (q_burst_tag[q]),
        .i_beat_pop       (q_beat_pop[q]),
        .o_beat_data      (q_beat_data[q]),
        .o_beat_strb      (q_beat_strb[q]),
        .o_busy           (q_busy[q])
    );
  end

  assign o_req_ready  = q_ready[QUEUE_URGENT] | q_ready[QUEUE_BULK];
  assign o_data_ready = q_data_ready[QUEUE_URGENT] | q_data_ready[QUEUE_BULK];

  // ---------------------------------------------------------------------------------------------
  // Burst commit at the write channel's burst boundary, urgent first

  logic                                w_active_r;
  wr_queue_e                           w_queue_r;
  burst_len_t                          w_left_r;
  logic                                w_valid_r;
  logic                                w_load;
  logic                                w_load_last;

  logic                                aw_full;
  logic                                aw_empty;
  logic       [$clog2(AW_DEPTH+1)-1:0] unused_aw_count;
  b_rec_t                              b_tail;
  logic       [              AW_W-1:0] aw_data;
  logic                                b_full;
  logic                                b_empty;
  logic       [            OPEN_W-1:0] b_count;
  b_rec_t                              b_head;

  logic                                commit;
  wr_queue_e                           commit_queue;

  assign w_load = w_active_r && (!w_valid_r || i_w_ready);
  assign w_load_last = w_load && w_left_r == '0;

  assign commit_queue = q_burst_valid[QUEUE_URGENT] ? QUEUE_URGENT : QUEUE_BULK;
  assign commit = i_rst_n && (|q_burst_valid) && (!w_active_r || w_load_last) && !aw_full && !b_full;

  always_comb begin
    q_burst_take = '0;
    q_beat_pop   = '0;
    if (commit) q_burst_take[commit_queue] = 1'b1;
    if (w_load) q_beat_pop[w_queue_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_active_r <= 1'b0;
      w_valid_r  <= 1'b0;
    end else begin
      if (commit) begin
        w_active_r <= 1'b1;
        w_queue_r  <= commit_queue;
        w_left_r   <= q_burst_last[commit_queue];
      end else if (w_load_last) begin
        w_active_r <= 1'b0;
      end else if (w_load) begin
        w_left_r <= w_left_r - 1'b1;
      end

      if (w_load) w_valid_r <= 1'b1;
      else if (i_w_ready) w_valid_r <= 1'b0;
    end

    if (w_load) begin
      o_w_data <= q_beat_data[w_queue_r];
      o_w_strb <= q_beat_strb[w_queue_r];
      o_w_last <= w_left_r == '0;
    end
  end

  assign o_w_valid = i_rst_n && w_valid_r;

  irb_dma_fifo #(
      .DEPTH(AW_DEPTH),
      .WIDTH(AW_W)
  ) u_aw_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(commit),
      .i_data({
        q_burst_addr[commit_queue], {DMA_OFS_W{1'b0}}, AXI_LEN_W'(q_burst_last[commit_queue])
      }),
      .i_pop(o_aw_valid && i_aw_ready),
      .o_data(aw_data),
      .o_empty(aw_empty),
      .o_full(aw_full),
      .o_count(unused_aw_count)
  );

  assign o_aw_valid = i_rst_n && !aw_empty;
  assign {o_aw_addr, o_aw_len} = aw_data;

  // ---------------------------------------------------------------------------------------------
  // B responses, matched in AW order. Responses with no burst open are left from before a reset.

  logic b_take;

  // Fields in b_rec_t order
  assign b_tail = {
    commit_queue,
    q_burst_port[commit_queue],
    q_burst_req_last[commit_queue],
    q_burst_tag[commit_queue]
  };

  irb_dma_fifo #(
      .DEPTH(WR_BURSTS_OPEN),
      .WIDTH($bits(b_rec_t))
  ) u_b_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (commit),
      .i_data (b_tail),
      .i_pop  (b_take),
      .o_data (b_head),
      .o_empty(b_empty),
      .o_full (b_full),
      .o_count(b_count)
  );

  assign o_b_ready = i_rst_n;
  assign b_take = i_b_valid && o_b_ready && !b_empty;

  logic [WR_QUEUES-1:0] q_err_r;
  logic                 b_err;
  logic [   REQS_W-1:0] reqs_r  [WR_PORTS];

  assign b_err = i_b_resp[1];

  // OKAY and EXOKAY are both fine for us
  logic unused_resp_low;

  assign unused_resp_low = i_b_resp[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_err_r     <= '0;
      o_done      <= '0;
      o_err_burst <= 1'b0;
      for (int p = 0; p < WR_PORTS; p++) reqs_r[p] <= '0;
    end else begin
      o_done      <= '0;
      o_err_burst <= b_take && b_err;
      if (b_take) begin
        if (b_head.req_last) begin
          q_err_r[b_head.source]  <= 1'b0;
          o_done[b_head.port]    <= 1'b1;
          o_done_err[b_head.port] <= q_err_r[b_head.source] || b_err;
          o_done_tag[b_head.port] <= b_head.tag;
        end else if (b_err) begin
          q_err_r[b_head.source] <= 1'b1;
        end
      end

      for (int p = 0; p < WR_PORTS; p++) begin
        logic up;
        logic down;
        up   = i_req_valid[p] && o_req_ready[p];
        down = b_take && b_head.req_last && 32'(b_head.port) == p;
        if (up && !down) reqs_r[p] <= reqs_r[p] + 1'b1;
        else if (!up && down) reqs_r[p] <= reqs_r[p] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < WR_PORTS; p++) o_idle[p] = reqs_r[p] == '0;
  end

  assign o_busy = |q_busy || w_active_r || w_valid_r || !aw_empty || !b_empty;

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      {o_aw_addr, o_aw_len}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      {o_w_data, o_w_strb, o_w_last}
  ));
  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> 32'(o_aw_addr[11:DMA_OFS_W]) + 32'(o_aw_len) < PAGE_BEATS);
  a_open_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(b_count) <= WR_BURSTS_OPEN);
  for (genvar p = 0; p < WR_PORTS; p++) begin : g_reqs_sva
    a_done_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        b_take && b_head.req_last && 32'(b_head.port) == p |-> reqs_r[p] != '0);
    a_reqs_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reqs_r[p] != '1);
  end
  a_reset_quiet :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_aw_valid && !o_w_valid && !o_b_ready && o_req_ready == '0 &&
          o_data_ready == '0);
`endif

endmodule
