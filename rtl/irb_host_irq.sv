// Coalesced completion interrupt
module irb_host_irq (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_record,
    input logic        i_ack,
    input logic [15:0] i_ack_count,
    input logic [15:0] i_thresh,
    input logic [31:0] i_timer,
    input logic        i_fatal,

    output logic [15:0] o_count,
    output logic        o_irq
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned AGE_W = 32;

  logic [COUNT_W-1:0] count_r;
  logic [AGE_W-1:0] age_r;
  logic irq_r;

  logic [COUNT_W-1:0] count_kept;
  logic [COUNT_W-1:0] count_added;
  logic [COUNT_W-1:0] count_nxt;
  logic [AGE_W-1:0] age_nxt;
  logic irq_nxt;

  // Unacknowledged records, saturating at the field width
  function automatic logic [COUNT_W-1:0] count_after(logic [COUNT_W:0] sum, logic ack,
                                                     logic [COUNT_W-1:0] taken);
    logic [COUNT_W:0] left;
    left = sum;
    if (ack) left = ({1'b0, taken} > sum) ? '0 : sum - (COUNT_W + 1)'(taken);
    return left[COUNT_W] ? '1 : left[COUNT_W-1:0];
  endfunction

  // The record comes late from the completion write's B response, so both outcomes are formed ahead of it
  assign count_kept  = count_after({1'b0, count_r}, i_ack, i_ack_count);
  assign count_added = count_after({1'b0, count_r} + 1'b1, i_ack, i_ack_count);
  assign count_nxt   = i_record ? count_added : count_kept;

  // Age of the oldest unacknowledged record
  always_comb begin
    if (i_ack || (count_r == '0)) begin
      age_nxt = '0;
    end else if (age_r != '1) begin
      age_nxt = age_r + 1'b1;
    end else begin
      age_nxt = age_r;
    end
  end

  assign irq_nxt = i_fatal || ((i_thresh != '0) && (count_r >= i_thresh)) ||
      ((i_timer != '0) && (age_r >= i_timer));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      age_r   <= '0;
      irq_r   <= 1'b0;
    end else begin
      count_r <= count_nxt;
      age_r   <= age_nxt;
      irq_r   <= irq_nxt;
    end
  end

  assign o_count = count_r;
  assign o_irq   = irq_r;

`ifndef SYNTHESIS
  a_age_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r == '0) |=> (age_r == '0));

  a_fatal_raises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fatal |=> o_irq);
`endif

endmodule
