// Checks that a stage's inputs come at least one T_row of the previous input's field apart
module irb_trow_check
  import irb_pkg::*;
#(
    parameter string UNIT = "irb"
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input logic   i_valid,
    input field_e i_field
);

  localparam int unsigned GAP_W = $clog2(NM_MAX + 2);

  logic [GAP_W-1:0] gap_r;

  // Cycles still to wait
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else if (i_valid) begin
      gap_r <= GAP_W'(t_row_of(i_field) - 1);
    end else if (gap_r != '0) begin
      gap_r <= gap_r - 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> gap_r == '0)
  else $error("%s: inputs closer than T_row", UNIT);
`endif

endmodule
