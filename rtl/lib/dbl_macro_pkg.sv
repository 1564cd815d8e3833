// =============================================================================
// dbl_macro_pkg.sv
// ASAP7 RAM macro table and choice
// =============================================================================

package dbl_macro_pkg;

  // Arrays of this many bits or fewer stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // ---------------------------------------------------------------------------
  // Macro table
  // ---------------------------------------------------------------------------

  localparam int unsigned MACROS = 8;

  typedef enum int unsigned {
    RAM_256X256,
    RAM_64X256,
    RAM_2048X39,
    RAM_128X64,
    RAM_256X32,
    RF_64X64,
    RF_128X64,
    RF_32X46
  } macro_e;

  // Single-port fakeram7 rows, then one-read one-write fakeregfile rows, with
  // their LEF footprints in 0.001 um2
  localparam bit          MACRO_TWO_PORT[MACROS] = '{0, 0, 0, 0, 0, 1, 1, 1};
  localparam int unsigned MACRO_DEPTH   [MACROS] = '{256, 64, 2048, 128, 256, 64, 128, 32};
  localparam int unsigned MACRO_WIDTH   [MACROS] = '{256, 256, 39, 64, 32, 64, 64, 46};
  localparam longint      MACRO_AREA    [MACROS] = '{
    2793000,
    1556100,
    3386978,
    361152,
    351120,
    234080,
    280896,
    102144
  };

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------

  function automatic int unsigned ceil_div(input int unsigned size, input int unsigned unit);
    return (size + unit - 1) / unit;
  endfunction

  // Least total macro area among the rows of the port type wins, and the
  // earlier row wins a tie.
  function automatic macro_e pick_macro(input bit two_port, input int unsigned depth,
                                        input int unsigned width);
    macro_e      best = RAM_256X256;
    longint      best_area = 0;
    bit          found = 1'b0;
    for (int unsigned m = 0; m < MACROS; m++) begin
      if (MACRO_TWO_PORT[m] == two_port) begin
        longint tiles = longint'(ceil_div(depth, MACRO_DEPTH[m]) * ceil_div(width, MACRO_WIDTH[m]));
        longint area = MACRO_AREA[m] * tiles;
        if (!found || area < best_area) begin
          best      = macro_e'(m);
          best_area = area;
          found     = 1'b1;
        end
      end
    end
    return best;
  endfunction

endpackage
