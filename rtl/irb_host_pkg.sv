// Register map, descriptor, record and job-window types of irb_host
// The package names every register, code and limit, and a given module uses only some of them
/* verilator lint_off UNUSEDPARAM */
package irb_host_pkg;

  import irb_pkg::*;

  // Register port
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned REG_DATA_W = 32;

  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_BUILD = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_SIZES = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_LIMITS = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_ERR = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_TIMESTAMP = 12'h02C;
  localparam logic [REG_ADDR_W-1:0] REG_SEQ = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_SLOTS = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_BULK_BASE = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_BULK_SIZE = 12'h044;
  localparam logic [REG_ADDR_W-1:0] REG_BULK_HEAD = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_BULK_TAIL = 12'h04C;
  localparam logic [REG_ADDR_W-1:0] REG_BULK_LOAD = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_URG_BASE = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_URG_SIZE = 12'h064;
  localparam logic [REG_ADDR_W-1:0] REG_URG_HEAD = 12'h068;
  localparam logic [REG_ADDR_W-1:0] REG_URG_TAIL = 12'h06C;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_BASE = 12'h080;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_SIZE = 12'h084;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_HEAD = 12'h088;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_TAIL = 12'h08C;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_THRESH = 12'h0A0;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_TIMER = 12'h0A4;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_COUNT = 12'h0A8;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ACK = 12'h0AC;
  localparam logic [REG_ADDR_W-1:0] REG_DROP_COUNT = 12'h0C0;
  localparam logic [REG_ADDR_W-1:0] REG_JOB_ERR_COUNT = 12'h0C4;
  localparam logic [REG_ADDR_W-1:0] REG_RD_ERR_COUNT = 12'h0C8;
  localparam logic [REG_ADDR_W-1:0] REG_WR_ERR_COUNT = 12'h0CC;
  localparam logic [REG_ADDR_W-1:0] REG_CUT_COUNT = 12'h0D0;
  localparam logic [REG_ADDR_W-1:0] REG_HARQ_BASE = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h4342_5249;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;

  // Capabilities
  localparam int unsigned HARQ_PROCS = 16;
  localparam int unsigned PROC_W = $clog2(HARQ_PROCS);
  localparam int unsigned SLOTS = 4;
  localparam int unsigned BANKS_TAB = 2;
  localparam int unsigned BANK_BIT = 1;
  localparam int unsigned LOADS_MAX = irb_cfg_pkg::PENDING_LOADS;
  localparam int unsigned LOAD_ID_W = $clog2(LOADS_MAX);
  localparam int unsigned LOAD_CNT_W = $clog2(LOADS_MAX + 1);
  localparam int unsigned STREAM_QUEUE = irb_cfg_pkg::STREAM_QUEUE_DEPTH;
  localparam int unsigned CTX_N = 2;
  localparam int unsigned CHAN_PARS = COUNT_MAX + 1;

  // Rings
  localparam int unsigned RING_SIZE_MAX = irb_cfg_pkg::RING_SIZE_LIMIT;
  localparam int unsigned IDX_W = RING_SIZE_MAX;
  localparam int unsigned SIZE_W = 4;
  localparam int unsigned RING_SIZE_MIN = 2;
  localparam int unsigned SEQ_W = irb_cfg_pkg::SEQUENCE_W;
  localparam int unsigned DESC_SHIFT = 6;
  localparam int unsigned CPL_SHIFT = 5;
  localparam int unsigned DESC_FETCH_BYTES = 32;
  localparam int unsigned CPL_BYTES = 32;
  localparam int unsigned CPL_BEATS = 2;

  // Doorbells of one ring whose entries are not fetched yet
  localparam int unsigned DB_LOG_DEPTH = irb_cfg_pkg::DOORBELL_LOG_DEPTH;
  localparam int unsigned DB_LOG_W = $clog2(DB_LOG_DEPTH);

  // Job window of the bulk ring and the decode jobs in flight per stage
  localparam int unsigned JOBS = irb_cfg_pkg::JOB_WINDOW;
  localparam int unsigned JOB_W = $clog2(JOBS);
  localparam int unsigned DEC_FIFO_DEPTH = irb_cfg_pkg::DECODE_FIFO_DEPTH;
  localparam int unsigned DEC_FIFO_W = $clog2(DEC_FIFO_DEPTH);

  localparam int unsigned ROWS_W = 16;
  localparam int unsigned WEIGHT_W = ROW_W + 1;

  typedef logic [IDX_W-1:0] ring_idx_t;
  typedef logic [SIZE_W-1:0] ring_size_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [JOB_W-1:0] job_idx_t;
  typedef logic [LOAD_ID_W-1:0] load_id_t;
  typedef logic [PROC_W-1:0] proc_t;

  // Job types of descriptor word 0
  typedef enum logic [3:0] {
    JOB_NONE   = 4'd0,
    JOB_DECODE = 4'd1,
    JOB_ENCODE = 4'd2,
    JOB_LOAD   = 4'd3
  } job_type_e;

  // Record error codes
  typedef enum logic [7:0] {
    ERR_NONE            = 8'h00,
    ERR_READ            = 8'h01,
    ERR_WRITE           = 8'h02,
    ERR_JOB_TYPE        = 8'h03,
    ERR_LOAD_DOORBELL   = 8'h04,
    ERR_SLOT_INVALID    = 8'h05,
    ERR_FIELD           = 8'h06,
    ERR_LENGTH          = 8'h07,
    ERR_TABLE           = 8'h08,
    ERR_STREAM_LENGTH   = 8'h09,
    ERR_MISSING_PACKET  = 8'h0A,
    ERR_DEADLINE_PASSED = 8'h0B
  } job_err_e;

  localparam logic [7:0] DETAIL_READ_DESC = 8'd1;
  localparam logic [7:0] DETAIL_WRITE_OUTPUT = 8'd1;
  localparam logic [7:0] DETAIL_LOAD_BY_TAIL = 8'd1;
  localparam logic [7:0] DETAIL_LOAD_NOT_LOAD = 8'd2;
  localparam logic [7:0] DETAIL_LOAD_OTHER_SLOT = 8'd3;
  localparam logic [7:0] DETAIL_MISSING_LATER = 8'd1;
  localparam logic [7:0] DETAIL_MISSING_DEADLINE = 8'd2;
  localparam logic [7:0] DETAIL_PASSED_WAITING = 8'd1;
  localparam logic [7:0] DETAIL_PASSED_LOADED = 8'd2;

  // ERR register bits
  typedef enum int unsigned {
    ERRB_LOAD_REFUSED = 0,
    ERRB_RING_FULL    = 1,
    ERRB_BAD_INDEX    = 2,
    ERRB_CFG_BUSY     = 3,
    ERRB_CPL_WRITE    = 4,
    ERRB_BAD_ACCESS   = 5
  } err_bit_e;

  localparam int unsigned ERR_BITS = 6;

  // Descriptor words 0 to 6, the only ones the block reads
  typedef struct packed {
    logic [31:0] dst_addr;
    logic [31:0] src_len;
    logic [31:0] src_addr;
    ts_t         deadline;
    logic [13:0] e_rsvd;
    mod_e        modulation;
    logic [15:0] e;
    logic [15:0] pn;
    logic [15:0] s;
    logic [1:0]  rv;
    iter_t       max_iter;
    proc_t       harq_proc;
    logic        harq_combine;
    logic        harq_en;
    logic        dst_stream;
    logic        src_stream;
    logic [7:0]  tag;
    logic [1:0]  rsvd;
    slot_t       slot;
    logic [3:0]  job_type;
  } desc_t;

  localparam int unsigned DESC_W = $bits(desc_t);

  // Outcome of one job, gathered from its engines
  typedef struct packed {
    logic [7:0]          error;
    logic [7:0]          detail;
    logic                converged;
    logic                deadline_cut;
    iter_t               iter;
    logic [ROWS_W-1:0]   rows;
    logic [WEIGHT_W-1:0] weight;
    ts_t                 start_ts;
    ts_t                 stop_ts;
    ts_t                 end_ts;
  } result_t;

  // Head of the job window as retirement sees it
  typedef struct packed {
    desc_t     desc;
    ring_idx_t index;
    seq_t      seq;
    logic      urgent;
    logic      announced;
    logic      out_err;
    result_t   result;
  } job_view_t;

  function automatic logic [IDX_W-1:0] size_mask(ring_size_t size);
    return IDX_W'((32'd1 << size) - 32'd1);
  endfunction

  // Sequence number a was given before b, modulo 2^16
  function automatic logic seq_before(seq_t a, seq_t b);
    seq_t diff;
    diff = b - a;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

  // Timestamp a is later than b, modulo 2^32
  function automatic logic ts_later(ts_t a, ts_t b);
    ts_t diff;
    diff = a - b;
    return (diff != '0) && !diff[TS_W-1];
  endfunction

  // Deadline d is not later than the cycle after now, so a flag registered from it holds in the cycle the
  // deadline is reached. d - now - 1 is d + ~now, which keeps the compare to one adder.
  function automatic logic ts_due_next(ts_t d, ts_t now);
    ts_t diff;
    diff = d + ~now;
    return (d != '0) && ((diff == '0) || diff[TS_W-1]);
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
