// Iteration planner of the scheduler
// We run the issue rule in virtual time, one iteration ahead of the issuer, on our own copy of the
// column state: the planned write-back cycle of every column and the next free cycle of every
// pipeline. A row takes three cycles (read, lane maximum, final maximum), and its updates land in
// the cycle the next row reads, so that one row is forwarded around the arrays.
module irb_planner
  import irb_pkg::*;
#(
    parameter int unsigned VT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input logic            i_start,
    input logic            i_clear,
    input logic  [ROW_W:0] i_m,
    input lrow_t           i_l_row,
    input lrow_t           i_t_row,
    input pipe_t           i_offset,
    input iter_t           i_max_iter,
    input iter_t           i_allow_iter,

    // Table reads
    output logic     o_req,
    output row_idx_t o_req_pos,
    input  logic     i_gnt,
    input  logic     i_row_valid,
    input  row_t     i_row,

    // Plans
    output logic             o_plan_valid,
    output iter_t            o_plan_iter,
    output logic  [VT_W-1:0] o_plan_start,
    output logic  [VT_W-1:0] o_plan_last_wb
);

  localparam int unsigned TAB_LAT = 2;
  localparam int unsigned HALF_LANES = DC_MAX / 2;

  typedef logic [VT_W-1:0] vt_t;

  typedef struct packed {
    logic valid;
    vt_t  cycle;
  } vt_opt_t;

  function automatic vt_opt_t vt_max(vt_opt_t a, vt_opt_t b);
    if (!a.valid) return b;
    if (!b.valid) return a;
    return ($signed(a.cycle - b.cycle) >= 0) ? a : b;
  endfunction

  // Request side
  logic                                   active_r;
  row_idx_t                               req_pos_r;
  iter_t                                  req_iter_r;
  logic     [TAB_LAT-1:0]                 req_gap_r;
  logic                                   req_ok;
  logic                                   req_fire;

  // Stages
  logic                                   rd_valid_r;
  row_t                                   rd_row_r;
  row_idx_t                               rd_pos_r;
  iter_t                                  rd_iter_r;
  pipe_t                                  rd_pipe_r;

  logic                                   mx_valid_r;
  vt_opt_t  [        1:0]                 mx_half_r;
  vt_opt_t                                mx_pipe_r;
  vt_opt_t                                mx_base_r;
  row_t                                   mx_row_r;
  row_idx_t                               mx_pos_r;
  iter_t                                  mx_iter_r;
  pipe_t                                  mx_pipe_idx_r;

  logic                                   fin_valid_r;
  vt_opt_t                                fin_lanes_r;
  vt_opt_t                                fin_rest_r;
  row_t                                   fin_row_r;
  row_idx_t                               fin_pos_r;
  iter_t                                  fin_iter_r;
  pipe_t                                  fin_pipe_idx_r;

  logic                                   wr_valid_r;
  vt_t                                    wr_time_r;
  row_t                                   wr_row_r;
  row_idx_t                               wr_pos_r;
  iter_t                                  wr_iter_r;
  pipe_t                                  wr_pipe_r;

  // Column and pipeline state
  vt_t      [ DC_MAX-1:0][BANK_DEPTH-1:0] col_wb_r;
  logic     [ DC_MAX-1:0][BANK_DEPTH-1:0] col_written_r;
  vt_t      [  PIPES-1:0]                 pipe_free_r;
  logic     [  PIPES-1:0]                 pipe_used_r;
  vt_t                                    last_time_r;
  logic                                   last_valid_r;
  vt_t                                    iter_start_r;

  // Requests: one row every TAB_LAT + 1 cycles, so a row reaches the read stage
  // in the cycle its predecessor writes the arrays at the earliest
  assign req_ok = active_r && req_gap_r == '0 && req_iter_r <= i_allow_iter &&
      req_iter_r <= i_max_iter && req_iter_r != '0;
  assign o_req = req_ok;
  assign o_req_pos = req_pos_r;
  assign req_fire = req_ok && i_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      active_r   <= 1'b0;
      req_pos_r  <= '0;
      req_iter_r <= '0;
      req_gap_r  <= '0;
    end else if (i_start) begin
      active_r   <= 1'b1;
      req_pos_r  <= '0;
      req_iter_r <= iter_t'(1);
      req_gap_r  <= '0;
    end else begin
      req_gap_r <= {req_gap_r[TAB_LAT-2:0], req_fire};
      if (req_fire) begin
        if (ROW_W'(req_pos_r) == ROW_W'(i_m - 1'b1)) begin
          req_pos_r  <= '0;
          req_iter_r <= req_iter_r + 1'b1;
        end else begin
          req_pos_r <= req_pos_r + 1'b1;
        end
      end
    end
  end

  // Read stage register
  row_idx_t ret_pos_r[TAB_LAT];
  iter_t    ret_iter_r[TAB_LAT];

  always_ff @(posedge i_clk) begin
    if (req_fire) begin
      ret_pos_r[0]  <= req_pos_r;
      ret_iter_r[0] <= req_iter_r;
    end
    for (int s = 1; s < TAB_LAT; s++) begin
      ret_pos_r[s]  <= ret_pos_r[s-1];
      ret_iter_r[s] <= ret_iter_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) rd_valid_r <= 1'b0;
    else rd_valid_r <= i_row_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      rd_row_r <= i_row;
      rd_pos_r <= ret_pos_r[TAB_LAT-1];
      rd_iter_r <= ret_iter_r[TAB_LAT-1];
      rd_pipe_r <= pipe_t'((PIPE_W + 1)'(ret_pos_r[TAB_LAT-1][PIPE_W-1:0]) + (PIPE_W + 1)'(i_offset));
    end
  end

  // Read stage: lane times with forwarding from the row being written
  vt_t wr_plus_l;
  vt_t wr_plus_t;
  vt_t last_time;
  logic last_valid;
  vt_opt_t [DC_MAX-1:0] lane_time;
  vt_opt_t pipe_time;
  vt_opt_t base_time;
  vt_opt_t [1:0] half_max;

  assign wr_plus_l  = wr_time_r + vt_t'(i_l_row);
  assign wr_plus_t  = wr_time_r + vt_t'(i_t_row);
  assign last_time  = wr_valid_r ? wr_time_r : last_time_r;
  assign last_valid = wr_valid_r || last_valid_r;

  always_comb begin
    for (int l = 0; l < DC_MAX; l++) begin
      logic  shared;
      bank_t bank;
      addr_t addr;
      bank   = rd_row_r.edges[l].bank;
      addr   = rd_row_r.edges[l].addr;
      shared = 1'b0;
      for (int w = 0; w < DC_MAX; w++) begin
        if (dc_t'(w) < wr_row_r.dc && wr_row_r.edges[w].bank == bank &&
            wr_row_r.edges[w].addr == addr) begin
          shared = 1'b1;
        end
      end
      lane_time[l].valid = 1'b0;
      lane_time[l].cycle = col_wb_r[bank][addr];
      if (dc_t'(l) < rd_row_r.dc) begin
        if (wr_valid_r && shared) begin
          lane_time[l].valid = 1'b1;
          lane_time[l].cycle = wr_plus_l;
        end else begin
          lane_time[l].valid = col_written_r[bank][addr];
        end
      end
    end

    if (wr_valid_r && wr_pipe_r == rd_pipe_r) begin
      pipe_time.valid = 1'b1;
      pipe_time.cycle = wr_plus_t;
    end else begin
      pipe_time.valid = pipe_used_r[rd_pipe_r];
      pipe_time.cycle = pipe_free_r[rd_pipe_r];
    end

    base_time.valid = 1'b1;
    base_time.cycle = last_valid ? last_time + 1'b1 : '0;

    for (int h = 0; h < 2; h++) begin
      half_max[h] = '0;
      for (int l = 0; l < HALF_LANES; l++) begin
        half_max[h] = vt_max(half_max[h], lane_time[h*HALF_LANES+l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) mx_valid_r <= 1'b0;
    else mx_valid_r <= rd_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      mx_half_r     <= half_max;
      mx_pipe_r     <= pipe_time;
      mx_base_r     <= base_time;
      mx_row_r      <= rd_row_r;
      mx_pos_r      <= rd_pos_r;
      mx_iter_r     <= rd_iter_r;
      mx_pipe_idx_r <= rd_pipe_r;
    end
  end

  // Lane maximum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) fin_valid_r <= 1'b0;
    else fin_valid_r <= mx_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (mx_valid_r) begin
      fin_lanes_r    <= vt_max(mx_half_r[0], mx_half_r[1]);
      fin_rest_r     <= vt_max(mx_pipe_r, mx_base_r);
      fin_row_r      <= mx_row_r;
      fin_pos_r      <= mx_pos_r;
      fin_iter_r     <= mx_iter_r;
      fin_pipe_idx_r <= mx_pipe_idx_r;
    end
  end

  // Final maximum: the row's issue cycle
  vt_opt_t issue_time;

  assign issue_time = vt_max(fin_lanes_r, fin_rest_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) wr_valid_r <= 1'b0;
    else wr_valid_r <= fin_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (fin_valid_r) begin
      wr_time_r <= issue_time.cycle;
      wr_row_r  <= fin_row_r;
      wr_pos_r  <= fin_pos_r;
      wr_iter_r <= fin_iter_r;
      wr_pipe_r <= fin_pipe_idx_r;
    end
  end

  // Array writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      col_written_r <= '0;
      pipe_used_r   <= '0;
      last_valid_r  <= 1'b0;
    end else if (wr_valid_r) begin
      for (int l = 0; l < DC_MAX; l++) begin
        if (dc_t'(l) < wr_row_r.dc) begin
          col_written_r[wr_row_r.edges[l].bank][wr_row_r.edges[l].addr] <= 1'b1;
        end
      end
      pipe_used_r[wr_pipe_r] <= 1'b1;
      last_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_valid_r) begin
      for (int l = 0; l < DC_MAX; l++) begin
        if (dc_t'(l) < wr_row_r.dc) begin
          col_wb_r[wr_row_r.edges[l].bank][wr_row_r.edges[l].addr] <= wr_plus_l;
        end
      end
      pipe_free_r[wr_pipe_r] <= wr_plus_t;
      last_time_r <= wr_time_r;
      if (wr_pos_r == '0) iter_start_r <= wr_time_r;
    end
  end

  // Plan of an iteration, complete at its last row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_plan_valid <= 1'b0;
    end else begin
      o_plan_valid <= wr_valid_r && ROW_W'(wr_pos_r) == ROW_W'(i_m - 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_valid_r && ROW_W'(wr_pos_r) == ROW_W'(i_m - 1'b1)) begin
      o_plan_iter    <= wr_iter_r;
      o_plan_start   <= (wr_pos_r == '0) ? wr_time_r : iter_start_r;
      o_plan_last_wb <= wr_plus_l;
    end
  end

  logic unused_row_index;
  assign unused_row_index = ^wr_row_r.row;

`ifndef SYNTHESIS
  // One row in the stages at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {rd_valid_r, mx_valid_r, fin_valid_r}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_valid |-> !rd_valid_r && !mx_valid_r);

  // A plan always has a first-row time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fin_valid_r |-> issue_time.valid);

  // Every iteration ends at least one L_row after it starts
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_plan_valid |-> $signed(
      o_plan_last_wb - o_plan_start
  ) >= $signed(
      VT_W'(i_l_row)
  ));
`endif

endmodule
