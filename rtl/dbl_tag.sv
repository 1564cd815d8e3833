// =============================================================================
// dbl_tag.sv
// Two-skew tag lookup pipeline and decision
// =============================================================================

module dbl_tag
  import dbl_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Lookup from the index stages
  input  logic                   i_valid,
  output logic                   o_ready,
  input  req_t                   i_req,
  input  set_t [SKEWS-1:0]       i_set,
  input  spread_t [SKEWS-1:0]    i_spread,

  // Modes
  input  waycnt_t                i_usable_ways,
  input  logic                   i_tie_skew1,
  input  logic [1:0]             i_reloc_attempts,

  // Regions and held entries for the conflict choice
  input  bitmap_t [PARTITIONS-1:0] i_part_bitmap,
  input  logic [MISS_ENTRIES-1:0]    i_lock_valid,
  input  fptr_t [MISS_ENTRIES-1:0]   i_lock_fptr,

  // Tracker search from the compare stage, result one cycle later
  output logic                   o_search_valid,
  output addr_t                  o_search_addr,
  output logic                   o_search_replay,
  output ent_t                   o_search_trk,
  output logic [1:0]             o_search_gen,
  input  search_t                i_search,
  output logic [MISS_ENTRIES-1:0]    o_search_pin,

  // Victim draw, candidate registered a stage ahead
  output part_t                  o_draw_part,
  output logic                   o_draw_take,
  input  logic                   i_draw_valid,
  input  fptr_t                  i_draw_fptr,
  input  logic                   i_draw_tie,
  input  logic                   i_draw_empty,
  input  logic                   i_draw_locked,
  input  logic                   i_draw_next_valid,
  input  fptr_t                  i_draw_next_fptr,
  input  logic                   i_draw_next_tie,
  input  logic                   i_draw_next_locked,
  input  logic [15:0]            i_draw_scale,

  // Relocation index of the other skew
  output logic                   o_reloc_idx_valid,
  input  logic                   i_reloc_idx_ready,
  output logic                   o_reloc_idx_skew,
  output addr_t                  o_reloc_idx_addr,
  output dom_t                   o_reloc_idx_dom,
  input  logic                   i_reloc_set_valid,
  input  set_t                   i_reloc_set,

  // Relocation move through the install engine
  output logic                   o_hold,
  input  logic                   i_repl_quiet,
  output logic                   o_move_valid,
  input  logic                   i_move_ready,
  output fptr_t                  o_move_fptr,
  output rptr_t                  o_move_from,
  output rptr_t                  o_move_to,
  output addr_t                  o_move_addr,
  output dom_t                   o_move_dom,
  input  logic                   i_move_done,

  // Tracker allocation
  input  logic                   i_alloc_ok,
  input  ent_t                   i_alloc_trk,

  // Write-back reservations
  input  logic [WBB_W:0]         i_wbb_avail,
  output logic                   o_wbb_claim,

  // Decision outputs
  output logic                   o_dec_valid,
  output dec_t                   o_dec,
  output logic                   o_rcmd_valid,
  input  logic                   i_rcmd_ready,
  output rcmd_t                  o_rcmd,
  output logic                   o_dcmd_valid,
  input  logic                   i_dcmd_ready,
  output dcmd_t                  o_dcmd,
  output logic                   o_credit_valid,
  output part_t                  o_credit_part,

  // Maintenance port
  input  maint_op_t [MAINT_OPS-1:0] i_maint,
  output logic                   o_maint_ready,
  output tag_t                   o_maint_rdata,
  input  retire_t                i_maint_retire,

  // Status and events
  output logic                   o_clear_done,
  output events_t                o_events,
  output logic                   o_conflict_valid,
  output dom_t                   o_conflict_dom
);


  // ---------------------------------------------------------------------------
  // Constants and local types
  // ---------------------------------------------------------------------------

  localparam int unsigned PEND_DEPTH = 8;
  localparam int unsigned PEND_W = $clog2(PEND_DEPTH);
  localparam int unsigned DRAW_TRIES = 4;
  localparam int unsigned TRY_W = $clog2(DRAW_TRIES);

  // Pending install or invalidation
  typedef struct packed {
    fptr_t busy;
    logic  claim;
    rptr_t loc;
  } pend_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  // RAM array
  logic                          clear_done;
  logic                          lookup_en;
  set_t    [SKEWS-1:0]           lookup_set;
  tag_t    [SKEWS-1:0][WAYS-1:0] rd_tag;

  // Lookup control
  logic                          maint_cycle;
  logic    [PEND_W-1:0]          pend_second;
  logic                          retire_first;
  logic                          retire_second;
  logic                          lookup_free;
  logic                          lookup_d;
  logic                          lookup_c;
  logic                          accept;
  logic                          d_reread;
  logic                          d_free;
  logic                          c_move;
  logic                          c_hold;
  logic                          rd_c_r;
  logic                          rd_d_r;

  // Compare stage
  logic                          c_valid_r;
  req_t                          c_req_r;
  set_t    [SKEWS-1:0]           c_set_r;
  spread_t [SKEWS-1:0]           c_spread_r;
  logic                          cmp_active;
  set_t    [SKEWS-1:0]           cmp_set_r;
  spread_t [SKEWS-1:0]           cmp_spread_r;
  addr_t                         cmp_addr_r;
  dom_t                          cmp_dom_r;
  logic    [PEND_DEPTH-1:0]      pend_live;
  fptr_t   [PEND_DEPTH-1:0]      pend_busy;
  logic    [PEND_DEPTH-1:0]      pend_claim;
  rptr_t   [PEND_DEPTH-1:0]      pend_loc;
  logic    [1:0]                 new_busy_valid;
  fptr_t   [1:0]                 new_busy_fptr;
  logic                          cmp_hit;
  fptr_t                         cmp_hit_fptr;
  rptr_t                         cmp_hit_loc;
  rptr_t   [SKEWS-1:0]           cmp_first_loc;
  logic                          cmp_skew1_more;
  logic                          cmp_count_tie;
  logic                          cmp_conflict;
  logic    [SKEWS-1:0][WAYS-1:0] cmp_cand;
  fptr_t   [SKEWS-1:0][WAYS-1:0] cmp_fptr;
  tag_t    [SKEWS-1:0][WAYS-1:0] cmp_tag;
  logic    [SKEWS-1:0]           cmp_has_invalid;

  // Conflict engine
  logic                          lookup_f;
  logic                          conf_start;
  logic                          conf_clear;
  logic                          conf_busy;
  logic                          conf_done;
  logic                          conf_reloc;
  logic                          conf_choice;
  logic                          conf_lost;
  rptr_t                         conf_loc;
  fptr_t                         conf_fptr;
  logic                          conf_read;
  set_t    [SKEWS-1:0]           conf_set;
  logic                          conf_take;
  logic                          conf_drained;
  logic                          conf_attempt;
  logic                          conf_success;

  // Draw candidate
  logic                          d_refill_r;
  logic                          d_refill_nxt;
  part_t                         draw_part_r;
  part_t                         draw_part_nxt;
  logic                          d_known_nxt;
  logic                          d_cand_valid_nxt;
  logic                          port_c;
  logic                          port_d;
  fptr_t                         cand_fptr;
  logic                          cand_tie;
  logic                          cand_locked;
  logic                          cand_own;

  // Decision stage
  logic                          d_valid_r;
  // The search generation is used in the compare stage only.
  /* verilator lint_off UNUSEDSIGNAL */
  req_t                          d_req_r;
  /* verilator lint_on UNUSEDSIGNAL */
  set_t    [SKEWS-1:0]           d_set_r;
  spread_t [SKEWS-1:0]           d_spread_r;
  logic                          d_first_r;
  logic                          d_stale_r;
  logic                          d_hit_r;
  fptr_t                         d_hit_fptr_r;
  rptr_t                         d_hit_loc_r;
  rptr_t   [SKEWS-1:0]           d_first_loc_r;
  logic                          d_skew1_more_r;
  logic                          d_count_tie_r;
  logic                          d_conflict_r;
  search_t                       d_search_r;
  search_t                       d_search;
  logic                          pin_match_r;
  ent_t                          pin_trk_r;
  logic                          d_fwd_alloc_r;
  logic                          d_fwd_primary_r;
  logic                          d_known_r;
  logic                          d_empty_r;
  logic                          d_cand_valid_r;
  fptr_t                         d_cand_fptr_r;
  logic                          d_cand_tie_r;
  logic                          d_cand_locked_r;
  logic    [TRY_W-1:0]           d_tries_r;
  logic                          d_tie_r;

  // Pending list
  pend_t                         pend_q           [PEND_DEPTH];
  logic    [PEND_DEPTH-1:0]      pend_valid_r;
  logic    [PEND_W-1:0]          pend_head_r;
  logic    [PEND_W-1:0]          pend_tail_r;
  logic                          pend_full;
  logic                          pend_push;
  pend_t                         pend_new;

  // Outcome
  logic                          hit;
  fptr_t                         hit_fptr;
  rptr_t                         hit_loc;
  logic                          tie_bit;
  logic                          pick_skew;
  rptr_t                         claim_loc;
  logic                          is_replay;
  logic                          sel_hit_inv;
  logic                          sel_miss_fill;
  logic                          choice;
  logic                          take_on_fire;
  logic                          take_next;
  logic                          install_on_fire;
  logic                          forward;
  logic                          install;
  logic                          redraw;
  logic                          fire;
  logic                          new_trk;
  logic                          wbb_wait;
  logic                          bump_seq;
  fptr_t                         dec_fptr;

  // ---------------------------------------------------------------------------
  // Tag RAM array
  // ---------------------------------------------------------------------------

  dbl_tag_ram u_ram (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_lookup_en  (lookup_en),
      .i_lookup_set (lookup_set),
      .o_rd_tag     (rd_tag),
      .i_maint      (i_maint),
      .o_maint_rdata(o_maint_rdata),
      .o_clear_done (clear_done)
  );

  assign o_clear_done  = clear_done;
  assign o_maint_ready = clear_done;

  // ---------------------------------------------------------------------------
  // Lookup control
  // ---------------------------------------------------------------------------

  always_comb begin
    maint_cycle = 1'b0;
    for (int m = 0; m < MAINT_OPS; m++) maint_cycle |= i_maint[m].valid;
  end

  // A held compare-stage operation reads its sets again in every lookup cycle,
  // so the RAM address and o_ready wait on the decision's fire.
  assign lookup_free = clear_done && !maint_cycle;
  assign d_reread    = d_valid_r && d_stale_r && !rd_d_r;
  assign d_free      = !d_valid_r || fire;
  assign c_move      = c_valid_r && rd_c_r && d_free;
  assign c_hold      = c_valid_r && !c_move;
  assign o_ready     = lookup_free && !conf_read && !d_reread && !c_hold;
  assign accept      = i_valid && o_ready;
  assign lookup_f    = lookup_free && conf_read;
  assign lookup_d    = lookup_free && !conf_read && d_reread;
  assign lookup_c    = lookup_free && !conf_read && !d_reread && c_hold;
  assign lookup_en   = lookup_f || lookup_d || lookup_c || accept;
  assign lookup_set  = conf_read ? conf_set : (d_reread ? d_set_r : (c_hold ? c_set_r : i_set));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_c_r    <= 1'b0;
      rd_d_r    <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      rd_c_r <= lookup_c || accept;
      rd_d_r <= lookup_d;
      if (accept) c_valid_r <= 1'b1;
      else if (c_move) c_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      c_req_r    <= i_req;
      c_set_r    <= i_set;
      c_spread_r <= i_spread;
    end
  end

  // Compare operand, loaded with the read so that the compare needs no select
  // A conflict-engine read starts at way 0, so a relocation target is the
  // lowest invalid way.
  always_ff @(posedge i_clk) begin
    if (lookup_en) begin
      cmp_set_r    <= lookup_set;
      cmp_spread_r <= conf_read ? '0 : (d_reread ? d_spread_r : (c_hold ? c_spread_r : i_spread));
      cmp_addr_r   <= d_reread ? d_req_r.addr : (c_hold ? c_req_r.addr : i_req.addr);
      cmp_dom_r    <= d_reread ? d_req_r.dom : (c_hold ? c_req_r.dom : i_req.dom);
    end
  end

  // Search from the compare-stage register
  assign o_search_valid  = c_valid_r;
  assign o_search_addr   = c_req_r.addr;
  assign o_search_replay = c_req_r.replay;
  assign o_search_trk    = c_req_r.ent;
  assign o_search_gen    = c_req_r.gen;

  // ---------------------------------------------------------------------------
  // Compare stage
  // ---------------------------------------------------------------------------

  // The compare serves the decision stage in the cycle after its re-read
  assign cmp_active = (c_valid_r && rd_c_r) || (d_valid_r && rd_d_r);

  // Pending list as it stands after this cycle
  always_comb begin
    for (int e = 0; e < PEND_DEPTH; e++) begin
      pend_live[e]  = pend_valid_r[e] && !(retire_first && (pend_head_r == PEND_W'(e))) &&
          !(retire_second && (pend_second == PEND_W'(e)));
      pend_busy[e]  = pend_q[e].busy;
      pend_claim[e] = pend_q[e].claim;
      pend_loc[e]   = pend_q[e].loc;
    end
  end

  // The compare results only move on when the decision fires, so its outcome
  // is forwarded without waiting for the handshakes that let it fire. A stale
  // decision installs nothing, and its own refresh must not see it.
  assign forward           = d_valid_r && !d_stale_r;
  assign new_busy_valid[0] = forward && install_on_fire;
  assign new_busy_fptr[0]  = choice ? conf_fptr : d_cand_fptr_r;
  assign new_busy_valid[1] = forward && sel_hit_inv;
  assign new_busy_fptr[1]  = d_hit_fptr_r;

  dbl_tag_cmp #(
      .PEND_DEPTH(PEND_DEPTH)
  ) u_cmp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_active         (cmp_active),
      .i_tag            (rd_tag),
      .i_set            (cmp_set_r),
      .i_spread         (cmp_spread_r),
      .i_addr           (cmp_addr_r),
      .i_dom            (cmp_dom_r),
      .i_usable_ways    (i_usable_ways),
      .i_maint          (i_maint),
      .i_pend_valid     (pend_live),
      .i_pend_busy      (pend_busy),
      .i_pend_claim     (pend_claim),
      .i_pend_loc       (pend_loc),
      .i_new_busy_valid (new_busy_valid),
      .i_new_busy_fptr  (new_busy_fptr),
      .i_new_claim_valid(new_busy_valid[0]),
      .i_new_claim_loc  (claim_loc),
      .o_hit            (cmp_hit),
      .o_hit_fptr       (cmp_hit_fptr),
      .o_hit_loc        (cmp_hit_loc),
      .o_first_loc      (cmp_first_loc),
      .o_skew1_more     (cmp_skew1_more),
      .o_count_tie      (cmp_count_tie),
      .o_conflict       (cmp_conflict),
      .o_cand           (cmp_cand),
      .o_fptr           (cmp_fptr),
      .o_tag            (cmp_tag),
      .o_has_invalid    (cmp_has_invalid)
  );

  // ---------------------------------------------------------------------------
  // Relocation and conflict choice
  // ---------------------------------------------------------------------------

  // The engine runs while the decision holds at a conflict. A relocation
  // first lets every older tag write finish, so its reads see the tags as a
  // serial order would.
  // The start waits for the decision's own draw, because until then the empty
  // flag may be the one of the partition the port served before.
  assign conf_start = d_valid_r && !d_stale_r && sel_miss_fill && !wbb_wait && !d_empty_r &&
      d_conflict_r && d_known_r && !conf_busy && !conf_done;
  assign conf_clear = fire && conf_done;
  assign conf_drained = (pend_valid_r == '0) && !o_rcmd_valid && i_repl_quiet;

  dbl_tag_conf u_conf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (conf_start),
      .i_clear      (conf_clear),
      .i_attempts   (i_reloc_attempts),
      .i_set        (d_set_r),
      .i_part       (d_req_r.part),
      .o_busy       (conf_busy),
      .o_done       (conf_done),
      .o_reloc      (conf_reloc),
      .o_choice     (conf_choice),
      .o_choice_lost(conf_lost),
      .o_loc        (conf_loc),
      .o_fptr       (conf_fptr),
      .o_read       (conf_read),
      .o_read_set   (conf_set),
      .i_read_taken (lookup_f),
      .i_cand       (cmp_cand),
      .i_fptr       (cmp_fptr),
      .i_tag        (cmp_tag),
      .i_has_invalid(cmp_has_invalid),
      .i_first_loc  (cmp_first_loc),
      .i_draw_valid (i_draw_valid),
      .i_draw_scale (i_draw_scale),
      .o_draw_take  (conf_take),
      .i_part_bitmap(i_part_bitmap),
      .i_lock_valid (i_lock_valid),
      .i_lock_fptr  (i_lock_fptr),
      .i_drained    (conf_drained),
      .o_hold       (o_hold),
      .o_idx_valid  (o_reloc_idx_valid),
      .i_idx_ready  (i_reloc_idx_ready),
      .o_idx_skew   (o_reloc_idx_skew),
      .o_idx_addr   (o_reloc_idx_addr),
      .o_idx_dom    (o_reloc_idx_dom),
      .i_set_valid  (i_reloc_set_valid),
      .i_set_other  (i_reloc_set),
      .o_move_valid (o_move_valid),
      .i_move_ready (i_move_ready),
      .o_move_fptr  (o_move_fptr),
      .o_move_from  (o_move_from),
      .o_move_to    (o_move_to),
      .o_move_addr  (o_move_addr),
      .o_move_dom   (o_move_dom),
      .i_move_done  (i_move_done),
      .o_attempt    (conf_attempt),
      .o_success    (conf_success)
  );

  // ---------------------------------------------------------------------------
  // Draw candidate
  // ---------------------------------------------------------------------------

  // The port shows the compare stage's partition unless the decision stage
  // still lacks its own draw. Both the choice and the partition are
  // registered, formed from the next state of the two stages.
  assign o_draw_part = draw_part_r;
  assign port_c = !d_refill_r || (c_req_r.part == d_req_r.part);
  assign port_d = d_refill_r || !c_valid_r || (c_req_r.part == d_req_r.part);

  // A take in this cycle moves the queue, so the word behind the head is the
  // next operation's candidate. These are used only when the decision fires.
  assign take_next = d_valid_r && take_on_fire;
  assign cand_fptr = take_next ? i_draw_next_fptr : i_draw_fptr;
  assign cand_tie = take_next ? i_draw_next_tie : i_draw_tie;
  assign cand_locked = take_next ? i_draw_next_locked : i_draw_locked;

  // The lock vector misses the decision firing now. Only an install takes, so
  // the word behind the head can only equal the installed entry.
  assign cand_own = take_next ? (install_on_fire && (i_draw_next_fptr == d_cand_fptr_r)) :
      ((sel_hit_inv && (i_draw_fptr == d_hit_fptr_r)) || (choice && (i_draw_fptr == conf_fptr)));

  // ---------------------------------------------------------------------------
  // Decision stage registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      d_first_r <= 1'b0;
      d_stale_r <= 1'b0;
      d_tries_r <= '0;
    end else begin
      d_first_r <= c_move;
      if (c_move) begin
        d_valid_r <= 1'b1;
        d_stale_r <= 1'b0;
        d_tries_r <= '0;
      end else if (fire) begin
        d_valid_r <= 1'b0;
        d_stale_r <= 1'b0;
        d_tries_r <= '0;
      end else begin
        if (rd_d_r) d_stale_r <= 1'b0;
        else if (d_valid_r && maint_cycle) d_stale_r <= 1'b1;
        if (redraw) d_tries_r <= d_tries_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_move) begin
      d_req_r         <= c_req_r;
      d_set_r         <= c_set_r;
      d_spread_r      <= c_spread_r;
      d_fwd_alloc_r   <= d_valid_r && new_trk && (d_req_r.addr == c_req_r.addr);
      d_fwd_primary_r <= d_valid_r && new_trk && is_replay && (d_req_r.ent == c_req_r.ent);
    end

    if (c_move || (d_valid_r && rd_d_r)) begin
      d_hit_r        <= cmp_hit;
      d_hit_fptr_r   <= cmp_hit_fptr;
      d_hit_loc_r    <= cmp_hit_loc;
      d_first_loc_r  <= cmp_first_loc;
      d_skew1_more_r <= cmp_skew1_more;
      d_count_tie_r  <= cmp_count_tie;
      d_conflict_r   <= cmp_conflict;
    end

    if (d_first_r) d_search_r <= i_search;

    if (redraw && d_tries_r == '0) d_tie_r <= d_cand_tie_r;
  end

  // Candidate and partition state
  always_comb begin
    d_known_nxt      = d_known_r;
    d_cand_valid_nxt = d_cand_valid_r;
    if (c_move) begin
      d_known_nxt      = port_c;
      d_cand_valid_nxt = port_c && (take_next ? i_draw_next_valid : i_draw_valid);
    end else if (redraw) begin
      d_cand_valid_nxt = port_d && i_draw_next_valid;
    end else if (d_refill_r) begin
      d_known_nxt      = 1'b1;
      d_cand_valid_nxt = i_draw_valid;
    end else if (!i_draw_valid) begin
      d_cand_valid_nxt = 1'b0;
    end
    // An output taken by the conflict engine moves the queue under the
    // registered candidate, so it is fetched again.
    if (conf_take) begin
      d_known_nxt      = 1'b0;
      d_cand_valid_nxt = 1'b0;
    end
  end

  // Draw port choice of the next cycle
  always_comb begin
    logic    d_valid_nxt;
    logic    c_valid_nxt;
    logic    d_empty_nxt;
    logic    d_hit_nxt;
    logic    d_conflict_nxt;
    op_e     d_op_nxt;
    part_t   d_part_nxt;
    part_t   c_part_nxt;

    d_valid_nxt    = c_move || (d_valid_r && !fire);
    c_valid_nxt    = accept || (c_valid_r && !c_move);
    d_empty_nxt    = (c_move || (!redraw && d_refill_r)) ? i_draw_empty : d_empty_r;
    // Fresh compare results count as a miss that draws, which keeps the
    // compare off this path. A hit without a candidate then holds the port
    // for one cycle.
    d_hit_nxt      = !(c_move || rd_d_r) && d_hit_r;
    d_conflict_nxt = !(c_move || rd_d_r) && d_conflict_r;
    d_op_nxt       = c_move ? c_req_r.op : d_req_r.op;
    d_part_nxt     = c_move ? c_req_r.part : d_req_r.part;
    c_part_nxt     = accept ? i_req.part : c_req_r.part;

    d_refill_nxt = d_valid_nxt && (!d_known_nxt || (!d_cand_valid_nxt && !d_empty_nxt &&
        !d_hit_nxt && (!d_conflict_nxt || conf_reloc) && (d_op_nxt != OP_CLEAN_INV)));
    draw_part_nxt = (d_refill_nxt || !c_valid_nxt) ? d_part_nxt : c_part_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_known_r      <= 1'b0;
      d_cand_valid_r <= 1'b0;
      d_refill_r     <= 1'b0;
      draw_part_r    <= '0;
    end else begin
      d_known_r      <= d_known_nxt;
      d_cand_valid_r <= d_cand_valid_nxt;
      d_refill_r     <= d_refill_nxt;
      draw_part_r    <= draw_part_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_move) begin
      d_empty_r       <= i_draw_empty;
      d_cand_fptr_r   <= cand_fptr;
      d_cand_tie_r    <= cand_tie;
      d_cand_locked_r <= cand_locked || (d_valid_r && cand_own);
    end else if (redraw) begin
      d_cand_fptr_r   <= i_draw_next_fptr;
      d_cand_tie_r    <= i_draw_next_tie;
      d_cand_locked_r <= i_draw_next_locked;
    end else if (d_refill_r) begin
      d_empty_r       <= i_draw_empty;
      d_cand_fptr_r   <= i_draw_fptr;
      d_cand_tie_r    <= i_draw_tie;
      d_cand_locked_r <= i_draw_locked;
    end
  end

  // The search of the first decision cycle arrives now and is kept after it
  assign d_search = d_first_r ? i_search : d_search_r;

  // The result arriving now belongs to the operation searched in the cycle
  // before. Unless that operation fires now, its tracker is pinned from the
  // next cycle, whichever stage holds it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pin_match_r <= 1'b0;
    else pin_match_r <= i_search.match && !(d_first_r && fire);
  end

  always_ff @(posedge i_clk) begin
    pin_trk_r <= i_search.ent;
  end

  // The match of the cycle before covers every tracker in the first cycle
  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      o_search_pin[t] = (pin_match_r && (pin_trk_r == ent_t'(t))) ||
          (d_valid_r && !d_first_r && ((d_search_r.match && (d_search_r.ent == ent_t'(t))) ||
           (d_fwd_alloc_r && (o_dec.ent == ent_t'(t)))));
    end
  end

  // ---------------------------------------------------------------------------
  // Pending list
  // ---------------------------------------------------------------------------

  assign pend_full = &pend_valid_r;

  // A paired maintenance cycle retires the two oldest entries
  assign retire_first  = i_maint_retire != '0;
  assign retire_second = i_maint_retire == retire_t'(2);
  assign pend_second   = pend_head_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
      pend_head_r  <= '0;
      pend_tail_r  <= '0;
    end else begin
      if (pend_push) begin
        pend_valid_r[pend_tail_r] <= 1'b1;
        pend_tail_r               <= pend_tail_r + 1'b1;
      end
      if (retire_first) begin
        pend_valid_r[pend_head_r] <= 1'b0;
        pend_head_r               <= pend_head_r + PEND_W'(i_maint_retire);
      end
      if (retire_second) begin
        pend_valid_r[pend_second] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pend_push) pend_q[pend_tail_r] <= pend_new;
  end

  // ---------------------------------------------------------------------------
  // Skew choice
  // ---------------------------------------------------------------------------

  assign hit = d_hit_r;
  assign hit_fptr = d_hit_fptr_r;
  assign hit_loc = d_hit_loc_r;
  assign tie_bit = (d_tries_r == '0) ? d_cand_tie_r : d_tie_r;
  assign pick_skew = d_skew1_more_r || (d_count_tie_r && (i_tie_skew1 || tie_bit));
  assign claim_loc = conf_done ? conf_loc : (pick_skew ? d_first_loc_r[1] : d_first_loc_r[0]);

  // ---------------------------------------------------------------------------
  // Outcome and output registers
  // ---------------------------------------------------------------------------

  assign is_replay = d_req_r.replay;

  dbl_tag_dec #(
      .DRAW_TRIES(DRAW_TRIES)
  ) u_dec (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (d_valid_r),
      .i_stale          (d_stale_r),
      .i_req            (d_req_r),
      .i_search         (d_search),
      .i_fwd_alloc      (d_fwd_alloc_r),
      .i_fwd_primary    (d_fwd_primary_r),
      .i_hit            (hit),
      .i_hit_fptr       (hit_fptr),
      .i_hit_loc        (hit_loc),
      .i_claim_loc      (claim_loc),
      .i_empty          (d_empty_r),
      .i_conflict       (d_conflict_r),
      .i_known          (d_known_r),
      .i_cand_valid     (d_cand_valid_r),
      .i_cand_fptr      (d_cand_fptr_r),
      .i_cand_locked    (d_cand_locked_r),
      .i_tries          (d_tries_r),
      .i_draw_valid     (i_draw_valid),
      .o_draw_take      (o_draw_take),
      .i_conf_busy      (conf_busy),
      .i_conf_done      (conf_done),
      .i_conf_reloc     (conf_reloc),
      .i_conf_choice    (conf_choice),
      .i_conf_lost      (conf_lost),
      .i_conf_fptr      (conf_fptr),
      .i_conf_take      (conf_take),
      .i_conf_attempt   (conf_attempt),
      .i_conf_success   (conf_success),
      .i_pend_full      (pend_full),
      .i_alloc_ok       (i_alloc_ok),
      .i_alloc_trk      (i_alloc_trk),
      .i_wbb_avail      (i_wbb_avail),
      .o_wbb_claim      (o_wbb_claim),
      .o_fire           (fire),
      .o_install        (install),
      .o_install_on_fire(install_on_fire),
      .o_take_on_fire   (take_on_fire),
      .o_choice         (choice),
      .o_hit_inv        (sel_hit_inv),
      .o_miss_fill      (sel_miss_fill),
      .o_redraw         (redraw),
      .o_new_trk        (new_trk),
      .o_wbb_wait       (wbb_wait),
      .o_bump_seq       (bump_seq),
      .o_fptr           (dec_fptr),
      .o_dec_valid      (o_dec_valid),
      .o_dec            (o_dec),
      .o_rcmd_valid     (o_rcmd_valid),
      .i_rcmd_ready     (i_rcmd_ready),
      .o_rcmd           (o_rcmd),
      .o_dcmd_valid     (o_dcmd_valid),
      .i_dcmd_ready     (i_dcmd_ready),
      .o_dcmd           (o_dcmd),
      .o_credit_valid   (o_credit_valid),
      .o_credit_part    (o_credit_part),
      .o_events         (o_events),
      .o_conflict_valid (o_conflict_valid),
      .o_conflict_dom   (o_conflict_dom)
  );

  // Pending entry
  assign pend_push = fire && bump_seq;
  assign pend_new.busy = dec_fptr;
  assign pend_new.claim = install;
  assign pend_new.loc = install ? claim_loc : hit_loc;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic pend_head_valid;

  assign pend_head_valid = pend_valid_r[pend_head_r];

  a_pend_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_push |-> !pend_full);

  a_pend_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_first |-> pend_head_valid);

  a_pend_underflow_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_second |->
      pend_valid_r[pend_second]);

  a_retire_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_maint_retire) <= MAINT_INSTALLS);

  a_ready_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> clear_done);

  a_lookup_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({lookup_f, lookup_d, lookup_c, accept}));

  a_compare_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_c_r && rd_d_r));

  a_move_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_move |-> !rd_d_r);

  a_conf_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) conf_start |-> d_known_r);

  a_choice_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && choice |->
      i_part_bitmap[d_req_r.part][conf_fptr[FPTR_W-1-:REGION_W]]);
`endif

endmodule
