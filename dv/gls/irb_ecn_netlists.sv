// irb_ecn at gate level, choosing the netlist synthesized at the instance's parameters
module irb_ecn
  import irb_pkg::*;
#(
    parameter int unsigned BANKS = 2,
    parameter bit SCALED = 1'b0,
    localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_start,
    input  field_e                  i_field,
    input  logic   [BANK_SEL_W-1:0] i_bank,
    input  scale_t                  i_scale,
    input  list_t                   i_a,
    input  val_t                    i_a_bound,
    input  list_t                   i_b,
    input  val_t                    i_b_bound,
    output list_t  [     BANKS-1:0] o_list,
    output val_t   [     BANKS-1:0] o_bound,
    output logic                    o_ent_valid,
    output len_t                    o_ent_idx,
    output entry_t                  o_ent,
    output logic                    o_done,
    output logic   [BANK_SEL_W-1:0] o_done_bank
);

  if (BANKS == 3 && !SCALED) begin : g_plain
    irb_ecn_banks3 u_netlist (.*);
  end else if (BANKS == 3 && SCALED) begin : g_scaled
    irb_ecn_banks3_scaled u_netlist (.*);
  end else begin : g_missing
    $fatal(1, "no irb_ecn netlist is synthesized for BANKS %0d", BANKS);
  end

endmodule
