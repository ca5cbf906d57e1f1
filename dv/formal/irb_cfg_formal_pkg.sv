// Formal build: GF(64), two row pipelines, a few rows and columns
package irb_cfg_pkg;

  localparam bit GF256_EN = 1'b0;
  localparam int unsigned N_MAX = 16;
  localparam int unsigned M_MAX = 4;
  localparam int unsigned DC_MAX = 3;
  localparam int unsigned DV_MAX = 3;
  localparam int unsigned E_MAX = 12;
  localparam int unsigned PIPES = 2;
  localparam int unsigned BANK_DEPTH = 4;

  // Largest ring, 2^RING_SIZE_LIMIT entries
  localparam int unsigned RING_SIZE_LIMIT = 5;

endpackage
