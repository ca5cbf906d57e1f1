// Proof bench of the pending-load rule at the first dispatch stage of one ring
//
// The environment holds the job window of this ring, the live jobs and the doorbell log of the other ring and
// the pending loads, and changes them as the host does. Numbers are handed out in rising order from a counter,
// a slot holds one entry from its allocation to its retirement, new entries join the window behind every
// entry in it, and the other ring's new jobs carry the number of its oldest doorbell in the log. We check the
// candidate that the stage hands to the engine checks: a decode or encode job is never offered while a
// pending load of its bank with a smaller number is unfinished, and a load is never offered while an older
// job of its bank in this ring, a job of its bank with a smaller number in the other ring, or a doorbell of
// the other ring with a smaller number that is not fetched yet, is unfinished.
module irb_fv_pick
  import irb_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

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

    input logic [JOBS-1:0] i_other_live,
    input logic [JOBS-1:0] i_other_known,
    input logic [JOBS-1:0] i_other_bank,
    input seq_t [JOBS-1:0] i_other_seq,
    input logic            i_other_log_valid,
    input seq_t            i_other_log_seq,

    input logic  [LOADS_MAX-1:0] i_pl_valid,
    input logic  [LOADS_MAX-1:0] i_pl_done,
    input slot_t [LOADS_MAX-1:0] i_pl_slot,
    input seq_t  [LOADS_MAX-1:0] i_pl_seq,

    input logic           i_owner_valid,
    input job_idx_t       i_owner_idx,
    input logic           i_disp_fire,
    input logic     [1:0] i_advance
);

`ifdef FV_URGENT
  localparam logic URGENT = 1'b1;
`else
  localparam logic URGENT = 1'b0;
`endif

  // Numbers in use stay within a quarter of the number space behind the counter
  localparam seq_t SPAN = seq_t'(1 << (SEQ_W - 2));

  // Descriptor fields the stage reads
  typedef struct packed {
    logic [3:0] job_type;
    slot_t      slot;
    logic       harq_en;
    proc_t      harq_proc;
  } desc_used_t;

  function automatic desc_used_t used(desc_t desc);
    desc_used_t fields;
    fields.job_type = desc.job_type;
    fields.slot = desc.slot;
    fields.harq_en = desc.harq_en;
    fields.harq_proc = desc.harq_proc;
    return fields;
  endfunction

  logic started = 1'b0;
  logic check;

  always_ff @(posedge i_clk) started <= 1'b1;
  assign check = started && i_rst_n;

  logic cand_valid;
  job_idx_t cand_idx;
  desc_t cand_desc;

  irb_host_pick #(
      .URGENT(URGENT)
  ) u_pick (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_head_ptr       (i_head_ptr),
      .i_valid          (i_valid),
      .i_filled         (i_filled),
      .i_checked        (i_checked),
      .i_disp           (i_disp),
      .i_done           (i_done),
      .i_stream         (i_stream),
      .i_ending         (i_ending),
      .i_desc           (i_desc),
      .i_seq            (i_seq),
      .i_other_live     (i_other_live),
      .i_other_known    (i_other_known),
      .i_other_bank     (i_other_bank),
      .i_other_seq      (i_other_seq),
      .i_other_log_valid(i_other_log_valid),
      .i_other_log_seq  (i_other_log_seq),
      .i_pl_valid       (i_pl_valid),
      .i_pl_done        (i_pl_done),
      .i_pl_slot        (i_pl_slot),
      .i_pl_seq         (i_pl_seq),
      .i_owner_valid    (i_owner_valid),
      .i_owner_idx      (i_owner_idx),
      .i_disp_fire      (i_disp_fire),
      .o_cand_valid     (cand_valid),
      .o_cand_idx       (cand_idx),
      .o_cand_desc      (cand_desc)
  );

  // Number counter and the previous cycle's view
  seq_t next_r = seq_t'(1);
  seq_t next_prev_r;
  job_idx_t head_prev_r;
  logic [JOBS-1:0] valid_prev_r;
  logic [JOBS-1:0] filled_prev_r;
  logic [JOBS-1:0] done_prev_r;
  logic [JOBS-1:0] disp_prev_r;
  desc_used_t [JOBS-1:0] desc_prev_r;
  seq_t [JOBS-1:0] seq_prev_r;
  logic [JOBS-1:0] other_live_prev_r;
  logic [JOBS-1:0] other_known_prev_r;
  logic [JOBS-1:0] other_bank_prev_r;
  seq_t [JOBS-1:0] other_seq_prev_r;
  logic other_log_valid_prev_r;
  seq_t other_log_seq_prev_r;
  logic [LOADS_MAX-1:0] pl_valid_prev_r;
  logic [LOADS_MAX-1:0] pl_done_prev_r;
  slot_t [LOADS_MAX-1:0] pl_slot_prev_r;
  seq_t [LOADS_MAX-1:0] pl_seq_prev_r;
  logic seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) next_r <= seq_t'(1);
    else next_r <= next_r + seq_t'(i_advance);
    seen_r <= 1'b1;
    next_prev_r <= next_r;
    head_prev_r <= i_head_ptr;
    valid_prev_r <= i_valid;
    filled_prev_r <= i_filled;
    done_prev_r <= i_done;
    disp_prev_r <= i_disp;
    for (int i = 0; i < JOBS; i++) desc_prev_r[i] <= used(i_desc[i]);
    seq_prev_r <= i_seq;
    other_live_prev_r <= i_other_live;
    other_known_prev_r <= i_other_known;
    other_bank_prev_r <= i_other_bank;
    other_seq_prev_r <= i_other_seq;
    other_log_valid_prev_r <= i_other_log_valid;
    other_log_seq_prev_r <= i_other_log_seq;
    pl_valid_prev_r <= i_pl_valid;
    pl_done_prev_r <= i_pl_done;
    pl_slot_prev_r <= i_pl_slot;
    pl_seq_prev_r <= i_pl_seq;
  end

  function automatic logic recent(seq_t number, seq_t next);
    seq_t behind;
    behind = next - number;
    return behind != '0 && behind <= SPAN;
  endfunction

  function automatic logic fresh(seq_t number, seq_t next_before, seq_t next);
    return !seq_before(number, next_before) && seq_before(number, next);
  endfunction

  job_idx_t [JOBS-1:0] age;

  always_comb begin
    for (int i = 0; i < JOBS; i++) age[i] = job_idx_t'(i) - i_head_ptr;
  end

  // Environment
  always_comb begin
    if (!started) assume (!i_rst_n);
    if (!i_rst_n) begin
      assume (i_valid == '0 && i_other_live == '0 && !i_other_log_valid && i_pl_valid == '0);
    end
    if (!URGENT) assume (i_stream == '0);
    if (i_other_log_valid) assume (recent(i_other_log_seq, next_r));
    if (check && seen_r) begin
      // The log's oldest number only moves on, and a new log entry takes a new number
      if (i_other_log_valid && other_log_valid_prev_r) begin
        assume (!seq_before(i_other_log_seq, other_log_seq_prev_r));
      end
      if (i_other_log_valid && !other_log_valid_prev_r) begin
        assume (fresh(i_other_log_seq, next_prev_r, next_r));
      end
    end
  end

  for (genvar i = 0; i < JOBS; i++) begin : g_entry
    always_comb begin
      if (i_valid[i]) assume (recent(i_seq[i], next_r));
      if (i_other_live[i]) assume (recent(i_other_seq[i], next_r));
      if (check && seen_r) begin
        if (valid_prev_r[i] && i_valid[i]) begin
          assume (i_seq[i] == seq_prev_r[i] && (!filled_prev_r[i] || i_filled[i]));
          assume ((!done_prev_r[i] || i_done[i]) && (!disp_prev_r[i] || i_disp[i]));
          if (filled_prev_r[i]) assume (used(i_desc[i]) == desc_prev_r[i]);
        end
        if (i_checked[i]) assume (filled_prev_r[i] && valid_prev_r[i]);
        if (valid_prev_r[i] && !i_valid[i]) assume (done_prev_r[i] && head_prev_r == job_idx_t'(i));
        if (!valid_prev_r[i] && i_valid[i]) begin
          assume (!i_filled[i] && !i_done[i] && !i_disp[i]);
          for (int j = 0; j < JOBS; j++) begin
            if (j != i && i_valid[j]) begin
              assume (age[j] < age[i] && !seq_before(i_seq[i], i_seq[j]));
            end
          end
        end
        if (i_head_ptr != head_prev_r) begin
          assume (valid_prev_r[head_prev_r] && !i_valid[head_prev_r] && i_head_ptr == head_prev_r + 1'b1);
        end

        // A job of the other ring stays live until it finishes, its bank is stable once known, and a new one
        // carries the number of the oldest doorbell in its ring's log
        if (other_live_prev_r[i] && i_other_live[i]) begin
          assume (i_other_seq[i] == other_seq_prev_r[i] && (!other_known_prev_r[i] || i_other_known[i]));
          if (other_known_prev_r[i]) assume (i_other_bank[i] == other_bank_prev_r[i]);
        end
        if (!other_live_prev_r[i] && i_other_live[i]) begin
          assume (other_log_valid_prev_r && !seq_before(i_other_seq[i], other_log_seq_prev_r));
        end
      end
    end
  end

  for (genvar k = 0; k < LOADS_MAX; k++) begin : g_load
    always_comb begin
      if (i_pl_valid[k]) assume (recent(i_pl_seq[k], next_r));
      if (check && seen_r) begin
        if (pl_valid_prev_r[k] && i_pl_valid[k]) begin
          assume (i_pl_slot[k] == pl_slot_prev_r[k] && i_pl_seq[k] == pl_seq_prev_r[k]);
          assume (!pl_done_prev_r[k] || i_pl_done[k]);
        end
        if (pl_valid_prev_r[k] && !i_pl_valid[k]) assume (pl_done_prev_r[k]);
        if (!pl_valid_prev_r[k] && i_pl_valid[k]) begin
          assume (!i_pl_done[k] && fresh(i_pl_seq[k], next_prev_r, next_r));
        end
      end
    end
  end

  // Properties at the candidate
  logic cand_load;
  logic cand_bank;
  seq_t cand_seq;
  logic [LOADS_MAX-1:0] load_ahead;
  logic [JOBS-1:0] older_ahead;
  logic [JOBS-1:0] other_ahead;
  logic log_ahead;

  assign cand_load = cand_desc.job_type == JOB_LOAD;
  assign cand_bank = cand_desc.slot[BANK_BIT];
  assign cand_seq  = i_seq[cand_idx];

  always_comb begin
    for (int k = 0; k < LOADS_MAX; k++) begin
      load_ahead[k] = i_pl_valid[k] && !i_pl_done[k] && i_pl_slot[k][BANK_BIT] == cand_bank &&
          seq_before(i_pl_seq[k], cand_seq);
    end
    for (int j = 0; j < JOBS; j++) begin
      older_ahead[j] = i_valid[j] && age[j] < age[cand_idx] && !i_done[j] &&
          (!i_filled[j] || i_desc[j].slot[BANK_BIT] == cand_bank);
      other_ahead[j] = i_other_live[j] && (!i_other_known[j] || i_other_bank[j] == cand_bank) &&
          seq_before(i_other_seq[j], cand_seq);
    end
    log_ahead = i_other_log_valid && seq_before(i_other_log_seq, cand_seq);
  end

  // Each rule is a proof of its own (FV_TABLE, FV_OWN or FV_OTHER), because the three together take several
  // times as long as the three apart
`ifdef FV_TABLE
  localparam logic RULE_TABLE = 1'b1;
  localparam logic RULE_OWN = 1'b0;
  localparam logic RULE_OTHER = 1'b0;
`elsif FV_OWN
  localparam logic RULE_TABLE = 1'b0;
  localparam logic RULE_OWN = 1'b1;
  localparam logic RULE_OTHER = 1'b0;
`else
  localparam logic RULE_TABLE = 1'b0;
  localparam logic RULE_OWN = 1'b0;
  localparam logic RULE_OTHER = 1'b1;
`endif

  always_comb begin
    if (check) begin
      a_cand_entry : assert (!cand_valid || (i_valid[cand_idx] && i_filled[cand_idx]));
      a_cand_desc :
      assert (!cand_valid || (cand_desc.job_type == i_desc[cand_idx].job_type &&
          cand_desc.slot == i_desc[cand_idx].slot));
      if (RULE_TABLE) a_table_job : assert (!(cand_valid && !cand_load) || load_ahead == '0);
      if (RULE_OWN) a_load_own_ring : assert (!(cand_valid && cand_load) || older_ahead == '0);
      if (RULE_OTHER) begin
        a_load_other_ring :
        assert (!(cand_valid && cand_load) || (other_ahead == '0 && !log_ahead));
      end
    end
  end

endmodule
