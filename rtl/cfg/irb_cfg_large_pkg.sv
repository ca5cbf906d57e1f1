// Large build: GF(64) and GF(256), four row pipelines
package irb_cfg_pkg;

  localparam bit GF256_EN = 1'b1;
  localparam int unsigned N_MAX = 384;
  localparam int unsigned M_MAX = 192;
  localparam int unsigned DC_MAX = 8;
  localparam int unsigned DV_MAX = 4;
  localparam int unsigned E_MAX = 1536;
  localparam int unsigned PIPES = 4;
  localparam int unsigned BANK_DEPTH = 48;

  // Largest ring, 2^RING_SIZE_LIMIT entries
  localparam int unsigned RING_SIZE_LIMIT = 12;

endpackage
