// =============================================================================
// dbl_ram_2p_tb.sv
// One-read one-write RAM wrapper at every size the builds use
// =============================================================================

`timescale 1ns / 1ps

module dbl_ram_2p_tb;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam string UNIT     = "ram_2p";
  localparam bit    TWO_PORT = 1'b1;

  // Metadata banks, domain counts, hold, write-back and response buffers and
  // the request pool of the full, 128 KB and formal builds
  localparam int unsigned SIZES = 12;
  localparam int unsigned DEPTHS[SIZES] = '{2048, 256, 32, 32, 64, 96, 128, 1, 4, 4, 28, 8};
  localparam int unsigned WIDTHS[SIZES] = '{72, 32, 257, 288, 288, 529, 56, 28, 257, 288, 526, 288};

  `include "dbl_ram_tb.svh"

endmodule
