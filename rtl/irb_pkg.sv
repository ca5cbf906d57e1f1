// Shared types, widths and timing constants of the decoder and its periphery
package irb_pkg;

  import irb_cfg_pkg::*;
  export irb_cfg_pkg::*;

  // Fields
  typedef enum logic {
    FIELD_GF64  = 1'b0,
    FIELD_GF256 = 1'b1
  } field_e;

  // Modulations, the descriptor's MOD field. MOD_RESERVED is refused at dispatch.
  typedef enum logic [1:0] {
    MOD_BPSK     = 2'd0,
    MOD_QAM16    = 2'd1,
    MOD_QAM64    = 2'd2,
    MOD_RESERVED = 2'd3
  } mod_e;

  localparam int unsigned SYM_W = GF256_EN ? 8 : 6;
  localparam int unsigned VAL_W = GF256_EN ? 10 : 9;
  localparam int unsigned NM_GF64 = LIST_CAP_GF64;
  localparam int unsigned NM_GF256 = LIST_CAP_GF256;
  localparam int unsigned NM_MAX = GF256_EN ? NM_GF256 : NM_GF64;
  localparam int unsigned LEN_W = $clog2(NM_MAX + 1);

  localparam int unsigned VMAX_GF64 = 511;
  localparam int unsigned VMAX_GF256 = 1023;
  localparam int unsigned MBITS_GF64 = 6;
  localparam int unsigned MBITS_GF256 = 8;

  // Out-of-list values below the least listed value
  localparam int unsigned CN_FLOOR_OFFSET_GF64 = 8;
  localparam int unsigned CN_FLOOR_OFFSET_GF256 = 16;
  localparam int unsigned CHAN_FLOOR_OFFSET_GF64 = 16;
  localparam int unsigned CHAN_FLOOR_OFFSET_GF256 = 32;

  // Widths
  localparam int unsigned COL_W = $clog2(N_MAX);
  localparam int unsigned ROW_W = $clog2(M_MAX);
  localparam int unsigned LANE_W = $clog2(DC_MAX);
  localparam int unsigned DC_W = $clog2(DC_MAX + 1);
  localparam int unsigned BANK_W = $clog2(DC_MAX);
  localparam int unsigned ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned PIPE_W = (PIPES > 1) ? $clog2(PIPES) : 1;
  localparam int unsigned ITER_W = 6;
  localparam int unsigned TS_W = 32;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned CTX_W = 1;

  // Samples, sums and channel arithmetic
  localparam int unsigned SAMPLE_W = 8;
  localparam int unsigned SUM_W = 10;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned COUNT_MAX = COUNT_LIMIT;
  localparam int unsigned CHAN_AMP = 32;
  localparam int unsigned DIST_W = 25;
  localparam int unsigned RECIP_W = 19;
  localparam int unsigned RECIP_FRAC = 24;
  localparam int unsigned PBITS_W = 4;
  localparam int unsigned DMAX_W = 8;

  // QAM dimensions: one PAM dimension carries b bits, its level unit is QAM_AMP_b in sample units,
  // and its sum is QSUM_W bits wide, packed at QSUM_W d in the flat sum vector of a symbol
  localparam int unsigned MODS = 3;
  localparam int unsigned MOD_W = 2;
  localparam int unsigned QAM_AMP16 = 24;
  localparam int unsigned QAM_AMP64 = 12;
  localparam int unsigned QSUM_W = 12;
  localparam int unsigned DIMS_MAX = MBITS_GF256;
  localparam int unsigned DIM_W = $clog2(DIMS_MAX + 1);

  // Sample path into the core: symbols per cycle, enough for a 128-bit beat of GF(64) samples
  localparam int unsigned SMP_LANES = SAMPLE_LANES;
  localparam int unsigned SMP_LANE_W = $clog2(SMP_LANES + 1);

  // Check node parameters
  localparam int unsigned SCALE_W = 6;
  localparam int unsigned SCALE_FRAC = 5;
  localparam int unsigned OFFSET_W = 8;

  // Row pipeline timing, in cycles
  localparam int unsigned ECN_LAG = 8;
  localparam int unsigned ECN_VIS = 4;
  localparam int unsigned FETCH_LAT = 12;
  localparam int unsigned VNU_FRONT_EXTRA = 12;
  localparam int unsigned CNU_EXTRA = 12;
  localparam int unsigned VNU_BACK_EXTRA = 10;
  localparam int unsigned WRITE_LAT = 2;
  localparam int unsigned DC_MIN = 3;
  localparam int unsigned LROW_W = 8;
  localparam int unsigned FETCH_READ_OFS = FETCH_LAT - 4;
  localparam int unsigned CHAN_EXTRA = 20;
  localparam int unsigned START_EXTRA = 16;

  // Rows of one pipeline, which share its edge memory
  localparam int unsigned PIPE_ROWS = (M_MAX + PIPES - 1) / PIPES;
  localparam int unsigned PROW_W = $clog2(PIPE_ROWS);

  typedef logic [SYM_W-1:0] sym_t;
  typedef logic [VAL_W-1:0] val_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [COL_W-1:0] col_t;
  typedef logic [ROW_W-1:0] row_idx_t;
  typedef logic [DC_W-1:0] dc_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [PIPE_W-1:0] pipe_t;
  typedef logic [ITER_W-1:0] iter_t;
  typedef logic [TS_W-1:0] ts_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [DIST_W-1:0] dist_t;
  typedef logic [RECIP_W-1:0] recip_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [LROW_W-1:0] lrow_t;
  typedef logic [PROW_W-1:0] prow_t;

  // One list entry and a whole message: NM_MAX entries, a floor and a length
  typedef struct packed {
    sym_t sym;
    val_t val;
  } entry_t;

  typedef struct packed {
    entry_t [NM_MAX-1:0] entry;
    val_t floor_val;
    len_t len;
  } list_t;

  localparam int unsigned LIST_W = $bits(list_t);

  // One edge of a row in a code table
  typedef struct packed {
    bank_t bank;
    addr_t addr;
    sym_t  h;
    sym_t  hinv;
  } edge_t;

  typedef struct packed {
    row_idx_t row;
    dc_t dc;
    edge_t [DC_MAX-1:0] edges;
  } row_t;

  // Per-code decoding parameters, fixed for a job
  typedef struct packed {
    field_e field;
    logic [COL_W:0] n;
    logic [COL_W:0] k;
    logic [ROW_W:0] m;
    dc_t dc_max;
    offset_t offset;
    scale_t scale;
  } code_par_t;

  // Channel evaluation constants for one receive count
  typedef struct packed {
    dist_t  dmax;
    recip_t recip;
  } chan_par_t;

  // Combined samples of one symbol
  typedef struct packed {
    sum_t [MBITS_GF256-1:0] sum;
    count_t count;
    logic shortened;
  } sym_samples_t;

  function automatic int unsigned nm_of(field_e field);
    return (field == FIELD_GF256) ? NM_GF256 : NM_GF64;
  endfunction

  function automatic int unsigned vmax_of(field_e field);
    return (field == FIELD_GF256) ? VMAX_GF256 : VMAX_GF64;
  endfunction

  function automatic int unsigned mbits_of(field_e field);
    return (field == FIELD_GF256) ? MBITS_GF256 : MBITS_GF64;
  endfunction

  function automatic int unsigned cn_floor_offset_of(field_e field);
    return (field == FIELD_GF256) ? CN_FLOOR_OFFSET_GF256 : CN_FLOOR_OFFSET_GF64;
  endfunction

  function automatic int unsigned chan_floor_offset_of(field_e field);
    return (field == FIELD_GF256) ? CHAN_FLOOR_OFFSET_GF256 : CHAN_FLOOR_OFFSET_GF64;
  endfunction

  function automatic int unsigned bits_per_dim(mod_e modulation);
    case (modulation)
      MOD_QAM16: return 2;
      MOD_QAM64: return 3;
      default:   return 1;
    endcase
  endfunction

  function automatic int unsigned amp_of(mod_e modulation);
    case (modulation)
      MOD_QAM16: return QAM_AMP16;
      MOD_QAM64: return QAM_AMP64;
      default:   return CHAN_AMP;
    endcase
  endfunction

  // Dimensions per symbol, D = m / b. GF(256) with 64-QAM is refused before it gets here.
  function automatic int unsigned dims_of(field_e field, mod_e modulation);
    case (modulation)
      MOD_QAM16: return (field == FIELD_GF256) ? 4 : 3;
      MOD_QAM64: return 2;
      default:   return (field == FIELD_GF256) ? MBITS_GF256 : MBITS_GF64;
    endcase
  endfunction

  // GF(64) takes every modulation, GF(256) BPSK and 16-QAM
  function automatic logic mod_supported(field_e field, mod_e modulation);
    return modulation == MOD_BPSK || modulation == MOD_QAM16 ||
        (modulation == MOD_QAM64 && field == FIELD_GF64);
  endfunction

  function automatic int unsigned chan_lat_of(field_e field);
    return nm_of(field) + CHAN_EXTRA;
  endfunction

  function automatic int unsigned start_lat_of(field_e field);
    return nm_of(field) + START_EXTRA;
  endfunction

  function automatic int unsigned t_row_of(field_e field);
    return nm_of(field) + 2;
  endfunction

  function automatic int unsigned vnu_front_lat_of(field_e field);
    return nm_of(field) + VNU_FRONT_EXTRA;
  endfunction

  function automatic int unsigned cnu_lat_of(field_e field, int unsigned dc_max);
    return ECN_LAG * (dc_max - DC_MIN) + nm_of(field) + CNU_EXTRA;
  endfunction

  function automatic int unsigned vnu_back_lat_of(field_e field);
    return nm_of(field) + VNU_BACK_EXTRA;
  endfunction

  function automatic int unsigned l_row_of(field_e field, int unsigned dc_max);
    return FETCH_LAT + vnu_front_lat_of(field) + cnu_lat_of(field, dc_max) +
        vnu_back_lat_of(field) + WRITE_LAT;
  endfunction

endpackage
