// Rate-matching rules and the HARQ record layout, shared by the encoder and irb_harq
package irb_rm_pkg;
  import irb_pkg::*;
  import irb_host_pkg::ERR_NONE;
  import irb_host_pkg::ERR_FIELD;

  localparam int unsigned POS_W = COL_W + 1;

  localparam int unsigned REC64_W = 64;
  localparam int unsigned COUNT_AT_GF64 = 60;
  localparam int unsigned COUNT_AT_GF256 = 80;

  typedef logic [POS_W-1:0] pos_t;

  typedef struct packed {
    sum_t [SYM_W-1:0] sums;
    count_t count;
  } harq_rec_t;

  typedef struct packed {
    logic [7:0] error;
    logic [7:0] detail;
  } rm_fault_t;

  // FIELD details 1 to 3, the first one broken
  function automatic rm_fault_t rm_check(pos_t k, logic [ROW_W:0] m, logic [15:0] s,
                                         logic [15:0] pn, logic [15:0] e);
    rm_fault_t fault;
    fault.error  = ERR_NONE;
    fault.detail = '0;
    if (s >= 16'(k)) begin
      fault.error  = ERR_FIELD;
      fault.detail = 8'd1;
    end else if (pn >= 16'(m)) begin
      fault.error  = ERR_FIELD;
      fault.detail = 8'd2;
    end else if (e == '0) begin
      fault.error  = ERR_FIELD;
      fault.detail = 8'd3;
    end
    return fault;
  endfunction

  // Circular-buffer length Ncb = K - S + M - Pn
  function automatic pos_t rm_ncb_of(pos_t k, pos_t m, pos_t s, pos_t pn);
    return k - s + m - pn;
  endfunction

  // Start of redundancy version rv, floor(rv Ncb / 4) by shift and add
  function automatic pos_t rm_start_of(pos_t ncb, logic [1:0] rv);
    logic [POS_W+1:0] rv_ncb;
    rv_ncb = (rv[1] ? (POS_W + 2)'(ncb) << 1 : '0) + (rv[0] ? (POS_W + 2)'(ncb) : '0);
    return pos_t'(rv_ncb >> 2);
  endfunction

  // Next circular-buffer position
  function automatic pos_t rm_next_of(pos_t pos, pos_t ncb);
    return (pos == ncb - 1'b1) ? '0 : pos + 1'b1;
  endfunction

  // Column of circular-buffer position pos, info = K - S and skip = S
  function automatic col_t rm_col_of(pos_t pos, pos_t info, pos_t skip);
    return (pos < info) ? col_t'(pos) : col_t'(pos + skip);
  endfunction

  // Stored record from a 128-bit beat, the upper or lower half for GF(64)
  function automatic harq_rec_t harq_rec_of(field_e field, logic [2*REC64_W-1:0] beat, logic upper);
    harq_rec_t rec;
    logic [REC64_W-1:0] half;
    half = upper ? beat[REC64_W+:REC64_W] : beat[REC64_W-1:0];
    rec  = '0;
    if (field == FIELD_GF256) begin
      for (int i = 0; i < SYM_W; i++) rec.sums[i] = beat[SUM_W*i+:SUM_W];
      rec.count = beat[COUNT_AT_GF256+:COUNT_W];
    end else begin
      for (int i = 0; i < MBITS_GF64; i++) rec.sums[i] = half[SUM_W*i+:SUM_W];
      rec.count = half[COUNT_AT_GF64+:COUNT_W];
    end
    return rec;
  endfunction

endpackage
