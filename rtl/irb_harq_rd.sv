// Read client of one engine: the stored HARQ record, then the samples from memory
// BPSK samples are read with one request, because the engine takes them faster than the beats come.
// QAM samples are read in requests of PACE_CHUNK bytes, each made only while the bytes still due and
// the bytes in the engine's buffer leave room for it under PACE_AHEAD bytes per sample of a symbol.
// The engine takes three symbols a cycle, so at most PACE_AHEAD / 3 cycles of samples are ever ahead
// of it, and the beats of the last request find it nearly empty.
module irb_harq_rd
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_rm_pkg::harq_rec_t;
  import irb_rm_pkg::harq_rec_of;
#(
    parameter int unsigned BYTES_W = 20,
    parameter int unsigned PACE_CHUNK = 32,
    parameter int unsigned PACE_AHEAD = 32,
    parameter int unsigned HELD_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job constants
    input logic                 i_clear,
    input field_e               i_field,
    input logic                 i_combine,
    input logic   [       31:0] i_base,
    input logic   [BYTES_W-1:0] i_rec_bytes,
    input logic   [       31:0] i_src_addr,
    input logic   [BYTES_W-1:0] i_smp_bytes,
    input logic                 i_pace,
    input logic   [  DIM_W-1:0] i_dims,
    input logic                 i_stop,
    input logic   [ HELD_W-1:0] i_held,

    // Requests
    input logic i_read_records,
    input logic i_read_samples,

    // Beats taken in the column pass, in the sample pass, or dropped
    input logic i_pass,
    input logic i_pass_done,
    input logic i_samples,
    input logic i_samples_ready,
    input logic i_drain,

    // Stored records, one per column of the pass
    input  logic      i_rec_pop,
    input  logic      i_rec_last,
    output logic      o_rec_avail,
    output harq_rec_t o_rec,

    // Sample beats
    output logic                  o_mem_valid,
    output logic [DMA_DATA_W-1:0] o_mem_data,
    output logic [ DMA_CNT_W-1:0] o_mem_bytes,

    // The request is taken and all its beats are in
    output logic o_idle,
    output logic o_err,

    // DMA read client
    output logic         o_rd_req_valid,
    input  logic         i_rd_req_ready,
    output dma_req_t     o_rd_req,
    input  logic         i_rd_rsp_valid,
    output logic         o_rd_rsp_ready,
    input  dma_rd_beat_t i_rd_rsp
);

  localparam int unsigned CHUNK_W = $clog2(PACE_CHUNK);
  localparam int unsigned OPEN_W = 3;

  logic pending_r;
  logic samples_r;
  logic last_seen_r;
  logic err_r;
  logic half_r;
  logic ready;
  logic take;
  logic rec_pop_beat;

  // Paced sample requests
  logic paced_r;
  logic [31:0] next_addr_r;
  logic [BYTES_W-1:0] left_r;
  logic [BYTES_W-1:0] due_r;
  logic [OPEN_W-1:0] open_r;
  logic [BYTES_W-1:0] chunk_len;
  logic [BYTES_W-1:0] ahead_max;
  logic req_take;
  logic pace_issue;
  logic paced_idle;

  // The record read goes out as soon as the core's decision half is free, which is at dispatch unless the
  // context still holds two jobs, so the record never waits in irb_dma's read buffer for the core and
  // never holds read slots that later reads need.
  assign o_rd_req_valid = pending_r;
  assign o_rd_req.addr = paced_r ? next_addr_r : (samples_r ? i_src_addr : i_base);
  assign o_rd_req.len = paced_r ? dma_len_t'(chunk_len) :
      (samples_r ? dma_len_t'(i_smp_bytes) : dma_len_t'(i_rec_bytes));
  assign o_rd_req.tag = '0;
  assign req_take = o_rd_req_valid && i_rd_req_ready;

  // The first request ends at a chunk boundary, so no two requests read the same beat
  always_comb begin
    logic [CHUNK_W:0] to_boundary;
    to_boundary = (CHUNK_W + 1)'(PACE_CHUNK) - (CHUNK_W + 1)'(next_addr_r[CHUNK_W-1:0]);
    chunk_len   = (left_r < BYTES_W'(to_boundary)) ? left_r : BYTES_W'(to_boundary);
  end

  assign ahead_max = BYTES_W'(i_dims) * BYTES_W'(PACE_AHEAD);
  assign pace_issue = paced_r && !pending_r && left_r != '0 && !i_drain && !i_stop && !err_r &&
      32'(due_r) + 32'(i_held) + PACE_CHUNK <= 32'(ahead_max) && open_r != '1;
  assign paced_idle = !pending_r && left_r == '0 && open_r == '0;

  // Two stored records per beat for GF(64)
  assign o_rec = harq_rec_of(i_field, i_rd_rsp.data, half_r);
  assign o_rec_avail = !i_combine || (i_rd_rsp_valid && !samples_r && !pending_r);
  assign rec_pop_beat = i_rec_pop && i_combine && (i_field == FIELD_GF256 || half_r || i_rec_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) half_r <= 1'b0;
    else if (i_rec_pop && i_combine && i_field == FIELD_GF64) half_r <= !half_r;
  end

  // Beats
  assign ready = (i_pass && !samples_r && (rec_pop_beat || i_pass_done)) ||
      (i_samples && samples_r && i_samples_ready) || i_drain;
  assign take = i_rd_rsp_valid && ready;
  assign o_rd_rsp_ready = ready;

  assign o_mem_valid = i_rd_rsp_valid && samples_r;
  assign o_mem_data = i_rd_rsp.data;
  assign o_mem_bytes = i_rd_rsp.bytes;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r   <= 1'b0;
      samples_r   <= 1'b0;
      last_seen_r <= 1'b0;
      err_r       <= 1'b0;
      paced_r     <= 1'b0;
      left_r      <= '0;
      due_r       <= '0;
      open_r      <= '0;
    end else begin
      if (i_clear) begin
        last_seen_r <= 1'b1;
        err_r       <= 1'b0;
        paced_r     <= 1'b0;
        left_r      <= '0;
        due_r       <= '0;
        open_r      <= '0;
      end
      if (i_read_samples && i_pace) begin
        paced_r     <= 1'b1;
        samples_r   <= 1'b1;
        next_addr_r <= i_src_addr;
        left_r      <= i_smp_bytes;
      end else if (i_read_records || i_read_samples) begin
        pending_r   <= 1'b1;
        samples_r   <= i_read_samples;
        last_seen_r <= 1'b0;
      end else if (pace_issue) begin
        pending_r <= 1'b1;
      end else if (i_rd_req_ready) begin
        pending_r <= 1'b0;
      end
      if (take && i_rd_rsp.last) begin
        last_seen_r <= 1'b1;
        err_r       <= err_r || i_rd_rsp.err;
      end

      // Requests taken and bytes due on them; a job that drains or fails makes no further request
      if (paced_r && req_take) begin
        next_addr_r <= next_addr_r + 32'(chunk_len);
        left_r      <= left_r - chunk_len;
      end else if (paced_r && (i_drain || err_r)) begin
        left_r <= '0;
      end
      if (paced_r) begin
        due_r  <= due_r + (req_take ? chunk_len : '0) - (take ? BYTES_W'(i_rd_rsp.bytes) : '0);
        open_r <= open_r + OPEN_W'(req_take) - OPEN_W'(take && i_rd_rsp.last);
      end
    end
  end

  assign o_idle = paced_r ? paced_idle : (!pending_r && last_seen_r);
  assign o_err  = err_r;

  logic unused_ok;
  assign unused_ok = ^i_rd_rsp.tag;

`ifndef SYNTHESIS
  a_rd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_records || i_read_samples |-> !(i_read_records && i_read_samples) && o_idle);

  // Paced requests stay within the room ahead of the engine and never outrun their bytes
  a_pace_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      paced_r |-> 32'(due_r) + 32'(i_held) <= 32'(ahead_max));

  a_pace_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) paced_r && open_r == '0 |-> due_r == '0);

  a_pace_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      paced_r && o_rd_req_valid |-> chunk_len != '0 && 32'(chunk_len) <= PACE_CHUNK);

  c_pace_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      paced_r && !pending_r && left_r != '0 && !pace_issue);
`endif

endmodule
