// Channel list preparation: turns the scheduler's prepare events into lane generator starts.
// For each announced row we read its samples from the sample buffer, give each lane the entry of its
// receive count from the context's set of channel constants, and start the generators of the row's
// pipeline with the samples and the modulation. irb_core writes each context's set after every launch.
// The lists come out CHAN_LAT later and wait in the pipeline's queue until the row is fetched.
module irb_prep
  import irb_pkg::*;
#(
    localparam int unsigned CHAN_PARS = COUNT_MAX + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Job launch
    input logic   i_start_valid,
    input ctx_t   i_start_ctx,
    input field_e i_start_field,
    input mod_e   i_start_mod,

    // Channel constants of a context's job, by receive count
    input logic                      i_chan_valid,
    input ctx_t                      i_chan_ctx,
    input chan_par_t [CHAN_PARS-1:0] i_chan,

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

  // Modulation and channel constants of each context's job
  mod_e      [CTX_N-1:0]                mod_r;
  chan_par_t [CTX_N-1:0][CHAN_PARS-1:0] chan_r;

  always_ff @(posedge i_clk) begin
    if (i_start_valid) mod_r[i_start_ctx] <= i_start_mod;
  end

  always_ff @(posedge i_clk) begin
    if (i_chan_valid) chan_r[i_chan_ctx] <= i_chan;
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

  // Constants and modulation of the arriving row's context
  ctx_t                      arrive_ctx;
  chan_par_t [CHAN_PARS-1:0] arrive_chan;
  mod_e                      arrive_mod;

  assign arrive_ctx  = wait_ctx_r[SMP_LAT-1];
  assign arrive_chan = chan_r[arrive_ctx];
  assign arrive_mod  = mod_r[arrive_ctx];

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
      hold_mod_r[arrive_pipe]     <= arrive_mod;
      for (int l = 0; l < DC_MAX; l++) begin
        hold_par_r[arrive_pipe][l] <= arrive_chan[i_smp_rd_samples[l].count];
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

  // Every job's modulation is one its field takes
  a_start_mod :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> mod_supported(
      i_start_field, i_start_mod
  ));

  // A context's constants are written after its launch and before its first row arrives, and never
  // while one of its rows is between its event and its lookup
  logic [CTX_N-1:0] chan_fresh_r;
  logic             chan_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_fresh_r <= '0;
    end else begin
      for (int c = 0; c < CTX_N; c++) begin
        if (i_chan_valid && i_chan_ctx == ctx_t'(c)) chan_fresh_r[c] <= 1'b1;
        else if (i_start_valid && i_start_ctx == ctx_t'(c)) chan_fresh_r[c] <= 1'b0;
      end
    end
  end

  always_comb begin
    chan_busy = req_valid_r && req_ctx_r == i_chan_ctx;
    for (int k = 0; k < SMP_LAT - 1; k++) begin
      if (wait_valid_r[k] && wait_ctx_r[k] == i_chan_ctx) chan_busy = 1'b1;
    end
  end

  a_chan_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arrive |-> chan_fresh_r[arrive_ctx]);

  a_chan_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chan_valid |-> !chan_busy);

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
