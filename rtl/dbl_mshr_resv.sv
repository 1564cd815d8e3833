// =============================================================================
// dbl_mshr_resv.sv
// Write-back reservations and their wait lists
// =============================================================================

module dbl_mshr_resv
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Decisions
  input  logic                             i_dec_valid,
  input  dec_kind_e                        i_dec_kind,
  input  ent_t                             i_dec_ent,
  input  slot_t                            i_dec_slot,
  input  logic                             i_dec_take,
  input  logic                             i_dec_drop,
  input  logic [POOL_SLOTS-1:0]            i_slot_internal,
  input  logic                             i_claim,

  // Reservations returned
  input  logic                             i_giveback,
  input  logic [MISS_ENTRIES-1:0]          i_ent_drop,

  // Buffer entries taken and freed
  input  logic                             i_alloc,
  input  logic                             i_free,
  input  logic [WBB_ENTRIES-1:0]           i_busy,

  // Entries the decision may reserve
  output logic [WBB_W:0]                   o_avail,

  // Hand-off to the head waiter
  input  logic                             i_handoff_ok,
  output logic                             o_handoff_valid,
  output ent_t                             o_handoff_ent
);

  // ---------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------

  localparam int unsigned COUNT_W  = WBB_W + 1;
  localparam int unsigned SUM_W    = WBB_W + 3;
  localparam int unsigned LIST_W   = $clog2(MISS_ENTRIES + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SUM_W-1:0]   sum_t;
  typedef logic [LIST_W-1:0]  list_cnt_t;

  // ---------------------------------------------------------------------------
  // Waits entering
  // ---------------------------------------------------------------------------

  logic dec_wait;
  logic dec_walk;
  logic walk_push;
  logic miss_push;

  assign dec_wait  = i_dec_valid
                  && ((i_dec_kind == DEC_WBB_WAIT) || (i_dec_kind == DEC_REPLAY_WBB_WAIT));
  assign dec_walk  = i_slot_internal[i_dec_slot];
  assign walk_push = dec_wait && dec_walk;
  assign miss_push = dec_wait && !dec_walk;

  // ---------------------------------------------------------------------------
  // Wait lists
  // ---------------------------------------------------------------------------

  // Walker operations have a list of their own that is served first, so a
  // region walk ends even while dirty misses keep the buffer full.
  logic      walk_full;
  logic      walk_empty;
  logic      walk_pop;
  ent_t      walk_head;
  list_cnt_t walk_count;
  logic      miss_full;
  logic      miss_empty;
  logic      miss_pop;
  ent_t      miss_head;
  list_cnt_t miss_count;

  dbl_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(MISS_ENTRIES)
  ) u_walk_list (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (walk_push),
      .i_data  (i_dec_ent),
      .o_full  (walk_full),
      .i_pop   (walk_pop),
      .o_data  (walk_head),
      .o_empty (walk_empty),
      .o_count (walk_count)
  );

  dbl_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(MISS_ENTRIES)
  ) u_miss_list (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (miss_push),
      .i_data  (i_dec_ent),
      .o_full  (miss_full),
      .i_pop   (miss_pop),
      .o_data  (miss_head),
      .o_empty (miss_empty),
      .o_count (miss_count)
  );

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  count_t                  free_r;
  count_t                  free_nxt;
  count_t                  resv_r;
  count_t                  resv_nxt;
  count_t                  avail_r;
  count_t                  avail_nxt;
  list_cnt_t               waiters_r;
  list_cnt_t               waiters_nxt;
  logic [MISS_ENTRIES-1:0] ent_drop_r;
  count_t                  ent_drops;
  logic                    take;
  logic                    drop;
  logic                    waiting;
  logic                    spare;
  logic                    handoff;

  assign take      = i_dec_valid && i_dec_take;
  assign drop      = i_dec_valid && i_dec_drop;
  assign waiting   = !walk_empty || !miss_empty;

  // Uncached writes that end without a write return theirs a cycle late
  assign ent_drops = count_t'($countones(ent_drop_r));

  // A hand-off leaves room for the reservation presented now and for one
  // that the decision holds while its conflict engine or draws run. The
  // decision sees no entry while anything waits, so nothing else can take
  // the one handed off.
  assign spare     = sum_t'(free_r) > sum_t'(resv_r) + sum_t'(take) + sum_t'(i_claim);
  assign handoff   = waiting && spare && i_handoff_ok;
  assign walk_pop  = handoff && !walk_empty;
  assign miss_pop  = handoff && walk_empty;

  always_comb begin
    free_nxt    = free_r - count_t'(i_alloc) + count_t'(i_free);
    resv_nxt    = resv_r + count_t'(take) + count_t'(handoff) - count_t'(i_alloc)
                - count_t'(drop) - count_t'(i_giveback) - ent_drops;
    waiters_nxt = waiters_r + list_cnt_t'(dec_wait) - list_cnt_t'(handoff);
    avail_nxt   = (waiters_nxt != '0) ? '0 : free_nxt - resv_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r     <= count_t'(WBB_ENTRIES);
      resv_r     <= '0;
      avail_r    <= '0;
      waiters_r  <= '0;
      ent_drop_r <= '0;
    end else begin
      free_r     <= free_nxt;
      resv_r     <= resv_nxt;
      avail_r    <= avail_nxt;
      waiters_r  <= waiters_nxt;
      ent_drop_r <= i_ent_drop;
    end
  end

  assign o_avail         = avail_r;
  assign o_handoff_valid = handoff;
  assign o_handoff_ent   = walk_empty ? miss_head : walk_head;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [MISS_ENTRIES-1:0] listed_r;
  logic [MISS_ENTRIES-1:0] walk_listed_r;
  logic [31:0]             stamp_r;
  logic [31:0]             ent_stamp_r [MISS_ENTRIES];
  logic                    miss_oldest;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r      <= '0;
      walk_listed_r <= '0;
      stamp_r       <= '0;
    end else begin
      if (handoff) begin
        listed_r[o_handoff_ent]      <= 1'b0;
        walk_listed_r[o_handoff_ent] <= 1'b0;
      end
      if (dec_wait) begin
        listed_r[i_dec_ent]      <= 1'b1;
        walk_listed_r[i_dec_ent] <= dec_walk;
        ent_stamp_r[i_dec_ent]   <= stamp_r;
        stamp_r                  <= stamp_r + 1;
      end
    end
  end

  always_comb begin
    miss_oldest = 1'b1;
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      if (listed_r[t] && !walk_listed_r[t] && (ent_stamp_r[t] < ent_stamp_r[miss_head])) begin
        miss_oldest = 1'b0;
      end
    end
  end

  a_resv_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resv_r <= free_r)
  else $error("dbl_mshr_resv: more reservations than free entries");

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(free_r) == WBB_ENTRIES - $countones(i_busy))
  else $error("dbl_mshr_resv: free count differs from the idle entries");

  a_alloc_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> (resv_r != '0))
  else $error("dbl_mshr_resv: allocation without a reservation");

  a_avail_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (avail_r == '0) || ((waiters_r == '0) && (avail_r == free_r - resv_r)))
  else $error("dbl_mshr_resv: entries shown to the decision while a waiter has none");

  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (free_r > resv_r))
  else $error("dbl_mshr_resv: reservation taken with no free entry");

  a_list_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (walk_push |-> !walk_full) and (miss_push |-> !miss_full))
  else $error("dbl_mshr_resv: wait list overflow");

  a_list_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_wait |-> !listed_r[i_dec_ent])
  else $error("dbl_mshr_resv: miss entry listed twice");

  a_list_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(waiters_r) == $countones(listed_r))
    && (32'(walk_count) + 32'(miss_count) == 32'(waiters_r))
    && (32'(walk_count) == $countones(walk_listed_r)))
  else $error("dbl_mshr_resv: wait list count differs from the listed entries");

  a_handoff_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handoff |-> listed_r[o_handoff_ent])
  else $error("dbl_mshr_resv: entry handed to a miss entry that does not wait");

  a_walk_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    handoff |-> (walk_listed_r[o_handoff_ent] == !walk_empty))
  else $error("dbl_mshr_resv: miss entry served ahead of a walker operation");

  a_miss_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_pop |-> miss_oldest)
  else $error("dbl_mshr_resv: waiting miss entry served out of decision order");
`endif

endmodule
