// =============================================================================
// dbl_wbb_formal_top.sv
// Write-back buffer and reservation proof harness
// =============================================================================

module dbl_wbb_formal_top
  import dbl_pkg::*;
#(
  parameter int unsigned MEM_LATENCY = 0,
  parameter int unsigned ROUND_TRIP  = 8,
  parameter int unsigned TAKE_HOLD   = 4,
  parameter int unsigned HAND_HOLD   = 11,
  parameter int unsigned CLAIM_HOLD  = 8
) (
  input  logic                    i_clk,

  // Decisions
  input  logic                    i_dec_valid,
  input  logic                    i_dec_wait,
  input  logic                    i_dec_replay,
  input  logic                    i_dec_take,
  input  logic                    i_dec_drop,
  input  ent_t                    i_dec_ent,
  input  slot_t                   i_dec_slot,
  input  logic [POOL_SLOTS-1:0]   i_slot_internal,
  input  logic                    i_claim_start,

  // Reservations returned
  input  logic                    i_giveback,
  input  logic [MISS_ENTRIES-1:0] i_ent_drop,
  input  logic                    i_handoff_ok,

  // Allocations and beats
  input  logic                    i_alloc_valid,
  input  logic                    i_alloc_addr,
  input  logic                    i_alloc_owned,
  input  ent_t                    i_alloc_ent,
  input  logic                    i_req_valid,
  input  logic                    i_req_addr,
  input  ent_t                    i_req_ent,
  input  logic                    i_wr_valid,
  input  wbb_t                    i_wr_wbb,
  input  logic                    i_wr_beat,
  input  logic [WBB_ENTRIES-1:0]  i_hold,

  // Memory
  input  logic                    i_awready,
  input  logic                    i_wready,
  input  logic                    i_bvalid,
  input  wbb_t                    i_bid,
  input  logic [1:0]              i_bresp
);

  localparam int unsigned COUNT_W = WBB_W + 1;
  localparam int unsigned AGE_W   = 10;
  localparam int unsigned LIVE    = (MEM_LATENCY != 0);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [AGE_W-1:0]   age_t;

  // ---------------------------------------------------------------------------
  // Reset and constants
  // ---------------------------------------------------------------------------

  logic                  started_r = 1'b0;
  logic [POOL_SLOTS-1:0] internal_r;
  logic [POOL_SLOTS-1:0] slot_internal;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) internal_r <= i_slot_internal;
  end

  assign slot_internal = started_r ? internal_r : i_slot_internal;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  dec_kind_e dec_kind;
  logic      take;
  logic      drop;
  logic      dec_wait;
  logic      walker;

  assign dec_kind = !i_dec_wait ? DEC_ALLOC : i_dec_replay ? DEC_REPLAY_WBB_WAIT : DEC_WBB_WAIT;

  assign take     = i_dec_valid && i_dec_take;
  assign drop     = i_dec_valid && i_dec_drop;
  assign dec_wait = i_dec_valid && i_dec_wait;
  assign walker   = slot_internal[i_dec_slot];

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  logic [WBB_W:0]          avail;
  logic                    handoff_valid;
  ent_t                    handoff_ent;
  logic                    claim_r;
  logic                    claim;
  logic [WBB_ENTRIES-1:0]  busy;
  logic [WBB_ENTRIES-1:0]  filled;
  addr_t [WBB_ENTRIES-1:0] wbb_addr;
  logic                    new_valid;
  wbb_t                    new_idx;
  logic                    new_owned;
  ent_t                    new_ent;
  logic                    done_valid;
  wbb_t                    done_idx;
  logic                    done_err;
  logic                    done_owned;
  ent_t                    done_ent;
  wbb_t                    alloc_idx;
  logic                    req_grant;
  wbb_t                    req_idx;
  wbb_wr_t                 wr;
  logic                    awvalid;
  logic [AXI_ID_W-1:0]     awid;
  logic [AXI_ADDR_W-1:0]   awaddr;
  logic [7:0]              awlen;
  logic [2:0]              awsize;
  logic [1:0]              awburst;
  logic                    wvalid;
  logic [AXI_DATA_W-1:0]   wdata;
  logic [BE_W-1:0]         wstrb;
  logic                    wlast;
  logic                    bready;
  logic                    wr_err;
  addr_t                   wr_err_addr;

  always_comb begin
    wr      = '0;
    wr.wbb  = i_wr_wbb;
    wr.beat = i_wr_beat;
  end

  dbl_mshr_resv u_resv (
    .i_clk           (i_clk),
    .i_rst_n         (started_r),
    .i_dec_valid     (i_dec_valid),
    .i_dec_kind      (dec_kind),
    .i_dec_ent       (i_dec_ent),
    .i_dec_slot      (i_dec_slot),
    .i_dec_take      (i_dec_take),
    .i_dec_drop      (i_dec_drop),
    .i_slot_internal (slot_internal),
    .i_claim         (claim),
    .i_giveback      (i_giveback),
    .i_ent_drop      (i_ent_drop),
    .i_alloc         (new_valid),
    .i_free          (done_valid),
    .i_busy          (busy),
    .o_avail         (avail),
    .i_handoff_ok    (i_handoff_ok),
    .o_handoff_valid (handoff_valid),
    .o_handoff_ent   (handoff_ent)
  );

  dbl_mshr_wbb u_wbb (
    .i_clk         (i_clk),
    .i_rst_n       (started_r),
    .i_alloc_valid (i_alloc_valid),
    .o_alloc_idx   (alloc_idx),
    .i_alloc_addr  (addr_t'(i_alloc_addr)),
    .i_alloc_owned (i_alloc_owned),
    .i_alloc_ent   (i_alloc_ent),
    .i_req_valid   (i_req_valid),
    .i_req_addr    (addr_t'(i_req_addr)),
    .i_req_ent     (i_req_ent),
    .o_req_grant   (req_grant),
    .o_req_idx     (req_idx),
    .i_wr_valid    (i_wr_valid),
    .i_wr          (wr),
    .i_hold        (i_hold),
    .o_busy        (busy),
    .o_filled      (filled),
    .o_addr        (wbb_addr),
    .o_new_valid   (new_valid),
    .o_new_idx     (new_idx),
    .o_new_owned   (new_owned),
    .o_new_ent     (new_ent),
    .o_done_valid  (done_valid),
    .o_done_idx    (done_idx),
    .o_done_err    (done_err),
    .o_done_owned  (done_owned),
    .o_done_ent    (done_ent),
    .o_axi_awvalid (awvalid),
    .i_axi_awready (i_awready),
    .o_axi_awid    (awid),
    .o_axi_awaddr  (awaddr),
    .o_axi_awlen   (awlen),
    .o_axi_awsize  (awsize),
    .o_axi_awburst (awburst),
    .o_axi_wvalid  (wvalid),
    .i_axi_wready  (i_wready),
    .o_axi_wdata   (wdata),
    .o_axi_wstrb   (wstrb),
    .o_axi_wlast   (wlast),
    .i_axi_bvalid  (i_bvalid),
    .o_axi_bready  (bready),
    .i_axi_bid     (AXI_ID_W'(i_bid)),
    .i_axi_bresp   (i_bresp),
    .o_wr_err      (wr_err),
    .o_wr_err_addr (wr_err_addr)
  );

  // ---------------------------------------------------------------------------
  // Reservations held by the environment
  // ---------------------------------------------------------------------------

  // The decision that has passed its check of the count and runs its draws
  // or conflict engine holds a claim until it is decided. The claim reaches
  // the unit in the cycle after the check, as the decision stage raises it,
  // and no hand-off can come earlier because the count was not 0.
  logic                    take_r;
  count_t                  avail_prev_r;
  count_t                  avail_seen;
  logic [MISS_ENTRIES-1:0] listed_r;
  logic [MISS_ENTRIES-1:0] walker_r;
  count_t                  held_r;
  count_t                  held_nxt;
  count_t                  uses;
  logic                    alloc_try;
  logic                    req_wait_r;

  // The tag stage decides a cycle before the decision reaches the buffer, on
  // the count of that cycle less its own take of the cycle before
  assign avail_seen = (avail_prev_r > count_t'(take_r)) ? avail_prev_r - count_t'(take_r) : '0;
  assign alloc_try  = i_alloc_valid || i_req_valid;
  assign claim      = claim_r || i_claim_start;

  always_comb begin
    uses = count_t'(drop) + count_t'(i_giveback) + count_t'(new_valid);
    for (int e = 0; e < MISS_ENTRIES; e++) uses += count_t'(i_ent_drop[e]);
    held_nxt = held_r + count_t'(take) + count_t'(handoff_valid) - uses;
  end

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      take_r       <= 1'b0;
      avail_prev_r <= '0;
      claim_r      <= 1'b0;
      held_r       <= '0;
      req_wait_r   <= 1'b0;
    end else begin
      take_r       <= take;
      avail_prev_r <= count_t'(avail);
      held_r       <= held_nxt;
      req_wait_r   <= i_req_valid && !req_grant;
      if (i_dec_valid) claim_r <= 1'b0;
      else if (i_claim_start) claim_r <= 1'b1;
    end
  end

  a_env_ent :
  assume property (@(posedge i_clk) 32'(i_dec_ent) < MISS_ENTRIES);

  // One decision a cycle, which takes, drops or waits, and at most one of them
  a_env_dec :
  assume property (@(posedge i_clk)
    !i_dec_valid || (32'(i_dec_take) + 32'(i_dec_drop) + 32'(i_dec_wait) <= 1));

  a_env_take :
  assume property (@(posedge i_clk) !take || claim_r || (avail_seen != '0));

  a_env_claim :
  assume property (@(posedge i_clk)
    !i_claim_start || (!claim_r && !i_dec_valid && (avail_seen != '0)));

  a_env_wait :
  assume property (@(posedge i_clk)
    !dec_wait || (!claim_r && (avail_seen == '0) && !listed_r[i_dec_ent]));

  // Every use returns a reservation that is held, and an uncached write that
  // loses the cycle to a victim asks again in the next
  a_env_uses :
  assume property (@(posedge i_clk)
    32'(drop) + 32'(i_giveback) + 32'(alloc_try) + 32'($countones(i_ent_drop)) +
        32'(i_alloc_valid && i_req_valid) <= 32'(held_r));

  a_env_req_hold :
  assume property (@(posedge i_clk) !req_wait_r || i_req_valid);

  a_env_beat :
  assume property (@(posedge i_clk)
    !i_wr_valid || (u_wbb.busy_r[i_wr_wbb] && !u_wbb.issued_r[i_wr_wbb]));

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------

  // Write data follows the address order. A response is given only for an
  // entry whose last beat was taken.
  logic                   aw_take;
  logic                   w_take;
  wbb_t                   aw_order_r [WBB_ENTRIES];
  logic [WBB_W:0]         aw_count_r;
  logic [WBB_ENTRIES-1:0] b_pend_r;
  logic [WBB_ENTRIES-1:0] b_pend_nxt;

  assign aw_take = awvalid && i_awready;
  assign w_take  = wvalid && i_wready;

  always_comb begin
    b_pend_nxt = b_pend_r;
    if (w_take && wlast) b_pend_nxt[aw_order_r[0]] = 1'b1;
    if (i_bvalid) b_pend_nxt[i_bid] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      aw_count_r <= '0;
      b_pend_r   <= '0;
    end else begin
      b_pend_r <= b_pend_nxt;
      if (w_take && wlast) begin
        for (int w = 0; w + 1 < WBB_ENTRIES; w++) aw_order_r[w] <= aw_order_r[w+1];
      end
      if (aw_take) begin
        aw_order_r[aw_count_r - (w_take && wlast)] <= wbb_t'(awid);
      end
      aw_count_r <= aw_count_r + (aw_take ? 1'b1 : 1'b0) - ((w_take && wlast) ? 1'b1 : 1'b0);
    end
  end

  // The unit's own view of an open write is added, because the induction
  // does not know that the model and the unit agree. a_b_pend checks that
  // they do.
  a_env_b :
  assume property (@(posedge i_clk)
    !i_bvalid || (b_pend_r[i_bid] && u_wbb.busy_r[i_bid] && u_wbb.issued_r[i_bid]));

  // ---------------------------------------------------------------------------
  // Bounded service
  // ---------------------------------------------------------------------------

  // With MEM_LATENCY set, memory takes every address and beat and answers
  // every last beat within MEM_LATENCY cycles. A reservation is allocated or
  // returned within TAKE_HOLD cycles of its take and HAND_HOLD cycles of its
  // hand-off, a claim ends in a decision within CLAIM_HOLD cycles, and both
  // beats of an entry are written in the two cycles after its allocation.
  age_t aw_wait_r;
  age_t w_wait_r;
  age_t claim_age_r;
  age_t b_wait_r    [WBB_ENTRIES];
  age_t fill_age_r  [WBB_ENTRIES];
  age_t resv_left_r [WBB_ENTRIES];
  age_t resv_left   [WBB_ENTRIES + 2];
  age_t trip_r      [WBB_ENTRIES];

  // Reservations are anonymous, so the one closest to its limit is taken as
  // the one used. The kept slots are sorted by the cycles they have left.
  always_comb begin
    int unsigned kept;
    age_t        swap;

    kept = 32'(held_r) - 32'(uses);
    for (int w = 0; w < WBB_ENTRIES + 2; w++) resv_left[w] = '1;
    for (int w = 0; w < WBB_ENTRIES; w++) begin
      if (w < kept) resv_left[w] = resv_left_r[32'(w) + 32'(uses)] - age_t'(1);
    end
    if (take) begin
      resv_left[kept] = age_t'(TAKE_HOLD - 1);
      kept++;
    end
    if (handoff_valid) begin
      resv_left[kept] = age_t'(HAND_HOLD - 1);
    end
    for (int pass = 0; pass < 2; pass++) begin
      for (int w = WBB_ENTRIES + 1; w > 0; w--) begin
        if (resv_left[w] < resv_left[w-1]) begin
          swap           = resv_left[w];
          resv_left[w]   = resv_left[w-1];
          resv_left[w-1] = swap;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      aw_wait_r   <= '0;
      w_wait_r    <= '0;
      claim_age_r <= '0;
      for (int w = 0; w < WBB_ENTRIES; w++) begin
        b_wait_r[w]    <= '0;
        fill_age_r[w]  <= '0;
        resv_left_r[w] <= '1;
        trip_r[w]      <= '0;
      end
    end else begin
      aw_wait_r   <= (awvalid && !i_awready) ? aw_wait_r + 1'b1 : '0;
      w_wait_r    <= (wvalid && !i_wready) ? w_wait_r + 1'b1 : '0;
      claim_age_r <= (claim && !i_dec_valid) ? claim_age_r + 1'b1 : '0;
      for (int w = 0; w < WBB_ENTRIES; w++) begin
        b_wait_r[w]   <= b_pend_nxt[w] ? b_wait_r[w] + 1'b1 : '0;
        fill_age_r[w] <= (u_wbb.busy_r[w] && !(&u_wbb.filled_r[w])) ? fill_age_r[w] + 1'b1 : '0;
        trip_r[w]     <= (aw_take && (wbb_t'(awid) == wbb_t'(w))) ? age_t'(1) :
                         (trip_r[w] != '0) ? trip_r[w] + 1'b1 : '0;
        if (i_bvalid && (i_bid == wbb_t'(w))) trip_r[w] <= '0;
      end

      for (int w = 0; w < WBB_ENTRIES; w++) resv_left_r[w] <= resv_left[w];
    end
  end

  logic b_latency_ok;
  logic fill_ok;
  logic resv_hold_ok;
  logic trip_ok;

  always_comb begin
    b_latency_ok = 1'b1;
    fill_ok      = 1'b1;
    resv_hold_ok = 1'b1;
    trip_ok      = 1'b1;
    for (int w = 0; w < WBB_ENTRIES; w++) begin
      b_latency_ok &= !b_pend_r[w] || (i_bvalid && (i_bid == wbb_t'(w)))
                   || (32'(b_wait_r[w]) + 1 < MEM_LATENCY);
      fill_ok      &= 32'(fill_age_r[w]) < 3;
      resv_hold_ok &= (32'(w) >= 32'(held_r)) || (resv_left_r[w] != '0);
      trip_ok      &= 32'(trip_r[w]) <= ROUND_TRIP;
    end
  end

  if (LIVE) begin : g_live
    a_env_aw_ready :
    assume property (@(posedge i_clk) !awvalid || i_awready || (32'(aw_wait_r) + 1 < MEM_LATENCY));

    a_env_w_ready :
    assume property (@(posedge i_clk) !wvalid || i_wready || (32'(w_wait_r) + 1 < MEM_LATENCY));

    a_env_b_latency :
    assume property (@(posedge i_clk) b_latency_ok);

    a_env_fill :
    assume property (@(posedge i_clk) !started_r || fill_ok);

    a_env_resv_hold :
    assume property (@(posedge i_clk) !started_r || resv_hold_ok);

    a_env_claim_hold :
    assume property (@(posedge i_clk) 32'(claim_age_r) < CLAIM_HOLD);

    a_env_no_hold :
    assume property (@(posedge i_clk) i_hold == '0);

    a_env_handoff_ok :
    assume property (@(posedge i_clk) i_handoff_ok);

    a_round_trip :
    assert property (@(posedge i_clk) !started_r || trip_ok);
  end

  // ---------------------------------------------------------------------------
  // Waiting operations
  // ---------------------------------------------------------------------------

  logic [MISS_ENTRIES-1:0] older_r  [MISS_ENTRIES];
  age_t                    wait_r   [MISS_ENTRIES];
  logic [ENT_W+1:0]        ahead_r  [MISS_ENTRIES];
  logic [MISS_ENTRIES-1:0] walkers;
  logic                    order_ok;

  assign walkers = listed_r & walker_r;

  always_comb begin
    order_ok = listed_r[handoff_ent];
    if (walkers != '0) begin
      order_ok &= walker_r[handoff_ent] && ((older_r[handoff_ent] & walkers) == '0);
    end else begin
      order_ok &= (older_r[handoff_ent] & listed_r) == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      listed_r <= '0;
      walker_r <= '0;
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        older_r[e] <= '0;
        wait_r[e]  <= '0;
        ahead_r[e] <= '0;
      end
    end else begin
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        wait_r[e] <= listed_r[e] ? wait_r[e] + 1'b1 : '0;

        // A walker operation decided later is still served first
        if (dec_wait && walker && listed_r[e] && !walker_r[e]) ahead_r[e] <= ahead_r[e] + 1'b1;
      end
      if (handoff_valid) begin
        listed_r[handoff_ent] <= 1'b0;
        for (int e = 0; e < MISS_ENTRIES; e++) older_r[e][handoff_ent] <= 1'b0;
      end
      if (dec_wait) begin
        listed_r[i_dec_ent] <= 1'b1;
        walker_r[i_dec_ent] <= walker;
        older_r[i_dec_ent]  <= listed_r & ~(handoff_valid ? (MISS_ENTRIES'(1) << handoff_ent) : '0);
        wait_r[i_dec_ent]   <= '0;
        ahead_r[i_dec_ent]  <= (ENT_W + 2)'($countones(listed_r & (walker ? walkers : listed_r)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wait list invariants
  // ---------------------------------------------------------------------------

  // Each list holds its waiting operations from the head in decision order,
  // and its pointers agree with its count. The induction of the hand-off
  // order needs both.
  localparam int unsigned LIST_PTR_W = $clog2(MISS_ENTRIES);

  typedef logic [LIST_PTR_W-1:0] list_ptr_t;

  function automatic list_ptr_t list_slot(input list_ptr_t head, input int unsigned offset);
    int unsigned slot;
    slot = 32'(head) + offset;
    if (slot >= MISS_ENTRIES) slot -= MISS_ENTRIES;
    return list_ptr_t'(slot);
  endfunction

  logic lists_ok;

  always_comb begin
    ent_t                    walk_ent [MISS_ENTRIES];
    ent_t                    miss_ent [MISS_ENTRIES];
    logic [MISS_ENTRIES-1:0] walk_seen;
    logic [MISS_ENTRIES-1:0] miss_seen;
    int unsigned             walk_count;
    int unsigned             miss_count;

    walk_count = 32'(u_resv.u_walk_list.count_r);
    miss_count = 32'(u_resv.u_miss_list.count_r);
    walk_seen  = '0;
    miss_seen  = '0;
    lists_ok   = (walk_count <= MISS_ENTRIES) && (miss_count <= MISS_ENTRIES)
              && (32'(u_resv.u_walk_list.rd_ptr_r) < MISS_ENTRIES)
              && (32'(u_resv.u_miss_list.rd_ptr_r) < MISS_ENTRIES)
              && (u_resv.u_walk_list.wr_ptr_r == list_slot(u_resv.u_walk_list.rd_ptr_r, walk_count))
              && (u_resv.u_miss_list.wr_ptr_r == list_slot(u_resv.u_miss_list.rd_ptr_r, miss_count))
              && (32'(u_resv.waiters_r) == walk_count + miss_count);

    for (int i = 0; i < MISS_ENTRIES; i++) begin
      walk_ent[i] = u_resv.u_walk_list.mem_r[list_slot(u_resv.u_walk_list.rd_ptr_r, i)];
      miss_ent[i] = u_resv.u_miss_list.mem_r[list_slot(u_resv.u_miss_list.rd_ptr_r, i)];
      if (i < walk_count) begin
        lists_ok &= (32'(walk_ent[i]) < MISS_ENTRIES) && listed_r[walk_ent[i]] && walker_r[walk_ent[i]];
        walk_seen[walk_ent[i]] = 1'b1;
        for (int j = 0; j < i; j++) lists_ok &= older_r[walk_ent[i]][walk_ent[j]];
      end
      if (i < miss_count) begin
        lists_ok &= (32'(miss_ent[i]) < MISS_ENTRIES) && listed_r[miss_ent[i]] && !walker_r[miss_ent[i]];
        miss_seen[miss_ent[i]] = 1'b1;
        for (int j = 0; j < i; j++) lists_ok &= older_r[miss_ent[i]][miss_ent[j]];
      end
    end

    lists_ok &= (walk_seen == walkers) && (miss_seen == (listed_r & ~walker_r));
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      lists_ok &= !older_r[e][e] && ((older_r[e] & ~listed_r) == '0);
      for (int f = 0; f < MISS_ENTRIES; f++) lists_ok &= !(older_r[e][f] && older_r[f][e]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_lists :
  assert property (@(posedge i_clk) !started_r || lists_ok);

  a_w_after_aw :
  assert property (@(posedge i_clk) !(started_r && w_take) || (aw_count_r != '0));

  a_b_pend :
  assert property (@(posedge i_clk) !started_r || ((b_pend_r & ~(u_wbb.busy_r & u_wbb.issued_r)) == '0));

  a_seen_room :
  assert property (@(posedge i_clk)
    !started_r || (32'(avail_seen) + 32'(u_resv.resv_r) <= 32'(u_resv.free_r)));

  a_claim_room :
  assert property (@(posedge i_clk) !(started_r && claim) || (u_resv.free_r > u_resv.resv_r));

  a_alloc_taken :
  assert property (@(posedge i_clk) !(started_r && i_alloc_valid) || (busy != '1));

  a_req_granted :
  assert property (@(posedge i_clk) !(started_r && i_req_valid && !i_alloc_valid) || req_grant);

  a_resv_held :
  assert property (@(posedge i_clk)
    !started_r || (32'(u_resv.resv_r) == 32'(held_r) + 32'($countones(u_resv.ent_drop_r))));

  a_avail_waiting :
  assert property (@(posedge i_clk) !started_r || (listed_r == '0) || (avail == '0));

  a_handoff_order :
  assert property (@(posedge i_clk) !(started_r && handoff_valid) || order_ok);

  // A waiter is handed an entry within the bound of its own count of
  // operations ahead. WBB_ENTRIES is a power of two at every size.
  logic wait_ok;

  always_comb begin
    wait_ok = 1'b1;
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      wait_ok &= !listed_r[e]
              || (32'(wait_r[e]) < (1 + (32'(ahead_r[e]) >> WBB_W)) * (ROUND_TRIP + 16));
    end
  end

  if (LIVE) begin : g_bound
    a_wait_bound :
    assert property (@(posedge i_clk) !started_r || wait_ok);

    c_wait_handed :
    cover property (@(posedge i_clk) started_r && handoff_valid && (busy == '1));
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------

  c_handoff_miss :
  cover property (@(posedge i_clk) started_r && handoff_valid && !walker_r[handoff_ent]);

  c_handoff_walker_first :
  cover property (@(posedge i_clk) started_r && handoff_valid && walker_r[handoff_ent] &&
      ((listed_r & ~walker_r) != '0));

  c_two_waiting :
  cover property (@(posedge i_clk) started_r && ($countones(listed_r) >= 2) && (busy == '1));

endmodule
