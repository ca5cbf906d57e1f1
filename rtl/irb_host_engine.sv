// Load and encode jobs of the bulk ring, one of each in flight
module irb_host_engine
  import irb_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch
    input logic                  i_disp_load,
    input logic                  i_disp_enc,
    input job_idx_t              i_disp_idx,
    input desc_t                 i_disp_desc,
    input code_par_t [SLOTS-1:0] i_slot_par,

    // Engine state seen by the dispatcher and the window
    output logic     o_load_busy,
    output job_idx_t o_load_idx,
    input  logic     i_load_done,
    input  slot_t    i_load_done_slot,
    output logic     o_enc_busy,
    output job_idx_t o_enc_idx,
    input  logic     i_enc_done,

    // Load job port of irb_code
    output logic         o_load_valid,
    input  logic         i_load_ready,
    output slot_t        o_load_slot,
    output logic  [31:0] o_load_addr,
    output logic  [31:0] o_load_len,

    // Encode job port of irb_enc
    output logic             o_enc_valid,
    input  logic             i_enc_ready,
    output slot_t            o_enc_slot,
    output code_par_t        o_enc_par,
    output logic      [15:0] o_enc_s,
    output logic      [15:0] o_enc_pn,
    output logic      [ 1:0] o_enc_rv,
    output logic      [15:0] o_enc_e,
    output logic             o_enc_dst_stream,
    output logic      [31:0] o_enc_src_addr,
    output logic      [31:0] o_enc_src_len,
    output logic      [31:0] o_enc_dst_addr
);

  logic load_busy_r;
  logic load_valid_r;
  job_idx_t load_idx_r;
  slot_t load_slot_r;
  logic [31:0] load_addr_r;
  logic [31:0] load_len_r;
  logic enc_busy_r;
  logic enc_valid_r;
  job_idx_t enc_idx_r;
  // The encode job register keeps the whole descriptor, and irb_enc takes only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t enc_desc_r;
  /* verilator lint_on UNUSEDSIGNAL */
  code_par_t enc_par_r;

  // Busy and offer flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_busy_r  <= 1'b0;
      load_valid_r <= 1'b0;
      enc_busy_r   <= 1'b0;
      enc_valid_r  <= 1'b0;
    end else begin
      if (load_valid_r && i_load_ready) begin
        load_valid_r <= 1'b0;
      end
      if (i_disp_load) begin
        load_busy_r  <= 1'b1;
        load_valid_r <= 1'b1;
      end else if (i_load_done) begin
        load_busy_r <= 1'b0;
      end

      if (enc_valid_r && i_enc_ready) begin
        enc_valid_r <= 1'b0;
      end
      if (i_disp_enc) begin
        enc_busy_r  <= 1'b1;
        enc_valid_r <= 1'b1;
      end else if (i_enc_done) begin
        enc_busy_r <= 1'b0;
      end
    end
  end

  // Job registers
  always_ff @(posedge i_clk) begin
    if (i_disp_load) begin
      load_idx_r  <= i_disp_idx;
      load_slot_r <= i_disp_desc.slot;
      load_addr_r <= i_disp_desc.src_addr;
      load_len_r  <= i_disp_desc.src_len;
    end
    if (i_disp_enc) begin
      enc_idx_r  <= i_disp_idx;
      enc_desc_r <= i_disp_desc;
      enc_par_r  <= i_slot_par[i_disp_desc.slot];
    end
  end

  assign o_load_busy = load_busy_r;
  assign o_load_idx = load_idx_r;
  assign o_enc_busy = enc_busy_r;
  assign o_enc_idx = enc_idx_r;

  assign o_load_valid = load_valid_r;
  assign o_load_slot = load_slot_r;
  assign o_load_addr = load_addr_r;
  assign o_load_len = load_len_r;

  assign o_enc_valid = enc_valid_r;
  assign o_enc_slot = enc_desc_r.slot;
  assign o_enc_par = enc_par_r;
  assign o_enc_s = enc_desc_r.s;
  assign o_enc_pn = enc_desc_r.pn;
  assign o_enc_rv = enc_desc_r.rv;
  assign o_enc_e = enc_desc_r.e;
  assign o_enc_dst_stream = enc_desc_r.dst_stream;
  assign o_enc_src_addr = enc_desc_r.src_addr;
  assign o_enc_src_len = enc_desc_r.src_len;
  assign o_enc_dst_addr = enc_desc_r.dst_addr;

`ifndef SYNTHESIS
  a_load_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      o_load_addr
  ));

  a_enc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_enc_valid && !i_enc_ready |=> o_enc_valid && $stable(
      o_enc_src_addr
  ));

  a_done_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_load_done |-> load_busy_r) and (i_enc_done |-> enc_busy_r));

  a_load_done_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_done |-> (i_load_done_slot == load_slot_r));

  a_one_job_each :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_disp_load && load_busy_r) && !(i_disp_enc && enc_busy_r));
`endif

endmodule
