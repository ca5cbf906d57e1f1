// Iteration planner of the scheduler
// We run the issue rule in virtual time one iteration ahead of the issuer, one row per cycle, from the
// launch row on with empty pipelines, on our own copy of the column and pipeline state. A row's issue cycle is the latest of its predecessor's
// plus one, its pipeline's last issue plus T_row and its columns' write-backs. Rows still in our
// pipeline are not in the arrays yet, so we compare each row with them as it is read, and as each of
// them leaves the issue stage we let the nearest one that shares a column or the pipeline replace the
// stored times. The predecessor itself closes the loop in the issue stage as one compare against a
// threshold that the stage before has already formed.
module irb_planner
  import irb_pkg::*;
#(
    parameter int unsigned VT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input logic               i_start,
    input row_idx_t           i_start_pos,
    input iter_t              i_start_iter,
    input logic               i_clear,
    input logic     [ROW_W:0] i_m,
    input lrow_t              i_l_row,
    input lrow_t              i_t_row,
    input pipe_t              i_offset,
    input iter_t              i_max_iter,
    input iter_t              i_allow_iter,

    // Table reads
    output logic     o_req,
    output row_idx_t o_req_pos,
    input  logic     i_gnt,
    input  row_t     i_row,

    // Plans
    output logic             o_plan_valid,
    output iter_t            o_plan_iter,
    output logic  [VT_W-1:0] o_plan_start,
    output logic  [VT_W-1:0] o_plan_last_wb
);

  localparam int unsigned TAB_LAT = 2;
  localparam int unsigned TREE_W = 8;
  localparam int unsigned BANKS = DC_MAX;

  // Stages, in the order a row passes them
  localparam int unsigned ST_READ = 0;
  localparam int unsigned ST_TREE1 = 1;
  localparam int unsigned ST_TREE2 = 2;
  localparam int unsigned ST_MERGE = 3;
  localparam int unsigned ST_TERMS = 4;
  localparam int unsigned ST_PICK = 5;
  localparam int unsigned ST_ISSUE = 6;
  localparam int unsigned ST_WRITE = 7;
  localparam int unsigned STAGES = 8;

  typedef logic [VT_W-1:0] vt_t;

  typedef struct packed {
    logic valid;
    vt_t  cycle;
  } vt_opt_t;

  // Columns of a row by bank, which is unique per row, and its pipeline
  typedef struct packed {
    logic [BANKS-1:0]  used;
    addr_t [BANKS-1:0] addr;
  } cols_t;

  typedef struct packed {
    cols_t cols;
    pipe_t pipe;
  } key_t;

  // What the predecessor adds to the issue cycle
  typedef enum logic [1:0] {
    STEP_ONE,
    STEP_PIPE,
    STEP_COL
  } step_e;

  // A column term with the two offsets the last stages compare against
  typedef struct packed {
    logic valid;
    vt_t  cycle;
    vt_t  less_step;
    vt_t  less_t_row;
  } col_term_t;

  typedef struct packed {
    logic valid;
    vt_t  cycle;
    vt_t  less_step;
  } pipe_term_t;

  function automatic logic vt_ge(vt_t a, vt_t b);
    vt_t diff;
    diff = a - b;
    return !diff[VT_W-1];
  endfunction

  function automatic vt_opt_t vt_max(vt_opt_t a, vt_opt_t b);
    if (!a.valid) return b;
    if (!b.valid) return a;
    return vt_ge(a.cycle, b.cycle) ? a : b;
  endfunction

  function automatic logic shares_col(cols_t a, cols_t b);
    shares_col = 1'b0;
    for (int b_idx = 0; b_idx < BANKS; b_idx++) begin
      if (a.used[b_idx] && b.used[b_idx] && a.addr[b_idx] == b.addr[b_idx]) shares_col = 1'b1;
    end
  endfunction

  // Job constants, registered once the job registers have settled
  vt_t l_row;
  vt_t t_row;
  vt_t l_less_one_r;
  vt_t l_less_t_r;
  vt_t t_less_one_r;
  vt_t t_less_l_r;

  assign l_row = vt_t'(i_l_row);
  assign t_row = vt_t'(i_t_row);

  always_ff @(posedge i_clk) begin
    l_less_one_r <= l_row - vt_t'(1);
    l_less_t_r   <= l_row - t_row;
    t_less_one_r <= t_row - vt_t'(1);
    t_less_l_r   <= t_row - l_row;
  end

  function automatic vt_t step_of(step_e step);
    unique case (step)
      STEP_COL:  return l_row;
      STEP_PIPE: return t_row;
      default:   return vt_t'(1);
    endcase
  endfunction

  function automatic vt_t l_less_step_of(step_e step);
    unique case (step)
      STEP_COL:  return '0;
      STEP_PIPE: return l_less_t_r;
      default:   return l_less_one_r;
    endcase
  endfunction

  function automatic vt_t t_less_step_of(step_e step);
    unique case (step)
      STEP_COL:  return t_less_l_r;
      STEP_PIPE: return '0;
      default:   return t_less_one_r;
    endcase
  endfunction

  // Requests, one row per granted cycle
  logic                   active_r;
  row_idx_t               req_pos_r;
  iter_t                  req_iter_r;
  logic                   req_fire;
  logic     [TAB_LAT-1:0] sent_r;
  row_idx_t               ret_pos_r  [TAB_LAT];
  iter_t                  ret_iter_r [TAB_LAT];

  assign o_req = active_r && req_iter_r <= i_allow_iter && req_iter_r <= i_max_iter &&
      req_iter_r != '0;
  assign o_req_pos = req_pos_r;
  assign req_fire = o_req && i_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      active_r   <= 1'b0;
      req_pos_r  <= '0;
      req_iter_r <= '0;
    end else if (i_start) begin
      active_r   <= 1'b1;
      req_pos_r  <= i_start_pos;
      req_iter_r <= i_start_iter;
    end else if (req_fire) begin
      if (ROW_W'(req_pos_r) == ROW_W'(i_m - 1'b1)) begin
        req_pos_r  <= '0;
        req_iter_r <= req_iter_r + 1'b1;
      end else begin
        req_pos_r <= req_pos_r + 1'b1;
      end
    end
  end

  // A read still in the table when the job ends is dropped here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) sent_r <= '0;
    else sent_r <= {sent_r[TAB_LAT-2:0], req_fire};
  end

  always_ff @(posedge i_clk) begin
    ret_pos_r[0]  <= req_pos_r;
    ret_iter_r[0] <= req_iter_r;
    for (int s = 1; s < TAB_LAT; s++) begin
      ret_pos_r[s]  <= ret_pos_r[s-1];
      ret_iter_r[s] <= ret_iter_r[s-1];
    end
  end

  // Row state of every stage
  logic     [STAGES-1:0]                 valid_r;
  key_t     [STAGES-1:0]                 key_r;
  row_idx_t [STAGES-1:0]                 pos_r;
  iter_t    [STAGES-1:0]                 iter_r;
  step_e    [STAGES-1:0]                 step_r;
  logic     [STAGES-1:0][    STAGES-1:1] col_dep_r;
  logic     [STAGES-1:0][    STAGES-1:1] pipe_dep_r;

  // Arrays and the last planned issue
  vt_t      [ BANKS-1:0][BANK_DEPTH-1:0] col_wb_r;
  logic     [ BANKS-1:0][BANK_DEPTH-1:0] col_written_r;
  vt_t      [ PIPES-1:0]                 pipe_free_r;
  logic     [ PIPES-1:0]                 pipe_used_r;
  vt_t                                   last_time_r;
  vt_t                                   write_time_r;
  vt_t                                   write_plus_l;
  vt_t                                   write_plus_t;

  assign write_plus_l = write_time_r + l_row;
  assign write_plus_t = write_time_r + t_row;

  // Row from the table
  key_t arrive_key;

  always_comb begin
    arrive_key.cols.used = '0;
    arrive_key.cols.addr = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < i_row.dc) begin
        arrive_key.cols.used[i_row.edges[l].bank] = 1'b1;
        arrive_key.cols.addr[i_row.edges[l].bank] = i_row.edges[l].addr;
      end
    end
    arrive_key.pipe = pipe_t'((PIPE_W + 1)'(ret_pos_r[TAB_LAT-1][PIPE_W-1:0]) +
                              (PIPE_W + 1)'(i_offset));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-2:0], sent_r[TAB_LAT-1]};
  end

  // Read stage: rows ahead that share a column or the pipeline
  logic  [STAGES-1:1] col_dep;
  logic  [STAGES-1:1] pipe_dep;
  step_e              step;

  always_comb begin
    for (int d = 1; d < STAGES; d++) begin
      col_dep[d]  = valid_r[d] && shares_col(key_r[ST_READ].cols, key_r[d].cols);
      pipe_dep[d] = valid_r[d] && key_r[d].pipe == key_r[ST_READ].pipe;
    end
    if (col_dep[1]) step = STEP_COL;
    else if (pipe_dep[1]) step = STEP_PIPE;
    else step = STEP_ONE;
  end

  always_ff @(posedge i_clk) begin
    key_r[ST_READ]       <= arrive_key;
    pos_r[ST_READ]       <= ret_pos_r[TAB_LAT-1];
    iter_r[ST_READ]      <= ret_iter_r[TAB_LAT-1];
    key_r[STAGES-1:1]    <= key_r[STAGES-2:0];
    pos_r[STAGES-1:1]    <= pos_r[STAGES-2:0];
    iter_r[STAGES-1:1]   <= iter_r[STAGES-2:0];
    step_r[ST_TREE1]     <= step;
    col_dep_r[ST_TREE1]  <= col_dep;
    pipe_dep_r[ST_TREE1] <= pipe_dep;
    for (int s = ST_TREE1 + 1; s < STAGES; s++) begin
      step_r[s]     <= step_r[s-1];
      col_dep_r[s]  <= col_dep_r[s-1];
      pipe_dep_r[s] <= pipe_dep_r[s-1];
    end
  end

  // The row in the write stage replaces the stored times of a later row that meets it. It is newer
  // than every writer in the arrays and than every row that left before it, so no compare.
  vt_opt_t [ ST_MERGE:ST_READ] fwd_col_in;
  vt_opt_t [ ST_MERGE:ST_READ] fwd_pipe_in;
  vt_opt_t [ ST_MERGE:ST_READ] fwd_col;
  vt_opt_t [ ST_MERGE:ST_READ] fwd_pipe;
  vt_opt_t [ST_MERGE:ST_TREE1] fwd_col_r;
  vt_opt_t [ST_MERGE:ST_TREE1] fwd_pipe_r;
  vt_opt_t [ST_MERGE:ST_TREE1] pipe_time_r;

  always_comb begin
    fwd_col_in[ST_READ]  = '0;
    fwd_pipe_in[ST_READ] = '0;
    for (int s = ST_TREE1; s <= ST_MERGE; s++) begin
      fwd_col_in[s]  = fwd_col_r[s];
      fwd_pipe_in[s] = fwd_pipe_r[s];
    end
    for (int s = ST_READ; s <= ST_MERGE; s++) begin
      logic meets_col;
      logic meets_pipe;
      meets_col   = (s == ST_READ) ? col_dep[ST_WRITE] : col_dep_r[s][ST_WRITE-s];
      meets_pipe  = (s == ST_READ) ? pipe_dep[ST_WRITE] : pipe_dep_r[s][ST_WRITE-s];
      fwd_col[s]  = meets_col ? '{valid: 1'b1, cycle: write_plus_l} : fwd_col_in[s];
      fwd_pipe[s] = meets_pipe ? '{valid: 1'b1, cycle: write_plus_t} : fwd_pipe_in[s];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = ST_TREE1; s <= ST_MERGE; s++) begin
      fwd_col_r[s]  <= fwd_col[s-1];
      fwd_pipe_r[s] <= fwd_pipe[s-1];
    end
  end

  // Stored times of the row's columns and pipeline
  vt_opt_t [TREE_W-1:0] bank_time;
  vt_opt_t              pipe_time;

  always_comb begin
    bank_time = '0;
    for (int b = 0; b < BANKS; b++) begin
      bank_time[b].valid = key_r[ST_READ].cols.used[b] && col_written_r[b][key_r[ST_READ].cols.addr[b]];
      bank_time[b].cycle = col_wb_r[b][key_r[ST_READ].cols.addr[b]];
    end
    pipe_time.valid = pipe_used_r[key_r[ST_READ].pipe];
    pipe_time.cycle = pipe_free_r[key_r[ST_READ].pipe];
  end

  // Column maximum, one compare level per stage
  vt_opt_t [  TREE_W-1:0] bank_time_r;
  vt_opt_t [TREE_W/2-1:0] tree1_r;
  vt_opt_t [TREE_W/4-1:0] tree2_r;

  always_ff @(posedge i_clk) begin
    bank_time_r           <= bank_time;
    pipe_time_r[ST_TREE1] <= pipe_time;
    for (int s = ST_TREE2; s <= ST_MERGE; s++) pipe_time_r[s] <= pipe_time_r[s-1];
    for (int i = 0; i < TREE_W / 2; i++) tree1_r[i] <= vt_max(bank_time_r[2*i], bank_time_r[2*i+1]);
    for (int i = 0; i < TREE_W / 4; i++) tree2_r[i] <= vt_max(tree1_r[2*i], tree1_r[2*i+1]);
  end

  // Merge: one candidate for the columns and one for the pipeline
  vt_opt_t col_cand_r;
  vt_opt_t pipe_cand_r;

  always_ff @(posedge i_clk) begin
    if (fwd_col[ST_MERGE].valid) col_cand_r <= fwd_col[ST_MERGE];
    else col_cand_r <= vt_max(tree2_r[0], tree2_r[1]);
    if (fwd_pipe[ST_MERGE].valid) pipe_cand_r <= fwd_pipe[ST_MERGE];
    else pipe_cand_r <= pipe_time_r[ST_MERGE];
  end

  // Terms: offsets by the predecessor's step and by T_row, ready for the compares ahead
  col_term_t  col_term_nxt;
  col_term_t  col_term_r;
  pipe_term_t pipe_term_nxt;
  pipe_term_t pipe_term_r;

  always_comb begin
    step_e step_terms;
    vt_t   step_value;
    step_terms = step_r[ST_TERMS];
    step_value = step_of(step_terms);
    if (col_dep_r[ST_TERMS][ST_WRITE-ST_TERMS]) begin
      col_term_nxt.valid      = 1'b1;
      col_term_nxt.cycle      = write_plus_l;
      col_term_nxt.less_step  = write_time_r + l_less_step_of(step_terms);
      col_term_nxt.less_t_row = write_time_r + l_less_t_r;
    end else begin
      col_term_nxt.valid      = col_cand_r.valid;
      col_term_nxt.cycle      = col_cand_r.cycle;
      col_term_nxt.less_step  = col_cand_r.cycle - step_value;
      col_term_nxt.less_t_row = col_cand_r.cycle - t_row;
    end
    if (pipe_dep_r[ST_TERMS][ST_WRITE-ST_TERMS]) begin
      pipe_term_nxt.valid     = 1'b1;
      pipe_term_nxt.cycle     = write_plus_t;
      pipe_term_nxt.less_step = write_time_r + t_less_step_of(step_terms);
    end else begin
      pipe_term_nxt.valid     = pipe_cand_r.valid;
      pipe_term_nxt.cycle     = pipe_cand_r.cycle;
      pipe_term_nxt.less_step = pipe_cand_r.cycle - step_value;
    end
  end

  always_ff @(posedge i_clk) begin
    col_term_r  <= col_term_nxt;
    pipe_term_r <= pipe_term_nxt;
  end

  // Pick: the latest term other than the predecessor, and that term less the step
  vt_opt_t bound_nxt;
  vt_opt_t bound_r;
  vt_t     bound_less_step_nxt;
  vt_t     bound_less_step_r;

  always_comb begin
    step_e step_pick;
    step_pick = step_r[ST_PICK];
    if (col_dep_r[ST_PICK][ST_WRITE-ST_PICK]) begin
      bound_nxt           = '{valid: 1'b1, cycle: write_plus_l};
      bound_less_step_nxt = write_time_r + l_less_step_of(step_pick);
    end else if (pipe_dep_r[ST_PICK][ST_WRITE-ST_PICK]) begin
      if (!col_term_r.valid || vt_ge(write_time_r, col_term_r.less_t_row)) begin
        bound_nxt           = '{valid: 1'b1, cycle: write_plus_t};
        bound_less_step_nxt = write_time_r + t_less_step_of(step_pick);
      end else begin
        bound_nxt           = '{valid: 1'b1, cycle: col_term_r.cycle};
        bound_less_step_nxt = col_term_r.less_step;
      end
    end else if (col_term_r.valid && (!pipe_term_r.valid || vt_ge(
            col_term_r.cycle, pipe_term_r.cycle
        ))) begin
      bound_nxt           = '{valid: 1'b1, cycle: col_term_r.cycle};
      bound_less_step_nxt = col_term_r.less_step;
    end else begin
      bound_nxt           = '{valid: pipe_term_r.valid, cycle: pipe_term_r.cycle};
      bound_less_step_nxt = pipe_term_r.less_step;
    end
  end

  always_ff @(posedge i_clk) begin
    bound_r           <= bound_nxt;
    bound_less_step_r <= bound_less_step_nxt;
  end

  // Issue: the predecessor plus its step, or the bound when that is later
  vt_t issue_time;

  always_comb begin
    if (!bound_r.valid || vt_ge(last_time_r, bound_less_step_r)) begin
      issue_time = last_time_r + step_of(step_r[ST_ISSUE]);
    end else begin
      issue_time = bound_r.cycle;
    end
  end

  // Virtual time starts at -1, so the job's first row plans at 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) last_time_r <= '1;
    else if (valid_r[ST_ISSUE]) last_time_r <= issue_time;
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_ISSUE]) write_time_r <= issue_time;
  end

  // Array writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      col_written_r <= '0;
      pipe_used_r   <= '0;
    end else if (valid_r[ST_WRITE]) begin
      for (int b = 0; b < BANKS; b++) begin
        if (key_r[ST_WRITE].cols.used[b]) col_written_r[b][key_r[ST_WRITE].cols.addr[b]] <= 1'b1;
      end
      pipe_used_r[key_r[ST_WRITE].pipe] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[ST_WRITE]) begin
      for (int b = 0; b < BANKS; b++) begin
        if (key_r[ST_WRITE].cols.used[b]) col_wb_r[b][key_r[ST_WRITE].cols.addr[b]] <= write_plus_l;
      end
      pipe_free_r[key_r[ST_WRITE].pipe] <= write_plus_t;
    end
  end

  // Plan of an iteration, complete at its last row
  vt_t  iter_start_r;
  logic plan_last;

  assign plan_last = valid_r[ST_WRITE] && ROW_W'(pos_r[ST_WRITE]) == ROW_W'(i_m - 1'b1);

  // A plan that starts inside an iteration counts that iteration from the launch row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) iter_start_r <= '0;
    else if (valid_r[ST_WRITE] && pos_r[ST_WRITE] == '0) iter_start_r <= write_time_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) o_plan_valid <= 1'b0;
    else o_plan_valid <= plan_last;
  end

  always_ff @(posedge i_clk) begin
    if (plan_last) begin
      o_plan_iter    <= iter_r[ST_WRITE];
      o_plan_start   <= (pos_r[ST_WRITE] == '0) ? write_time_r : iter_start_r;
      o_plan_last_wb <= write_plus_l;
    end
  end

  // The row index belongs to other units
  logic unused_row_index;
  assign unused_row_index = ^i_row.row;

  if (DC_MAX > TREE_W) begin : g_tree_check
    $error("irb_planner: the column tree takes at most TREE_W lanes");
  end

`ifndef SYNTHESIS
  // A row's banks are distinct, so its key holds every column
  logic [DC_MAX-1:0] arrive_banks;

  always_comb begin
    arrive_banks = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < i_row.dc) arrive_banks[i_row.edges[l].bank] = 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_r[TAB_LAT-1] |-> $countones(
      arrive_banks
  ) == 32'(i_row.dc));

  // Issue cycles strictly increase within a job
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[ST_ISSUE] |-> $signed(
      issue_time - last_time_r
  ) > 0);

  // The same rule without a pipeline: every row checked against the full state
  vt_t ref_col_r[BANKS][BANK_DEPTH];
  logic ref_col_set_r[BANKS][BANK_DEPTH];
  vt_t ref_pipe_r[PIPES];
  logic ref_pipe_set_r[PIPES];
  vt_t ref_time;

  always_comb begin
    key_t key;
    key = key_r[ST_ISSUE];
    ref_time = last_time_r + vt_t'(1);
    if (ref_pipe_set_r[key.pipe] && vt_ge(ref_pipe_r[key.pipe], ref_time)) begin
      ref_time = ref_pipe_r[key.pipe];
    end
    for (int b = 0; b < BANKS; b++) begin
      if (key.cols.used[b] && ref_col_set_r[b][key.cols.addr[b]] && vt_ge(
              ref_col_r[b][key.cols.addr[b]], ref_time
          ))
        ref_time = ref_col_r[b][key.cols.addr[b]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int a = 0; a < BANK_DEPTH; a++) ref_col_set_r[b][a] <= 1'b0;
      end
      for (int p = 0; p < PIPES; p++) ref_pipe_set_r[p] <= 1'b0;
    end else if (valid_r[ST_ISSUE]) begin
      for (int b = 0; b < BANKS; b++) begin
        if (key_r[ST_ISSUE].cols.used[b]) begin
          ref_col_r[b][key_r[ST_ISSUE].cols.addr[b]]     <= ref_time + l_row;
          ref_col_set_r[b][key_r[ST_ISSUE].cols.addr[b]] <= 1'b1;
        end
      end
      ref_pipe_r[key_r[ST_ISSUE].pipe]     <= ref_time + t_row;
      ref_pipe_set_r[key_r[ST_ISSUE].pipe] <= 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[ST_ISSUE] |-> issue_time == ref_time);

  // Every iteration ends at least one L_row after it starts
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_plan_valid |-> $signed(
      o_plan_last_wb - o_plan_start
  ) >= $signed(
      VT_W'(i_l_row)
  ));
`endif

endmodule
