// =============================================================================
// dbl_mshr_read.sv
// Tracker binding, read address issue and read beats
// =============================================================================

module dbl_mshr_read
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tracker quota
    input logic [PARTITIONS-1:0][TRK_W:0] i_part_min,
    input logic [PARTITIONS-1:0][TRK_W:0] i_part_max,

    // Entries waiting to issue a read, and entries with a read outstanding
    input  logic  [MISS_ENTRIES-1:0] i_ar_req,
    input  logic  [MISS_ENTRIES-1:0] i_rdata,
    input  addr_t [MISS_ENTRIES-1:0] i_addr,
    input  part_t [MISS_ENTRIES-1:0] i_part,
    output logic                     o_ar_load,
    output logic  [MISS_ENTRIES-1:0] o_ar_pick_vec,

    // Read requests
    output logic  o_ar_valid,
    input  logic  i_ar_ready,
    output trk_t  o_ar_trk,
    output addr_t o_ar_addr,

    // Entry bound to a tracker, for the read data register
    input  trk_t i_rid,
    output ent_t o_rid_ent,

    // Last beat accepted at the read data port
    input logic i_free_valid,
    input trk_t i_free_trk,

    // Entry fields of a beat
    input logic  [MISS_ENTRIES-1:0] i_beat,
    input logic  [MISS_ENTRIES-1:0] i_read_err,
    input logic  [MISS_ENTRIES-1:0] i_fill,
    input logic  [MISS_ENTRIES-1:0] i_forward,
    input fptr_t [MISS_ENTRIES-1:0] i_fptr,
    input slot_t [MISS_ENTRIES-1:0] i_slot,
    input id_t   [MISS_ENTRIES-1:0] i_id,

    // Beat taken
    output logic o_r_take,
    output logic o_r_err,

    // Read beats
    input  logic   i_r_valid,
    input  trk_t   i_r_trk,
    input  ent_t   i_r_ent,
    input  logic   i_r_err,
    input  beat_t  i_r_data,
    output logic   o_rbeat_valid,
    input  logic   i_rbeat_ready,
    output rbeat_t o_rbeat,
    output logic   o_rd_err,

    // Bound trackers, for assertions and the monitor
    output logic [TRACKERS-1:0] o_trk_busy
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  localparam int unsigned COUNT_W = TRK_W + 1;
  localparam int unsigned SUM_W = COUNT_W + PART_W;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [SUM_W:0] balance_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic   [    TRACKERS-1:0] busy_r;
  logic   [    TRACKERS-1:0] busy_nxt;
  ent_t   [    TRACKERS-1:0] bound_ent_r;
  part_t  [    TRACKERS-1:0] bound_part_r;
  count_t [  PARTITIONS-1:0] held_r;
  count_t [  PARTITIONS-1:0] held_nxt;
  count_t [  PARTITIONS-1:0] gap_r;
  count_t [  PARTITIONS-1:0] gap_nxt;
  count_t                    free_r;
  count_t                    free_nxt;
  logic   [MISS_ENTRIES-1:0] older_r       [MISS_ENTRIES];
  logic   [MISS_ENTRIES-1:0] older_nxt     [MISS_ENTRIES];
  logic   [MISS_ENTRIES-1:0] waiting_r;
  logic   [  PARTITIONS-1:0] quota_r;
  logic   [  PARTITIONS-1:0] quota_self_r;
  logic   [  PARTITIONS-1:0] quota_below_r;
  logic   [  PARTITIONS-1:0] quota_above_r;
  logic                      bind_r;
  part_t                     bind_part_r;
  logic                      bind_below_r;

  // ---------------------------------------------------------------------------
  // Tracker quota
  // ---------------------------------------------------------------------------

  // The quota is registered from the counts of the previous cycle. A bind in
  // that cycle is not in it yet, so three more versions are registered beside
  // it: for the partition that bound, and for the others after a bind from
  // below or above the binding partition's minimum. The bound partition picks
  // among them.
  //
  // A tracker freed at the port in the same cycle is counted in all four
  // versions, so the next pick can bind it. Each version is computed for no
  // free, a free in its own partition, and a free in another partition at or
  // below its minimum or above it. The free only selects at the register
  // input.
  typedef struct packed {
    logic plain;
    logic self;
    logic below;
    logic above;
  } quota_set_t;

  // A version is built from the count tests of its partition and from three
  // margins of the free count over the reserve. The margins are shared by
  // all partitions, so the offsets of the cases stay off the reserve adder.
  // The free count is the first term of the reserve sum, so each margin is
  // read from the sign and low bits of one result.
  //
  // The reserve sum adds registered gaps. Each gap is formed in the cycle
  // before from the count that held_r takes next and the minimum of that
  // cycle, so a written minimum reaches the sum one cycle after the count
  // tests.
  function automatic quota_set_t quota_of(logic part_fits, logic part_fits_next,
                                          logic part_below, logic part_below_next,
                                          logic margin_one, logic margin_two,
                                          logic margin_room, logic margin_room_next);
    quota_set_t set;
    set.plain = part_fits && margin_one && (part_below || margin_room);
    set.self  = part_fits_next && margin_two
             && (part_below_next || (part_below ? margin_room : margin_room_next));
    set.below = part_fits && margin_two && (part_below || margin_room);
    set.above = part_fits && margin_two && (part_below || margin_room_next);
    return set;
  endfunction

  balance_t                    balance;
  logic       [PARTITIONS-1:0] below_min;
  logic       [PARTITIONS-1:0] at_min;
  logic       [PARTITIONS-1:0] below_next;
  logic       [PARTITIONS-1:0] fits;
  logic       [PARTITIONS-1:0] fits_next;
  logic       [PARTITIONS-1:0] fits_freed;
  logic                        free_one;
  logic                        free_two;
  logic                        margin_ge0;
  logic                        margin_gt0;
  logic                        margin_gt1;
  quota_set_t [PARTITIONS-1:0] set_none;
  quota_set_t [PARTITIONS-1:0] set_own;
  quota_set_t [PARTITIONS-1:0] set_other_at;
  quota_set_t [PARTITIONS-1:0] set_other_above;
  quota_set_t [PARTITIONS-1:0] set_free;
  quota_set_t [PARTITIONS-1:0] set_nxt;
  logic       [PARTITIONS-1:0] free_part_vec;
  logic                        free_at_min;
  logic       [PARTITIONS-1:0] bind_below_free;
  part_t                       free_part;
  logic       [PARTITIONS-1:0] quota_nxt;
  logic       [PARTITIONS-1:0] quota_self_nxt;
  logic       [PARTITIONS-1:0] quota_below_nxt;
  logic       [PARTITIONS-1:0] quota_above_nxt;
  logic       [PARTITIONS-1:0] quota;

  always_comb begin
    balance = balance_t'(free_r);
    for (int p = 0; p < PARTITIONS; p++) begin
      below_min[p]  = held_r[p] < count_t'(i_part_min[p]);
      at_min[p]     = held_r[p] <= count_t'(i_part_min[p]);
      below_next[p] = held_r[p] + count_t'(1) < count_t'(i_part_min[p]);
      fits[p]       = held_r[p] < count_t'(i_part_max[p]);
      fits_next[p]  = held_r[p] + count_t'(1) < count_t'(i_part_max[p]);
      fits_freed[p] = held_r[p] <= count_t'(i_part_max[p]);
      balance -= balance_t'(gap_r[p]);
    end

    // Free count against the reserve
    free_one   = free_r >= count_t'(1);
    free_two   = free_r >= count_t'(2);
    margin_ge0 = !balance[SUM_W];
    margin_gt0 = margin_ge0 && (balance != '0);
    margin_gt1 = margin_ge0 && (balance[SUM_W-1:1] != '0);

    // Four cases of the free
    for (int p = 0; p < PARTITIONS; p++) begin
      set_none[p] = quota_of(
        .part_fits(fits[p]),
        .part_fits_next(fits_next[p]),
        .part_below(below_min[p]),
        .part_below_next(below_next[p]),
        .margin_one(free_one),
        .margin_two(free_two),
        .margin_room(margin_gt0),
        .margin_room_next(margin_gt1)
      );
      set_own[p] = quota_of(
        .part_fits(fits_freed[p]),
        .part_fits_next(fits[p]),
        .part_below(at_min[p]),
        .part_below_next(below_min[p]),
        .margin_one(1'b1),
        .margin_two(free_one),
        .margin_room(at_min[p] ? margin_gt0 : margin_ge0),
        .margin_room_next(at_min[p] ? margin_gt1 : margin_gt0)
      );
      set_other_at[p] = quota_of(
        .part_fits(fits[p]),
        .part_fits_next(fits_next[p]),
        .part_below(below_min[p]),
        .part_below_next(below_next[p]),
        .margin_one(1'b1),
        .margin_two(free_one),
        .margin_room(margin_gt0),
        .margin_room_next(margin_gt1)
      );
      set_other_above[p] = quota_of(
        .part_fits(fits[p]),
        .part_fits_next(fits_next[p]),
        .part_below(below_min[p]),
        .part_below_next(below_next[p]),
        .margin_one(1'b1),
        .margin_two(free_one),
        .margin_room(margin_ge0),
        .margin_room_next(margin_gt0)
      );
    end

    // Late select by the free
    //
    // The free flag comes from the read data handshake, which waits on the
    // data store's ready for the beat in the register. The freed partition is
    // therefore decoded from the tracker alone, and the flag only picks
    // between the two finished versions at the register input.
    free_part     = bound_part_r[i_free_trk];
    free_part_vec = PARTITIONS'(1) << free_part;
    free_at_min   = |(free_part_vec & at_min);
    for (int p = 0; p < PARTITIONS; p++) begin
      if (free_part_vec[p]) begin
        set_free[p] = set_own[p];
      end else if (free_at_min) begin
        set_free[p] = set_other_at[p];
      end else begin
        set_free[p] = set_other_above[p];
      end
      set_nxt[p]         = i_free_valid ? set_free[p] : set_none[p];
      quota_nxt[p]       = set_nxt[p].plain;
      quota_self_nxt[p]  = set_nxt[p].self;
      quota_below_nxt[p] = set_nxt[p].below;
      quota_above_nxt[p] = set_nxt[p].above;
      bind_below_free[p] = free_part_vec[p] ? at_min[p] : below_min[p];
    end

    quota = quota_r;
    if (bind_r) begin
      quota = bind_below_r ? quota_below_r : quota_above_r;
      quota[bind_part_r] = quota_self_r[bind_part_r];
    end
  end

  // ---------------------------------------------------------------------------
  // Quota per entry
  // ---------------------------------------------------------------------------

  // Each entry looks up its partition in all four registered quota vectors
  // at once, and the bind of the last cycle only selects among the four
  // results, as it does for the partition flags above.
  logic [MISS_ENTRIES-1:0][  PARTITIONS-1:0] part_vec;
  logic [  PARTITIONS-1:0][MISS_ENTRIES-1:0] part_col;
  logic [MISS_ENTRIES-1:0]                   entry_plain;
  logic [MISS_ENTRIES-1:0]                   entry_self;
  logic [MISS_ENTRIES-1:0]                   entry_below;
  logic [MISS_ENTRIES-1:0]                   entry_above;
  logic [MISS_ENTRIES-1:0]                   entry_bound;
  logic [MISS_ENTRIES-1:0]                   entry_quota;

  always_comb begin
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      part_vec[e]    = PARTITIONS'(1) << i_part[e];
      entry_plain[e] = |(part_vec[e] & quota_r);
      entry_self[e]  = |(part_vec[e] & quota_self_r);
      entry_below[e] = |(part_vec[e] & quota_below_r);
      entry_above[e] = |(part_vec[e] & quota_above_r);
      entry_bound[e] = i_part[e] == bind_part_r;
      if (!bind_r) begin
        entry_quota[e] = entry_plain[e];
      end else if (entry_bound[e]) begin
        entry_quota[e] = entry_self[e];
      end else begin
        entry_quota[e] = bind_below_r ? entry_below[e] : entry_above[e];
      end
      for (int p = 0; p < PARTITIONS; p++) begin
        part_col[p][e] = part_vec[e][p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest waiting entry
  // ---------------------------------------------------------------------------

  // Waiting entries keep their request until they are picked, so their pick
  // starts from registers alone. A request that arrives this cycle (a victim
  // resolved in this cycle) only takes part in the lowest-index pick among
  // the entering entries, which is used when no waiting entry is eligible.
  logic  [MISS_ENTRIES-1:0] enter;
  logic  [MISS_ENTRIES-1:0] eligible_wait;
  logic  [MISS_ENTRIES-1:0] eligible_enter;
  logic  [MISS_ENTRIES-1:0] oldest_wait;
  logic  [MISS_ENTRIES-1:0] first_enter;
  logic  [MISS_ENTRIES-1:0] pick_vec;
  logic  [  PARTITIONS-1:0] pick_part_vec;
  logic                     any_wait;
  logic                     any_enter;
  part_t                    pick_part;
  ent_t                     ar_pick;
  addr_t                    ar_addr;
  logic                     ar_load;
  trk_t                     trk_pick;
  logic                     ar_valid_r;
  trk_t                     ar_trk_r;
  addr_t                    ar_addr_r;

  always_comb begin
    enter          = i_ar_req & ~waiting_r;
    eligible_wait  = waiting_r & entry_quota;
    eligible_enter = enter & entry_quota;
    any_wait       = |eligible_wait;
    any_enter      = |eligible_enter;

    for (int e = 0; e < MISS_ENTRIES; e++) begin
      oldest_wait[e] = eligible_wait[e] && ((older_r[e] & eligible_wait) == '0);
    end

    first_enter = first_ent_vec(eligible_enter);
    pick_vec = any_wait ? oldest_wait : first_enter;
    ar_load  = (any_wait || any_enter) && (!ar_valid_r || i_ar_ready);
    trk_pick = first_trk(~busy_r);

    for (int p = 0; p < PARTITIONS; p++) begin
      pick_part_vec[p] = |(pick_vec & part_col[p]);
    end
    pick_part = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      pick_part |= pick_part_vec[p] ? part_t'(p) : '0;
    end
    ar_pick = '0;
    ar_addr = '0;
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      ar_pick |= pick_vec[e] ? ent_t'(e) : '0;
      ar_addr |= pick_vec[e] ? i_addr[e] : '0;
    end
  end

  // An entry entering the wait is younger than every entry already waiting,
  // and entries entering together are ordered by index
  always_comb begin
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      older_nxt[e] = i_ar_req[e] ? (older_r[e] & i_ar_req) : '0;
      if (enter[e]) begin
        older_nxt[e] = waiting_r & i_ar_req;
        for (int f = 0; f < e; f++) begin
          older_nxt[e][f] = older_nxt[e][f] || enter[f];
        end
      end
      if (ar_load) begin
        older_nxt[e] = older_nxt[e] & ~pick_vec;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read beats
  // ---------------------------------------------------------------------------

  logic r_take;
  logic r_err_any;
  logic r_last;

  logic [MISS_ENTRIES-1:0] r_sel;
  logic                    r_read_err;
  logic                    r_beat;
  logic                    r_fill;
  fptr_t                   r_fptr;
  logic                    r_forward;
  slot_t                   r_slot;
  id_t                     r_id;

  // The entry fields are selected one-hot, because MISS_ENTRIES is not a
  // power of two and an indexed read could pass the end of the arrays
  always_comb begin
    r_sel      = MISS_ENTRIES'(1) << i_r_ent;
    r_read_err = 1'b0;
    r_beat     = 1'b0;
    r_fill     = 1'b0;
    r_fptr     = '0;
    r_forward  = 1'b0;
    r_slot     = '0;
    r_id       = '0;
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      if (r_sel[e]) begin
        r_read_err |= i_read_err[e];
        r_beat     |= i_beat[e];
        r_fill     |= i_fill[e];
        r_fptr     |= i_fptr[e];
        r_forward  |= i_forward[e];
        r_slot     |= i_slot[e];
        r_id       |= i_id[e];
      end
    end
  end

  assign r_take    = i_r_valid && i_rbeat_ready;
  assign r_err_any = i_r_err || r_read_err;
  assign r_last    = r_take && r_beat;

  always_comb begin
    o_rbeat_valid   = i_r_valid;
    o_rbeat         = '0;
    o_rbeat.trk     = i_r_trk;
    o_rbeat.beat    = r_beat;
    o_rbeat.data    = i_r_data;
    o_rbeat.err     = r_err_any;
    o_rbeat.fill    = r_fill && !r_err_any;
    o_rbeat.fptr    = r_fptr;
    o_rbeat.forward = r_forward;
    o_rbeat.slot    = r_slot;
    o_rbeat.id      = r_id;
  end

  assign o_r_take = r_take;
  assign o_r_err  = r_err_any;

  // ---------------------------------------------------------------------------
  // Tracker next state
  // ---------------------------------------------------------------------------

  // A tracker is freed when its last beat is accepted at the port, while
  // that beat still waits in the read data register. The beat keeps the
  // entry it looked up, so the tracker can be bound again from the next cycle.
  always_comb begin
    busy_nxt = busy_r;
    free_nxt = free_r;

    if (i_free_valid) begin
      busy_nxt[i_free_trk] = 1'b0;
      free_nxt += count_t'(1);
    end

    if (ar_load) begin
      busy_nxt[trk_pick] = 1'b1;
      free_nxt -= count_t'(1);
    end
  end

  // Each count takes one of three values, so the late bind and free flags
  // only select, for the count and for its gap below the minimum
  logic   [PARTITIONS-1:0] held_up;
  logic   [PARTITIONS-1:0] held_down;
  count_t [PARTITIONS-1:0] gap_same;
  count_t [PARTITIONS-1:0] gap_up;
  count_t [PARTITIONS-1:0] gap_down;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      gap_same[p] = below_min[p] ? count_t'(i_part_min[p]) - held_r[p] : '0;
      gap_up[p]   = below_next[p] ? count_t'(i_part_min[p]) - held_r[p] - count_t'(1) : '0;
      gap_down[p] = at_min[p] ? count_t'(i_part_min[p]) - held_r[p] + count_t'(1) : '0;
    end
  end

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      held_up[p]   = ar_load && pick_part_vec[p];
      held_down[p] = i_free_valid && free_part_vec[p];
      if (held_up[p] && !held_down[p]) begin
        held_nxt[p] = held_r[p] + count_t'(1);
        gap_nxt[p]  = gap_up[p];
      end else if (held_down[p] && !held_up[p]) begin
        held_nxt[p] = held_r[p] - count_t'(1);
        gap_nxt[p]  = gap_down[p];
      end else begin
        held_nxt[p] = held_r[p];
        gap_nxt[p]  = gap_same[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= '0;
      held_r        <= '0;
      gap_r         <= '0;
      free_r        <= count_t'(TRACKERS);
      waiting_r     <= '0;
      quota_r       <= '0;
      quota_self_r  <= '0;
      quota_below_r <= '0;
      quota_above_r <= '0;
      bind_r        <= 1'b0;
      bind_part_r   <= '0;
      bind_below_r  <= 1'b0;
      ar_valid_r    <= 1'b0;
      o_rd_err      <= 1'b0;
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        older_r[e] <= '0;
      end
    end else begin
      busy_r        <= busy_nxt;
      held_r        <= held_nxt;
      gap_r         <= gap_nxt;
      free_r        <= free_nxt;
      waiting_r     <= i_ar_req & ~({MISS_ENTRIES{ar_load}} & pick_vec);
      quota_r       <= quota_nxt;
      quota_self_r  <= quota_self_nxt;
      quota_below_r <= quota_below_nxt;
      quota_above_r <= quota_above_nxt;
      bind_r        <= ar_load;
      bind_part_r   <= pick_part;
      bind_below_r  <= i_free_valid ? |(pick_part_vec & bind_below_free) :
                                      |(pick_part_vec & below_min);
      o_rd_err      <= r_last && r_err_any;
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        older_r[e] <= older_nxt[e];
      end
      if (ar_load) begin
        ar_valid_r <= 1'b1;
      end else if (i_ar_ready) begin
        ar_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      bound_ent_r[trk_pick]  <= ar_pick;
      bound_part_r[trk_pick] <= pick_part;
      ar_trk_r               <= trk_pick;
      ar_addr_r              <= ar_addr;
    end
  end

  assign o_ar_load     = ar_load;
  assign o_ar_pick_vec = pick_vec;
  assign o_ar_valid    = ar_valid_r;
  assign o_ar_trk      = ar_trk_r;
  assign o_ar_addr     = ar_addr_r;
  assign o_rid_ent     = bound_ent_r[i_rid];
  assign o_trk_busy    = busy_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  count_t busy_count;
  count_t held_sum;
  sum_t   held_gap_sum;

  always_comb begin
    busy_count   = '0;
    held_sum     = '0;
    held_gap_sum = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      busy_count += count_t'(busy_r[t]);
    end
    for (int p = 0; p < PARTITIONS; p++) begin
      held_sum += held_r[p];
      if (held_r[p] < count_t'(i_part_min[p])) begin
        held_gap_sum += sum_t'(i_part_min[p]) - sum_t'(held_r[p]);
      end
    end
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar_trk
  ) && $stable(
      o_ar_addr
  ))
  else $error("dbl_mshr_read: read address changed while stalled");

  a_bind_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_load |-> !busy_r[trk_pick])
  else $error("dbl_mshr_read: bind of a busy tracker");

  a_trk_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (busy_count + free_r == count_t'(TRACKERS)) && (held_sum == busy_count))
  else $error("dbl_mshr_read: tracker counts disagree");

  // A last beat in the read data register has already freed its tracker
  a_beat_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid && !r_beat |-> busy_r[i_r_trk] && (bound_ent_r[i_r_trk] == i_r_ent))
  else $error("dbl_mshr_read: read beat of an unbound tracker");

  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> busy_r[i_free_trk])
  else $error("dbl_mshr_read: free of an unbound tracker");

  // An entry has a tracker while its read is outstanding, up to the
  // acceptance of its last beat
  logic [MISS_ENTRIES-1:0] bound_once;
  logic [MISS_ENTRIES-1:0] bound_twice;

  always_comb begin
    bound_once  = '0;
    bound_twice = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (busy_r[t]) begin
        bound_twice[bound_ent_r[t]] = bound_twice[bound_ent_r[t]] || bound_once[bound_ent_r[t]];
        bound_once[bound_ent_r[t]]  = 1'b1;
      end
    end
  end

  logic [MISS_ENTRIES-1:0] last_waiting;

  assign last_waiting = (i_r_valid && r_beat) ? r_sel : '0;

  a_bound_iff_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bound_once == (i_rdata & ~last_waiting)) && (bound_twice == '0))
  else $error("dbl_mshr_read: tracker binding differs from the outstanding reads");

  // Each registered gap is the current count against the minimum of the
  // cycle before
  logic   [PARTITIONS-1:0][TRK_W:0] min_last_r;
  count_t [PARTITIONS-1:0]          gap_ref;

  always_ff @(posedge i_clk) begin
    min_last_r <= i_part_min;
  end

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      gap_ref[p] = (held_r[p] < count_t'(min_last_r[p])) ? count_t'(min_last_r[p]) - held_r[p] : '0;
    end
  end

  a_gap_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> gap_r == gap_ref)
  else $error("dbl_mshr_read: registered reserve gap differs from the count");

  // The frees and the bind of the last cycle are both in the quota, so it
  // matches the rule on the current counts. The reserve sum in it was formed
  // from gaps registered against the minimums of two cycles back, and the
  // gaps reset to zero, so the check waits two cycles after reset and after
  // a change of a minimum. A changed maximum is exact after one cycle.
  logic [PARTITIONS-1:0] rule_quota;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      rule_quota[p] = (held_r[p] < count_t'(i_part_max[p])) && (free_r != '0)
                   && ((held_r[p] < count_t'(i_part_min[p])) || (sum_t'(free_r) > held_gap_sum));
    end
  end

  a_quota_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $past(i_rst_n, 2) && $stable(i_part_min) && $past($stable(i_part_min))
    && $stable(i_part_max) |-> quota == rule_quota)
  else $error("dbl_mshr_read: tracker quota differs from the rule on the counts");

  a_pick_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_load |-> $onehot(pick_vec))
  else $error("dbl_mshr_read: no single oldest waiting entry");

  a_wait_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (waiting_r & ~i_ar_req) == '0)
  else $error("dbl_mshr_read: a waiting entry dropped its read request");

  // Reference pick over all requests at once: the oldest eligible waiting
  // entry, else the lowest eligible entering one
  logic [MISS_ENTRIES-1:0] ref_eligible;
  logic [MISS_ENTRIES-1:0] ref_pick_vec;
  logic                    ref_waiting_eligible;

  always_comb begin
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      ref_eligible[e] = i_ar_req[e] && quota[i_part[e]];
    end
    ref_waiting_eligible = |(ref_eligible & waiting_r);
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      ref_pick_vec[e] = ref_eligible[e] && ((older_r[e] & ref_eligible) == '0)
                     && (waiting_r[e] || !ref_waiting_eligible);
    end
  end

  a_pick_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ar_load == ((ref_eligible != '0) && (!ar_valid_r || i_ar_ready)))
    && (!ar_load || ((ar_pick == first_ent(
      ref_pick_vec
  )) && (pick_part == i_part[ar_pick]) && (ar_addr == i_addr[ar_pick]))))
  else $error("dbl_mshr_read: pick differs from the reference");
`endif

endmodule
