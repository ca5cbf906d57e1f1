// Channel list preparation: turns the scheduler's prepare events into lane generator starts.
// For each announced row we read its samples from the sample buffer, look up the channel constants of
// the job's modulation and each lane's receive count in the job's table slot, and start the generators
// of the row's pipeline with the samples and the modulation.
// The lists come out CHAN_LAT later and wait in the pipeline's queue until the row is fetched.
module irb_prep
  import irb_pkg::*;
#(
    localparam int unsigned CHAN_PARS = COUNT_MAX + 1,
    localparam int unsigned SLOTS     = 1 << SLOT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Job start, and the channel constants of every table slot
    input logic                                 i_start_valid,
    input ctx_t                                 i_start_ctx,
    input field_e                               i_start_field,
    input slot_t                                i_start_slot,
    input mod_e                                 i_start_mod,
    input chan_par_t [SLOTS-1:0][CHAN_PARS-1:0] i_slot_chan,

    // Channel constants of 16-QAM (1) and 64-QAM (2)
    input chan_par_t [SLOTS-1:0][MODS-1:1][CHAN_PARS-1:0] i_slot_chan_qam,

    // Prepare events
    input logic  i_prep_valid,
    input pipe_t i_prep_pipe,
    input ctx_t  i_prep_ctx,
    input row_t  i_prep_row,

    // Sample buffer
    output logic                      o_smp_rd_valid,
    output ctx_t                      o_smp_rd_ctx,
    output row_t                      o_smp_rd_row,
    input  logic                      i_smp_rd_valid,
    input  sym_samples_t [DC_MAX-1:0] i_smp_rd_samples,

    // Lane generators
    output logic         [PIPES-1:0]             o_pipe_valid,
    output sym_samples_t [PIPES-1:0][DC_MAX-1:0] o_samples,
    output chan_par_t    [PIPES-1:0][DC_MAX-1:0] o_par,
    output mod_e         [PIPES-1:0]             o_mod
);

  localparam int unsigned CTX_N = 2;
  localparam int unsigned SMP_LAT = 3;
  localparam int unsigned TROW_CNT_W = 5;

  // Table slot and modulation of each context's job. The constants stay in irb_code, because a slot is
  // never loaded while a job that uses it runs.
  slot_t [CTX_N-1:0] slot_r;
  mod_e  [CTX_N-1:0] mod_r;

  always_ff @(posedge i_clk) begin
    if (i_start_valid) begin
      slot_r[i_start_ctx] <= i_start_slot;
      mod_r[i_start_ctx]  <= i_start_mod;
    end
  end

  // Event register
  logic  req_valid_r;
  pipe_t req_pipe_r;
  ctx_t  req_ctx_r;
  row_t  req_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) req_valid_r <= 1'b0;
    else req_valid_r <= i_prep_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_prep_valid) begin
      req_pipe_r <= i_prep_pipe;
      req_ctx_r  <= i_prep_ctx;
      req_row_r  <= i_prep_row;
    end
  end

  assign o_smp_rd_valid = req_valid_r;
  assign o_smp_rd_ctx   = req_ctx_r;
  assign o_smp_rd_row   = req_row_r;

  // Pipeline and context wait for the samples. A read in flight at a flush still returns from the
  // sample buffer, so its own valid bit here is what drops it.
  logic  [SMP_LAT-1:0] wait_valid_r;
  pipe_t [SMP_LAT-1:0] wait_pipe_r;
  ctx_t  [SMP_LAT-1:0] wait_ctx_r;
  logic                arrive;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) wait_valid_r <= '0;
    else wait_valid_r <= {wait_valid_r[SMP_LAT-2:0], req_valid_r};
  end

  always_ff @(posedge i_clk) begin
    wait_pipe_r <= {wait_pipe_r[SMP_LAT-2:0], req_pipe_r};
    wait_ctx_r  <= {wait_ctx_r[SMP_LAT-2:0], req_ctx_r};
  end

  assign arrive = wait_valid_r[SMP_LAT-1];

  // Slot and modulation of the read that arrives next cycle. We pick them a cycle early, with the start
  // of that cycle forwarded, so the wider table select before each lane's count select starts from a
  // register.
  slot_t sel_slot_r;
  mod_e  sel_mod_r;
  ctx_t  sel_ctx;

  assign sel_ctx = wait_ctx_r[SMP_LAT-2];

  always_ff @(posedge i_clk) begin
    if (i_start_valid && i_start_ctx == sel_ctx) begin
      sel_slot_r <= i_start_slot;
      sel_mod_r  <= i_start_mod;
    end else begin
      sel_slot_r <= slot_r[sel_ctx];
      sel_mod_r  <= mod_r[sel_ctx];
    end
  end

  // Constants of the job's slot and modulation for every count
  chan_par_t [CHAN_PARS-1:0] sel_chan;

  always_comb begin
    case (sel_mod_r)
      MOD_QAM16: sel_chan = i_slot_chan_qam[sel_slot_r][MOD_QAM16];
      MOD_QAM64: sel_chan = i_slot_chan_qam[sel_slot_r][MOD_QAM64];
      default:   sel_chan = i_slot_chan[sel_slot_r];
    endcase
  end

  // Constants of each lane's count, held per pipeline until its generators are free. The scheduler
  // announces a row only once its pipeline's generators are free again, so a start is never held, but
  // the T_row spacing is kept here as well.
  logic         [PIPES-1:0]                 hold_valid_r;
  sym_samples_t [PIPES-1:0][    DC_MAX-1:0] hold_samples_r;
  chan_par_t    [PIPES-1:0][    DC_MAX-1:0] hold_par_r;
  mod_e         [PIPES-1:0]                 hold_mod_r;
  logic         [PIPES-1:0][TROW_CNT_W-1:0] gap_r;
  logic         [PIPES-1:0]                 start;
  pipe_t                                    arrive_pipe;
  lrow_t                                    t_row_r;

  assign arrive_pipe = wait_pipe_r[SMP_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) t_row_r <= lrow_t'(t_row_of(FIELD_GF64));
    else if (i_start_valid) t_row_r <= lrow_t'(t_row_of(i_start_field));
  end

  always_comb begin
    for (int p = 0; p < PIPES; p++) start[p] = hold_valid_r[p] && gap_r[p] == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_valid_r <= '0;
      gap_r        <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (arrive && arrive_pipe == pipe_t'(p)) hold_valid_r[p] <= 1'b1;
        else if (start[p]) hold_valid_r[p] <= 1'b0;
        if (start[p]) gap_r[p] <= TROW_CNT_W'(t_row_r - 1'b1);
        else if (gap_r[p] != '0) gap_r[p] <= gap_r[p] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrive) begin
      hold_samples_r[arrive_pipe] <= i_smp_rd_samples;
      hold_mod_r[arrive_pipe]     <= sel_mod_r;
      for (int l = 0; l < DC_MAX; l++) begin
        hold_par_r[arrive_pipe][l] <= sel_chan[i_smp_rd_samples[l].count];
      end
    end
  end

  assign o_pipe_valid = start;
  assign o_samples    = hold_samples_r;
  assign o_par        = hold_par_r;
  assign o_mod        = hold_mod_r;

`ifndef SYNTHESIS
  // Samples return at their fixed latency
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrive |-> i_smp_rd_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prep_valid |-> 32'(i_prep_pipe) < PIPES);

  // A pipeline's next row never arrives while its previous one still waits, and no start waits
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hold_valid_r & ~start) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrive |-> !hold_valid_r[arrive_pipe] || start[arrive_pipe]);

  // Every job's modulation is one its field takes, and the constants come from the slot and the
  // modulation that the arriving row's context holds
  a_start_mod :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> mod_supported(
      i_start_field, i_start_mod
  ));

  slot_t arrive_slot;
  mod_e  arrive_mod;

  assign arrive_slot = slot_r[wait_ctx_r[SMP_LAT-1]];
  assign arrive_mod  = mod_r[wait_ctx_r[SMP_LAT-1]];

  a_sel_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrive |-> sel_slot_r == arrive_slot && sel_mod_r == arrive_mod);

  // Expected constants of each lane, registered beside the design's own so both are compared after
  // the same clock edge
  chan_par_t [DC_MAX-1:0] want_par;
  chan_par_t [DC_MAX-1:0] want_par_r;
  mod_e                   want_mod_r;
  pipe_t                  want_pipe_r;
  logic                   want_valid_r;

  always_comb begin
    for (int l = 0; l < DC_MAX; l++) begin
      case (arrive_mod)
        MOD_QAM16: want_par[l] = i_slot_chan_qam[arrive_slot][1][i_smp_rd_samples[l].count];
        MOD_QAM64: want_par[l] = i_slot_chan_qam[arrive_slot][2][i_smp_rd_samples[l].count];
        default:   want_par[l] = i_slot_chan[arrive_slot][i_smp_rd_samples[l].count];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    want_valid_r <= i_rst_n && arrive;
    want_pipe_r  <= arrive_pipe;
    want_mod_r   <= arrive_mod;
    want_par_r   <= want_par;
  end

  a_lane_par :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      want_valid_r |-> hold_par_r[want_pipe_r] == want_par_r && hold_mod_r[want_pipe_r] == want_mod_r);

  // No generator starts for a flushed announcement
  irb_flush_check #(
      .UNIT   ("irb_prep"),
      .LAT_MIN(SMP_LAT + 2)
  ) u_flush_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (i_prep_valid),
      .i_out_valid(|start)
  );

  c_flush_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && wait_valid_r != '0);

  c_flush_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && hold_valid_r != '0);

  c_flush_spacing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && gap_r != '0);
`endif

endmodule
