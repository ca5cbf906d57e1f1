// Table port and row queue of the scheduler's issuer
// We read the active context's rows ahead of their issue into a short queue whose oldest row sits in a
// head register, and we share the table port with the planners. The issuer reads first, except that a
// launch that waits for its plan lets its own planner go first, and the urgent planner goes before the
// bulk one because its plan is on the urgent start path.
module irb_sched_fetch
  import irb_pkg::*;
  import irb_sched_pkg::*;
#(
    parameter  int unsigned CTX_N      = 2,
    parameter  int unsigned BODY_DEPTH = 2 * PIPES + 4,
    localparam int unsigned BODY_PTR_W = $clog2(BODY_DEPTH),
    localparam int unsigned BODY_CNT_W = $clog2(BODY_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issuer
    input logic               i_active,
    input logic               i_choose,
    input row_idx_t           i_choose_pos,
    input iter_t              i_choose_iter,
    input logic               i_choose_done,
    input logic               i_leave,
    input logic               i_issue,
    input logic               i_plan_first,
    input ctx_t               i_act,
    input slot_t              i_act_slot,
    input logic     [ROW_W:0] i_act_m,
    input iter_t              i_act_max_iter,

    // Planner reads
    input  logic     [CTX_N-1:0] i_plan_req,
    input  row_idx_t [CTX_N-1:0] i_plan_req_pos,
    input  slot_t    [CTX_N-1:0] i_plan_slot,
    output logic     [CTX_N-1:0] o_plan_gnt,

    // Table port
    output logic                  o_tab_req,
    output slot_t                 o_tab_slot,
    output row_idx_t              o_tab_pos,
    input  row_t                  i_tab_row,
    input  col_t     [DC_MAX-1:0] i_tab_cols,

    // Queue
    output logic                         o_head_valid,
    output queued_row_t                  o_head,
    output col_mask_t                    o_head_mask,
    output logic        [BODY_CNT_W-1:0] o_body_cnt,
    output logic        [  BODY_CNT_W:0] o_pending,
    input  logic        [BODY_PTR_W-1:0] i_peek,
    output queued_row_t                  o_peek
);

  localparam int unsigned QUEUE_ROWS = BODY_DEPTH + 1;
  localparam int unsigned TAB_LAT = 2;
  localparam int unsigned URGENT = 1;

  typedef logic [BODY_PTR_W-1:0] body_ptr_t;
  typedef logic [BODY_CNT_W-1:0] body_cnt_t;

  typedef struct packed {
    row_idx_t pos;
    iter_t    iter;
  } req_meta_t;

  function automatic body_ptr_t body_at(body_ptr_t base, body_ptr_t ofs);
    logic [BODY_PTR_W:0] sum;
    sum = (BODY_PTR_W + 1)'(base) + (BODY_PTR_W + 1)'(ofs);
    if (sum >= (BODY_PTR_W + 1)'(BODY_DEPTH)) sum = sum - (BODY_PTR_W + 1)'(BODY_DEPTH);
    return body_ptr_t'(sum);
  endfunction

  logic        [ TAB_LAT-1:0] pf_read_r;
  req_meta_t   [ TAB_LAT-1:0] pf_meta_r;
  logic                       pf_req;
  ctx_t                       plan_pick;
  row_idx_t                   pf_pos_r;
  iter_t                      pf_iter_r;
  logic                       pf_done_r;
  logic                       pf_arrive;
  logic        [BODY_CNT_W:0] pf_pending;

  queued_row_t                body_q       [BODY_DEPTH];
  body_ptr_t                  body_rd_r;
  body_ptr_t                  body_wr_r;
  body_cnt_t                  body_cnt_r;
  logic                       head_valid_r;
  queued_row_t                head_r;
  col_mask_t                  head_mask_r;
  logic                       head_load;
  queued_row_t                arrive_entry;

  always_comb begin
    pf_pending = (BODY_CNT_W + 1)'(body_cnt_r) + (BODY_CNT_W + 1)'(head_valid_r);
    for (int s = 0; s < TAB_LAT; s++) begin
      if (pf_read_r[s]) pf_pending = pf_pending + 1'b1;
    end
  end

  // Port arbitration, from registers only. The issue and the leave follow the core's go within the
  // cycle, so we neither count this cycle's issue as room nor hold the read at a leave. A read made
  // in a leave cycle is dropped, and a full queue reads one cycle after its issue.
  assign pf_req = i_active && !pf_done_r && !i_plan_first && pf_pending < (BODY_CNT_W + 1)'(QUEUE_ROWS);

  always_comb begin
    if (i_plan_first) plan_pick = i_act;
    else if (i_plan_req[URGENT]) plan_pick = ctx_t'(URGENT);
    else plan_pick = ctx_t'(0);
  end

  always_comb begin
    o_plan_gnt = '0;
    if (!pf_req) o_plan_gnt[plan_pick] = 1'b1;
  end

  assign o_tab_req  = pf_req || i_plan_req != '0;
  assign o_tab_slot = pf_req ? i_act_slot : i_plan_slot[plan_pick];
  assign o_tab_pos  = pf_req ? pf_pos_r : i_plan_req_pos[plan_pick];

  // Reads in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_read_r <= '0;
    end else begin
      pf_read_r[0] <= pf_req && !i_leave;
      for (int s = 1; s < TAB_LAT; s++) pf_read_r[s] <= pf_read_r[s-1] && !i_leave;
    end
  end

  always_ff @(posedge i_clk) begin
    pf_meta_r[0].pos  <= pf_pos_r;
    pf_meta_r[0].iter <= pf_iter_r;
    for (int s = 1; s < TAB_LAT; s++) begin
      pf_meta_r[s] <= pf_meta_r[s-1];
    end
  end

  assign pf_arrive = pf_read_r[TAB_LAT-1] && i_active && !i_leave;

  always_comb begin
    arrive_entry.row  = i_tab_row;
    arrive_entry.cols = i_tab_cols;
    arrive_entry.pos  = pf_meta_r[TAB_LAT-1].pos;
    arrive_entry.iter = pf_meta_r[TAB_LAT-1].iter;
    arrive_entry.slot = prow_t'(pf_meta_r[TAB_LAT-1].pos >> PIPE_W);
  end

  // Read position, from the chosen context's next row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_pos_r  <= '0;
      pf_iter_r <= '0;
      pf_done_r <= 1'b1;
    end else if (i_choose) begin
      pf_pos_r  <= i_choose_pos;
      pf_iter_r <= i_choose_iter;
      pf_done_r <= i_choose_done;
    end else if (pf_req) begin
      if (ROW_W'(pf_pos_r) == ROW_W'(i_act_m - 1'b1)) begin
        pf_pos_r  <= '0;
        pf_iter_r <= pf_iter_r + 1'b1;
        pf_done_r <= pf_iter_r == i_act_max_iter;
      end else begin
        pf_pos_r <= pf_pos_r + 1'b1;
      end
    end
  end

  // Queue
  assign head_load = (!head_valid_r || i_issue) && body_cnt_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_leave || !i_active) begin
      body_rd_r    <= '0;
      body_wr_r    <= '0;
      body_cnt_r   <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (pf_arrive) body_wr_r <= body_at(body_wr_r, body_ptr_t'(1));
      if (head_load) body_rd_r <= body_at(body_rd_r, body_ptr_t'(1));
      body_cnt_r <= body_cnt_r + body_cnt_t'(pf_arrive) - body_cnt_t'(head_load);
      if (head_load) head_valid_r <= 1'b1;
      else if (i_issue) head_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pf_arrive) body_q[body_wr_r] <= arrive_entry;
    if (head_load) begin
      head_r      <= body_q[body_rd_r];
      head_mask_r <= mask_of(body_q[body_rd_r].row.dc, body_q[body_rd_r].row.edges);
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head       = head_r;
  assign o_head_mask  = head_mask_r;
  assign o_body_cnt   = body_cnt_r;
  assign o_pending    = pf_pending;
  assign o_peek       = body_q[body_at(body_rd_r, i_peek)];

`ifndef SYNTHESIS
  // Queue bounds
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_cnt_r <= body_cnt_t'(BODY_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pf_arrive && !head_load |-> body_cnt_r < body_cnt_t'(BODY_DEPTH));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_plan_gnt));
`endif

`ifndef SYNTHESIS
  `define IRB_SCHED_FETCH_INVARIANTS
`elsif FORMAL
  `define IRB_SCHED_FETCH_INVARIANTS
`endif

`ifdef IRB_SCHED_FETCH_INVARIANTS
  // Queue pointers, room for every read in flight, and the head's mask is its row's
  h_fetch_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_pending <= (BODY_CNT_W + 1)'(QUEUE_ROWS));
  h_fetch_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_cnt_r <= body_cnt_t'(BODY_DEPTH));
  h_fetch_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(body_rd_r) < BODY_DEPTH && 32'(body_wr_r) < BODY_DEPTH);
  h_fetch_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_wr_r == body_at(
      body_rd_r, body_ptr_t'(body_cnt_r)
  ));
  h_fetch_head_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !head_valid_r || head_mask_r == mask_of(
      head_r.row.dc, head_r.row.edges
  ));
`endif
  `undef IRB_SCHED_FETCH_INVARIANTS

endmodule
