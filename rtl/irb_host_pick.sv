// First dispatch stage of one submission ring
//
// We apply the load rules to every entry of the job window and register the entry that goes to the engine
// checks next. The bulk ring takes the oldest entry that is ready. The urgent ring takes the oldest entry that no
// pending load holds and offers it only once it is ready, so its jobs keep ring order.
module irb_host_pick
  import irb_pkg::*;
  import irb_host_pkg::*;
#(
    parameter logic URGENT = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job window
    input job_idx_t            i_head_ptr,
    input logic     [JOBS-1:0] i_valid,
    input logic     [JOBS-1:0] i_filled,
    input logic     [JOBS-1:0] i_checked,
    input logic     [JOBS-1:0] i_disp,
    input logic     [JOBS-1:0] i_done,
    input logic     [JOBS-1:0] i_stream,
    input logic     [JOBS-1:0] i_ending,
    input desc_t    [JOBS-1:0] i_desc,
    input seq_t     [JOBS-1:0] i_seq,

    // Jobs of the other ring and its doorbell log
    input logic [JOBS-1:0] i_other_live,
    input logic [JOBS-1:0] i_other_known,
    input logic [JOBS-1:0] i_other_bank,
    input seq_t [JOBS-1:0] i_other_seq,
    input logic            i_other_log_valid,
    input seq_t            i_other_log_seq,

    // Pending loads
    input logic  [LOADS_MAX-1:0] i_pl_valid,
    input logic  [LOADS_MAX-1:0] i_pl_done,
    input slot_t [LOADS_MAX-1:0] i_pl_slot,
    input seq_t  [LOADS_MAX-1:0] i_pl_seq,

    // Owner of the packet on the input stream
    input logic     i_owner_valid,
    input job_idx_t i_owner_idx,

    // Second stage
    input  logic     i_disp_fire,
    output logic     o_cand_valid,
    output job_idx_t o_cand_idx,
    output desc_t    o_cand_desc
);

  logic cand_valid_r;
  job_idx_t cand_idx_r;
  desc_t cand_desc_r;
  logic [JOBS-1:0] blocked_r;

  // Age order from the head
  logic [JOBS-1:0][JOBS-1:0] older;
  job_idx_t [JOBS-1:0] age;

  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      age[i] = job_idx_t'(i) - i_head_ptr;
    end
    for (int i = 0; i < JOBS; i++) begin
      for (int j = 0; j < JOBS; j++) begin
        older[i][j] = i_valid[j] && (age[j] < age[i]);
      end
    end
  end

  // Load rules, registered. A load waits for every job of its bank numbered below it in either ring, and a table
  // job for every pending load of its bank numbered below it. A stale value can only hold an entry one cycle
  // longer, because new jobs and loads always carry larger numbers than those already waiting.
  logic [JOBS-1:0] blocked;

  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      blocked[i] = 1'b0;
      if (i_desc[i].job_type == JOB_LOAD) begin
        for (int j = 0; j < JOBS; j++) begin
          if (older[i][j] && !i_done[j] &&
              (!i_filled[j] || (i_desc[j].slot[BANK_BIT] == i_desc[i].slot[BANK_BIT]))) begin
            blocked[i] = 1'b1;
          end
          if (i_other_live[j] && (!i_other_known[j] || (i_other_bank[j] == i_desc[i].slot[BANK_BIT])) &&
              seq_before(
                  i_other_seq[j], i_seq[i]
              )) begin
            blocked[i] = 1'b1;
          end
        end
        if (i_other_log_valid && seq_before(i_other_log_seq, i_seq[i])) begin
          blocked[i] = 1'b1;
        end
      end else begin
        for (int k = 0; k < LOADS_MAX; k++) begin
          if (i_pl_valid[k] && !i_pl_done[k] && (i_pl_slot[k][BANK_BIT] == i_desc[i].slot[BANK_BIT]) &&
              seq_before(
                  i_pl_seq[k], i_seq[i]
              )) begin
            blocked[i] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    blocked_r <= blocked;
  end

  // Candidate
  logic [JOBS-1:0] pending;
  logic [JOBS-1:0] held;
  logic [JOBS-1:0] harq_behind;
  logic [JOBS-1:0] ready;
  logic cand_found;
  job_idx_t cand_idx;

  // A job held by a pending load is passed by later jobs, except by one that names its HARQ process, so a
  // retransmission still combines with the write-back of the job before it.
  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      pending[i] = i_valid[i] && !i_disp[i] && !i_done[i] && !(i_disp_fire && (cand_idx_r == job_idx_t'(i)));
      held[i] = pending[i] && i_checked[i] && blocked_r[i];
    end
    for (int i = 0; i < JOBS; i++) begin
      harq_behind[i] = 1'b0;
      for (int j = 0; j < JOBS; j++) begin
        if (older[i][j] && held[j] && (i_desc[j].job_type == JOB_DECODE) && i_desc[j].harq_en &&
            i_desc[i].harq_en && (i_desc[j].harq_proc == i_desc[i].harq_proc)) begin
          harq_behind[i] = 1'b1;
        end
      end
      ready[i] = pending[i] && i_checked[i] && !blocked_r[i] && !i_ending[i] && !harq_behind[i] &&
          (!i_stream[i] || (i_owner_valid && (i_owner_idx == job_idx_t'(i))));
    end
    cand_found = 1'b0;
    cand_idx   = i_head_ptr;
    for (int k = JOBS - 1; k >= 0; k--) begin
      if (URGENT ? (pending[i_head_ptr+job_idx_t'(k)] && !held[i_head_ptr+job_idx_t'(k)]) :
                   ready[i_head_ptr+job_idx_t'(k)]) begin
        cand_found = ready[i_head_ptr+job_idx_t'(k)];
        cand_idx   = i_head_ptr + job_idx_t'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= cand_found;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_idx_r  <= cand_idx;
    cand_desc_r <= i_desc[cand_idx];
  end

  assign o_cand_valid = cand_valid_r;
  assign o_cand_idx   = cand_idx_r;
  assign o_cand_desc  = cand_desc_r;

`ifndef SYNTHESIS
  // The candidate stays a fetched entry that has not been dispatched
  a_cand_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand_valid |-> i_valid[o_cand_idx] && i_filled[o_cand_idx] && !i_disp[o_cand_idx]);

  // The candidate obeys the load rules: a decode or encode job has no unfinished pending load of its bank
  // numbered below it, and a load no unfinished older job of its bank in its ring
  logic cand_load_ahead;
  logic cand_older_ahead;

  always_comb begin
    cand_load_ahead  = 1'b0;
    cand_older_ahead = 1'b0;
    for (int k = 0; k < LOADS_MAX; k++) begin
      if (i_pl_valid[k] && !i_pl_done[k] && (i_pl_slot[k][BANK_BIT] == o_cand_desc.slot[BANK_BIT]) &&
          seq_before(
              i_pl_seq[k], i_seq[o_cand_idx]
          )) begin
        cand_load_ahead = 1'b1;
      end
    end
    for (int j = 0; j < JOBS; j++) begin
      if (older[o_cand_idx][j] && !i_done[j] &&
          (!i_filled[j] || (i_desc[j].slot[BANK_BIT] == o_cand_desc.slot[BANK_BIT]))) begin
        cand_older_ahead = 1'b1;
      end
    end
  end

  a_cand_after_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand_valid && (o_cand_desc.job_type != JOB_LOAD) |-> !cand_load_ahead);

  a_load_after_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand_valid && (o_cand_desc.job_type == JOB_LOAD) |-> !cand_older_ahead);

  // A pending load holding a table job of its bank while a table job of the other bank waits
  logic reload_both_banks;

  always_comb begin
    reload_both_banks = 1'b0;
    for (int k = 0; k < LOADS_MAX; k++) begin
      for (int i = 0; i < JOBS; i++) begin
        for (int j = 0; j < JOBS; j++) begin
          if (i_pl_valid[k] && !i_pl_done[k] && held[i] && i_desc[i].job_type != JOB_LOAD &&
              i_desc[i].slot[BANK_BIT] == i_pl_slot[k][BANK_BIT] && pending[j] && i_filled[j] &&
              i_desc[j].job_type != JOB_LOAD && i_desc[j].slot[BANK_BIT] != i_pl_slot[k][BANK_BIT]) begin
            reload_both_banks = 1'b1;
          end
        end
      end
    end
  end

  // One property per ring, so the coverage data holds the two rings apart
  if (URGENT) begin : g_urgent_cover
    c_reload_both_banks_urgent :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) reload_both_banks);
  end else begin : g_bulk_cover
    c_reload_both_banks_bulk :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) reload_both_banks);
  end
`endif

endmodule
