// =============================================================================
// dbl_formal_pkg.sv
// Sizes and constants of the proof harnesses
// =============================================================================

package dbl_formal_pkg;

  import dbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Request space
  // ---------------------------------------------------------------------------

  localparam int unsigned REQ_ADDR_W   = 2;
  localparam int unsigned REQ_DOM_W    = 1;

  // ---------------------------------------------------------------------------
  // Index table
  // ---------------------------------------------------------------------------

  // One key bit, one domain bit and three address bits select a word, so the
  // generator counter also walks eight free draws before it repeats.
  localparam int unsigned INDEX_ADDR_W = 3;
  localparam int unsigned INDEX_SEL_W  = 1 + 1 + INDEX_ADDR_W;
  localparam int unsigned INDEX_WORDS  = 2 ** INDEX_SEL_W;
  // Wide enough for the draw word of dbl_repl_draw (scale, tie bit, offset)
  localparam int unsigned INDEX_WORD_W = 16 + 1 + OFFSET_W;

  // ---------------------------------------------------------------------------
  // Memory model and response bound
  // ---------------------------------------------------------------------------

  localparam int unsigned MEM_DEPTH    = 4;
  localparam int unsigned MEM_PTR_W    = $clog2(MEM_DEPTH);
  localparam int unsigned MEM_COUNT_W  = $clog2(MEM_DEPTH + 1);
  localparam int unsigned AGE_W        = 8;

  // ---------------------------------------------------------------------------
  // Register script
  // ---------------------------------------------------------------------------

  localparam logic [APB_ADDR_W-1:0] APB_KEY_COMMIT    = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] APB_PART_REGIONS0 = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] APB_PART_REGIONS1 = 16'h0110;
  localparam logic [APB_ADDR_W-1:0] APB_DOMAIN_PART1  = 16'h0404;

endpackage
