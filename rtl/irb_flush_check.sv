// Checks that a stage is quiet around a flush: no input in the two cycles after it, and no output
// of a flushed row, which means none before a row entering three cycles after the flush could leave
module irb_flush_check #(
    parameter string       UNIT    = "irb",
    parameter int unsigned LAT_MIN = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_in_valid,
    input logic i_out_valid
);

  localparam int unsigned AGE_MAX = LAT_MIN + 2;
  localparam int unsigned AGE_W = $clog2(AGE_MAX + 1);

  logic [AGE_W-1:0] age_r;

  // Cycles since the last flush, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= AGE_W'(AGE_MAX);
    end else if (i_flush) begin
      age_r <= '0;
    end else if (age_r != AGE_W'(AGE_MAX)) begin
      age_r <= age_r + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_flush_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_valid |-> age_r >= AGE_W'(2))
  else $error("%s: input within two cycles of a flush", UNIT);

  a_flush_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_valid |-> age_r == AGE_W'(AGE_MAX))
  else $error("%s: output of a flushed row", UNIT);
`endif

endmodule
