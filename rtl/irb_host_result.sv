// Results of the jobs in one ring's window, written by the engines and read at the head
module irb_host_result
  import irb_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input ts_t  i_now,

    // New entry
    input logic     i_alloc,
    input job_idx_t i_alloc_idx,

    // Jobs that end in the host
    input logic                i_fill_err,
    input job_idx_t            i_fill_idx,
    input logic     [     7:0] i_fill_error,
    input logic     [     7:0] i_fill_detail,
    input logic     [JOBS-1:0] i_missing,
    input logic     [JOBS-1:0] i_missing_later,
    input logic     [JOBS-1:0] i_passed,
    input logic                i_slot_err,
    input job_idx_t            i_slot_err_idx,
    input slot_t               i_slot_err_slot,

    // Load and encode engines
    input logic           i_load_done,
    input job_idx_t       i_load_idx,
    input logic     [7:0] i_load_error,
    input logic     [7:0] i_load_detail,
    input ts_t            i_load_start_ts,
    input ts_t            i_load_stop_ts,
    input logic           i_enc_done,
    input job_idx_t       i_enc_idx,
    input logic     [7:0] i_enc_error,
    input logic     [7:0] i_enc_detail,
    input ts_t            i_enc_start_ts,
    input ts_t            i_enc_stop_ts,
    input ts_t            i_enc_end_ts,

    // Decode jobs
    input logic                    i_harq_done,
    input job_idx_t                i_harq_idx,
    input logic                    i_harq_go,
    input logic                    i_harq_passed,
    input logic                    i_loaded_passed,
    input logic     [         7:0] i_harq_error,
    input logic     [         7:0] i_harq_detail,
    input logic                    i_core_stat,
    input job_idx_t                i_core_idx,
    input logic                    i_core_converged,
    input logic                    i_core_deadline_cut,
    input iter_t                   i_core_iter,
    input logic     [WEIGHT_W-1:0] i_core_weight,
    input logic     [  ROWS_W-1:0] i_core_rows,
    input ts_t                     i_core_start_ts,
    input ts_t                     i_core_stop_ts,
    input logic                    i_out_done,
    input job_idx_t                i_out_idx,
    input logic                    i_out_err,
    input ts_t                     i_out_end_ts,

    // Head of the window
    input  job_idx_t i_rd_idx,
    output result_t  o_result,
    output logic     o_out_err
);

  result_t [JOBS-1:0] res_r;
  logic [JOBS-1:0] out_err_r;

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      res_r[i_alloc_idx].error <= ERR_NONE;
      res_r[i_alloc_idx].detail <= '0;
      out_err_r[i_alloc_idx] <= 1'b0;
    end

    // Ended in the host, all timestamps at the cycle of the error
    if (i_fill_err) begin
      res_r[i_fill_idx].error <= i_fill_error;
      res_r[i_fill_idx].detail <= i_fill_detail;
      res_r[i_fill_idx].start_ts <= i_now;
      res_r[i_fill_idx].stop_ts <= i_now;
      res_r[i_fill_idx].end_ts <= i_now;
    end

    for (int i = 0; i < JOBS; i++) begin
      if (i_missing[i]) begin
        res_r[i].error <= ERR_MISSING_PACKET;
        res_r[i].detail <= i_missing_later[i] ? DETAIL_MISSING_LATER : DETAIL_MISSING_DEADLINE;
        res_r[i].start_ts <= i_now;
        res_r[i].stop_ts <= i_now;
        res_r[i].end_ts <= i_now;
      end
      if (i_passed[i]) begin
        res_r[i].error <= ERR_DEADLINE_PASSED;
        res_r[i].detail <= DETAIL_PASSED_WAITING;
        res_r[i].start_ts <= i_now;
        res_r[i].stop_ts <= i_now;
        res_r[i].end_ts <= i_now;
      end
    end

    if (i_slot_err) begin
      res_r[i_slot_err_idx].error <= ERR_SLOT_INVALID;
      res_r[i_slot_err_idx].detail <= 8'(i_slot_err_slot);
      res_r[i_slot_err_idx].start_ts <= i_now;
      res_r[i_slot_err_idx].stop_ts <= i_now;
      res_r[i_slot_err_idx].end_ts <= i_now;
    end

    // Engine results
    if (i_load_done) begin
      res_r[i_load_idx].error <= i_load_error;
      res_r[i_load_idx].detail <= i_load_detail;
      res_r[i_load_idx].start_ts <= i_load_start_ts;
      res_r[i_load_idx].stop_ts <= i_load_stop_ts;
      res_r[i_load_idx].end_ts <= i_load_stop_ts;
    end

    if (i_enc_done) begin
      res_r[i_enc_idx].error <= i_enc_error;
      res_r[i_enc_idx].detail <= i_enc_detail;
      res_r[i_enc_idx].start_ts <= i_enc_start_ts;
      res_r[i_enc_idx].stop_ts <= i_enc_stop_ts;
      res_r[i_enc_idx].end_ts <= i_enc_end_ts;
    end

    // A job whose deadline passed while it waited for the core keeps that end, unless its sample stage fails
    if (i_loaded_passed) begin
      if (res_r[i_harq_idx].error == ERR_NONE) begin
        res_r[i_harq_idx].error  <= ERR_DEADLINE_PASSED;
        res_r[i_harq_idx].detail <= DETAIL_PASSED_LOADED;
      end
      res_r[i_harq_idx].start_ts <= i_now;
      res_r[i_harq_idx].stop_ts  <= i_now;
      res_r[i_harq_idx].end_ts   <= i_now;
    end

    if (i_harq_done && (!i_harq_passed || (i_harq_error != ERR_NONE))) begin
      res_r[i_harq_idx].error  <= i_harq_error;
      res_r[i_harq_idx].detail <= i_harq_detail;
      if (!i_harq_go && !i_harq_passed) begin
        res_r[i_harq_idx].start_ts <= i_now;
        res_r[i_harq_idx].stop_ts  <= i_now;
        res_r[i_harq_idx].end_ts   <= i_now;
      end
    end

    if (i_core_stat) begin
      res_r[i_core_idx].converged <= i_core_converged;
      res_r[i_core_idx].deadline_cut <= i_core_deadline_cut;
      res_r[i_core_idx].iter <= i_core_iter;
      res_r[i_core_idx].rows <= i_core_rows;
      res_r[i_core_idx].weight <= i_core_weight;
      res_r[i_core_idx].start_ts <= i_core_start_ts;
      res_r[i_core_idx].stop_ts <= i_core_stop_ts;
    end

    if (i_out_done) begin
      res_r[i_out_idx].end_ts <= i_out_end_ts;
      out_err_r[i_out_idx] <= i_out_err;
    end

    // Reset comes last so it wins over every event, and the timestamps and statistics need none
    if (!i_rst_n) begin
      for (int i = 0; i < JOBS; i++) begin
        res_r[i].error  <= ERR_NONE;
        res_r[i].detail <= '0;
      end
      out_err_r <= '0;
    end
  end

  assign o_result  = res_r[i_rd_idx];
  assign o_out_err = out_err_r[i_rd_idx];

endmodule
