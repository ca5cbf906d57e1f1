// irb_harq_rd against its mutant, same inputs, from the same power-up state, under the contract
// that irb_harq_job keeps: the check of a job clears the unit before the job's first request
module irb_harq_rd_miter
  import irb_pkg::*;
  import irb_dma_pkg::*;
  import irb_rm_pkg::harq_rec_t;
#(
    parameter int unsigned BYTES_W = 20,
    parameter int unsigned HELD_W = 6,
    // Zero drops the clear before the first request, under which the mutant must show
    parameter bit CLEAR_RULE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic               i_clear,
    input field_e             i_field,
    input logic               i_combine,
    input logic [31:0]        i_base,
    input logic [BYTES_W-1:0] i_rec_bytes,
    input logic [31:0]        i_src_addr,
    input logic [BYTES_W-1:0] i_smp_bytes,
    input logic               i_pace,
    input logic [DIM_W-1:0]   i_dims,
    input logic               i_stop,
    input logic [HELD_W-1:0]  i_held,
    input logic               i_read_records,
    input logic               i_read_samples,
    input logic               i_pass,
    input logic               i_pass_done,
    input logic               i_samples,
    input logic               i_samples_ready,
    input logic               i_drain,
    input logic               i_rec_pop,
    input logic               i_rec_last,
    input logic               i_rd_req_ready,
    input logic               i_rd_rsp_valid,
    input dma_rd_beat_t       i_rd_rsp
);

  // Outputs of one instance, in port order
  typedef struct packed {
    logic rec_avail;
    harq_rec_t rec;
    logic mem_valid;
    logic [DMA_DATA_W-1:0] mem_data;
    logic [DMA_CNT_W-1:0] mem_bytes;
    logic idle;
    logic err;
    logic rd_req_valid;
    dma_req_t rd_req;
    logic rd_rsp_ready;
  } outputs_t;

  outputs_t orig;
  outputs_t mutant;

  irb_harq_rd #(
      .BYTES_W(BYTES_W),
      .HELD_W (HELD_W)
  ) u_orig (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_field        (i_field),
      .i_combine      (i_combine),
      .i_base         (i_base),
      .i_rec_bytes    (i_rec_bytes),
      .i_src_addr     (i_src_addr),
      .i_smp_bytes    (i_smp_bytes),
      .i_pace         (i_pace),
      .i_dims         (i_dims),
      .i_stop         (i_stop),
      .i_held         (i_held),
      .i_read_records (i_read_records),
      .i_read_samples (i_read_samples),
      .i_pass         (i_pass),
      .i_pass_done    (i_pass_done),
      .i_samples      (i_samples),
      .i_samples_ready(i_samples_ready),
      .i_drain        (i_drain),
      .i_rec_pop      (i_rec_pop),
      .i_rec_last     (i_rec_last),
      .o_rec_avail    (orig.rec_avail),
      .o_rec          (orig.rec),
      .o_mem_valid    (orig.mem_valid),
      .o_mem_data     (orig.mem_data),
      .o_mem_bytes    (orig.mem_bytes),
      .o_idle         (orig.idle),
      .o_err          (orig.err),
      .o_rd_req_valid (orig.rd_req_valid),
      .i_rd_req_ready (i_rd_req_ready),
      .o_rd_req       (orig.rd_req),
      .i_rd_rsp_valid (i_rd_rsp_valid),
      .o_rd_rsp_ready (orig.rd_rsp_ready),
      .i_rd_rsp       (i_rd_rsp)
  );

  irb_harq_rd_mutant #(
      .BYTES_W(BYTES_W),
      .HELD_W (HELD_W)
  ) u_mutant (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_field        (i_field),
      .i_combine      (i_combine),
      .i_base         (i_base),
      .i_rec_bytes    (i_rec_bytes),
      .i_src_addr     (i_src_addr),
      .i_smp_bytes    (i_smp_bytes),
      .i_pace         (i_pace),
      .i_dims         (i_dims),
      .i_stop         (i_stop),
      .i_held         (i_held),
      .i_read_records (i_read_records),
      .i_read_samples (i_read_samples),
      .i_pass         (i_pass),
      .i_pass_done    (i_pass_done),
      .i_samples      (i_samples),
      .i_samples_ready(i_samples_ready),
      .i_drain        (i_drain),
      .i_rec_pop      (i_rec_pop),
      .i_rec_last     (i_rec_last),
      .o_rec_avail    (mutant.rec_avail),
      .o_rec          (mutant.rec),
      .o_mem_valid    (mutant.mem_valid),
      .o_mem_data     (mutant.mem_data),
      .o_mem_bytes    (mutant.mem_bytes),
      .o_idle         (mutant.idle),
      .o_err          (mutant.err),
      .o_rd_req_valid (mutant.rd_req_valid),
      .i_rd_req_ready (i_rd_req_ready),
      .o_rd_req       (mutant.rd_req),
      .i_rd_rsp_valid (i_rd_rsp_valid),
      .o_rd_rsp_ready (mutant.rd_rsp_ready),
      .i_rd_rsp       (i_rd_rsp)
  );

  // The initial values are for the solver only
  logic reset_seen_r = 1'b0;
  logic cleared_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cleared_r <= 1'b0;
    else if (i_clear) cleared_r <= 1'b1;
  end

  // Input contract of irb_harq_job, which irb_harq_rd asserts in simulation
  always_comb begin
    if (!reset_seen_r) assume (!i_rst_n);
    if (CLEAR_RULE && i_rst_n && (i_read_records || i_read_samples)) assume (cleared_r);
  end

  // Every output in every cycle after reset
  always_comb begin
    if (reset_seen_r) assert (orig == mutant);
  end

  // Under the contract, the state of the two instances as well, so that k-induction closes. open_r
  // differs until the first clear, and paced_r, its only qualifier, stays low until then.
  // next_addr_r has no reset and is read only while paced_r.
  always_comb begin
    if (CLEAR_RULE && reset_seen_r) begin
      assert (u_orig.pending_r == u_mutant.pending_r);
      assert (u_orig.samples_r == u_mutant.samples_r);
      assert (u_orig.last_seen_r == u_mutant.last_seen_r);
      assert (u_orig.err_r == u_mutant.err_r);
      assert (u_orig.half_r == u_mutant.half_r);
      assert (u_orig.paced_r == u_mutant.paced_r);
      assert (u_orig.left_r == u_mutant.left_r);
      assert (u_orig.due_r == u_mutant.due_r);
      if (u_orig.paced_r) assert (u_orig.next_addr_r == u_mutant.next_addr_r);
      if (cleared_r) assert (u_orig.open_r == u_mutant.open_r);
      else assert (!u_orig.paced_r);
    end
  end

endmodule
