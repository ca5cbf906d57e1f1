// Final syndrome pass over every row of a finished job
// We request the job's rows from the code table in order and take the stored decisions of each
// response's columns. The products with h come GF_LAT cycles later, and every row whose sum is not
// zero adds one to the weight. The pass ends when the last response has been summed.
module irb_dec_pass
  import irb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pass start
    input  logic             i_start_valid,
    output logic             o_idle,
    input  slot_t            i_start_slot,
    input  field_e           i_start_field,
    input  logic   [ROW_W:0] i_start_m,

    // Decisions of the job under pass, by column
    input sym_t [N_MAX-1:0] i_dec,

    // Code table rows
    output logic                  o_tab_req,
    input  logic                  i_tab_ack,
    output slot_t                 o_tab_slot,
    output row_idx_t              o_tab_pos,
    input  logic                  i_tab_rvalid,
    input  row_t                  i_tab_row,
    input  col_t     [DC_MAX-1:0] i_tab_cols,

    // Result
    output logic           o_done_valid,
    output logic [ROW_W:0] o_done_weight
);

  localparam int unsigned GF_LAT = 2;

  typedef logic [ROW_W:0] rows_t;

  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_RUN,
    PASS_DRAIN
  } pass_state_e;

  pass_state_e              state_r;
  slot_t                    slot_r;
  field_e                   field_r;
  rows_t                    m_r;
  row_idx_t                 req_pos_r;
  rows_t                    resp_r;
  rows_t                    weight_r;
  logic        [GF_LAT-1:0] pipe_r;
  dc_t         [GF_LAT-1:0] dc_r;
  sym_t        [DC_MAX-1:0] dec;
  sym_t        [DC_MAX-1:0] prod;
  sym_t                     syndrome;
  logic                     resp;
  logic                     done;

  // Row products
  always_comb begin
    for (int l = 0; l < DC_MAX; l++) begin
      dec[l] = i_dec[i_tab_cols[l]];
    end
  end

  for (genvar l = 0; l < DC_MAX; l++) begin : g_mul
    irb_gf_mul u_mul (
        .i_clk  (i_clk),
        .i_field(field_r),
        .i_a    (i_tab_row.edges[l].h),
        .i_b    (dec[l]),
        .o_p    (prod[l])
    );
  end

  always_comb begin
    syndrome = '0;
    for (int l = 0; l < DC_MAX; l++) begin
      if (dc_t'(l) < dc_r[GF_LAT-1]) syndrome ^= prod[l];
    end
  end

  always_ff @(posedge i_clk) begin
    dc_r[0] <= i_tab_row.dc;
    for (int s = 1; s < GF_LAT; s++) dc_r[s] <= dc_r[s-1];
  end

  // Requests and weight
  assign resp = i_tab_rvalid && state_r != PASS_IDLE;
  assign done = state_r == PASS_DRAIN && resp_r == m_r && pipe_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= PASS_IDLE;
      req_pos_r <= '0;
      resp_r    <= '0;
      weight_r  <= '0;
      pipe_r    <= '0;
    end else begin
      pipe_r <= {pipe_r[GF_LAT-2:0], resp};
      if (resp) resp_r <= resp_r + 1'b1;
      if (pipe_r[GF_LAT-1] && syndrome != '0) weight_r <= weight_r + 1'b1;
      case (state_r)
        PASS_IDLE: begin
          if (i_start_valid) begin
            state_r   <= PASS_RUN;
            req_pos_r <= '0;
            resp_r    <= '0;
            weight_r  <= '0;
          end
        end
        PASS_RUN: begin
          if (i_tab_ack) begin
            req_pos_r <= req_pos_r + 1'b1;
            if (rows_t'(req_pos_r) == m_r - 1'b1) state_r <= PASS_DRAIN;
          end
        end
        PASS_DRAIN: if (done) state_r <= PASS_IDLE;
        default: state_r <= PASS_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == PASS_IDLE && i_start_valid) begin
      slot_r  <= i_start_slot;
      field_r <= i_start_field;
      m_r     <= i_start_m;
    end
  end

  assign o_idle        = state_r == PASS_IDLE;
  assign o_tab_req     = state_r == PASS_RUN;
  assign o_tab_slot    = slot_r;
  assign o_tab_pos     = req_pos_r;
  assign o_done_valid  = done;
  assign o_done_weight = weight_r;

  // The natural row index is the scheduler's business
  logic unused_row;
  assign unused_row = ^i_tab_row.row;

`ifndef SYNTHESIS
  // Starts only when idle, and responses only for requests
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> o_idle);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tab_rvalid |-> !o_idle);

  // A job has at least one row, and no more responses than rows
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> i_start_m != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp |-> resp_r < m_r);

  // The request is held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tab_req && !i_tab_ack |=> o_tab_req && $stable(
      o_tab_pos
  ));
`endif

endmodule
