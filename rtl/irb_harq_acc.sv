// Per-column sample sums, receive counts and sample-buffer places of the job being de-rate-matched
// The records sit in banked two-port RAMs, interleaved by the column's low bits, so the up to SMP_LANES
// columns of one operation read, add and write in distinct banks. A read takes two cycles, so the sum is
// formed two cycles after the operation and written back in that cycle, and a column that came up again
// one or two operations earlier takes its record from the last two writes of its bank instead of the RAM.
module irb_harq_acc
  import irb_pkg::*;
#(
    parameter  int unsigned ACC_BANK_W = 2,
    localparam int unsigned REC_W      = SYM_W * SUM_W + COUNT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input field_e i_field,
    input mod_e i_mod,
    input logic [DIM_W-1:0] i_dims,

    // Operation: add samples, write a starting record (lane 0) or read (lane 0)
    input logic                                           i_op_valid,
    input logic                                           i_op_add,
    input logic                                           i_op_write,
    input logic  [SMP_LANES-1:0]                          i_op_lanes,
    input col_t  [SMP_LANES-1:0]                          i_op_col,
    input logic  [    REC_W-1:0]                          i_op_rec,
    input bank_t                                          i_op_bank,
    input addr_t                                          i_op_addr,
    input logic  [SMP_LANES-1:0][SYM_W-1:0][SAMPLE_W-1:0] i_op_samples,

    // Operations not yet at the output
    output logic [1:0] o_in_flight,

    // Result, two cycles after the operation
    output logic                             o_valid,
    output logic  [SMP_LANES-1:0]            o_lanes,
    output col_t  [SMP_LANES-1:0]            o_col,
    output logic  [SMP_LANES-1:0][REC_W-1:0] o_rec,
    output bank_t [SMP_LANES-1:0]            o_bank,
    output addr_t [SMP_LANES-1:0]            o_addr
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
  typedef logic signed [QSUM_W:0] wide_qsum_t;
  typedef logic signed [QSUM_W-1:0] qsum_t;
  typedef logic [ACC_BANK_W-1:0] acc_bank_t;
  typedef logic [ACC_AW-1:0] acc_addr_t;
  typedef logic [SYM_W-1:0][SAMPLE_W-1:0] samples_t;

  typedef struct packed {
    logic add;
    logic write;
    logic [SMP_LANES-1:0] lanes;
    col_t [SMP_LANES-1:0] col;
    logic [ACC_BANKS-1:0] used;
    acc_addr_t [ACC_BANKS-1:0] addr;
    samples_t [ACC_BANKS-1:0] samples;
    acc_entry_t start;
  } stage_t;

  // Lanes to banks
  acc_bank_t [SMP_LANES-1:0] lane_bank;
  acc_addr_t [SMP_LANES-1:0] lane_addr;
  stage_t                    op;

  always_comb begin
    for (int l = 0; l < SMP_LANES; l++) begin
      {lane_addr[l], lane_bank[l]} = i_op_col[l];
    end
  end

  always_comb begin
    op.add = i_op_add;
    op.write = i_op_write;
    op.lanes = i_op_lanes;
    op.col = i_op_col;
    op.used = '0;
    op.addr = '0;
    op.samples = '0;
    for (int l = 0; l < SMP_LANES; l++) begin
      if (i_op_lanes[l]) begin
        op.used[lane_bank[l]] = 1'b1;
        op.addr[lane_bank[l]] = lane_addr[l];
        op.samples[lane_bank[l]] = i_op_samples[l];
      end
    end
    op.start.rec  = rec_t'(i_op_rec);
    op.start.bank = i_op_bank;
    op.start.addr = i_op_addr;
  end

  // Operation stages, the second one meeting the read data
  logic   s1_valid_r;
  logic   s2_valid_r;
  stage_t s1_r;
  stage_t s2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_op_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r <= op;
    s2_r <= s1_r;
  end

  // Banks
  logic       [ACC_BANKS-1:0] rd_en;
  acc_entry_t [ACC_BANKS-1:0] rd_data;
  logic       [ACC_BANKS-1:0] wr_en;
  acc_entry_t [ACC_BANKS-1:0] wr_data;

  for (genvar b = 0; b < ACC_BANKS; b++) begin : g_bank
    assign rd_en[b] = i_rst_n && i_op_valid && !i_op_write && op.used[b];

    irb_ram_1r1w #(
        .DEPTH(ACC_DEPTH),
        .WIDTH($bits(acc_entry_t))
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (rd_en[b]),
        .i_rd_addr(op.addr[b]),
        .o_rd_data(rd_data[b]),
        .i_wr_en  (wr_en[b]),
        .i_wr_addr(s2_r.addr[b]),
        .i_wr_data(wr_data[b])
    );
  end

  // Last two writes of every bank
  // The word read leaves out a write made in the read's own cycle or the one after, so a column
  // written by either of the two operations ahead of this one takes the newer of those writes.
  logic       [ACC_BANKS-1:0] near_valid_r;
  acc_addr_t  [ACC_BANKS-1:0] near_addr_r;
  acc_entry_t [ACC_BANKS-1:0] near_data_r;
  logic       [ACC_BANKS-1:0] far_valid_r;
  acc_addr_t  [ACC_BANKS-1:0] far_addr_r;
  acc_entry_t [ACC_BANKS-1:0] far_data_r;
  logic       [ACC_BANKS-1:0] near_hit;
  logic       [ACC_BANKS-1:0] far_hit;
  acc_entry_t [ACC_BANKS-1:0] old_entry;

  always_comb begin
    for (int b = 0; b < ACC_BANKS; b++) begin
      near_hit[b] = near_valid_r[b] && near_addr_r[b] == s2_r.addr[b];
      far_hit[b]  = far_valid_r[b] && far_addr_r[b] == s2_r.addr[b];
      if (near_hit[b]) old_entry[b] = near_data_r[b];
      else if (far_hit[b]) old_entry[b] = far_data_r[b];
      else old_entry[b] = rd_data[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_valid_r <= '0;
      far_valid_r  <= '0;
    end else begin
      near_valid_r <= wr_en;
      far_valid_r  <= near_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    near_addr_r <= s2_r.addr;
    near_data_r <= wr_data;
    far_addr_r  <= near_addr_r;
    far_data_r  <= near_data_r;
  end

  // Saturating add per bank, m sums and the count
  int unsigned mbits;

  assign mbits = mbits_of(i_field);

  wide_sum_t [ACC_BANKS-1:0][SYM_W-1:0] total;

  always_comb begin
    for (int b = 0; b < ACC_BANKS; b++) begin
      for (int i = 0; i < SYM_W; i++) begin
        total[b][i] = wide_sum_t'($signed(old_entry[b].rec.sums[i])) +
            wide_sum_t'($signed(s2_r.samples[b][i]));
      end
    end
  end

  // QAM sums: D sums of QSUM_W bits at QSUM_W d of the flat sum vector
  localparam int unsigned FLAT_W = SYM_W * SUM_W;
  localparam int unsigned QDIMS = FLAT_W / QSUM_W;
  localparam int signed QSUM_MIN = -(2 ** (QSUM_W - 1));
  localparam int signed QSUM_MAX = 2 ** (QSUM_W - 1) - 1;

  logic qam;
  logic [ACC_BANKS-1:0] qam_full;
  logic [ACC_BANKS-1:0][FLAT_W-1:0] qam_sums;

  assign qam = i_mod != MOD_BPSK;

  // Bits of the used QAM sums
  logic [FLAT_W-1:0] used_mask;

  always_comb begin
    for (int bit_index = 0; bit_index < FLAT_W; bit_index++) begin
      used_mask[bit_index] = bit_index < QSUM_W * int'(i_dims);
    end
  end

  always_comb begin
    for (int b = 0; b < ACC_BANKS; b++) begin
      logic [FLAT_W-1:0] flat;
      flat = old_entry[b].rec.sums;
      qam_full[b] = old_entry[b].rec.count == count_t'(COUNT_MAX);
      qam_sums[b] = flat;
      for (int d = 0; d < QDIMS; d++) begin
        wide_qsum_t qtotal;
        qtotal = wide_qsum_t'($signed(flat[QSUM_W*d+:QSUM_W])) +
            wide_qsum_t'($signed(s2_r.samples[b][d]));
        if (DIM_W'(d) < i_dims) begin
          if (qtotal > wide_qsum_t'(QSUM_MAX)) qam_sums[b][QSUM_W*d+:QSUM_W] = qsum_t'(QSUM_MAX);
          else if (qtotal < wide_qsum_t'(QSUM_MIN))
            qam_sums[b][QSUM_W*d+:QSUM_W] = qsum_t'(QSUM_MIN);
          else qam_sums[b][QSUM_W*d+:QSUM_W] = qsum_t'(qtotal);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < ACC_BANKS; b++) begin
      wr_data[b] = old_entry[b];
      if (s2_r.write) begin
        wr_data[b] = s2_r.start;
        // A stored QAM record is taken with its used sums only, so the write-back has zeros above them
        if (qam) wr_data[b].rec.sums = s2_r.start.rec.sums & used_mask;
      end else if (s2_r.add && qam) begin
        // A QAM symbol received 15 times takes no more, so its sums stay those of its count
        if (!qam_full[b]) begin
          wr_data[b].rec.sums  = qam_sums[b];
          wr_data[b].rec.count = old_entry[b].rec.count + 1'b1;
        end
      end else if (s2_r.add) begin
        for (int i = 0; i < SYM_W; i++) begin
          if (i < mbits) begin
            if (total[b][i] > wide_sum_t'(SUM_MAX)) wr_data[b].rec.sums[i] = sum_t'(SUM_MAX);
            else if (total[b][i] < wide_sum_t'(SUM_MIN)) wr_data[b].rec.sums[i] = sum_t'(SUM_MIN);
            else wr_data[b].rec.sums[i] = sum_t'(total[b][i]);
          end
        end
        if (old_entry[b].rec.count != count_t'(COUNT_MAX)) begin
          wr_data[b].rec.count = old_entry[b].rec.count + 1'b1;
        end
      end
    end
  end

  // No writes in reset, whose first edge still sees the power-up state
  for (genvar b = 0; b < ACC_BANKS; b++) begin : g_write
    assign wr_en[b] = i_rst_n && s2_valid_r && (s2_r.add || s2_r.write) && s2_r.used[b];
  end

  // Results, banks back to lanes
  assign o_in_flight = 2'(s1_valid_r) + 2'(s2_valid_r);
  assign o_valid = s2_valid_r;
  assign o_lanes = s2_valid_r ? s2_r.lanes : '0;
  assign o_col = s2_r.col;

  always_comb begin
    for (int l = 0; l < SMP_LANES; l++) begin
      acc_entry_t entry;
      entry = wr_data[s2_r.col[l][ACC_BANK_W-1:0]];
      o_rec[l] = entry.rec;
      o_bank[l] = entry.bank;
      o_addr[l] = entry.addr;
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

  // A column added to one or two operations after its last write
  c_repeat_next_gf64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.add && i_field == FIELD_GF64 && |(near_hit & s2_r.used));

  c_repeat_second_gf64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.add && i_field == FIELD_GF64 && |(far_hit & ~near_hit & s2_r.used));

  // QAM records past count 15 keep their sums and count, and sums outside the used dimensions stay put
  for (genvar b = 0; b < ACC_BANKS; b++) begin : g_qam_check
    a_qam_full_unchanged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_en[b] && s2_r.add && qam && qam_full[b] |-> wr_data[b] == old_entry[b]);

    a_qam_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_en[b] && s2_r.add && qam && !qam_full[b] |->
        wr_data[b].rec.count == old_entry[b].rec.count + 1'b1);

    c_qam_full :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) wr_en[b] && s2_r.add && qam && qam_full[b]);
  end

  a_qam_dims :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_r.add && qam |-> i_dims != '0 && 32'(i_dims) * QSUM_W <= FLAT_W);

  if (GF256_EN) begin : g_gf256_covers
    c_repeat_next_gf256 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        s2_valid_r && s2_r.add && i_field == FIELD_GF256 && |(near_hit & s2_r.used));

    c_repeat_second_gf256 :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        s2_valid_r && s2_r.add && i_field == FIELD_GF256 && |(far_hit & ~near_hit & s2_r.used));
  end
`endif

endmodule
