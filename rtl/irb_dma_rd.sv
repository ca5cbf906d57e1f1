// Read engine of the memory port. Each client request is cut into INCR bursts that stay inside
// a 4 KB page, and every burst owns one 16-beat slot of the receive buffer from its AR until its
// data has left on the client port, so R is always accepted and a slow client never holds up
// another ID. Bursts of one ID return in AR order, so a per-ID list of slots tells where each R
// beat goes, and a drain stage walks the same lists, realigning the bytes for the client.
module irb_dma_rd
  import irb_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Client requests
    input  logic     [RD_PORTS-1:0] i_req_valid,
    output logic     [RD_PORTS-1:0] o_req_ready,
    input  dma_req_t [RD_PORTS-1:0] i_req,

    // Client responses
    output logic         [RD_PORTS-1:0] o_rsp_valid,
    input  logic         [RD_PORTS-1:0] i_rsp_ready,
    output dma_rd_beat_t [RD_PORTS-1:0] o_rsp,

    // AXI read address
    output logic                      o_ar_valid,
    input  logic                      i_ar_ready,
    output logic      [ DMA_ID_W-1:0] o_ar_id,
    output dma_addr_t                 o_ar_addr,
    output logic      [AXI_LEN_W-1:0] o_ar_len,

    // AXI read data
    input  logic                       i_r_valid,
    output logic                       o_r_ready,
    input  logic      [  DMA_ID_W-1:0] i_r_id,
    input  dma_data_t                  i_r_data,
    input  logic      [AXI_RESP_W-1:0] i_r_resp,
    input  logic                       i_r_last,

    output logic o_err_burst,
    output logic o_busy
);

  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned LIST_PTR_W = RD_SLOT_W + 1;
  localparam int unsigned BUF_DEPTH = RD_SLOTS * BURST_MAX;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned AR_DEPTH = 2;
  localparam int unsigned AR_W = DMA_ID_W + DMA_ADDR_W + AXI_LEN_W;
  localparam int unsigned ID_IDX_W = $clog2(RD_IDS);

  typedef logic [RD_SLOT_W-1:0] slot_idx_t;
  typedef logic [RD_PORT_W-1:0] port_idx_t;
  typedef logic [LIST_PTR_W-1:0] list_ptr_t;
  typedef logic [DMA_ID_W-1:0] id_t;
  typedef logic [ID_IDX_W-1:0] id_idx_t;

  // What the drain needs to know about a burst's bytes
  typedef struct packed {
    port_idx_t  port;
    burst_len_t last_beat;
    logic       first;
    logic       last;
    dma_ofs_t   ofs;
    logic       flush;
    dma_cnt_t   last_bytes;
    dma_tag_t   tag;
  } slot_info_t;

  // One beat on its way from the buffer to a client
  typedef struct packed {
    port_idx_t port;
    logic      flush;
    logic      first;
    logic      last;
    logic      err;
    dma_ofs_t  ofs;
    logic      tail;
    dma_cnt_t  last_bytes;
    dma_tag_t  tag;
  } drain_t;

  function automatic slot_idx_t first_free(logic [RD_SLOTS-1:0] busy);
    slot_idx_t slot = '0;
    for (int s = RD_SLOTS - 1; s >= 0; s--) begin
      if (!busy[s]) slot = slot_idx_t'(s);
    end
    return slot;
  endfunction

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

  function automatic dma_data_t keep_bytes(dma_data_t data, dma_cnt_t bytes);
    dma_data_t kept = data;
    for (int b = 0; b < DMA_BYTES; b++) begin
      if (DMA_CNT_W'(b) >= bytes) kept[8*b+:8] = 8'h00;
    end
    return kept;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Request split state per port

  logic       [RD_PORTS-1:0] split_valid_r;
  beat_addr_t                split_addr_r      [RD_PORTS];
  beats_t                    split_left_r      [RD_PORTS];
  logic       [RD_PORTS-1:0] split_first_r;
  dma_ofs_t                  split_ofs_r       [RD_PORTS];
  logic       [RD_PORTS-1:0] split_flush_r;
  dma_cnt_t                  split_last_bytes_r[RD_PORTS];
  dma_tag_t                  split_tag_r       [RD_PORTS];

  // Slots and the per-ID lists of slots in AR order
  logic       [RD_SLOTS-1:0] slot_busy_r;
  logic       [RD_SLOTS-1:0] slot_urgent_r;
  slot_info_t                slot_info_r       [RD_SLOTS];
  logic       [   BURST_W:0] slot_avail_r      [RD_SLOTS];
  logic       [RD_SLOTS-1:0] slot_err_r;
  burst_len_t                slot_drained_r    [RD_SLOTS];

  slot_idx_t                 list_slot_r       [  RD_IDS] [RD_SLOTS];
  list_ptr_t                 list_wr_r         [  RD_IDS];
  list_ptr_t                 list_rcv_r        [  RD_IDS];
  list_ptr_t                 list_drn_r        [  RD_IDS];
  burst_len_t                rcv_beat_r        [  RD_IDS];
  logic       [  RD_IDS-1:0] flush_pend_r;
  port_idx_t                 flush_port_r      [  RD_IDS];

  // ---------------------------------------------------------------------------------------------
  // Request acceptance

  assign o_req_ready = i_rst_n ? ~split_valid_r : '0;

  // ---------------------------------------------------------------------------------------------
  // AR arbitration: urgent ID first, then round robin

  logic      [$clog2(RD_SLOTS+1)-1:0] bulk_used;
  logic                               any_free;
  logic      [          RD_PORTS-1:0] ar_eligible;
  logic                               ar_grant;
  port_idx_t                          ar_port;
  port_idx_t                          ar_rr_r;
  slot_idx_t                          ar_slot;
  logic      [             BURST_W:0] ar_beats;
  logic                               ar_fifo_full;
  logic                               ar_fifo_empty;
  logic      [$clog2(AR_DEPTH+1)-1:0] unused_ar_count;
  logic      [              AR_W-1:0] ar_fifo_data;

  always_comb begin
    bulk_used = '0;
    for (int s = 0; s < RD_SLOTS; s++) begin
      if (slot_busy_r[s] && !slot_urgent_r[s]) bulk_used = bulk_used + 1'b1;
    end
  end

  assign any_free = !(&slot_busy_r);

  always_comb begin
    logic urgent_any;
    ar_eligible = '0;
    for (int p = 0; p < RD_PORTS; p++) begin
      ar_eligible[p] = split_valid_r[p] && any_free &&
          (rd_port_id(p) == DMA_ID_W'(RD_ID_URGENT) || 32'(bulk_used) < RD_SLOTS_BULK);
    end

    urgent_any = 1'b0;
    for (int p = 0; p < RD_PORTS; p++) begin
      if (rd_port_id(p) == DMA_ID_W'(RD_ID_URGENT) && ar_eligible[p]) urgent_any = 1'b1;
    end
    if (urgent_any) begin
      for (int p = 0; p < RD_PORTS; p++) begin
        if (rd_port_id(p) != DMA_ID_W'(RD_ID_URGENT)) ar_eligible[p] = 1'b0;
      end
    end

    ar_grant = !ar_fifo_full && (|ar_eligible);
    ar_port  = '0;
    for (int k = RD_PORTS; k >= 1; k--) begin
      int unsigned p;
      p = 32'(ar_rr_r) + k;
      if (p >= RD_PORTS) p = p - RD_PORTS;
      if (ar_eligible[p]) ar_port = port_idx_t'(p);
    end
  end

  assign ar_slot  = first_free(slot_busy_r);
  assign ar_beats = next_burst_beats(split_addr_r[ar_port][PAGE_W-1:0], split_left_r[ar_port]);

  irb_dma_fifo #(
      .DEPTH(AR_DEPTH),
      .WIDTH(AR_W)
  ) u_ar_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(ar_grant),
      .i_data({
        rd_port_id(32'(ar_port)),
        split_addr_r[ar_port],
        {DMA_OFS_W{1'b0}},
        AXI_LEN_W'(ar_beats - 1'b1)
      }),
      .i_pop(o_ar_valid && i_ar_ready),
      .o_data(ar_fifo_data),
      .o_empty(ar_fifo_empty),
      .o_full(ar_fifo_full),
      .o_count(unused_ar_count)
  );

  assign o_ar_valid = i_rst_n && !ar_fifo_empty;
  assign {o_ar_id, o_ar_addr, o_ar_len} = ar_fifo_data;

  // ---------------------------------------------------------------------------------------------
  // R capture: RREADY is high whenever we are out of reset, every beat has its slot

  logic       r0_valid_r;
  id_t        r0_id_r;
  dma_data_t  r0_data_r;
  logic       r0_err_r;
  id_idx_t    r0_idx;

  logic       r1_hit;
  slot_idx_t  r1_slot;
  logic       r1_burst_end;

  logic       r2_valid_r;
  slot_idx_t  r2_slot_r;
  burst_len_t r2_beat_r;
  dma_data_t  r2_data_r;
  logic       r2_err_r;
  logic       r2_burst_end_r;

  assign o_r_ready = i_rst_n;

  // OKAY and EXOKAY are both fine for us
  logic unused_resp_low;

  assign unused_resp_low = i_r_resp[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r0_valid_r <= 1'b0;
    else r0_valid_r <= i_r_valid;
    r0_id_r   <= i_r_id;
    r0_data_r <= i_r_data;
    r0_err_r  <= i_r_resp[1];
  end

  // Beats of an ID with nothing outstanding are left over from before a reset and are dropped.
  assign r0_idx = id_idx_t'(r0_id_r);

  always_comb begin
    r1_hit       = 1'b0;
    r1_slot      = '0;
    r1_burst_end = 1'b0;
    if (r0_valid_r && 32'(r0_id_r) < RD_IDS) begin
      r1_hit = list_rcv_r[r0_idx] != list_wr_r[r0_idx];
      r1_slot = list_slot_r[r0_idx][list_rcv_r[r0_idx][RD_SLOT_W-1:0]];
      r1_burst_end = rcv_beat_r[r0_idx] == slot_info_r[r1_slot].last_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r2_valid_r <= 1'b0;
    else r2_valid_r <= r1_hit;
    r2_slot_r      <= r1_slot;
    r2_beat_r      <= rcv_beat_r[r0_idx];
    r2_data_r      <= r0_data_r;
    r2_err_r       <= r0_err_r;
    r2_burst_end_r <= r1_burst_end;
  end

  // ---------------------------------------------------------------------------------------------
  // Receive buffer, written from R2 and read at the drain pick

  logic                         d1_valid_r;
  drain_t                       d1_r;
  dma_data_t                    buf_rd_data;

  // ---------------------------------------------------------------------------------------------
  // Drain pick: one beat a cycle, urgent ID first, then round robin over the others

  logic       [RSP_COUNT_W-1:0] rsp_count   [RD_PORTS];
  logic       [   RD_PORTS-1:0] rsp_room;
  logic       [   RD_SLOTS-1:0] slot_ready;
  logic       [     RD_IDS-1:0] dr_eligible;
  slot_idx_t                    dr_slot     [  RD_IDS];
  logic                         dr_pick;
  id_idx_t                      dr_id;
  id_idx_t                      dr_rr_r;
  slot_info_t                   dr_info;
  logic                         dr_slot_end;

  logic                         d2_valid_r;
  drain_t                       d2_r;

  always_comb begin
    for (int p = 0; p < RD_PORTS; p++) begin
      logic [RSP_COUNT_W:0] used;
      used = (RSP_COUNT_W + 1)'(rsp_count[p]);
      if (d1_valid_r && 32'(d1_r.port) == p) used += 1'b1;
      if (d2_valid_r && 32'(d2_r.port) == p) used += 1'b1;
      rsp_room[p] = 32'(used) < RSP_DEPTH;
    end

    for (int s = 0; s < RD_SLOTS; s++) begin
      slot_ready[s] = slot_busy_r[s] && (slot_avail_r[s] > {1'b0, slot_drained_r[s]}) &&
          rsp_room[slot_info_r[s].port];
    end

    for (int i = 0; i < RD_IDS; i++) begin
      dr_slot[i] = list_slot_r[i][list_drn_r[i][RD_SLOT_W-1:0]];
      if (flush_pend_r[i]) dr_eligible[i] = rsp_room[flush_port_r[i]];
      else dr_eligible[i] = (list_drn_r[i] != list_wr_r[i]) && slot_ready[dr_slot[i]];
    end

    dr_pick = |dr_eligible;
    dr_id   = '0;
    for (int k = RD_ID_URGENT; k >= 1; k--) begin
      int unsigned i;
      i = 32'(dr_rr_r) + k;
      if (i >= RD_ID_URGENT) i = i - RD_ID_URGENT;
      if (dr_eligible[i]) dr_id = id_idx_t'(i);
    end
    if (dr_eligible[RD_ID_URGENT]) dr_id = id_idx_t'(RD_ID_URGENT);

    dr_info     = slot_info_r[dr_slot[dr_id]];
    dr_slot_end = slot_drained_r[dr_slot[dr_id]] == dr_info.last_beat;
  end

  // The read returns in D2. A beat is picked only after the cycle of its R2 write, so the
  // read never meets the write of its own beat.
  irb_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(DMA_DATA_W)
  ) u_buf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (dr_pick),
      .i_rd_addr(BUF_ADDR_W'({dr_slot[dr_id], slot_drained_r[dr_slot[dr_id]]})),
      .o_rd_data(buf_rd_data),
      .i_wr_en  (r2_valid_r),
      .i_wr_addr(BUF_ADDR_W'({r2_slot_r, r2_beat_r})),
      .i_wr_data(r2_data_r)
  );

  // ---------------------------------------------------------------------------------------------
  // Split, slot and list state

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_valid_r  <= '0;
      split_first_r  <= '0;
      slot_busy_r    <= '0;
      flush_pend_r   <= '0;
      ar_rr_r        <= '0;
      dr_rr_r        <= '0;
      slot_drained_r <= '{default: '0};
      for (int i = 0; i < RD_IDS; i++) begin
        list_wr_r[i]  <= '0;
        list_rcv_r[i] <= '0;
        list_drn_r[i] <= '0;
        rcv_beat_r[i] <= '0;
      end
    end else begin
      // New requests
      for (int p = 0; p < RD_PORTS; p++) begin
        if (i_req_valid[p] && !split_valid_r[p]) begin
          logic     [DMA_LEN_W:0] end_ofs;
          dma_ofs_t               tail_ofs;
          end_ofs = (DMA_LEN_W + 1)'(i_req[p].addr[DMA_OFS_W-1:0]) + (DMA_LEN_W + 1)'(DMA_BYTES - 1);
          tail_ofs = i_req[p].len[DMA_OFS_W-1:0] - 1'b1;
          split_valid_r[p] <= 1'b1;
          split_addr_r[p] <= i_req[p].addr[DMA_ADDR_W-1:DMA_OFS_W];
          split_left_r[p] <= BEATS_W'((end_ofs + (DMA_LEN_W + 1)'(i_req[p].len)) >> DMA_OFS_W);
          split_first_r[p] <= 1'b1;
          split_ofs_r[p] <= i_req[p].addr[DMA_OFS_W-1:0];
          split_last_bytes_r[p] <= {1'b0, tail_ofs} + 1'b1;
          split_flush_r[p] <= i_req[p].addr[DMA_OFS_W-1:0] != '0 &&
              ({1'b0, i_req[p].addr[DMA_OFS_W-1:0]} + {1'b0, tail_ofs}) < DMA_CNT_W'(DMA_BYTES);
          split_tag_r[p] <= i_req[p].tag;
        end
      end

      // Burst issue
      if (ar_grant) begin
        id_idx_t id;
        id = id_idx_t'(rd_port_id(32'(ar_port)));
        ar_rr_r <= ar_port;
        split_addr_r[ar_port] <= split_addr_r[ar_port] + BEAT_ADDR_W'(ar_beats);
        split_left_r[ar_port] <= split_left_r[ar_port] - BEATS_W'(ar_beats);
        split_first_r[ar_port] <= 1'b0;
        if (split_left_r[ar_port] == BEATS_W'(ar_beats)) split_valid_r[ar_port] <= 1'b0;

        slot_busy_r[ar_slot] <= 1'b1;
        slot_urgent_r[ar_slot] <= id == id_idx_t'(RD_ID_URGENT);
        slot_info_r[ar_slot] <= '{
            port: ar_port,
            last_beat: burst_len_t'(ar_beats - 1'b1),
            first: split_first_r[ar_port],
            last: split_left_r[ar_port] == BEATS_W'(ar_beats),
            ofs: split_ofs_r[ar_port],
            flush: split_flush_r[ar_port],
            last_bytes: split_last_bytes_r[ar_port],
            tag: split_tag_r[ar_port]
        };
        slot_drained_r[ar_slot] <= '0;
        list_slot_r[id][list_wr_r[id][RD_SLOT_W-1:0]] <= ar_slot;
        list_wr_r[id] <= list_wr_r[id] + 1'b1;
      end

      // Receive position per ID
      if (r1_hit) begin
        if (r1_burst_end) begin
          rcv_beat_r[r0_idx] <= '0;
          list_rcv_r[r0_idx] <= list_rcv_r[r0_idx] + 1'b1;
        end else begin
          rcv_beat_r[r0_idx] <= rcv_beat_r[r0_idx] + 1'b1;
        end
      end

      // Drain position per ID, and the slot freed after its last beat
      if (dr_pick) begin
        if (dr_id != id_idx_t'(RD_ID_URGENT)) dr_rr_r <= dr_id;
        if (flush_pend_r[dr_id]) begin
          flush_pend_r[dr_id] <= 1'b0;
        end else if (dr_slot_end) begin
          slot_busy_r[dr_slot[dr_id]] <= 1'b0;
          list_drn_r[dr_id] <= list_drn_r[dr_id] + 1'b1;
          if (dr_info.last && dr_info.flush) begin
            flush_pend_r[dr_id] <= 1'b1;
            flush_port_r[dr_id] <= dr_info.port;
          end
        end else begin
          slot_drained_r[dr_slot[dr_id]] <= slot_drained_r[dr_slot[dr_id]] + 1'b1;
        end
      end
    end
  end

  // Beats in and errors per slot, written from R2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_avail_r <= '{default: '0};
      slot_err_r   <= '0;
    end else begin
      if (ar_grant) begin
        slot_avail_r[ar_slot] <= '0;
        slot_err_r[ar_slot]   <= 1'b0;
      end
      if (r2_valid_r) begin
        slot_avail_r[r2_slot_r] <= (BURST_W + 1)'(r2_beat_r) + 1'b1;
        if (r2_err_r) slot_err_r[r2_slot_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_err_burst <= 1'b0;
    else o_err_burst <= r2_valid_r && r2_burst_end_r && (r2_err_r || slot_err_r[r2_slot_r]);
  end

  // ---------------------------------------------------------------------------------------------
  // Drain pipeline: the buffer read runs through D1, D2 realigns into the client FIFO

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= dr_pick;
      d2_valid_r <= d1_valid_r;
    end

    if (flush_pend_r[dr_id]) begin
      d1_r <= '{
          port: flush_port_r[dr_id],
          flush: 1'b1,
          first: 1'b0,
          last: 1'b1,
          err: 1'b0,
          ofs: '0,
          tail: 1'b1,
          last_bytes: '0,
          tag: '0
      };
    end else begin
      d1_r <= '{
          port: dr_info.port,
          flush: 1'b0,
          first: dr_info.first && slot_drained_r[dr_slot[dr_id]] == '0,
          last: dr_info.last && dr_slot_end,
          err: slot_err_r[dr_slot[dr_id]],
          ofs: dr_info.ofs,
          tail: dr_info.flush,
          last_bytes: dr_info.last_bytes,
          tag: dr_info.tag
      };
    end
    d2_r <= d1_r;
  end

  // Per-port realignment state, kept from the request's first beat
  dma_data_t                   hold_r     [RD_PORTS];
  dma_ofs_t                    req_ofs_r  [RD_PORTS];
  dma_cnt_t                    req_bytes_r[RD_PORTS];
  dma_tag_t                    req_tag_r  [RD_PORTS];
  logic         [RD_PORTS-1:0] req_err_r;

  logic                        emit;
  dma_rd_beat_t                emit_beat;
  dma_ofs_t                    d2_ofs;
  dma_cnt_t                    d2_bytes;
  dma_tag_t                    d2_tag;
  logic                        d2_err;

  always_comb begin
    d2_ofs = d2_r.flush ? req_ofs_r[d2_r.port] : d2_r.ofs;
    d2_bytes = d2_r.flush ? req_bytes_r[d2_r.port] : d2_r.last_bytes;
    d2_tag = d2_r.flush ? req_tag_r[d2_r.port] : d2_r.tag;
    d2_err = d2_r.err || (req_err_r[d2_r.port] && !d2_r.first);

    // The first beat of an unaligned request only fills the hold register.
    emit = d2_valid_r && !(d2_r.first && d2_ofs != '0);
    emit_beat.last = d2_r.flush || (d2_r.last && (d2_ofs == '0 || !d2_r.tail));
    emit_beat.bytes = emit_beat.last ? d2_bytes : DMA_CNT_W'(DMA_BYTES);
    emit_beat.err = d2_err;
    emit_beat.tag = d2_tag;
    if (d2_ofs == '0) emit_beat.data = buf_rd_data;
    else emit_beat.data = byte_window(buf_rd_data, hold_r[d2_r.port], d2_ofs);
    emit_beat.data = keep_bytes(emit_beat.data, emit_beat.bytes);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_err_r <= '0;
    end else if (d2_valid_r) begin
      req_err_r[d2_r.port] <= d2_err && !(emit && emit_beat.last);
    end
    if (d2_valid_r && !d2_r.flush) hold_r[d2_r.port] <= buf_rd_data;
    if (d2_valid_r && d2_r.first) begin
      req_ofs_r[d2_r.port]   <= d2_r.ofs;
      req_bytes_r[d2_r.port] <= d2_r.last_bytes;
      req_tag_r[d2_r.port]   <= d2_r.tag;
    end
  end

  // Client FIFOs
  for (genvar p = 0; p < RD_PORTS; p++) begin : g_rsp
    logic rsp_empty;
    logic unused_rsp_full;

    irb_dma_fifo #(
        .DEPTH(RSP_DEPTH),
        .WIDTH($bits(dma_rd_beat_t))
    ) u_rsp_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (emit && 32'(d2_r.port) == p),
        .i_data (emit_beat),
        .i_pop  (o_rsp_valid[p] && i_rsp_ready[p]),
        .o_data (o_rsp[p]),
        .o_empty(rsp_empty),
        .o_full (unused_rsp_full),
        .o_count(rsp_count[p])
    );

    assign o_rsp_valid[p] = i_rst_n && !rsp_empty;
  end

  // ---------------------------------------------------------------------------------------------
  // Busy

  always_comb begin
    o_busy = |split_valid_r || |slot_busy_r || |flush_pend_r || d1_valid_r || d2_valid_r ||
        r0_valid_r || r2_valid_r || !ar_fifo_empty;
    for (int p = 0; p < RD_PORTS; p++) begin
      if (rsp_count[p] != '0) o_busy = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Requests
  for (genvar p = 0; p < RD_PORTS; p++) begin : g_req_sva
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[p] && !o_req_ready[p] |=> $stable(
        i_req[p]
    ) && i_req_valid[p]);
    a_req_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[p] |-> i_req[p].len != '0 &&
            {1'b0, i_req[p].addr} + (DMA_ADDR_W + 1)'(i_req[p].len) <= {1'b1, {DMA_ADDR_W{1'b0}}});
    a_rsp_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rsp_valid[p] && !i_rsp_ready[p] |=> $stable(
        o_rsp[p]
    ) && o_rsp_valid[p]);
  end

  // AXI read address
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      {o_ar_id, o_ar_addr, o_ar_len}
  ));
  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> 32'(o_ar_addr[11:DMA_OFS_W]) + 32'(o_ar_len) < PAGE_BEATS);
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_valid |-> 32'(o_ar_len) < BURST_MAX);

  // Slot budget
  a_bulk_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(bulk_used) <= RD_SLOTS_BULK);

  // RLAST agrees with the burst length we asked for
  a_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r0_valid_r && r1_hit |-> $past(
      i_r_last
  ) == r1_burst_end);

  // Reset gating
  a_reset_quiet :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_ar_valid && !o_r_ready && o_req_ready == '0 && o_rsp_valid == '0);
`endif

endmodule
