// Small flip-flop FIFO with a registered count, read data shown at the head
module irb_dma_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count
);

  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // No write while in reset, because the pointers hold no value until the first reset edge
  irb_ram_ff #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_mem (
      .i_clk    (i_clk),
      .i_wr_en  (i_push && i_rst_n),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(o_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) wr_ptr_r <= next_ptr(wr_ptr_r);
      if (i_pop) rd_ptr_r <= next_ptr(rd_ptr_r);
      if (i_push && !i_pop) count_r <= count_r + 1'b1;
      else if (!i_push && i_pop) count_r <= count_r - 1'b1;
    end
  end

  assign o_empty = (count_r == '0);
  assign o_full  = (32'(count_r) == DEPTH);
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
`endif

endmodule
