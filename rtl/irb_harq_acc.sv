// Per-column sample sums and receive counts of the job being de-rate-matched
// The buffer sits in flip-flops with a combinational read, so an operation reads, adds and writes
// its column in one cycle and the next one already sees the result. Repeats of a column back to
// back therefore need no forwarding, at any circular-buffer length.
module irb_harq_acc
  import irb_pkg::*;
#(
    localparam int unsigned REC_W = SYM_W * SUM_W + COUNT_W
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input field_e i_field,

    input logic                           i_op_valid,
    input logic                           i_op_add,
    input logic                           i_op_write,
    input col_t                           i_op_col,
    input logic [REC_W-1:0]               i_op_rec,
    input logic [SYM_W-1:0][SAMPLE_W-1:0] i_op_samples,

    output logic             o_valid,
    output col_t             o_col,
    output logic [REC_W-1:0] o_rec
);

  localparam int signed SUM_MIN = -(2 ** (SUM_W - 1));
  localparam int signed SUM_MAX = 2 ** (SUM_W - 1) - 1;

  typedef struct packed {
    sum_t [SYM_W-1:0] sums;
    count_t count;
  } rec_t;

  typedef logic signed [SUM_W:0] wide_sum_t;

  rec_t old_rec;
  rec_t new_rec;
  rec_t out_rec_r;
  logic out_valid_r;
  col_t out_col_r;
  logic write;
  int unsigned mbits;

  assign mbits = mbits_of(i_field);

  // Saturating add, m sums and the count
  wide_sum_t total[SYM_W];

  always_comb begin
    for (int i = 0; i < SYM_W; i++) begin
      total[i] = wide_sum_t'($signed(old_rec.sums[i])) + wide_sum_t'($signed(i_op_samples[i]));
    end
  end

  always_comb begin
    new_rec = old_rec;
    if (i_op_write) begin
      new_rec = rec_t'(i_op_rec);
    end else if (i_op_add) begin
      for (int i = 0; i < SYM_W; i++) begin
        if (i < mbits) begin
          if (total[i] > wide_sum_t'(SUM_MAX)) new_rec.sums[i] = sum_t'(SUM_MAX);
          else if (total[i] < wide_sum_t'(SUM_MIN)) new_rec.sums[i] = sum_t'(SUM_MIN);
          else new_rec.sums[i] = sum_t'(total[i]);
        end
      end
      if (old_rec.count != count_t'(COUNT_MAX)) new_rec.count = old_rec.count + 1'b1;
    end
  end

  // No writes in reset, whose first edge still sees the power-up state
  assign write = i_rst_n && i_op_valid && (i_op_add || i_op_write);

  irb_ram_ff #(
      .DEPTH(N_MAX),
      .WIDTH(REC_W)
  ) u_sums (
      .i_clk    (i_clk),
      .i_wr_en  (write),
      .i_wr_addr(i_op_col),
      .i_wr_data(new_rec),
      .i_rd_addr(i_op_col),
      .o_rd_data(old_rec)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= i_op_valid;
  end

  always_ff @(posedge i_clk) begin
    out_col_r <= i_op_col;
    out_rec_r <= new_rec;
  end

  assign o_valid = out_valid_r;
  assign o_col   = out_col_r;
  assign o_rec   = out_rec_r;

`ifndef SYNTHESIS
  a_op_col_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> 32'(i_op_col) < N_MAX);

  a_add_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !(i_op_add && i_op_write));
`endif

endmodule
