// =============================================================================
// dbl_perm.sv
// Keyed 42-bit permutation in two pipeline stages
// =============================================================================

module dbl_perm
  import dbl_pkg::*;
(
  input  logic  i_clk,
  input  logic  i_en0,
  input  logic  i_en1,
  input  key_t  i_key,
  input  dom_t  i_tweak,
  input  addr_t i_data,
  output addr_t o_data
);
endmodule
