// Small build: GF(64) only, two row pipelines
package irb_cfg_pkg;

  localparam bit GF256_EN = 1'b0;
  localparam int unsigned N_MAX = 192;
  localparam int unsigned M_MAX = 96;
  localparam int unsigned DC_MAX = 6;
  localparam int unsigned DV_MAX = 4;
  localparam int unsigned E_MAX = 576;
  localparam int unsigned PIPES = 2;
  localparam int unsigned BANK_DEPTH = 32;

  // Largest ring, 2^RING_SIZE_LIMIT entries
  localparam int unsigned RING_SIZE_LIMIT = 12;

  // List caps n_m
  localparam int unsigned LIST_CAP_GF64 = 16;
  localparam int unsigned LIST_CAP_GF256 = 24;

  // Flip-pattern sums of the channel generator
  localparam int unsigned PATTERN_SUM_W = 16;

  // Receive counts with channel constants
  localparam int unsigned COUNT_LIMIT = 15;

  // Largest storage array kept in flip-flops, in bits
  localparam int unsigned RAM_FF_BITS_MAX = 4096;

  // Host rings
  // The window, FIFO, log and load depths must be powers of two, because their pointers wrap by overflow.
  localparam int unsigned JOB_WINDOW = 8;
  localparam int unsigned DECODE_FIFO_DEPTH = 4;
  localparam int unsigned DOORBELL_LOG_DEPTH = 16;
  localparam int unsigned PENDING_LOADS = 4;
  localparam int unsigned STREAM_QUEUE_DEPTH = 4;
  localparam int unsigned SEQUENCE_W = 16;

  // Symbols per cycle into the core
  localparam int unsigned SAMPLE_LANES = 3;

  // De-rate-matching engine
  // A word can put all its lanes into one bank queue, so HARQ_BANK_QUEUE_DEPTH must be a power of
  // two and at least SAMPLE_LANES.
  localparam int unsigned HARQ_ACCUMULATOR_BANK_W = 2;
  localparam int unsigned HARQ_WORD_QUEUE_DEPTH = 4;
  localparam int unsigned HARQ_BANK_QUEUE_DEPTH = 4;
  localparam int unsigned HARQ_WRITE_BACK_DEPTH = 4;

endpackage
