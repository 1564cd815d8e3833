// =============================================================================
// dbl_perm_tb.sv
// Vector test of the permutation and index stages
// =============================================================================

module dbl_perm_tb;
  import dbl_pkg::*;

  localparam string       NAME         = "dbl_perm_tb";
  localparam int unsigned MIN_PERM     = 200;
  localparam int unsigned MIN_INDEX    = 16;
  localparam int unsigned TIMEOUT      = 200000;
  localparam int unsigned LATENCY      = 2;
  localparam int unsigned REQ_W        = $bits(req_t);

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Permutation under test
  // ---------------------------------------------------------------------------

  logic  perm_en0;
  logic  perm_en1;
  key_t  perm_key;
  dom_t  perm_tweak;
  addr_t perm_in;
  addr_t perm_out;

  dbl_perm u_perm (
    .i_clk  (clk),
    .i_en0  (perm_en0),
    .i_en1  (perm_en1),
    .i_key  (perm_key),
    .i_tweak(perm_tweak),
    .i_data (perm_in),
    .o_data (perm_out)
  );

  // ---------------------------------------------------------------------------
  // Index stages under test
  // ---------------------------------------------------------------------------

  logic idx_in_valid;
  logic idx_in_ready;
  req_t idx_in_req;
  logic idx_out_valid;
  logic idx_out_ready;
  req_t idx_out_req;
  set_t [SKEWS-1:0] idx_out_set;
  spread_t [SKEWS-1:0] idx_out_spread;
  logic        key_wr;
  logic [2:0]  key_word;
  logic [31:0] key_data;
  logic        key_commit;
  logic        keys_valid;
  logic        shadow_committed;
  key_t        gen_key;
  logic        gen_reseed;
  logic        reloc_idx_ready;
  logic        reloc_set_valid;
  set_t        reloc_set;
  logic        refresh_busy;
  logic        key_request;
  logic        adm_stop;
  logic        walk_all;
  logic        conflict_clear;
  events_t     idx_events;

  dbl_idx u_idx (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_valid           (idx_in_valid),
    .o_ready           (idx_in_ready),
    .i_req             (idx_in_req),
    .o_valid           (idx_out_valid),
    .i_ready           (idx_out_ready),
    .o_req             (idx_out_req),
    .o_set             (idx_out_set),
    .o_spread          (idx_out_spread),
    .i_reloc_idx_valid (1'b0),
    .o_reloc_idx_ready (reloc_idx_ready),
    .i_reloc_idx_skew  (1'b0),
    .i_reloc_idx_addr  ('0),
    .i_reloc_idx_dom   ('0),
    .o_reloc_set_valid (reloc_set_valid),
    .o_reloc_set       (reloc_set),
    .i_key_wr          (key_wr),
    .i_key_word        (key_word),
    .i_key_data        (key_data),
    .i_key_commit      (key_commit),
    .o_keys_valid      (keys_valid),
    .o_shadow_committed(shadow_committed),
    .o_gen_key         (gen_key),
    .o_gen_reseed      (gen_reseed),
    .i_clear_done      (1'b1),
    .i_refresh_cmd     (1'b0),
    .i_conflict_threshold('0),
    .i_conflict_count  ('0),
    .i_ingress_idle    (1'b1),
    .i_walk_busy       (1'b0),
    .i_wbb_empty       (1'b1),
    .o_refresh_busy    (refresh_busy),
    .o_key_request     (key_request),
    .o_adm_stop        (adm_stop),
    .o_walk_all        (walk_all),
    .o_conflict_clear  (conflict_clear),
    .o_events          (idx_events)
  );

  // ---------------------------------------------------------------------------
  // Shared vectors, keys and lookup stream
  // ---------------------------------------------------------------------------

  int perm_checks;

  `include "dbl_idx_driver.svh"

  // ---------------------------------------------------------------------------
  // Permutation checks
  // ---------------------------------------------------------------------------

  // Each vector passes stage 1 and stage 2 in separate cycles with other
  // inputs in between, which checks the captured tweak and both enables.
  task automatic run_perm();
    addr_t expected;

    foreach (perm_keys[i]) begin
      @(negedge clk);
      perm_key   = perm_keys[i];
      perm_tweak = perm_tweaks[i];
      perm_in    = perm_inputs[i];
      perm_en0   = 1'b1;
      perm_en1   = 1'b0;

      @(negedge clk);
      perm_tweak = dom_t'($urandom);
      perm_in    = addr_t'({$urandom, $urandom});
      perm_en0   = 1'b0;
      perm_en1   = 1'b1;
      expected   = perm_outputs[i];

      @(negedge clk);
      perm_en1 = 1'b0;
      perm_key = {$urandom, $urandom};
      if (perm_out !== expected) begin
        fail($sformatf(
             "P(%016h, %02h, %011h) = %011h, expected %011h",
             perm_keys[i],
             perm_tweaks[i],
             perm_inputs[i],
             perm_out,
             expected
             ));
      end

      // Output holds without enables
      @(negedge clk);
      if (perm_out !== expected) begin
        fail("permutation output changed without i_en1");
      end
      perm_checks++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Key loading
  // ---------------------------------------------------------------------------

  task automatic run_keys();
    if (keys_valid !== 1'b0 || shadow_committed !== 1'b0 || gen_key !== '0) begin
      fail("key state after reset");
    end

    write_key_set(index_keys);
    if (keys_valid !== 1'b0) begin
      fail("keys valid before commit");
    end

    // First commit swaps at once and reseeds for one cycle
    @(negedge clk);
    key_commit = 1'b1;
    @(negedge clk);
    key_commit = 1'b0;
    if (keys_valid !== 1'b1 || gen_reseed !== 1'b1 || gen_key !== index_keys[2]) begin
      fail("first commit did not activate the keys");
    end
    if (shadow_committed !== 1'b0) begin
      fail("shadow committed after the first commit");
    end
    @(negedge clk);
    if (gen_reseed !== 1'b0) begin
      fail("reseed longer than one cycle");
    end

    // Later commits wait for a refresh and leave the active set alone
    write_key_word(0, $urandom);
    write_key_word(5, $urandom);
    commit_keys();
    if (shadow_committed !== 1'b1 || gen_reseed !== 1'b0 || gen_key !== index_keys[2]) begin
      fail("second commit changed the active set or did not mark the shadow");
    end
    write_key_word(2, $urandom);
    if (shadow_committed !== 1'b0) begin
      fail("shadow write did not clear the committed flag");
    end
    commit_keys();
    if (shadow_committed !== 1'b1) begin
      fail("commit did not set the committed flag");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    cycle         = 0;
    rst_n         = 1'b0;
    perm_en0      = 1'b0;
    perm_en1      = 1'b0;
    perm_key      = '0;
    perm_tweak    = '0;
    perm_in       = '0;
    idx_in_valid  = 1'b0;
    idx_in_req    = '0;
    key_wr        = 1'b0;
    key_word      = '0;
    key_data      = '0;
    key_commit    = 1'b0;
    stall_enable  = 1'b0;
    hold_output   = 1'b0;
    check_latency = 1'b1;

    load_vectors(MIN_PERM, MIN_INDEX);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (errors == 0) begin
      run_perm();
      run_keys();
      run_lookups();
    end

    $display("%s: %0d permutation vectors, %0d index records checked, %0d errors", NAME,
             perm_checks, index_checks, errors);
    finish_test(errors == 0 && perm_checks >= MIN_PERM && index_checks >= 4 * MIN_INDEX);
  end

endmodule
