// =============================================================================
// dbl_idx.sv
// Keyed index functions and key store
// =============================================================================

module dbl_idx
  import dbl_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Admitted request
  input  logic                   i_valid,
  output logic                   o_ready,
  input  req_t                   i_req,

  // Request with both set indices
  output logic                   o_valid,
  input  logic                   i_ready,
  output req_t                   o_req,
  output set_t [SKEWS-1:0]       o_set,

  // Key loading
  input  logic                   i_key_wr,
  input  logic [2:0]             i_key_word,
  input  logic [31:0]            i_key_data,
  input  logic                   i_key_commit,
  output logic                   o_keys_valid,
  output logic                   o_shadow_committed,

  // Generator key
  output key_t                   o_gen_key,
  output logic                   o_gen_reseed
);
endmodule
