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

endpackage
