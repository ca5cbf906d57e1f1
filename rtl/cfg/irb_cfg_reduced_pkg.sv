// Reduced build, for layout only: GF(64), two row pipelines, short codes, shallow queues
package irb_cfg_pkg;

  // We keep this build for layout only. Its lists are so short that a row (n_m + 2 cycles) is
  // shorter than the check node's level lag and the channel generator's front, and its pattern sums
  // can wrap, so a simulation of it gives no valid results.

  localparam bit GF256_EN = 1'b0;
  localparam int unsigned N_MAX = 48;
  localparam int unsigned M_MAX = 24;
  localparam int unsigned DC_MAX = 4;
  localparam int unsigned DV_MAX = 2;
  localparam int unsigned E_MAX = 96;
  localparam int unsigned PIPES = 2;
  localparam int unsigned BANK_DEPTH = 16;

  // Largest ring, 2^RING_SIZE_LIMIT entries
  localparam int unsigned RING_SIZE_LIMIT = 12;

  // List caps n_m
  localparam int unsigned LIST_CAP_GF64 = 4;
  localparam int unsigned LIST_CAP_GF256 = 6;

  // Flip-pattern sums of the channel generator
  localparam int unsigned PATTERN_SUM_W = 7;

  // Receive counts with channel constants
  localparam int unsigned COUNT_LIMIT = 3;

  // Largest storage array kept in flip-flops, in bits
  localparam int unsigned RAM_FF_BITS_MAX = 2048;

  // Host rings
  // The window, FIFO, log and load depths must be powers of two, because their pointers wrap by overflow.
  localparam int unsigned JOB_WINDOW = 2;
  localparam int unsigned DECODE_FIFO_DEPTH = 2;
  localparam int unsigned DOORBELL_LOG_DEPTH = 4;
  localparam int unsigned PENDING_LOADS = 2;
  localparam int unsigned STREAM_QUEUE_DEPTH = 2;
  localparam int unsigned SEQUENCE_W = 8;

  // Symbols per cycle into the core
  // Two lanes take less than a 128-bit beat of GF(64) samples per cycle, so the sample source holds
  // beats back and only the intake rate drops.
  localparam int unsigned SAMPLE_LANES = 2;

  // De-rate-matching engine
  // A word can put all its lanes into one bank queue, so HARQ_BANK_QUEUE_DEPTH must be a power of
  // two and at least SAMPLE_LANES.
  localparam int unsigned HARQ_ACCUMULATOR_BANK_W = 1;
  localparam int unsigned HARQ_WORD_QUEUE_DEPTH = 2;
  localparam int unsigned HARQ_BANK_QUEUE_DEPTH = 2;
  localparam int unsigned HARQ_WRITE_BACK_DEPTH = 2;

endpackage
