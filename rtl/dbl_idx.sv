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

  localparam int unsigned KEYS      = 3;
  localparam int unsigned KEY_GEN   = 2;
  localparam int unsigned KEY_WORDS = 2 * KEYS;
  localparam int unsigned WORD_W    = 32;

  // ---------------------------------------------------------------------------
  // Key store
  // ---------------------------------------------------------------------------

  key_t [KEYS-1:0] shadow_r;
  key_t [KEYS-1:0] shadow_nxt;
  key_t [KEYS-1:0] active_r;
  key_t [KEYS-1:0] active_nxt;
  logic            keys_valid_r;
  logic            keys_valid_nxt;
  logic            committed_r;
  logic            committed_nxt;
  logic            reseed_r;
  logic            key_swap;

  // Swap at commit while no set is active. A refresh swap joins this term.
  assign key_swap = i_key_commit && !keys_valid_r;

  always_comb begin
    shadow_nxt     = shadow_r;
    active_nxt     = active_r;
    keys_valid_nxt = keys_valid_r;
    committed_nxt  = committed_r;

    if (i_key_wr && (i_key_word < 3'(KEY_WORDS))) begin
      if (i_key_word[0]) begin
        shadow_nxt[i_key_word[2:1]][KEY_W-1:WORD_W] = i_key_data;
      end else begin
        shadow_nxt[i_key_word[2:1]][WORD_W-1:0] = i_key_data;
      end
      committed_nxt = 1'b0;
    end else if (i_key_commit && keys_valid_r) begin
      committed_nxt = 1'b1;
    end

    if (key_swap) begin
      active_nxt     = shadow_r;
      keys_valid_nxt = 1'b1;
      committed_nxt  = 1'b0;
    end
  end

  // Shadow words are written before use, so they need no reset.
  always_ff @(posedge i_clk) begin
    shadow_r <= shadow_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= '0;
      keys_valid_r <= 1'b0;
      committed_r  <= 1'b0;
      reseed_r     <= 1'b0;
    end else begin
      active_r     <= active_nxt;
      keys_valid_r <= keys_valid_nxt;
      committed_r  <= committed_nxt;
      reseed_r     <= key_swap;
    end
  end

  assign o_keys_valid       = keys_valid_r;
  assign o_shadow_committed = committed_r;
  assign o_gen_key          = active_r[KEY_GEN];
  assign o_gen_reseed       = reseed_r;

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------

  logic                 s1_valid_r;
  logic                 s1_valid_nxt;
  logic                 s2_valid_r;
  logic                 s2_valid_nxt;
  logic                 skid_valid_r;
  logic                 skid_valid_nxt;
  logic                 advance;
  req_t                 s1_req_r;
  req_t                 s2_req_r;
  req_t                 skid_req_r;
  set_t [SKEWS-1:0]     s2_set;
  set_t [SKEWS-1:0]     skid_set_r;

  // The tag stage decides its ready late in the cycle, so it only loads the
  // skid flag. The stages move whenever the skid register is empty, and a
  // stalled output is parked there.
  assign advance = !skid_valid_r;

  always_comb begin
    s1_valid_nxt   = s1_valid_r;
    s2_valid_nxt   = s2_valid_r;
    skid_valid_nxt = skid_valid_r && !i_ready;
    if (advance) begin
      s1_valid_nxt   = i_valid;
      s2_valid_nxt   = s1_valid_r;
      skid_valid_nxt = s2_valid_r && !i_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r   <= 1'b0;
      s2_valid_r   <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      s1_valid_r   <= s1_valid_nxt;
      s2_valid_r   <= s2_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && i_valid) begin
      s1_req_r <= i_req;
    end
    if (advance && s1_valid_r) begin
      s2_req_r <= s1_req_r;
    end
    if (advance) begin
      skid_req_r <= s2_req_r;
      skid_set_r <= s2_set;
    end
  end

  assign o_ready = advance;
  assign o_valid = skid_valid_r || s2_valid_r;
  assign o_req   = skid_valid_r ? skid_req_r : s2_req_r;
  assign o_set   = skid_valid_r ? skid_set_r : s2_set;

  // ---------------------------------------------------------------------------
  // Index functions
  // ---------------------------------------------------------------------------

  for (genvar s = 0; s < SKEWS; s++) begin : g_skew
    // Only the low bits of the permutation select a set.
    /* verilator lint_off UNUSEDSIGNAL */
    addr_t index;
    /* verilator lint_on UNUSEDSIGNAL */

    dbl_perm u_perm (
      .i_clk  (i_clk),
      .i_en0  (advance && i_valid),
      .i_en1  (advance && s1_valid_r),
      .i_key  (active_r[s]),
      .i_tweak(i_req.dom),
      .i_data (i_req.addr),
      .o_data (index)
    );

    assign s2_set[s] = index[SET_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_req
  ) && $stable(
      o_set
  ))
  else $error("dbl_idx: output changed while stalled");

  a_in_keys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> keys_valid_r)
  else $error("dbl_idx: request before a key set is active");

  a_swap_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    key_swap |-> !s1_valid_r && !s2_valid_r && !skid_valid_r && !i_valid)
  else $error("dbl_idx: key swap with a request in flight");

  a_skid_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !skid_valid_r && s2_valid_r && !i_ready |=> skid_valid_r && (skid_req_r == $past(
      s2_req_r
  )))
  else $error("dbl_idx: stalled output not parked in the skid register");

  a_key_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_key_wr |-> (i_key_word < 3'(KEY_WORDS)))
  else $error("dbl_idx: key word out of range");

  a_key_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_key_wr && i_key_commit))
  else $error("dbl_idx: key write and commit in one cycle");

  a_reseed_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gen_reseed |=> !o_gen_reseed)
  else $error("dbl_idx: reseed longer than one cycle");
`endif

endmodule
