// =============================================================================
// dbl_ram_sp_tb.sv
// Single-port RAM wrapper at every size the builds use
// =============================================================================

`timescale 1ns / 1ps

module dbl_ram_sp_tb;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam string UNIT     = "ram_sp";
  localparam bit    TWO_PORT = 1'b0;

  // Tag ways and data banks of the full, 128 KB and formal builds
  localparam int unsigned SIZES = 6;
  localparam int unsigned DEPTHS[SIZES] = '{2048, 8192, 128, 512, 4, 4};
  localparam int unsigned WIDTHS[SIZES] = '{66, 256, 62, 256, 55, 256};

  `include "dbl_ram_tb.svh"

endmodule
