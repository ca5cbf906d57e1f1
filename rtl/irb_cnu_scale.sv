// Check-node output scaling v' = VMAX - (((VMAX - v) * s) >> 5), two register stages
module irb_cnu_scale
  import irb_pkg::*;
(
    input  logic   i_clk,
    input  field_e i_field,
    input  scale_t i_scale,
    input  val_t   i_val,
    output val_t   o_val
);

  localparam int unsigned PRODUCT_W = VAL_W + SCALE_W;

  typedef logic [PRODUCT_W-1:0] product_t;

  val_t     vmax;
  val_t     distance;
  val_t     vmax_r;
  product_t product_r;

  assign vmax = val_t'(vmax_of(i_field));
  assign distance = vmax - i_val;

  // Distance from the top times s
  always_ff @(posedge i_clk) begin
    product_r <= product_t'(distance) * product_t'(i_scale);
    vmax_r    <= vmax;
  end

  // Back from the top
  always_ff @(posedge i_clk) begin
    o_val <= vmax_r - val_t'(product_r >> SCALE_FRAC);
  end

endmodule
