// The library's only flip-flop in our netlists, for Verilator runs of the top
//
// With the library's UDP model (altos_dff), irb_prep's netlist inside the RTL top failed the first-fetch
// check of irb_pipe, and with this model it passes, so we take Verilator 5.052's evaluation of that
// sequential UDP to differ from its edge-triggered table. The function is the library's: Q takes D at
// the rising edge of CLK. Icarus runs of make gls keep the library's model.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
