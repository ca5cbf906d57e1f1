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

  logic [COUNT_W:0] count_sum;
  logic [COUNT_W:0] count_left;
  logic [COUNT_W-1:0] count_nxt;
  logic [AGE_W-1:0] age_nxt;
  logic irq_nxt;

  // Unacknowledged records, saturating at the field width
  always_comb begin
    count_sum  = {1'b0, count_r} + (COUNT_W + 1)'(i_record);
    count_left = count_sum;
    if (i_ack) begin
      count_left = ({1'b0, i_ack_count} > count_sum) ? '0 : count_sum - (COUNT_W + 1)'(i_ack_count);
    end
    count_nxt = count_left[COUNT_W] ? '1 : count_left[COUNT_W-1:0];
  end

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
