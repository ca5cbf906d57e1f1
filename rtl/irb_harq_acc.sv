// Per-column sample sums, receive counts and sample-buffer places of the job being de-rate-matched
// The records sit in flip-flop banks with a combinational read, interleaved by the column's low bits,
// so up to SMP_LANES columns in distinct banks read, add and write in one cycle and the next operation
// already sees the result. Repeats of a column back to back therefore need no forwarding. A column's
// place (bank and address in the core's sample buffer) is written with its starting record and kept.
module irb_harq_acc
  import irb_pkg::*;
#(
    parameter  int unsigned ACC_BANK_W = 2,
    localparam int unsigned REC_W      = SYM_W * SUM_W + COUNT_W
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input field_e i_field,

    // Operation: add samples, write a starting record (lane 0) or read (lane 0)
    input logic                                          i_op_valid,
    input logic                                          i_op_add,
    input logic                                          i_op_write,
    input logic [SMP_LANES-1:0]                          i_op_lanes,
    input col_t [SMP_LANES-1:0]                          i_op_col,
    input logic [    REC_W-1:0]                          i_op_rec,
    input bank_t                                         i_op_bank,
    input addr_t                                         i_op_addr,
    input logic [SMP_LANES-1:0][SYM_W-1:0][SAMPLE_W-1:0] i_op_samples,

    output logic                              o_valid,
    output logic  [SMP_LANES-1:0]             o_lanes,
    output col_t  [SMP_LANES-1:0]             o_col,
    output logic  [SMP_LANES-1:0][REC_W-1:0]  o_rec,
    output bank_t [SMP_LANES-1:0]             o_bank,
    output addr_t [SMP_LANES-1:0]             o_addr
);

  localparam int unsigned ACC_BANKS = 2 ** ACC_BANK_W;
  localparam int unsigned ACC_DEPTH = N_MAX / ACC_BANKS;
  localparam int unsigned ACC_AW = $clog2(ACC_DEPTH);
  localparam int signed SUM_MIN = -(2 ** (SUM_W - 1));
  localparam int signed SUM_MAX = 2 ** (SUM_W - 1) - 1;

  typedef struct packed {
    sum_t [SYM_W-1:0] sums;
    count_t count;
  } rec_t;

  typedef struct packed {
    rec_t  rec;
    bank_t bank;
    addr_t addr;
  } acc_entry_t;

  typedef logic signed [SUM_W:0] wide_sum_t;
  typedef logic [ACC_BANK_W-1:0] acc_bank_t;
  typedef logic [ACC_AW-1:0] acc_addr_t;

  // Bank and address of each lane's column
  acc_bank_t  [SMP_LANES-1:0] lane_bank;
  acc_addr_t  [SMP_LANES-1:0] lane_addr;

  always_comb begin
    for (int l = 0; l < SMP_LANES; l++) begin
      {lane_addr[l], lane_bank[l]} = i_op_col[l];
    end
  end

  acc_entry_t [ACC_BANKS-1:0] bank_rd_data;
  acc_entry_t [ACC_BANKS-1:0] bank_wr_data;
  acc_addr_t  [ACC_BANKS-1:0] bank_addr;
  logic       [ACC_BANKS-1:0] bank_wr_en;
  acc_entry_t [SMP_LANES-1:0] old_entry;
  acc_entry_t [SMP_LANES-1:0] new_entry;
  int unsigned                mbits;

  assign mbits = mbits_of(i_field);

  // Saturating add per lane, m sums and the count
  wide_sum_t [SMP_LANES-1:0][SYM_W-1:0] total;

  always_comb begin
    for (int l = 0; l < SMP_LANES; l++) begin
      old_entry[l] = bank_rd_data[lane_bank[l]];
      for (int i = 0; i < SYM_W; i++) begin
        total[l][i] = wide_sum_t'($signed(old_entry[l].rec.sums[i])) +
            wide_sum_t'($signed(i_op_samples[l][i]));
      end
    end
  end

  always_comb begin
    for (int l = 0; l < SMP_LANES; l++) begin
      new_entry[l] = old_entry[l];
      if (i_op_write) begin
        new_entry[l].rec  = rec_t'(i_op_rec);
        new_entry[l].bank = i_op_bank;
        new_entry[l].addr = i_op_addr;
      end else if (i_op_add) begin
        for (int i = 0; i < SYM_W; i++) begin
          if (i < mbits) begin
            if (total[l][i] > wide_sum_t'(SUM_MAX)) new_entry[l].rec.sums[i] = sum_t'(SUM_MAX);
            else if (total[l][i] < wide_sum_t'(SUM_MIN)) new_entry[l].rec.sums[i] = sum_t'(SUM_MIN);
            else new_entry[l].rec.sums[i] = sum_t'(total[l][i]);
          end
        end
        if (old_entry[l].rec.count != count_t'(COUNT_MAX)) begin
          new_entry[l].rec.count = old_entry[l].rec.count + 1'b1;
        end
      end
    end
  end

  // Lane to bank. The lanes of one operation name distinct banks.
  always_comb begin
    bank_wr_en   = '0;
    bank_wr_data = '0;
    bank_addr    = '0;
    for (int l = 0; l < SMP_LANES; l++) begin
      if (i_op_lanes[l]) begin
        bank_addr[lane_bank[l]] = lane_addr[l];
        bank_wr_data[lane_bank[l]] = new_entry[l];
        // No writes in reset, whose first edge still sees the power-up state
        if (i_rst_n && i_op_valid && (i_op_add || i_op_write)) bank_wr_en[lane_bank[l]] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < ACC_BANKS; b++) begin : g_bank
    irb_ram_ff #(
        .DEPTH(ACC_DEPTH),
        .WIDTH($bits(acc_entry_t))
    ) u_bank (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_en[b]),
        .i_wr_addr(bank_addr[b]),
        .i_wr_data(bank_wr_data[b]),
        .i_rd_addr(bank_addr[b]),
        .o_rd_data(bank_rd_data[b])
    );
  end

  // Results
  logic                                   out_valid_r;
  logic       [SMP_LANES-1:0]             out_lanes_r;
  col_t       [SMP_LANES-1:0]             out_col_r;
  acc_entry_t [SMP_LANES-1:0]             out_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_lanes_r <= '0;
    end else begin
      out_valid_r <= i_op_valid;
      out_lanes_r <= i_op_valid ? i_op_lanes : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    out_col_r   <= i_op_col;
    out_entry_r <= new_entry;
  end

  assign o_valid = out_valid_r;
  assign o_lanes = out_lanes_r;
  assign o_col   = out_col_r;

  always_comb begin
    for (int l = 0; l < SMP_LANES; l++) begin
      o_rec[l]  = out_entry_r[l].rec;
      o_bank[l] = out_entry_r[l].bank;
      o_addr[l] = out_entry_r[l].addr;
    end
  end

`ifndef SYNTHESIS
  a_op_col_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_valid |-> i_op_lanes[0] && 32'(i_op_col[0]) < N_MAX);

  a_add_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !(i_op_add && i_op_write));

  a_one_lane_unless_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_valid && !i_op_add |-> i_op_lanes == SMP_LANES'(1));

  // Lanes are filled from lane 0 and name distinct banks
  for (genvar l = 1; l < SMP_LANES; l++) begin : g_lane_check
    a_lanes_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_op_valid && i_op_lanes[l] |-> i_op_lanes[l-1] && 32'(i_op_col[l]) < N_MAX);

    for (genvar e = 0; e < l; e++) begin : g_pair
      a_distinct_banks :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_op_valid && i_op_lanes[l] |-> lane_bank[l] != lane_bank[e]);
    end
  end
`endif

endmodule
