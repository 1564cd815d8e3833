// =============================================================================
// dbl_perm.sv
// Free fixed index function in place of the permutation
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

  localparam int unsigned WORD_W = dbl_formal_pkg::INDEX_WORD_W;

  // Table word
  // The table is a constant input of the harness, so each (key, domain,
  // address) maps to one word for the whole trace.
  logic [dbl_formal_pkg::INDEX_SEL_W-1:0] select;
  logic [WORD_W-1:0]                      word;

  assign select = {i_key[0], i_tweak[0], i_data[dbl_formal_pkg::INDEX_ADDR_W-1:0]};
  assign word   = dbl_formal_top.index_table[select];

  // Stage registers
  addr_t stage1_r;
  addr_t stage2_r;

  always_ff @(posedge i_clk) begin
    if (i_en0) begin
      stage1_r <= ADDR_W'(word);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en1) begin
      stage2_r <= stage1_r;
    end
  end

  assign o_data = stage2_r;

endmodule
