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
  output spread_t [SKEWS-1:0]    o_spread,

  // Relocation index pass
  input  logic                   i_reloc_idx_valid,
  output logic                   o_reloc_idx_ready,
  input  logic                   i_reloc_idx_skew,
  input  addr_t                  i_reloc_idx_addr,
  input  dom_t                   i_reloc_idx_dom,
  output logic                   o_reloc_set_valid,
  output set_t                   o_reloc_set,

  // Key loading
  input  logic                   i_key_wr,
  input  logic [2:0]             i_key_word,
  input  logic [31:0]            i_key_data,
  input  logic                   i_key_commit,
  output logic                   o_keys_valid,
  output logic                   o_shadow_committed,

  // Generator key
  output key_t                   o_gen_key,
  output logic                   o_gen_reseed,

  // Key refresh
  input  logic                   i_clear_done,
  input  logic                   i_refresh_cmd,
  input  logic [CNT_W-1:0]       i_conflict_threshold,
  input  logic [CNT_W-1:0]       i_conflict_count,
  input  logic                   i_ingress_idle,
  input  logic                   i_walk_busy,
  input  logic                   i_wbb_empty,
  output logic                   o_refresh_busy,
  output logic                   o_key_request,
  output logic                   o_adm_stop,
  output logic                   o_walk_all,
  output logic                   o_conflict_clear,
  output events_t                o_events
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
  logic            refresh_swap;

  // Swap at commit while no set is active, or at the refresh swap step
  assign key_swap = (i_key_commit && !keys_valid_r) || refresh_swap;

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
  // Key refresh
  // ---------------------------------------------------------------------------

  logic refresh_done;

  dbl_idx_refresh u_refresh (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_clear_done        (i_clear_done),
    .i_refresh_cmd       (i_refresh_cmd),
    .i_conflict_threshold(i_conflict_threshold),
    .i_conflict_count    (i_conflict_count),
    .i_shadow_committed  (committed_r),
    .o_swap              (refresh_swap),
    .o_adm_stop          (o_adm_stop),
    .i_ingress_idle      (i_ingress_idle),
    .o_walk_all          (o_walk_all),
    .i_walk_busy         (i_walk_busy),
    .i_wbb_empty         (i_wbb_empty),
    .o_refresh_busy      (o_refresh_busy),
    .o_key_request       (o_key_request),
    .o_conflict_clear    (o_conflict_clear),
    .o_refresh_done      (refresh_done)
  );

  always_comb begin
    o_events         = '0;
    o_events.refresh = refresh_done;
  end

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------

  // The permutation stages never stall. A lookup is taken only while the
  // output buffer has room for it and for every lookup ahead of it, so a
  // relocation can always pass the stages at a fixed latency.
  localparam int unsigned                BUF_DEPTH = 3;
  localparam int unsigned                BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int unsigned                BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam logic [BUF_PTR_W-1:0]       BUF_LAST  = BUF_PTR_W'(BUF_DEPTH - 1);

  logic                                  s1_valid_r;
  logic                                  s2_valid_r;
  logic                                  s1_reloc_r;
  logic                                  s2_reloc_r;
  logic                                  s1_skew_r;
  logic                                  s2_skew_r;
  req_t                                  s1_req_r;
  req_t                                  s2_req_r;
  set_t [SKEWS-1:0]                      s2_set;
  spread_t [SKEWS-1:0]                   s2_spread;
  logic                                  reloc_take;
  logic                                  lookup_take;
  logic [SKEWS-1:0]                      perm_en0;
  logic [SKEWS-1:0]                      perm_en1;
  dom_t                                  perm_dom;
  addr_t                                 perm_addr;
  logic [BUF_CNT_W:0]                    in_flight;

  typedef struct packed {
    req_t                req;
    set_t [SKEWS-1:0]    set;
    spread_t [SKEWS-1:0] spread;
  } entry_t;

  entry_t                                buf_r     [BUF_DEPTH];
  logic [BUF_PTR_W-1:0]                  buf_wr_r;
  logic [BUF_PTR_W-1:0]                  buf_wr_nxt;
  logic [BUF_PTR_W-1:0]                  buf_rd_r;
  logic [BUF_PTR_W-1:0]                  buf_rd_nxt;
  logic [BUF_CNT_W-1:0]                  buf_count_r;
  logic [BUF_CNT_W-1:0]                  buf_count_nxt;
  logic                                  buf_empty;
  logic                                  buf_push;
  logic                                  buf_pop;

  // Relocation first
  assign reloc_take  = i_reloc_idx_valid;
  assign in_flight   = (BUF_CNT_W + 1)'(buf_count_r) + (BUF_CNT_W + 1)'(s1_valid_r)
                       + (BUF_CNT_W + 1)'(s2_valid_r);
  assign o_ready     = !i_reloc_idx_valid && (in_flight < (BUF_CNT_W + 1)'(BUF_DEPTH));
  assign lookup_take = i_valid && o_ready;

  assign o_reloc_idx_ready = 1'b1;

  assign perm_dom  = reloc_take ? i_reloc_idx_dom : i_req.dom;
  assign perm_addr = reloc_take ? i_reloc_idx_addr : i_req.addr;

  // A relocation clocks only the permutation of its own skew.
  for (genvar s = 0; s < SKEWS; s++) begin : g_enable
    assign perm_en0[s] = lookup_take || (reloc_take && (i_reloc_idx_skew == 1'(s)));
    assign perm_en1[s] = s1_valid_r || (s1_reloc_r && (s1_skew_r == 1'(s)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s1_reloc_r <= 1'b0;
      s2_reloc_r <= 1'b0;
    end else begin
      s1_valid_r <= lookup_take;
      s2_valid_r <= s1_valid_r;
      s1_reloc_r <= reloc_take;
      s2_reloc_r <= s1_reloc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_take) begin
      s1_req_r <= i_req;
    end
    if (s1_valid_r) begin
      s2_req_r <= s1_req_r;
    end
    if (reloc_take) begin
      s1_skew_r <= i_reloc_idx_skew;
    end
    if (s1_reloc_r) begin
      s2_skew_r <= s1_skew_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------

  assign buf_empty = (buf_count_r == '0);
  assign buf_pop   = !buf_empty && i_ready;
  assign buf_push  = s2_valid_r && !(buf_empty && i_ready);

  // The slot at the write pointer is always free while a lookup is in the
  // second stage, so the data is written without waiting for the late ready.
  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      buf_r[buf_wr_r] <= '{req: s2_req_r, set: s2_set, spread: s2_spread};
    end
  end

  always_comb begin
    buf_wr_nxt    = buf_wr_r;
    buf_rd_nxt    = buf_rd_r;
    buf_count_nxt = buf_count_r;
    if (buf_push) begin
      buf_wr_nxt = (buf_wr_r == BUF_LAST) ? '0 : buf_wr_r + 1'b1;
    end
    if (buf_pop) begin
      buf_rd_nxt = (buf_rd_r == BUF_LAST) ? '0 : buf_rd_r + 1'b1;
    end
    if (buf_push && !buf_pop) begin
      buf_count_nxt = buf_count_r + 1'b1;
    end else if (buf_pop && !buf_push) begin
      buf_count_nxt = buf_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_wr_r    <= '0;
      buf_rd_r    <= '0;
      buf_count_r <= '0;
    end else begin
      buf_wr_r    <= buf_wr_nxt;
      buf_rd_r    <= buf_rd_nxt;
      buf_count_r <= buf_count_nxt;
    end
  end

  // Read view padded to a power of two, so no read passes the array end
  entry_t buf_view[2**BUF_PTR_W];

  for (genvar i = 0; i < 2 ** BUF_PTR_W; i++) begin : g_buf_view
    if (i < BUF_DEPTH) begin : g_used
      assign buf_view[i] = buf_r[i];
    end else begin : g_spare
      assign buf_view[i] = '0;
    end
  end

  assign o_valid = !buf_empty || s2_valid_r;
  assign o_req   = buf_empty ? s2_req_r : buf_view[buf_rd_r].req;
  assign o_set    = buf_empty ? s2_set : buf_view[buf_rd_r].set;
  assign o_spread = buf_empty ? s2_spread : buf_view[buf_rd_r].spread;

  // ---------------------------------------------------------------------------
  // Index functions
  // ---------------------------------------------------------------------------

  // The low bits select a set and the bits above them the install start way.
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t [SKEWS-1:0] index;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < SKEWS; s++) begin : g_skew
    dbl_perm u_perm (
      .i_clk  (i_clk),
      .i_en0  (perm_en0[s]),
      .i_en1  (perm_en1[s]),
      .i_key  (active_r[s]),
      .i_tweak(perm_dom),
      .i_data (perm_addr),
      .o_data (index[s])
    );

    assign s2_set[s]    = index[s][SET_W-1:0];
    assign s2_spread[s] = index[s][SET_W+:SPREAD_W];
  end

  assign o_reloc_set_valid = s2_reloc_r;
  assign o_reloc_set       = s2_set[s2_skew_r];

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
  ) && $stable(
      o_spread
  ))
  else $error("dbl_idx: output changed while stalled");

  a_in_keys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> keys_valid_r)
  else $error("dbl_idx: request before a key set is active");

  a_swap_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    key_swap |-> !s1_valid_r && !s2_valid_r && buf_empty && !i_valid
                 && !s1_reloc_r && !s2_reloc_r && !i_reloc_idx_valid)
  else $error("dbl_idx: key swap with a request in flight");

  a_buf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (buf_count_r < BUF_CNT_W'(BUF_DEPTH)))
  else $error("dbl_idx: lookup reached the second stage with the buffer full");

  a_reloc_keys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reloc_idx_valid |-> keys_valid_r)
  else $error("dbl_idx: relocation before a key set is active");

  a_reloc_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reloc_idx_valid |-> !o_ready)
  else $error("dbl_idx: lookup taken beside a relocation");

  a_reloc_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reloc_idx_valid && o_reloc_idx_ready |-> ##2 o_reloc_set_valid)
  else $error("dbl_idx: relocation set not returned after two cycles");

  a_reloc_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reloc_set_valid |-> $past(i_reloc_idx_valid, 2))
  else $error("dbl_idx: relocation set without a request");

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
