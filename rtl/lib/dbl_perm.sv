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

  localparam int unsigned STAGE_ROUNDS = PERM_ROUNDS / 2;
  localparam int unsigned SBOXES       = ADDR_W / 3;
  localparam int unsigned KEY_HI_W     = KEY_W - ADDR_W;
  localparam int unsigned KEY_PAD_W    = ADDR_W - KEY_HI_W;

  // ---------------------------------------------------------------------------
  // Round functions
  // ---------------------------------------------------------------------------

  // Called with elaboration constants only, so every rotation is wiring.
  function automatic addr_t rotl(input addr_t value, input int unsigned amount);
    return (value << amount) | (value >> (ADDR_W - amount));
  endfunction

  function automatic addr_t sbox_layer(input addr_t value);
    addr_t result;
    for (int unsigned j = 0; j < SBOXES; j++) begin
      result[3*j+:3] = PERM_SBOX[value[3*j+:3]];
    end
    return result;
  endfunction

  function automatic addr_t linear_layer(input addr_t value);
    return value ^ rotl(value, PERM_LIN_A) ^ rotl(value, PERM_LIN_B);
  endfunction

  // ---------------------------------------------------------------------------
  // Key and tweak words
  // ---------------------------------------------------------------------------

  addr_t key_low;
  addr_t key_high;
  addr_t spread0;
  addr_t spread1;
  dom_t  tweak1_r;

  assign key_low  = i_key[ADDR_W-1:0];
  assign key_high = {i_key[KEY_W-1:ADDR_W], i_key[KEY_W-1:KEY_W-KEY_PAD_W]};
  assign spread0  = {i_tweak[1:0], {5{i_tweak}}};
  assign spread1  = {tweak1_r[1:0], {5{tweak1_r}}};

  // ---------------------------------------------------------------------------
  // Rounds
  // ---------------------------------------------------------------------------

  addr_t stage1_r;
  addr_t stage2_r;

  for (genvar r = 0; r < PERM_ROUNDS; r++) begin : g_round
    localparam int unsigned ROT_KEY_LO = (PERM_ROT_KEY_LO * r) % ADDR_W;
    localparam int unsigned ROT_KEY_HI = (PERM_ROT_KEY_HI * r) % ADDR_W;
    localparam int unsigned ROT_TWEAK  = (PERM_ROT_TWEAK * r) % ADDR_W;

    addr_t round_in;
    addr_t key_mix;
    addr_t spread;
    addr_t round_key;
    addr_t round_out;

    if (r == 0) begin : g_first
      assign round_in = i_data;
    end else if (r == STAGE_ROUNDS) begin : g_stage
      assign round_in = stage1_r;
    end else begin : g_chain
      assign round_in = g_round[r-1].round_out;
    end

    // The high key word enters the even rounds only. Taken in every round,
    // its rotations cancel those of the low word for keys that differ by a
    // pattern of period two, and such keys would give the same function.
    if (r % 2 == 0) begin : g_key_high
      assign key_mix = rotl(key_low, ROT_KEY_LO) ^ rotl(key_high, ROT_KEY_HI);
    end else begin : g_key_low
      assign key_mix = rotl(key_low, ROT_KEY_LO);
    end

    assign spread    = (r < STAGE_ROUNDS) ? spread0 : spread1;
    assign round_key = key_mix ^ rotl(spread, ROT_TWEAK) ^ PERM_RC[r];
    assign round_out = linear_layer(sbox_layer(round_in ^ round_key));
  end

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (i_en0) begin
      stage1_r <= g_round[STAGE_ROUNDS-1].round_out;
      tweak1_r <= i_tweak;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en1) begin
      stage2_r <= g_round[PERM_ROUNDS-1].round_out;
    end
  end

  assign o_data = stage2_r;

endmodule
