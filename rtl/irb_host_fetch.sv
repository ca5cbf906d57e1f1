// Descriptor fetch of one submission ring
//
// Each doorbell write that posts entries is kept in a small log with its sequence number until all its entries
// have been requested. We request one 32-byte descriptor at a time from HEAD up to TAIL, and every request takes
// the sequence number of the oldest doorbell in the log. Responses come back in request order on the client port.
module irb_host_fetch
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and doorbells
    input logic              i_enable,
    input logic       [31:0] i_base,
    input ring_size_t        i_size,
    input ring_idx_t         i_tail,
    input logic              i_cfg,
    input logic              i_db_valid,
    input ring_idx_t         i_db_end,
    input seq_t              i_db_seq,

    // Descriptor read client
    output logic         o_req_valid,
    input  logic         i_req_ready,
    output dma_req_t     o_req,
    input  logic         i_rsp_valid,
    output logic         o_rsp_ready,
    input  dma_rd_beat_t i_rsp,

    // Requests and responses
    output logic      o_fire,
    output ring_idx_t o_fire_idx,
    output seq_t      o_fire_seq,
    output logic      o_fill,
    output logic      o_fill_err,
    output desc_t     o_fill_desc,

    output ring_idx_t o_head,
    output logic      o_log_full,
    output logic      o_log_valid,
    output seq_t      o_log_seq,
    output logic      o_all_fetched,
    output logic      o_busy
);

  localparam int unsigned LOG_CNT_W = DB_LOG_W + 1;
  localparam int unsigned WORDS_LOW = DMA_DATA_W;

  ring_idx_t [DB_LOG_DEPTH-1:0] log_end_r;
  seq_t [DB_LOG_DEPTH-1:0] log_seq_r;
  logic [DB_LOG_W-1:0] log_wr_r;
  logic [DB_LOG_W-1:0] log_rd_r;
  logic [LOG_CNT_W-1:0] log_cnt_r;

  ring_idx_t fetch_idx_r;
  ring_idx_t head_idx_r;
  logic req_valid_r;
  dma_addr_t req_addr_r;
  logic [WORDS_LOW-1:0] beat0_r;

  ring_idx_t ring_mask;
  ring_idx_t fetch_next;
  logic fetch_fire;
  logic log_pop;

  assign ring_mask = size_mask(i_size);
  assign fetch_next = (fetch_idx_r + 1'b1) & ring_mask;
  assign fetch_fire = i_enable && !req_valid_r && (fetch_idx_r != i_tail) && (log_cnt_r != '0);
  assign log_pop = fetch_fire && (fetch_next == log_end_r[log_rd_r]);

  // Requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_idx_r <= '0;
      head_idx_r  <= '0;
      req_valid_r <= 1'b0;
    end else begin
      if (req_valid_r && i_req_ready) begin
        req_valid_r <= 1'b0;
      end
      if (fetch_fire) begin
        req_valid_r <= 1'b1;
        fetch_idx_r <= fetch_next;
      end
      if (i_rsp_valid && i_rsp.last) begin
        head_idx_r <= (head_idx_r + 1'b1) & ring_mask;
      end
      if (i_cfg) begin
        fetch_idx_r <= '0;
        head_idx_r  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_fire) begin
      req_addr_r <= i_base + DMA_ADDR_W'({fetch_idx_r, DESC_SHIFT'(0)});
    end
    if (i_rsp_valid && !i_rsp.last) begin
      beat0_r <= i_rsp.data;
    end
  end

  // Doorbell log
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_wr_r  <= '0;
      log_rd_r  <= '0;
      log_cnt_r <= '0;
    end else if (i_cfg) begin
      log_wr_r  <= '0;
      log_rd_r  <= '0;
      log_cnt_r <= '0;
    end else begin
      if (i_db_valid) begin
        log_wr_r <= log_wr_r + 1'b1;
      end
      if (log_pop) begin
        log_rd_r <= log_rd_r + 1'b1;
      end
      log_cnt_r <= log_cnt_r + LOG_CNT_W'(i_db_valid) - LOG_CNT_W'(log_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_db_valid) begin
      log_end_r[log_wr_r] <= i_db_end;
      log_seq_r[log_wr_r] <= i_db_seq;
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req = '{addr: req_addr_r, len: DMA_LEN_W'(DESC_FETCH_BYTES), tag: '0};
  assign o_rsp_ready = 1'b1;

  assign o_fire = fetch_fire;
  assign o_fire_idx = fetch_idx_r;
  assign o_fire_seq = log_seq_r[log_rd_r];
  assign o_fill = i_rsp_valid && i_rsp.last;
  assign o_fill_err = i_rsp.err;
  assign o_fill_desc = i_rsp.err ? '0 : desc_t'({i_rsp.data[DESC_W-WORDS_LOW-1:0], beat0_r});

  assign o_head = head_idx_r;
  assign o_log_full = (log_cnt_r == LOG_CNT_W'(DB_LOG_DEPTH));
  assign o_log_valid = (log_cnt_r != '0);
  assign o_log_seq = log_seq_r[log_rd_r];
  assign o_all_fetched = (head_idx_r == i_tail) && (fetch_idx_r == i_tail) && !req_valid_r;
  assign o_busy = req_valid_r;

  // Descriptor requests are whole beats with tag 0
  logic unused;
  assign unused = ^{i_rsp.bytes, i_rsp.tag, i_rsp.data[WORDS_LOW-1:DESC_W-WORDS_LOW]};

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));

  a_log_covers_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fetch_idx_r != i_tail) |-> (log_cnt_r != '0));

  a_log_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_db_valid |-> !o_log_full);
`endif

endmodule
