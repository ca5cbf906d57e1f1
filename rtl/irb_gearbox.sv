// Width converter from wide beats with a valid-unit count to groups of i_take_units units
module irb_gearbox #(
    parameter int unsigned UNIT_W = 8,
    parameter int unsigned IN_UNITS = 16,
    parameter int unsigned OUT_UNITS = 8,
    localparam int unsigned IN_CNT_W = $clog2(IN_UNITS + 1),
    localparam int unsigned OUT_CNT_W = $clog2(OUT_UNITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input  logic                       i_in_valid,
    output logic                       o_in_ready,
    input  logic [IN_UNITS*UNIT_W-1:0] i_in_data,
    input  logic [       IN_CNT_W-1:0] i_in_units,

    input  logic [       OUT_CNT_W-1:0] i_take_units,
    output logic                        o_out_valid,
    input  logic                        i_out_take,
    output logic [OUT_UNITS*UNIT_W-1:0] o_out_data
);

  // Room for a whole beat on top of anything below two groups
  localparam int unsigned BUF_UNITS = IN_UNITS + 2 * OUT_UNITS - 1;
  localparam int unsigned BUF_W = BUF_UNITS * UNIT_W;
  localparam int unsigned CNT_W = $clog2(BUF_UNITS + 1);

  typedef logic [BUF_W-1:0] buf_t;
  typedef logic [CNT_W-1:0] cnt_t;

  buf_t buf_r;
  buf_t buf_nxt;
  cnt_t count_r;
  cnt_t count_nxt;

  cnt_t take_units;
  cnt_t left;
  buf_t kept;
  buf_t kept_mask;
  buf_t in_mask;
  buf_t incoming;
  logic take;
  logic load;

  assign take_units = cnt_t'(i_take_units);
  assign o_out_valid = count_r >= take_units;
  assign o_out_data = buf_r[OUT_UNITS*UNIT_W-1:0];
  assign o_in_ready = count_r < 2 * take_units;

  assign take = i_out_take && o_out_valid;
  assign load = i_in_valid && o_in_ready;

  // Shift out, then append the new beat behind what is left
  always_comb begin
    left = take ? count_r - take_units : count_r;
    kept = take ? buf_r >> (take_units * UNIT_W) : buf_r;
    kept_mask = '0;
    in_mask = '0;
    for (int u = 0; u < BUF_UNITS; u++) begin
      if (cnt_t'(u) < left) kept_mask[u*UNIT_W+:UNIT_W] = '1;
    end
    for (int u = 0; u < IN_UNITS; u++) begin
      if (IN_CNT_W'(u) < i_in_units) in_mask[u*UNIT_W+:UNIT_W] = '1;
    end
    incoming  = (buf_t'(i_in_data) & in_mask) << (left * UNIT_W);

    buf_nxt   = kept & kept_mask;
    count_nxt = left;
    if (load) begin
      buf_nxt |= incoming;
      count_nxt = left + cnt_t'(i_in_units);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) count_r <= '0;
    else count_r <= count_nxt;
  end

  always_ff @(posedge i_clk) begin
    buf_r <= buf_nxt;
  end

`ifndef SYNTHESIS
  a_take_units_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_take |-> i_take_units != '0 && 32'(i_take_units) <= OUT_UNITS);

  a_in_units_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid |-> 32'(i_in_units) <= IN_UNITS);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_nxt) <= BUF_UNITS);
`endif

endmodule
