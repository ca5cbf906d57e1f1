// In-order retirement into the completion ring
//
// The head of the bulk job window is turned into a 32-byte record once its job is done and the completion ring
// has room, and the record goes out through the WR_CPL write client. We keep one record in flight, so CPL_TAIL
// and IRQ_COUNT advance exactly at its B response, and a failed record write stops the block for good.
module irb_host_retire
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Completion ring configuration
    input logic       [31:0] i_cpl_base,
    input ring_size_t        i_cpl_size,
    input ring_idx_t         i_cpl_head,
    input logic              i_cpl_cfg,

    // Head of the job window
    input  logic      i_head_valid,
    input  job_view_t i_head,
    output logic      o_head_pop,
    output logic      o_load_retired,

    // Completion record write client
    output logic                      o_cpl_req_valid,
    input  logic                      i_cpl_req_ready,
    output dma_req_t                  o_cpl_req,
    output logic                      o_cpl_data_valid,
    input  logic                      i_cpl_data_ready,
    output logic     [DMA_DATA_W-1:0] o_cpl_data,
    input  logic                      i_cpl_done,
    input  logic                      i_cpl_done_err,

    // State and events
    output ring_idx_t o_cpl_tail,
    output logic      o_cpl_full,
    output logic      o_fatal,
    output logic      o_busy,
    output logic      o_record,
    output logic      o_cpl_write_err,
    output logic      o_job_err,
    output logic      o_cut
);

  typedef enum logic [1:0] {
    RET_IDLE,
    RET_SEND,
    RET_WAIT
  } ret_state_e;

  ret_state_e state_r;
  ring_idx_t tail_r;
  logic fatal_r;
  logic req_valid_r;
  logic data_valid_r;
  logic beat_r;
  dma_addr_t addr_r;
  logic [CPL_BEATS-1:0][DMA_DATA_W-1:0] rec_r;
  logic rec_load_r;
  logic rec_err_r;
  logic rec_cut_r;

  ring_idx_t tail_next;
  logic ring_full;
  logic start;
  logic data_take;
  logic send_done;

  assign tail_next = (tail_r + 1'b1) & size_mask(i_cpl_size);
  assign ring_full = (tail_next == i_cpl_head);
  assign start = (state_r == RET_IDLE) && i_head_valid && !fatal_r && !ring_full;
  assign data_take = data_valid_r && i_cpl_data_ready;
  assign send_done = (state_r == RET_SEND) && !(req_valid_r && !i_cpl_req_ready) &&
      !(data_valid_r && !(data_take && beat_r));

  // Record words
  logic [7:0] rec_error;
  logic [7:0] rec_detail;
  logic rec_decode;
  logic [7:0][31:0] words;

  always_comb begin
    rec_error  = i_head.result.error;
    rec_detail = i_head.result.detail;
    if ((rec_error == ERR_NONE) && i_head.out_err) begin
      rec_error  = ERR_WRITE;
      rec_detail = DETAIL_WRITE_OUTPUT;
    end
    rec_decode = (i_head.desc.job_type == JOB_DECODE) && (rec_error == ERR_NONE);

    words = '0;
    words[0][3:0] = i_head.desc.job_type;
    words[0][5:4] = i_head.desc.slot;
    words[0][6] = i_head.urgent;
    words[0][15:8] = i_head.desc.tag;
    words[0][27:16] = i_head.index;
    words[1][23:16] = rec_error;
    words[1][31:24] = rec_detail;
    if (rec_decode) begin
      words[1][0] = i_head.result.converged;
      words[1][1] = i_head.result.deadline_cut;
      words[1][8+ITER_W-1:8] = i_head.result.iter;
      words[2][15:0] = i_head.result.rows;
      words[2][16+WEIGHT_W-1:16] = i_head.result.weight;
    end
    words[3] = i_head.result.start_ts;
    words[4] = i_head.result.stop_ts;
    words[5] = i_head.result.end_ts;
    words[6][SEQ_W-1:0] = i_head.seq;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RET_IDLE;
      tail_r <= '0;
      fatal_r <= 1'b0;
      req_valid_r <= 1'b0;
      data_valid_r <= 1'b0;
      beat_r <= 1'b0;
    end else begin
      unique case (state_r)
        RET_IDLE: begin
          if (start) begin
            state_r <= RET_SEND;
            req_valid_r <= 1'b1;
            data_valid_r <= 1'b1;
            beat_r <= 1'b0;
          end
        end
        RET_SEND: begin
          if (req_valid_r && i_cpl_req_ready) begin
            req_valid_r <= 1'b0;
          end
          if (data_take) begin
            beat_r <= 1'b1;
            if (beat_r) begin
              data_valid_r <= 1'b0;
            end
          end
          if (send_done) begin
            state_r <= RET_WAIT;
          end
        end
        RET_WAIT: begin
          if (i_cpl_done) begin
            state_r <= RET_IDLE;
            if (i_cpl_done_err) begin
              fatal_r <= 1'b1;
            end else begin
              tail_r <= tail_next;
            end
          end
        end
        default: state_r <= RET_IDLE;
      endcase

      if (i_cpl_cfg) begin
        tail_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      addr_r <= i_cpl_base + DMA_ADDR_W'({tail_r, CPL_SHIFT'(0)});
      rec_r <= {words[7], words[6], words[5], words[4], words[3], words[2], words[1], words[0]};
      rec_load_r <= i_head.announced;
      rec_err_r <= (rec_error != ERR_NONE);
      rec_cut_r <= rec_decode && i_head.result.deadline_cut;
    end
  end

  logic record_ok;
  assign record_ok = (state_r == RET_WAIT) && i_cpl_done && !i_cpl_done_err;

  assign o_head_pop = start;
  assign o_load_retired = record_ok && rec_load_r;

  assign o_cpl_req_valid = req_valid_r;
  assign o_cpl_req = '{addr: addr_r, len: DMA_LEN_W'(CPL_BYTES), tag: '0};
  assign o_cpl_data_valid = data_valid_r;
  assign o_cpl_data = rec_r[beat_r];

  assign o_cpl_tail = tail_r;
  assign o_cpl_full = i_head_valid && ring_full && !fatal_r && (state_r == RET_IDLE);
  assign o_fatal = fatal_r;
  assign o_busy = (state_r != RET_IDLE);
  assign o_record = record_ok;
  assign o_cpl_write_err = (state_r == RET_WAIT) && i_cpl_done && i_cpl_done_err;
  assign o_job_err = record_ok && rec_err_r;
  assign o_cut = record_ok && rec_cut_r;

`ifndef SYNTHESIS
  a_done_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_done |-> (state_r == RET_WAIT));

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_req_valid && !i_cpl_req_ready |=> o_cpl_req_valid && $stable(
      o_cpl_req
  ));

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_data_valid && !i_cpl_data_ready |=> o_cpl_data_valid && $stable(
      o_cpl_data
  ));

  a_no_record_after_fatal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fatal |-> !start);

  a_cfg_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_cfg |-> (state_r == RET_IDLE));
`endif

endmodule
