// =============================================================================
// tag_tb.sv
// Unit testbench of the tag store and decision stage
// =============================================================================

`timescale 1ns / 1ps

module tag_tb;
  import dbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Local types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    fptr_t busy;
    logic  claim;
    rptr_t loc;
  } pend_t;

  typedef struct packed {
    fptr_t fptr;
    logic  tie;
    logic  locked;
  } draw_t;

  typedef struct {
    bit      dec_valid;
    dec_t    dec;
    bit      rcmd_valid;
    rcmd_t   rcmd;
    bit      dcmd_valid;
    dcmd_t   dcmd;
    bit      credit;
    events_t events;
    int      takes;
  } expect_t;

  localparam int unsigned PEND_DEPTH = 8;
  localparam int unsigned DRAW_TRIES = 4;
  localparam int unsigned SETTLE     = 12;
  localparam int unsigned TIMEOUT    = 400;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------

  logic                 clk;
  logic                 rst_n;

  logic                 valid;
  logic                 ready;
  req_t                 req;
  set_t    [SKEWS-1:0]  set_idx;
  spread_t [SKEWS-1:0]  spread_idx;
  waycnt_t              usable_ways;
  logic                 tie_skew1;

  logic                 search_valid;
  addr_t                search_addr;
  logic                 search_replay;
  ent_t                 search_trk;
  logic    [      1:0]  search_gen;
  search_t              search_r;

  part_t                draw_part;
  logic                 draw_take;
  logic                 draw_valid;
  fptr_t                draw_fptr;
  logic                 draw_tie;
  logic                 draw_empty;
  logic                 port_empty;
  logic [PARTITIONS-1:0] empty_parts;
  logic                 draw_locked;
  logic                 draw_next_valid;
  fptr_t                draw_next_fptr;
  logic                 draw_next_tie;
  logic                 draw_next_locked;
  logic [ MISS_ENTRIES-1:0] search_pin;

  logic                 alloc_ok;
  ent_t                 alloc_trk;
  logic [WBB_W:0]       wbb_avail;
  logic                 wbb_claim;

  logic                 dec_valid;
  dec_t                 dec;
  logic                 rcmd_valid;
  logic                 rcmd_ready;
  rcmd_t                rcmd;
  logic                 dcmd_valid;
  logic                 dcmd_ready;
  dcmd_t                dcmd;
  logic                 credit_valid;
  part_t                credit_part;

  maint_op_t [MAINT_OPS-1:0] maint;
  logic                 maint_ready;
  tag_t                 maint_rdata;
  retire_t              maint_retire;

  logic                 clear_done;
  events_t              events;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  dbl_tag u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_valid        (valid),
    .o_ready        (ready),
    .i_req          (req),
    .i_set          (set_idx),
    .i_spread       (spread_idx),
    .i_usable_ways  (usable_ways),
    .i_tie_skew1    (tie_skew1),
    .o_search_valid (search_valid),
    .o_search_addr  (search_addr),
    .o_search_replay(search_replay),
    .o_search_trk   (search_trk),
    .o_search_gen   (search_gen),
    .i_search       (search_r),
    .o_search_pin   (search_pin),
    .o_draw_part    (draw_part),
    .o_draw_take    (draw_take),
    .i_draw_valid   (draw_valid),
    .i_draw_fptr    (draw_fptr),
    .i_draw_tie     (draw_tie),
    .i_draw_empty   (port_empty),
    .i_draw_locked  (draw_locked),
    .i_draw_next_valid (draw_next_valid),
    .i_draw_next_fptr  (draw_next_fptr),
    .i_draw_next_tie   (draw_next_tie),
    .i_draw_next_locked(draw_next_locked),
    .i_alloc_ok     (alloc_ok),
    .i_alloc_trk    (alloc_trk),
    .i_wbb_avail    (wbb_avail),
    .o_wbb_claim    (wbb_claim),
    .o_dec_valid    (dec_valid),
    .o_dec          (dec),
    .o_rcmd_valid   (rcmd_valid),
    .i_rcmd_ready   (rcmd_ready),
    .o_rcmd         (rcmd),
    .o_dcmd_valid   (dcmd_valid),
    .i_dcmd_ready   (dcmd_ready),
    .o_dcmd         (dcmd),
    .o_credit_valid (credit_valid),
    .o_credit_part  (credit_part),
    .i_maint        (maint),
    .o_maint_ready  (maint_ready),
    .o_maint_rdata  (maint_rdata),
    .i_maint_retire (maint_retire),
    .o_clear_done   (clear_done),
    .o_events       (events),
    .i_reloc_attempts (reloc_attempts),
    .i_part_bitmap    (part_bitmap),
    .i_lock_valid     (lock_valid),
    .i_lock_fptr      (lock_fptr),
    .i_draw_scale     (draw_scale),
    .o_reloc_idx_valid(reloc_idx_valid),
    .i_reloc_idx_ready(1'b1),
    .o_reloc_idx_skew (reloc_idx_skew),
    .o_reloc_idx_addr (reloc_idx_addr),
    .o_reloc_idx_dom  (reloc_idx_dom),
    .i_reloc_set_valid(1'b0),
    .i_reloc_set      ('0),
    .o_hold           (hold),
    .i_repl_quiet     (1'b1),
    .o_move_valid     (move_valid),
    .i_move_ready     (1'b0),
    .o_move_fptr      (move_fptr),
    .o_move_from      (move_from),
    .o_move_to        (move_to),
    .o_move_addr      (move_addr),
    .o_move_dom       (move_dom),
    .i_move_done      (1'b0),
    .o_conflict_valid (conflict_valid),
    .o_conflict_dom   (conflict_dom)
  );

  // Conflict engine with relocation off. The partitions have no regions, so
  // every conflict is served uncached, except in the region cases.
  logic [1:0]                reloc_attempts;
  bitmap_t [PARTITIONS-1:0]  part_bitmap;
  logic [MISS_ENTRIES-1:0]       lock_valid;
  fptr_t [MISS_ENTRIES-1:0]      lock_fptr;
  logic [15:0]               draw_scale;
  logic                      reloc_idx_valid;
  logic                      reloc_idx_skew;
  addr_t                     reloc_idx_addr;
  dom_t                      reloc_idx_dom;
  logic                      hold;
  logic                      move_valid;
  fptr_t                     move_fptr;
  rptr_t                     move_from;
  rptr_t                     move_to;
  addr_t                     move_addr;
  dom_t                      move_dom;
  logic                      conflict_valid;
  dom_t                      conflict_dom;

  assign reloc_attempts = '0;
  assign lock_valid     = '0;
  assign lock_fptr      = '0;
  assign draw_scale     = '0;

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------

  int errors;
  int checks;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
    if (errors >= 50) begin
      $display("FAIL tag_unit (stopped after %0d errors)", errors);
      $fatal(1, "tag_unit failed");
    end
  endtask

  task automatic want(input bit cond, input string msg);
    checks++;
    if (!cond) fail(msg);
  endtask

  // ---------------------------------------------------------------------------
  // Tracker stub
  // ---------------------------------------------------------------------------

  // The search result reflects every decision presented up to the searching cycle
  logic  [MISS_ENTRIES-1:0] trk_active;
  addr_t                trk_addr     [MISS_ENTRIES];
  logic  [         1:0] trk_gen      [MISS_ENTRIES];
  logic  [MISS_ENTRIES-1:0] trk_holds;
  fptr_t                trk_hold     [MISS_ENTRIES];
  bit                   stub_alloc_off;
  bit                   stub_lock_on;
  int                   stub_trackers = MISS_ENTRIES;

  function automatic bit dec_creates(input dec_t d);
    return d.kind inside {DEC_ALLOC, DEC_REPLAY_PRIMARY, DEC_WBB_WAIT, DEC_REPLAY_WBB_WAIT};
  endfunction

  function automatic bit dec_new_primary(input dec_t d);
    return d.kind inside {DEC_REPLAY_PRIMARY, DEC_REPLAY_WBB_WAIT};
  endfunction

  always @(posedge clk) begin
    search_t result;
    result = '0;
    if (search_valid) begin
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        bit   active;
        logic [1:0] gen;
        active = trk_active[t];
        gen    = trk_gen[t];
        if (dec_valid && dec_creates(dec) && dec.ent == ent_t'(t)) begin
          active = 1'b1;
          if (dec_new_primary(dec)) gen = gen + 1'b1;
        end
        if (active && trk_addr_of(t) == search_addr && !(search_replay && search_trk == ent_t'(t)))
        begin
          result.match = 1'b1;
          result.ent   = ent_t'(t);
        end
        if (search_replay && search_trk == ent_t'(t) && gen != search_gen) result.squash = 1'b1;
      end
    end
    search_r <= result;
    if (dec_valid && dec_creates(dec)) begin
      trk_active[dec.ent] <= 1'b1;
      trk_addr[dec.ent]   <= dec.addr;
      trk_holds[dec.ent]  <= dec.install || dec.hit;
      trk_hold[dec.ent]   <= dec.fptr;
      if (dec_new_primary(dec)) trk_gen[dec.ent] <= trk_gen[dec.ent] + 1'b1;
    end
  end

  // Address of a tracker including the decision presented this cycle
  function automatic addr_t trk_addr_of(input int t);
    if (dec_valid && dec_creates(dec) && dec.ent == ent_t'(t)) return dec.addr;
    return trk_addr[t];
  endfunction

  function automatic int lowest_free();
    for (int t = 0; t < stub_trackers; t++) begin
      if (!trk_active[t] && !(dec_valid && dec_creates(dec) && dec.ent == ent_t'(t))) return t;
    end
    return -1;
  endfunction

  always_comb begin
    int t;
    t         = lowest_free();
    alloc_ok  = (t >= 0) && !stub_alloc_off;
    alloc_trk = (t >= 0) ? ent_t'(t) : '0;
  end

  task automatic free_trackers();
    trk_active = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Draw source
  // ---------------------------------------------------------------------------

  // Ring of draws, static so that the outputs can be continuous assignments
  localparam int unsigned DRAW_RING = 64;

  draw_t draw_mem [DRAW_RING];
  int    draw_rd;
  int    draw_wr;
  int    takes;

  assign port_empty  = draw_empty || empty_parts[draw_part];
  assign draw_valid  = draw_wr != draw_rd;
  assign draw_fptr   = draw_mem[draw_rd%DRAW_RING].fptr;
  assign draw_tie    = draw_mem[draw_rd%DRAW_RING].tie;

  assign draw_next_valid  = draw_wr - draw_rd > 1;
  assign draw_next_fptr   = draw_mem[(draw_rd+1)%DRAW_RING].fptr;
  assign draw_next_tie    = draw_mem[(draw_rd+1)%DRAW_RING].tie;

  // Entries held by trackers lock a draw, including the decision presented this cycle
  always_comb begin
    draw_locked      = draw_mem[draw_rd%DRAW_RING].locked;
    draw_next_locked = draw_mem[(draw_rd+1)%DRAW_RING].locked;
    if (stub_lock_on) begin
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        if (dec_valid && dec_creates(dec) && dec.ent == ent_t'(t)) begin
          if (dec.install || dec.hit) begin
            if (dec.fptr == draw_fptr) draw_locked = 1'b1;
            if (dec.fptr == draw_next_fptr) draw_next_locked = 1'b1;
          end
        end else if (trk_active[t] && trk_holds[t]) begin
          if (trk_hold[t] == draw_fptr) draw_locked = 1'b1;
          if (trk_hold[t] == draw_next_fptr) draw_next_locked = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && draw_take) begin
      if (!draw_valid) fail("draw taken while not valid");
      else draw_rd <= draw_rd + 1;
      takes++;
    end
  end

  function automatic int draw_count();
    return draw_wr - draw_rd;
  endfunction

  function automatic draw_t draw_peek(input int i);
    return draw_mem[(draw_rd+i)%DRAW_RING];
  endfunction

  task automatic draw_clear();
    draw_rd = draw_wr;
  endtask

  task automatic add_draw(input int fptr, input bit tie, input bit locked);
    draw_t d;
    d.fptr   = fptr_t'(fptr);
    d.tie    = tie;
    d.locked = locked;
    draw_mem[draw_wr%DRAW_RING] = d;
    draw_wr++;
  endtask

  // ---------------------------------------------------------------------------
  // Output monitors and sinks
  // ---------------------------------------------------------------------------

  dec_t    seen_dec    [$];
  rcmd_t   seen_rcmd   [$];
  dcmd_t   seen_dcmd   [$];
  part_t   seen_credit [$];
  events_t seen_events;
  rcmd_t   engine_q    [$];
  int      pairs_done;
  int      rcmd_ready_pct;
  int      dcmd_ready_pct;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dec_valid) seen_dec.push_back(dec);
      if (rcmd_valid && rcmd_ready) begin
        seen_rcmd.push_back(rcmd);
        engine_q.push_back(rcmd);
      end
      if (dcmd_valid && dcmd_ready) seen_dcmd.push_back(dcmd);
      if (credit_valid) seen_credit.push_back(credit_part);
      seen_events = seen_events | events;
      if ((events.hit && events.miss) || events.global_evict || events.writeback)
        fail("bad event pulse");
    end
  end

  bit ready_manual;

  always @(posedge clk) begin
    #0.1;
    if (!ready_manual) begin
      rcmd_ready <= ($urandom_range(99, 0) < rcmd_ready_pct);
      dcmd_ready <= ($urandom_range(99, 0) < dcmd_ready_pct);
    end
  end

  task automatic clear_seen();
    seen_dec.delete();
    seen_rcmd.delete();
    seen_dcmd.delete();
    seen_credit.delete();
    seen_events = '0;
    takes       = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Model of the tag store
  // ---------------------------------------------------------------------------

  tag_t  model_tag  [SKEWS][SETS][WAYS];
  pend_t model_pend [$];
  seq_t  model_seq;

  function automatic bit model_busy(input tag_t t);
    if (!t.valid) return 1'b0;
    foreach (model_pend[e]) if (model_pend[e].busy == t.fptr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit model_claimed(input int s, input set_t set, input int w);
    foreach (model_pend[e]) begin
      if (model_pend[e].claim && model_pend[e].loc.skew == 1'(s) && model_pend[e].loc.set == set &&
          model_pend[e].loc.way == way_t'(w))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected outcome of one lookup decided alone, by the outcome table
  function automatic expect_t predict(input req_t r, input set_t s0, input set_t s1);
    expect_t e;
    set_t    sets      [SKEWS];
    bit      hit;
    fptr_t   hit_fptr;
    rptr_t   hit_loc;
    int      count     [SKEWS];
    int      first     [SKEWS];
    int      start     [SKEWS];
    bit      match;
    ent_t    match_trk;
    bit      squash;
    bit      creates;
    bit      install;
    bit      uncached;
    fptr_t   fptr;
    rptr_t   loc;
    ent_t    owner;
    int      pick;

    sets[0]   = s0;
    sets[1]   = s1;
    e         = '{default: '0};
    hit       = 1'b0;
    hit_fptr  = '0;
    hit_loc   = '0;
    match     = 1'b0;
    match_trk = '0;
    squash    = 1'b0;
    install   = 1'b0;
    uncached  = 1'b0;
    fptr      = '0;
    loc       = '0;

    // Tracker search
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      if (trk_active[t] && trk_addr[t] == r.addr && !(r.replay && r.ent == ent_t'(t))) begin
        match     = 1'b1;
        match_trk = ent_t'(t);
      end
    end
    if (r.replay && trk_gen[r.ent] != r.gen) squash = 1'b1;

    // Tag match and invalid counts
    for (int s = 0; s < SKEWS; s++) begin
      count[s] = 0;
      first[s] = -1;
      start[s] = (int'(spread_idx[s]) * int'(usable_ways)) >> SPREAD_W;
      for (int w = 0; w < WAYS; w++) begin
        tag_t t;
        t = model_tag[s][sets[s]][w];
        if (t.valid && t.dom == r.dom && t.addr == r.addr && !model_busy(t)) begin
          hit      = 1'b1;
          hit_fptr = t.fptr;
          hit_loc  = {1'(s), sets[s], way_t'(w)};
        end
        if (w < int'(usable_ways) && !t.valid && !model_claimed(s, sets[s], w)) begin
          count[s]++;
          if (first[s] < 0) first[s] = w;
        end
      end

      // First invalid usable way at or above the start way, else the lowest
      for (int w = WAYS - 1; w >= start[s]; w--) begin
        if (w < int'(usable_ways) && !model_tag[s][sets[s]][w].valid &&
            !model_claimed(s, sets[s], w)) begin
          first[s] = w;
        end
      end
    end

    owner            = r.replay ? r.ent : ent_t'(lowest_free());
    e.dec.slot       = r.slot;
    e.dec.op         = r.op;
    e.dec.addr       = r.addr;
    e.dec.dom        = r.dom;
    e.dec.id         = r.id;
    e.dec.part       = r.part;
    e.dec.full       = r.full;
    e.dec.ent        = r.ent;
    e.dec.seq        = model_seq;
    e.dcmd.slot      = r.slot;
    e.dcmd.id        = r.id;
    e.dcmd.op        = r.op;
    e.rcmd.ent       = owner;
    e.rcmd.addr      = r.addr;
    e.rcmd.dom       = r.dom;
    e.rcmd.slot      = r.slot;
    e.rcmd.id        = r.id;
    e.rcmd.op        = r.op;
    e.rcmd.seq       = model_seq;
    e.events.stash   = !r.replay && !r.malformed && r.op == OP_STASH;
    creates          = 1'b0;

    if (r.replay && squash) begin
      e.dec_valid = 1'b1;
      e.dec.kind  = DEC_REPLAY_SQUASH;
    end else if (r.replay && r.err) begin
      e.dec_valid   = 1'b1;
      e.dec.kind    = DEC_REPLAY_DONE;
      e.dcmd_valid  = 1'b1;
      e.dcmd.kind   = DC_RESPOND;
      e.dcmd.status = RSP_MEM_ERR;
    end else if (!r.replay && match) begin
      e.dec_valid = 1'b1;
      e.dec.kind  = DEC_MERGE;
      e.dec.ent   = match_trk;
      e.credit    = 1'b1;
      e.events.miss = !r.malformed;
    end else if (r.malformed) begin
      e.dcmd_valid  = 1'b1;
      e.dcmd.kind   = DC_RESPOND;
      e.dcmd.status = RSP_REQ_ERR;
    end else if (hit && r.op != OP_CLEAN_INV) begin
      e.dcmd_valid   = 1'b1;
      e.dcmd.fptr    = hit_fptr;
      e.events.hit   = 1'b1;
      if (r.op == OP_READ) begin
        e.dcmd.kind = DC_READ;
      end else begin
        e.dcmd.kind    = DC_WRITE;
        e.dcmd.respond = 1'b1;
        e.rcmd_valid   = 1'b1;
        e.rcmd.kind    = RC_SET_DIRTY;
        e.rcmd.fptr    = hit_fptr;
        e.rcmd.rptr    = hit_loc;
        e.rcmd.dirty   = 1'b1;
      end
    end else if (r.op == OP_CLEAN_INV) begin
      creates = 1'b1;
      if (hit) begin
        model_seq++;
        e.events.hit = 1'b1;
        e.dec.hit    = 1'b1;
        e.dec.fptr   = hit_fptr;
        e.rcmd_valid = 1'b1;
        e.rcmd.kind  = RC_INVALIDATE;
        e.rcmd.fptr  = hit_fptr;
        e.rcmd.rptr  = hit_loc;
        e.rcmd.seq   = model_seq;
        e.dec.seq    = model_seq;
        model_pend.push_back(pend_t'{busy: hit_fptr, claim: 1'b0, loc: hit_loc});
      end else begin
        e.events.miss = 1'b1;
      end
    end else begin
      creates       = 1'b1;
      e.events.miss = 1'b1;
      if (draw_empty) begin
        uncached = 1'b1;
      end else if (count[0] == 0 && count[1] == 0) begin
        uncached          = 1'b1;
        e.events.conflict = 1'b1;
      end else begin
        bit tie;
        tie      = draw_peek(0).tie;
        uncached = 1'b1;
        for (int i = 0; i < int'(DRAW_TRIES) && uncached; i++) begin
          e.takes++;
          if (i >= draw_count()) begin
            $display("ERROR: test supplied too few draws");
            errors++;
            break;
          end
          if (!draw_peek(i).locked) begin
            uncached = 1'b0;
            install  = 1'b1;
            fptr     = draw_peek(i).fptr;
          end
        end
        if (install) begin
          if (count[1] > count[0]) pick = 1;
          else if (count[0] > count[1]) pick = 0;
          else pick = (tie_skew1 || tie) ? 1 : 0;
          loc = {1'(pick), sets[pick], way_t'(first[pick])};
          model_seq++;
          e.rcmd_valid = 1'b1;
          e.rcmd.kind  = RC_INSTALL;
          e.rcmd.fptr  = fptr;
          e.rcmd.rptr  = loc;
          e.rcmd.seq   = model_seq;
          e.rcmd.write = r.op != OP_READ && r.full;
          e.rcmd.dirty = e.rcmd.write;
          e.dec.seq    = model_seq;
          e.dec.install = 1'b1;
          e.dec.fptr    = fptr;
          e.events.install = 1'b1;
          model_pend.push_back(pend_t'{busy: fptr, claim: 1'b1, loc: loc});
        end
      end
      e.dec.uncached    = uncached;
      e.events.uncached = uncached;
    end

    if (creates) begin
      e.dec_valid = 1'b1;
      e.dec.kind  = r.replay ? DEC_REPLAY_PRIMARY : DEC_ALLOC;
      e.dec.ent   = owner;
      e.dec.wbb_take = e.dec.install || e.dec.hit || (e.dec.uncached && r.op != OP_READ);
    end else if (r.replay && !e.dec_valid) begin
      e.dec_valid = 1'b1;
      e.dec.kind  = DEC_REPLAY_DONE;
    end
    // Hits and misses count at the first decision only
    if (r.replay) begin
      e.events.hit  = 1'b0;
      e.events.miss = 1'b0;
    end
    if (r.replay) e.credit = 1'b0;
    else if (!creates && !(e.dec_valid && e.dec.kind == DEC_MERGE)) e.credit = 1'b1;
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Compare one decision with its expectation
  // ---------------------------------------------------------------------------

  function automatic dec_t dec_mask(input dec_t d);
    dec_t m;
    m = d;
    if (!d.install && !d.hit) m.fptr = '0;
    return m;
  endfunction

  function automatic dcmd_t dcmd_mask(input dcmd_t d);
    dcmd_t m;
    m      = d;
    m.wbb  = '0;
    m.seq  = '0;
    if (d.kind == DC_RESPOND) m.fptr = '0;
    return m;
  endfunction

  task automatic compare(input expect_t e, input string label);
    want(seen_dec.size() == int'(e.dec_valid), $sformatf("%s: %0d decisions, want %0d", label,
                                                         seen_dec.size(), e.dec_valid));
    if (e.dec_valid && seen_dec.size() == 1)
      want(dec_mask(seen_dec[0]) == dec_mask(e.dec), $sformatf(
           "%s: dec %p, want %p", label, seen_dec[0], e.dec));
    want(seen_rcmd.size() == int'(e.rcmd_valid), $sformatf("%s: %0d rcmds, want %0d", label,
                                                           seen_rcmd.size(), e.rcmd_valid));
    if (e.rcmd_valid && seen_rcmd.size() == 1)
      want(seen_rcmd[0] == e.rcmd, $sformatf("%s: rcmd %p, want %p", label, seen_rcmd[0], e.rcmd));
    want(seen_dcmd.size() == int'(e.dcmd_valid), $sformatf("%s: %0d dcmds, want %0d", label,
                                                           seen_dcmd.size(), e.dcmd_valid));
    if (e.dcmd_valid && seen_dcmd.size() == 1)
      want(dcmd_mask(seen_dcmd[0]) == dcmd_mask(e.dcmd), $sformatf(
           "%s: dcmd %p, want %p", label, seen_dcmd[0], e.dcmd));
    want(seen_credit.size() == int'(e.credit), $sformatf("%s: %0d credits, want %0d", label,
                                                         seen_credit.size(), e.credit));
    if (e.credit && seen_credit.size() == 1)
      want(seen_credit[0] == e.dec.part, $sformatf("%s: credit partition", label));
    want(seen_events == e.events, $sformatf("%s: events %p, want %p", label, seen_events,
                                            e.events));
    want(takes == e.takes, $sformatf("%s: %0d draws taken, want %0d", label, takes, e.takes));
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  task automatic step();
    @(posedge clk);
    #0.2;
  endtask

  task automatic idle_inputs();
    valid        = 1'b0;
    req          = '0;
    set_idx      = '0;
    spread_idx   = '0;
    maint        = '0;
    maint_retire = 1'b0;
  endtask

  function automatic req_t make_req(input op_e op, input int addr, input int dom);
    req_t r;
    r      = '0;
    r.op   = op;
    r.addr = addr_t'(addr);
    r.dom  = dom_t'(dom);
    r.slot = slot_t'(addr);
    r.id   = id_t'(addr + 7);
    r.part = part_t'(dom);
    r.full = op == OP_WRITE || op == OP_STASH;
    return r;
  endfunction

  // Offer one lookup and hold it until it is accepted
  task automatic offer(input req_t r, input set_t s0, input set_t s1);
    int wait_cycles;
    valid      = 1'b1;
    req        = r;
    set_idx[0] = s0;
    set_idx[1] = s1;
    wait_cycles = 0;
    #0.5;
    while (!ready) begin
      step();
      #0.5;
      wait_cycles++;
      if (wait_cycles > TIMEOUT) begin
        fail("lookup never accepted");
        break;
      end
    end
    step();
    valid = 1'b0;
  endtask

  // Wait until the decision and its commands have left the outputs
  task automatic settle();
    int quiet;
    int cycles;
    quiet  = 0;
    cycles = 0;
    while (quiet < SETTLE && cycles < TIMEOUT) begin
      step();
      cycles++;
      if (rcmd_valid || dcmd_valid || u_dut.d_valid_r) quiet = 0;
      else quiet++;
    end
    if (cycles >= TIMEOUT) fail("decision stage never drained");
  endtask

  expect_t last;

  task automatic lookup(input req_t r, input set_t s0, input set_t s1, input string label);
    clear_seen();
    last = predict(r, s0, s1);
    offer(r, s0, s1);
    settle();
    compare(last, label);
  endtask

  // Maintenance cycle with up to two operations
  task automatic maint_cycle(input maint_op_t op0, input maint_op_t op1, input bit retire);
    maint[0]     = op0;
    maint[1]     = op1;
    maint_retire = retire;
    for (int m = 0; m < 2; m++) begin
      if (maint[m].valid && maint[m].write)
        model_tag[maint[m].loc.skew][maint[m].loc.set][maint[m].loc.way] = maint[m].wdata;
    end
    if (retire) begin
      if (model_pend.size() == 0) fail("retire with an empty model list");
      else void'(model_pend.pop_front());
    end
    step();
    maint        = '0;
    maint_retire = 1'b0;
  endtask

  function automatic maint_op_t write_op(input rptr_t loc, input tag_t t);
    maint_op_t op;
    op.valid = 1'b1;
    op.write = 1'b1;
    op.loc   = loc;
    op.wdata = t;
    return op;
  endfunction

  task automatic put_tag(input int s, input int set, input int w, input int addr, input int dom,
                         input int fptr);
    tag_t t;
    t.valid = 1'b1;
    t.dom   = dom_t'(dom);
    t.addr  = addr_t'(addr);
    t.fptr  = fptr_t'(fptr);
    maint_cycle(write_op({1'(s), set_t'(set), way_t'(w)}, t), '0, 1'b0);
  endtask

  task automatic clear_tag(input int s, input int set, input int w);
    maint_cycle(write_op({1'(s), set_t'(set), way_t'(w)}, '0), '0, 1'b0);
  endtask

  // Read one way through the maintenance port and compare with the model
  task automatic check_read(input int s, input int set, input int w);
    maint_op_t op;
    tag_t      got;
    tag_t      want_tag;
    op       = '0;
    op.valid = 1'b1;
    op.loc   = {1'(s), set_t'(set), way_t'(w)};
    want_tag = model_tag[s][set][w];
    maint_cycle(op, '0, 1'b0);
    #0.3;
    got = maint_rdata;
    if (!want_tag.valid) want(!got.valid, $sformatf("read %0d/%0d/%0d: valid tag", s, set, w));
    else want(got == want_tag, $sformatf("read %0d/%0d/%0d: %p, want %p", s, set, w, got,
                                         want_tag));
  endtask

  // Install engine stand-in: carries out the oldest taken command
  task automatic engine_one();
    rcmd_t c;
    tag_t  t;
    bit    found;
    rptr_t victim;
    if (engine_q.size() == 0) return;
    c = engine_q.pop_front();
    if (c.kind == RC_INVALIDATE) begin
      maint_cycle(write_op(c.rptr, '0), '0, 1'b1);
    end else if (c.kind == RC_INSTALL) begin
      found  = 1'b0;
      victim = '0;
      for (int s = 0; s < SKEWS; s++) begin
        for (int set = 0; set < SETS; set++) begin
          for (int w = 0; w < WAYS; w++) begin
            if (model_tag[s][set][w].valid && model_tag[s][set][w].fptr == c.fptr) begin
              found  = 1'b1;
              victim = {1'(s), set_t'(set), way_t'(w)};
            end
          end
        end
      end
      t.valid = 1'b1;
      t.dom   = c.dom;
      t.addr  = c.addr;
      t.fptr  = c.fptr;
      if (!found) begin
        maint_cycle(write_op(c.rptr, t), '0, 1'b1);
      end else if (victim.skew == c.rptr.skew && victim.way == c.rptr.way) begin
        maint_cycle(write_op(victim, '0), '0, 1'b0);
        maint_cycle(write_op(c.rptr, t), '0, 1'b1);
      end else begin
        maint_cycle(write_op(victim, '0), write_op(c.rptr, t), 1'b1);
      end
    end
  endtask

  // Tag writes of one taken command, and whether they fit one cycle
  task automatic command_ops(input rcmd_t c, output maint_op_t op0, output maint_op_t op1,
                             output bit one_cycle);
    tag_t  t;
    bit    found;
    rptr_t victim;
    op0       = '0;
    op1       = '0;
    one_cycle = 1'b1;
    if (c.kind == RC_INVALIDATE) begin
      op0 = write_op(c.rptr, '0);
    end else begin
      found  = 1'b0;
      victim = '0;
      for (int s = 0; s < SKEWS; s++) begin
        for (int set = 0; set < SETS; set++) begin
          for (int w = 0; w < WAYS; w++) begin
            if (model_tag[s][set][w].valid && model_tag[s][set][w].fptr == c.fptr) begin
              found  = 1'b1;
              victim = {1'(s), set_t'(set), way_t'(w)};
            end
          end
        end
      end
      t.valid = 1'b1;
      t.dom   = c.dom;
      t.addr  = c.addr;
      t.fptr  = c.fptr;
      if (!found) begin
        op0 = write_op(c.rptr, t);
      end else begin
        op0       = write_op(victim, '0);
        op1       = write_op(c.rptr, t);
        one_cycle = !(victim.skew == c.rptr.skew && victim.way == c.rptr.way);
      end
    end
  endtask

  // Two taken commands in one maintenance cycle when their four RAMs differ,
  // as the install engine pairs them
  task automatic engine_pair();
    rcmd_t     c0;
    rcmd_t     c1;
    maint_op_t ops [4];
    bit        fit0;
    bit        fit1;
    bit        fits;
    if (engine_q.size() < 2) begin
      engine_one();
      return;
    end
    c0 = engine_q[0];
    c1 = engine_q[1];
    command_ops(c0, ops[0], ops[1], fit0);
    command_ops(c1, ops[2], ops[3], fit1);
    fits = fit0 && fit1 && (c0.fptr != c1.fptr) &&
        (c0.kind != RC_SET_DIRTY) && (c1.kind != RC_SET_DIRTY);
    for (int m = 0; m < 4; m++) begin
      for (int n = m + 1; n < 4; n++) begin
        if (ops[m].valid && ops[n].valid && ops[m].loc.skew == ops[n].loc.skew &&
            ops[m].loc.way == ops[n].loc.way)
          fits = 1'b0;
      end
    end
    if (!fits) begin
      engine_one();
      return;
    end
    void'(engine_q.pop_front());
    void'(engine_q.pop_front());
    for (int m = 0; m < 4; m++) maint[m] = ops[m];
    maint_retire = retire_t'(2);
    for (int m = 0; m < 4; m++) begin
      if (maint[m].valid && maint[m].write)
        model_tag[maint[m].loc.skew][maint[m].loc.set][maint[m].loc.way] = maint[m].wdata;
    end
    if (model_pend.size() < 2) fail("paired retire with fewer than two model entries");
    else begin
      void'(model_pend.pop_front());
      void'(model_pend.pop_front());
    end
    pairs_done++;
    step();
    maint        = '0;
    maint_retire = '0;
  endtask

  task automatic engine_all();
    while (engine_q.size() != 0) engine_pair();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle_inputs();
    draw_clear();
    engine_q.delete();
    model_pend.delete();
    trk_active = '0;
    for (int t = 0; t < MISS_ENTRIES; t++) trk_gen[t] = '0;
    model_seq = '0;
    for (int s = 0; s < SKEWS; s++)
    for (int set = 0; set < SETS; set++) for (int w = 0; w < WAYS; w++) model_tag[s][set][w] = '0;
    repeat (3) step();
    rst_n = 1'b1;
  endtask

  // Clear after reset: ready, maintenance and done flags
  task automatic wait_clear();
    int cycles;
    cycles = 0;
    #0.3;
    while (!clear_done) begin
      want(!ready && !maint_ready, "ready during the RAM clear");
      step();
      #0.3;
      cycles++;
      if (cycles > SETS + 8) break;
    end
    want(clear_done && ready && maint_ready && cycles <= SETS + 1, $sformatf(
         "clear took %0d cycles", cycles));
    step();
  endtask

  task automatic check_clear(input int sets_to_read);
    for (int set = 0; set < sets_to_read; set++)
    for (int s = 0; s < SKEWS; s++) for (int w = 0; w < WAYS; w++) check_read(s, set, w);
  endtask

  // Fill usable ways of one set with unrelated valid lines
  int fill_fptr;

  task automatic fill_ways(input int s, input int set, input int from, input int to);
    for (int w = from; w <= to; w++) begin
      fill_fptr++;
      put_tag(s, set, w, 'h3000 + fill_fptr, 200, 1000 + fill_fptr);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------

  task automatic test_hit_miss();
    req_t r;
    put_tag(0, 5, 3, 'h1234, 1, 100);

    r = make_req(OP_READ, 'h1234, 1);
    lookup(r, 5, 9, "read hit");
    want(last.dcmd.kind == DC_READ && last.dcmd.fptr == 100, "model: read hit");

    add_draw(200, 0, 0);
    r = make_req(OP_READ, 'h1234, 2);
    lookup(r, 5, 9, "other domain misses");
    want(last.rcmd.rptr == {1'b1, set_t'(9), way_t'(0)}, "model: install in skew 1 way 0");
    engine_all();

    r = make_req(OP_READ, 'h1234, 1);
    lookup(r, 5, 9, "merge into tracker");
    want(last.dec.kind == DEC_MERGE, "model: merge");
    free_trackers();

    r = make_req(OP_READ, 'h1234, 2);
    lookup(r, 5, 9, "installed line hits");
    want(last.dcmd.fptr == 200, "model: hit on installed line");

    r = make_req(OP_WRITE, 'h1234, 1);
    lookup(r, 5, 9, "write hit");
    r = make_req(OP_STASH, 'h1234, 2);
    r.full = 1'b0;
    lookup(r, 5, 9, "partial stash hit");

    add_draw(201, 0, 0);
    r = make_req(OP_READ, 'h1235, 1);
    lookup(r, 5, 9, "neighbor address misses");
    engine_all();
    free_trackers();

    usable_ways = 8;
    put_tag(1, 9, 11, 'h777, 3, 300);
    r = make_req(OP_READ, 'h777, 3);
    lookup(r, 5, 9, "hit above usable ways");
    want(last.events.hit, "model: hit in way 11");
    usable_ways = WAYS;

    r = make_req(OP_READ, 'h55, 1);
    r.malformed = 1'b1;
    lookup(r, 5, 9, "malformed");

    r = make_req(OP_CLEAN_INV, 'h1234, 1);
    lookup(r, 5, 9, "clean-invalidate hit");
    want(last.rcmd.kind == RC_INVALIDATE && last.rcmd.fptr == 100, "model: invalidate");
    engine_all();
    free_trackers();

    r = make_req(OP_CLEAN_INV, 'h1234, 1);
    lookup(r, 5, 9, "clean-invalidate miss");
    free_trackers();
    r = make_req(OP_READ, 'h1234, 1);
    add_draw(202, 1, 0);
    lookup(r, 5, 9, "read after clean-invalidate misses");
    engine_all();
    free_trackers();
  endtask

  task automatic test_placement();
    req_t r;
    int   addr;
    addr = 'h5000;

    // More invalid ways win in either direction
    fill_ways(0, 20, 0, 3);
    fill_ways(1, 21, 0, 5);
    add_draw(400, 1, 0);
    r = make_req(OP_READ, addr++, 4);
    lookup(r, 20, 21, "skew 0 less loaded");
    want(last.rcmd.rptr == {1'b0, set_t'(20), way_t'(4)}, "model: skew 0 way 4");
    engine_all();

    add_draw(401, 0, 0);
    r = make_req(OP_READ, addr++, 4);
    lookup(r, 20, 22, "skew 1 less loaded");
    want(last.rcmd.rptr == {1'b1, set_t'(22), way_t'(0)}, "model: skew 1 way 0");
    engine_all();

    // Ties by mode and by the tie bit
    fill_ways(0, 30, 0, 2);
    fill_ways(1, 31, 0, 2);
    tie_skew1 = 1'b1;
    add_draw(402, 0, 0);
    r = make_req(OP_WRITE, addr++, 4);
    lookup(r, 30, 31, "tie to skew 1");
    want(last.rcmd.rptr == {1'b1, set_t'(31), way_t'(3)} && last.rcmd.write, "model: tie skew 1");
    engine_all();
    clear_tag(1, 31, 3);
    tie_skew1 = 1'b0;
    add_draw(403, 0, 0);
    r = make_req(OP_READ, addr++, 4);
    lookup(r, 30, 31, "random tie bit 0");
    want(last.rcmd.rptr == {1'b0, set_t'(30), way_t'(3)}, "model: tie bit 0");
    engine_all();
    clear_tag(0, 30, 3);
    add_draw(404, 1, 0);
    r = make_req(OP_READ, addr++, 4);
    lookup(r, 30, 31, "random tie bit 1");
    want(last.rcmd.rptr == {1'b1, set_t'(31), way_t'(3)}, "model: tie bit 1");
    engine_all();
    free_trackers();

    // Usable ways and the lowest hole
    usable_ways = 8;
    fill_ways(0, 40, 0, 7);
    put_tag(1, 41, 0, 'h6000, 9, 500);
    put_tag(1, 41, 1, 'h6001, 9, 501);
    put_tag(1, 41, 3, 'h6002, 9, 502);
    fill_ways(1, 41, 4, 7);
    add_draw(405, 1, 0);
    r = make_req(OP_READ, addr++, 4);
    lookup(r, 40, 41, "lowest hole under usable ways");
    want(last.rcmd.rptr == {1'b1, set_t'(41), way_t'(2)}, "model: skew 1 way 2");
    engine_all();

    // Both sets full: conflict, served uncached without a draw
    add_draw(406, 0, 0);
    r = make_req(OP_READ, addr++, 4);
    lookup(r, 40, 41, "conflict");
    want(last.events.conflict && last.dec.uncached && last.takes == 0, "model: conflict");
    usable_ways = WAYS;
    free_trackers();
    draw_clear();

    // Start way: the first hole at or above it, else the lowest hole
    fill_ways(0, 56, 0, WAYS - 1);
    spread_idx[1] = spread_t'(128);
    add_draw(407, 1, 0);
    r = make_req(OP_READ, addr++, 4);
    lookup(r, 56, 57, "start way");
    want(last.rcmd.rptr == {1'b1, set_t'(57), way_t'(WAYS / 2)}, "model: skew 1 start way");
    engine_all();
    fill_ways(0, 58, 0, WAYS - 1);
    fill_ways(1, 59, WAYS / 2, WAYS - 1);
    put_tag(1, 59, 0, 'h6003, 9, 503);
    spread_idx[1] = spread_t'(255);
    add_draw(408, 1, 0);
    r = make_req(OP_READ, addr++, 4);
    lookup(r, 58, 59, "start way, wrap to the lowest hole");
    want(last.rcmd.rptr == {1'b1, set_t'(59), way_t'(1)}, "model: skew 1 way 1");
    engine_all();
    spread_idx = '0;
    free_trackers();
    draw_clear();
  endtask

  task automatic test_draws();
    req_t r;

    // Two locked draws, then an install with the first draw's tie bit
    fill_ways(0, 50, 0, 1);
    fill_ways(1, 51, 0, 1);
    add_draw(600, 1, 1);
    add_draw(601, 0, 1);
    add_draw(602, 0, 0);
    r = make_req(OP_READ, 'h7000, 5);
    lookup(r, 50, 51, "redraw twice");
    want(last.takes == 3 && last.rcmd.fptr == 602 && last.rcmd.rptr.skew, "model: redraw");
    engine_all();

    // Four locked draws give up
    add_draw(603, 0, 1);
    add_draw(604, 0, 1);
    add_draw(605, 0, 1);
    add_draw(606, 0, 1);
    add_draw(607, 0, 0);
    r = make_req(OP_STASH, 'h7001, 5);
    lookup(r, 50, 51, "four locked draws");
    want(last.takes == 4 && last.dec.uncached, "model: four locked draws");
    want(draw_count() == 1, "fifth draw left in place");
    draw_clear();

    // Empty partition
    draw_empty = 1'b1;
    add_draw(608, 0, 0);
    r = make_req(OP_READ, 'h7002, 5);
    lookup(r, 50, 51, "empty partition");
    want(last.takes == 0 && last.dec.uncached, "model: empty partition");
    draw_empty = 1'b0;
    draw_clear();

    // Draw not yet valid holds the decision
    clear_seen();
    offer(make_req(OP_READ, 'h7003, 5), 50, 51);
    repeat (6) step();
    want(seen_dec.size() == 0 && u_dut.d_valid_r, "decision waits for a draw");
    add_draw(609, 0, 0);
    settle();
    want(seen_dec.size() == 1 && seen_dec[0].install && seen_dec[0].fptr == 609,
         "install after draw arrives");
    want(seen_rcmd.size() == 1 && seen_rcmd[0].rptr == {1'b0, set_t'(50), way_t'(2)},
         "install location after draw arrives");
    model_seq++;
    model_pend.push_back(pend_t'{busy: 609, claim: 1'b1, loc: {1'b0, set_t'(50), way_t'(2)}});
    engine_all();
    free_trackers();
  endtask

  task automatic test_busy_claimed();
    req_t r;
    int   pend_before;

    // A valid line whose entry is the victim of a pending install
    put_tag(0, 60, 0, 'h8000, 6, 700);
    add_draw(700, 0, 0);
    r = make_req(OP_WRITE, 'h8001, 6);
    lookup(r, 60, 61, "install evicting entry 700");
    want(last.rcmd.rptr == {1'b1, set_t'(61), way_t'(0)}, "model: skew 1 way 0");

    // The claimed way is occupied for the next install
    add_draw(701, 0, 0);
    r = make_req(OP_READ, 'h8002, 6);
    lookup(r, 62, 61, "claimed way skipped");
    want(last.rcmd.rptr == {1'b0, set_t'(62), way_t'(0)}, "model: skew 0 way 0");
    add_draw(702, 1, 0);
    r = make_req(OP_READ, 'h8003, 6);
    lookup(r, 60, 61, "claimed and busy ways");
    want(last.rcmd.rptr == {1'b1, set_t'(61), way_t'(1)}, "model: skew 1 way 1");

    // The busy line neither hits nor counts as invalid
    free_trackers();
    add_draw(703, 0, 0);
    r = make_req(OP_READ, 'h8000, 6);
    lookup(r, 60, 63, "busy line misses");
    want(!last.events.hit && last.rcmd.rptr == {1'b1, set_t'(63), way_t'(0)}, "model: busy");
    pend_before = model_pend.size();
    want(pend_before == 4, "model: four pending");

    // Retire everything, the old copy is gone and the new one is placed
    engine_all();
    free_trackers();
    r = make_req(OP_READ, 'h8000, 6);
    lookup(r, 60, 63, "hit after retire");
    want(last.dcmd.fptr == 703, "model: new copy hits");

    // Clean-invalidate makes its entry busy
    r = make_req(OP_CLEAN_INV, 'h8001, 6);
    lookup(r, 60, 61, "clean-invalidate busy");
    free_trackers();
    r = make_req(OP_READ, 'h8001, 6);
    add_draw(704, 0, 0);
    lookup(r, 60, 61, "read of line being invalidated");
    want(!last.events.hit, "model: invalidated line busy");
    engine_all();
    free_trackers();
  endtask

  // Pending list full holds the decision until a retire
  task automatic test_pend_full();
    req_t r;
    for (int i = 0; i < PEND_DEPTH; i++) begin
      add_draw(800 + i, 0, 0);
      r = make_req(OP_READ, 'h9000 + i, 7);
      lookup(r, 70 + i, 90 + i, "fill pending list");
    end
    free_trackers();
    clear_seen();
    add_draw(808, 0, 0);
    r    = make_req(OP_READ, 'h9100, 7);
    last = predict(r, 110, 111);
    offer(r, 110, 111);
    repeat (10) step();
    want(seen_dec.size() == 0 && takes == 0, "decision held while the list is full");
    engine_one();
    settle();
    compare(last, "after one retire");
    engine_all();
    free_trackers();
  endtask

  // Back-to-back decisions that need the forwarding of the output register
  task automatic test_forwarding();
    req_t r0;
    req_t r1;
    ent_t first_trk;

    // Same address, two domains, one cycle apart
    clear_seen();
    add_draw(900, 0, 0);
    add_draw(901, 0, 0);
    r0 = make_req(OP_READ, 'hA000, 1);
    r1 = make_req(OP_READ, 'hA000, 2);
    first_trk = ent_t'(lowest_free());
    offer(r0, 12, 13);
    offer(r1, 12, 13);
    settle();
    want(seen_dec.size() == 2, "two decisions");
    if (seen_dec.size() == 2) begin
      want(seen_dec[0].kind == DEC_ALLOC && seen_dec[0].install, "first allocates");
      want(seen_dec[1].kind == DEC_MERGE && seen_dec[1].ent == first_trk, "second merges");
    end
    want(seen_credit.size() == 1 && takes == 1, "one credit and one draw");
    model_seq++;
    model_pend.push_back(pend_t'{busy: 900, claim: 1'b1, loc: {1'b0, set_t'(12), way_t'(0)}});
    draw_clear();
    engine_all();
    free_trackers();

    // Back-to-back installs drawing the same entry: the second redraws
    clear_seen();
    add_draw(910, 0, 0);
    add_draw(910, 0, 0);
    add_draw(911, 0, 0);
    offer(make_req(OP_READ, 'hA100, 1), 14, 15);
    offer(make_req(OP_READ, 'hA101, 1), 16, 17);
    settle();
    want(seen_rcmd.size() == 2 && takes == 3, "own install counts as locked");
    if (seen_rcmd.size() == 2) want(seen_rcmd[1].fptr == 911, "second install redraws");
    model_seq += 2;
    model_pend.push_back(pend_t'{busy: 910, claim: 1'b1, loc: {1'b0, set_t'(14), way_t'(0)}});
    model_pend.push_back(pend_t'{busy: 911, claim: 1'b1, loc: {1'b0, set_t'(16), way_t'(0)}});
    engine_all();
    free_trackers();

    // A replay that becomes primary squashes the next replay of its tracker
    trk_active[5] = 1'b1;
    trk_addr[5]   = 'hA200;
    draw_empty    = 1'b1;
    r0            = make_req(OP_READ, 'hA200, 3);
    r0.replay     = 1'b1;
    r0.ent        = 5;
    r0.gen        = trk_gen[5];
    r1            = r0;
    r1.slot       = 9;
    clear_seen();
    offer(r0, 18, 19);
    offer(r1, 18, 19);
    settle();
    want(seen_dec.size() == 2, "two replay decisions");
    if (seen_dec.size() == 2) begin
      want(seen_dec[0].kind == DEC_REPLAY_PRIMARY && seen_dec[0].uncached, "replay primary");
      want(seen_dec[1].kind == DEC_REPLAY_SQUASH && seen_dec[1].ent == 5, "next replay squashed");
    end
    want(seen_credit.size() == 0, "replays return no credit");
    draw_empty = 1'b0;

    // The squash also comes from the trackers on a later cycle
    clear_seen();
    lookup(r1, 18, 19, "stale replay");
    want(last.dec.kind == DEC_REPLAY_SQUASH, "model: squash");
    r1.gen = trk_gen[5];
    put_tag(0, 18, 4, 'hA200, 3, 950);
    lookup(r1, 18, 19, "replay hit");
    want(last.dec.kind == DEC_REPLAY_DONE, "model: replay done");
    r1.err = 1'b1;
    lookup(r1, 18, 19, "replay with error");
    free_trackers();
  endtask

  // Decisions that need a write-back entry while none is free
  task automatic test_wbb_wait();
    req_t r;
    ent_t wait_trk;

    wbb_avail = '0;
    clear_seen();
    add_draw(960, 0, 0);
    r        = make_req(OP_WRITE, 'hB000, 1);
    wait_trk = ent_t'(lowest_free());
    offer(r, 20, 21);
    settle();
    want(seen_dec.size() == 1, "one wait decision");
    if (seen_dec.size() == 1) begin
      want(seen_dec[0].kind == DEC_WBB_WAIT && seen_dec[0].ent == wait_trk
           && !seen_dec[0].install && !seen_dec[0].uncached && !seen_dec[0].wbb_take,
           "write miss waits");
    end
    want(seen_rcmd.size() == 0 && seen_dcmd.size() == 0 && seen_credit.size() == 0
         && takes == 0 && seen_events.miss && !seen_events.install, "wait changes nothing");
    draw_clear();

    put_tag(0, 22, 1, 'hB100, 1, 970);
    clear_seen();
    offer(make_req(OP_CLEAN_INV, 'hB100, 1), 22, 23);
    settle();
    want(seen_dec.size() == 1 && seen_dec[0].kind == DEC_WBB_WAIT && seen_dec[0].hit,
         "clean-invalidate hit waits");
    want(seen_rcmd.size() == 0 && seen_events.hit, "no invalidate while it waits");

    draw_empty = 1'b1;
    clear_seen();
    offer(make_req(OP_READ, 'hB200, 1), 24, 25);
    settle();
    want(seen_dec.size() == 1 && seen_dec[0].kind == DEC_ALLOC && seen_dec[0].uncached
         && !seen_dec[0].wbb_take, "read of an empty partition never waits");

    // The replay handed an entry keeps it for an uncached write and returns
    // it for an uncached read
    r.replay   = 1'b1;
    r.ent      = wait_trk;
    r.gen      = trk_gen[wait_trk];
    r.wbb_held = 1'b1;
    clear_seen();
    offer(r, 20, 21);
    settle();
    want(seen_dec.size() == 1 && seen_dec[0].kind == DEC_REPLAY_PRIMARY && seen_dec[0].uncached
         && !seen_dec[0].wbb_take && !seen_dec[0].wbb_drop, "held replay writes uncached");
    want(!seen_events.miss, "replay not counted again");

    r.op   = OP_READ;
    r.full = 1'b0;
    r.gen  = trk_gen[wait_trk];
    clear_seen();
    offer(r, 20, 21);
    settle();
    want(seen_dec.size() == 1 && seen_dec[0].kind == DEC_REPLAY_PRIMARY
         && seen_dec[0].wbb_drop && !seen_dec[0].wbb_take, "held replay returns its entry");

    r.wbb_held = 1'b0;
    r.op       = OP_WRITE;
    r.full     = 1'b1;
    r.gen      = trk_gen[wait_trk];
    clear_seen();
    offer(r, 20, 21);
    settle();
    want(seen_dec.size() == 1 && seen_dec[0].kind == DEC_REPLAY_WBB_WAIT, "replay waits again");
    draw_empty = 1'b0;
    wbb_avail  = (WBB_W + 1)'(WBB_ENTRIES);
    free_trackers();
  endtask

  // Stalls on output backpressure with maintenance cycles in between
  task automatic test_stalls();
    req_t r0;
    req_t r1;
    put_tag(0, 100, 0, 'hB000, 1, 1500);
    put_tag(1, 101, 5, 'hB001, 1, 1501);
    dcmd_ready_pct = 0;
    step();
    r0 = make_req(OP_READ, 'hB000, 1);
    r1 = make_req(OP_WRITE, 'hB001, 1);
    clear_seen();
    offer(r0, 100, 101);
    offer(r1, 100, 101);
    repeat (3) step();
    check_read(0, 100, 0);
    step();
    check_read(1, 101, 5);
    check_read(1, 101, 5);
    repeat (2) step();
    want(seen_dcmd.size() == 0 && u_dut.d_valid_r, "second hit held");
    dcmd_ready_pct = 100;
    settle();
    want(seen_dcmd.size() == 2, "two data commands");
    if (seen_dcmd.size() == 2) begin
      want(seen_dcmd[0].kind == DC_READ && seen_dcmd[0].fptr == 1500, "read hit after stall");
      want(seen_dcmd[1].kind == DC_WRITE && seen_dcmd[1].fptr == 1501, "write hit after stall");
    end
    want(seen_rcmd.size() == 1 && seen_rcmd[0].kind == RC_SET_DIRTY, "set dirty after stall");
    engine_all();
  endtask

  // Data left by a maintenance read must not decide the held op
  task automatic test_stale();
    put_tag(0, 104, 0, 'hB100, 1, 1510);
    put_tag(0, 106, 0, 'hB109, 1, 1511);
    ready_manual = 1'b1;
    dcmd_ready   = 1'b0;
    add_draw(1512, 0, 0);
    clear_seen();
    offer(make_req(OP_READ, 'hB100, 1), 104, 105);
    offer(make_req(OP_READ, 'hB100, 1), 104, 105);
    repeat (2) step();
    want(seen_dcmd.size() == 0 && u_dut.d_valid_r, "hit held behind the data port");
    maint_cycle('{valid: 1'b1, write: 1'b0, loc: {1'b0, set_t'(106), way_t'(0)}, wdata: '0}, '0,
                1'b0);
    dcmd_ready = 1'b1;
    settle();
    ready_manual = 1'b0;
    want(seen_dcmd.size() == 2 && seen_dec.size() == 0 && takes == 0, "two hits after the stall");
    if (seen_dcmd.size() == 2) begin
      want(seen_dcmd[0].kind == DC_READ && seen_dcmd[0].fptr == 1510, "first hit");
      want(seen_dcmd[1].kind == DC_READ && seen_dcmd[1].fptr == 1510, "held hit not stale");
    end
    draw_clear();
  endtask

  // ---------------------------------------------------------------------------
  // Random serialized test
  // ---------------------------------------------------------------------------

  function automatic set_t hash_set(input int addr, input int dom, input int s);
    return set_t'(((addr * 7 + dom * 3 + s * 5) % 2) + 120 + s * 3);
  endfunction

  task automatic test_random(input int ops);
    req_t r;
    int   addr;
    int   dom;
    int   fptr_next;
    fptr_next      = 1;
    rcmd_ready_pct = 60;
    dcmd_ready_pct = 60;
    for (int n = 0; n < ops; n++) begin
      addr        = $urandom_range(11, 0);
      dom         = $urandom_range(1, 0);
      usable_ways = waycnt_t'($urandom_range(WAYS, 8));
      spread_idx  = {spread_t'($urandom), spread_t'($urandom)};
      tie_skew1   = $urandom_range(3, 0) == 0;
      r           = make_req(op_e'($urandom_range(3, 0)), 'hC000 + addr, dom);
      r.full      = $urandom_range(1, 0);
      r.malformed = $urandom_range(19, 0) == 0;
      draw_clear();
      for (int i = 0; i < DRAW_TRIES; i++) begin
        add_draw(($urandom_range(1, 0) != 0) ? fptr_next : $urandom_range(fptr_next, 1),
                 $urandom_range(1, 0), $urandom_range(4, 0) == 0);
        fptr_next++;
      end
      lookup(r, hash_set(addr, dom, 0), hash_set(addr, dom, 1), $sformatf("random op %0d", n));
      if (model_pend.size() >= PEND_DEPTH - 1 || $urandom_range(2, 0) == 0) begin
        engine_all();
        if ($urandom_range(1, 0) != 0) free_trackers();
      end
      if (errors > 20) break;
    end
    spread_idx = '0;
    engine_all();
    free_trackers();
    draw_clear();
    rcmd_ready_pct = 100;
    dcmd_ready_pct = 100;
    usable_ways    = WAYS;
    tie_skew1      = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Partition regions in the conflict engine
  // ---------------------------------------------------------------------------

  localparam int unsigned CHOICE_PART = 3;

  function automatic int region_fptr(input int region, input int offset);
    return region * (1 << OFFSET_W) + offset;
  endfunction

  // Both sets full, candidate 0 in region first and all others in region rest
  task automatic choice_sets(input int set, input int first, input int rest);
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        put_tag(s, set + s, w, 'h8000 + set * 64 + s * WAYS + w, CHOICE_PART,
                region_fptr((s == 0 && w == 0) ? first : rest, s * WAYS + w));
      end
    end
  endtask

  // A write hit leaves its command on the stalled rcmd port, so the choice
  // behind it is held after the engine is done. The region of the held choice
  // leaves the partition, then the port is released.
  task automatic choice_held(input int set, input int hit_set, input bitmap_t regions_before,
                             input bitmap_t regions_after, input string label);
    int cycles;
    pair_sync_pend();
    engine_all();
    free_trackers();
    draw_clear();
    clear_seen();
    part_bitmap[CHOICE_PART] = regions_before;
    put_tag(0, hit_set, 0, 'h8F00 + set, CHOICE_PART, region_fptr(5, set));
    add_draw(region_fptr(9, 0), 0, 0);
    add_draw(region_fptr(9, 1), 0, 0);
    ready_manual = 1'b1;
    rcmd_ready   = 1'b0;
    dcmd_ready   = 1'b1;
    offer(make_req(OP_WRITE, 'h8F00 + set, CHOICE_PART), hit_set, hit_set + 1);
    offer(make_req(OP_READ, 'h8E00 + set, CHOICE_PART), set, set + 1);
    cycles = 0;
    while (!(u_dut.u_conf.done_r && !u_dut.u_conf.o_busy) && cycles < TIMEOUT) begin
      step();
      cycles++;
    end
    want(u_dut.conf_choice && u_dut.conf_fptr == fptr_t'(region_fptr(1, 0)), $sformatf(
         "%s: choice of candidate 0 held", label));
    repeat (3) step();
    part_bitmap[CHOICE_PART] = regions_after;
    empty_parts[CHOICE_PART] = regions_after == '0;
    #0.3;
    want(!u_dut.fire && u_dut.conf_lost, $sformatf("%s: decision held in the first cycle",
                                                   label));
    repeat (3) step();
    rcmd_ready = 1'b1;
    settle();
    ready_manual = 1'b0;
    want(takes == 1 && draw_count() == 1, $sformatf("%s: %0d outputs taken, want 1", label,
                                                    takes));
    want(seen_dec.size() == 1 && seen_events.conflict, $sformatf("%s: one conflict decision",
                                                                 label));
    pair_sync_pend();
    model_seq = u_dut.u_dec.seq_r;
  endtask

  task automatic test_choice_region();
    // Candidate 0 leaves, so the choice is made again from the others
    choice_sets(90, 1, 2);
    choice_held(90, 94, bitmap_t'('b110), bitmap_t'('b100), "choice region removed");
    want(seen_rcmd.size() == 2 && seen_rcmd[1].kind == RC_INSTALL &&
         seen_rcmd[1].fptr == fptr_t'(region_fptr(2, 1)) &&
         seen_rcmd[1].rptr == {1'b0, set_t'(90), way_t'(1)}, "choice made again in region 2");
    want(seen_dec.size() == 1 && seen_dec[0].install && !seen_dec[0].uncached,
         "choice made again installs");
    engine_all();

    // The only candidate leaves, so the request is served uncached
    choice_sets(100, 1, 2);
    choice_held(100, 104, bitmap_t'('b010), bitmap_t'('b000), "choice partition emptied");
    want(seen_rcmd.size() == 1 && seen_dec.size() == 1 && seen_dec[0].uncached,
         "choice without candidates left is uncached");
    engine_all();
    part_bitmap = '0;
    empty_parts = '0;
    free_trackers();
    draw_clear();
  endtask

  // A hit of partition 0 fires while its draw is still fetched, and a conflict
  // of the empty partition 1 moves in behind it. Its first empty flag is the
  // one of partition 0, which must not start the engine.
  task automatic test_empty_flag();
    bit busy_seen;
    pair_sync_pend();
    engine_all();
    free_trackers();
    draw_clear();
    clear_seen();
    empty_parts = 16'b10;
    fill_ways(0, 110, 0, WAYS - 1);
    fill_ways(1, 111, 0, WAYS - 1);
    put_tag(0, 112, 0, 'h8D00, 0, region_fptr(4, 7));
    ready_manual = 1'b1;
    rcmd_ready   = 1'b1;
    dcmd_ready   = 1'b1;
    busy_seen    = 1'b0;
    fork
      begin
        offer(make_req(OP_READ, 'h8D00, 0), 112, 113);
        offer(make_req(OP_READ, 'h8D01, 1), 110, 111);
        settle();
      end
      repeat (40) begin
        step();
        if (u_dut.conf_busy) busy_seen = 1'b1;
      end
    join
    ready_manual = 1'b0;
    want(!busy_seen, "empty partition started the conflict engine");
    want(seen_dec.size() == 1 && seen_dec[0].uncached && seen_dcmd.size() == 1 &&
         seen_dcmd[0].kind == DC_READ, "hit then uncached miss of the empty partition");
    want(takes == 0 && !seen_events.conflict, "empty partition takes no output and no conflict");
    empty_parts = '0;
    free_trackers();
  endtask

  // ---------------------------------------------------------------------------
  // Pairs of operations on one set
  // ---------------------------------------------------------------------------

  `include "tag_pairs.svh"

  // ---------------------------------------------------------------------------
  // Model cases
  // ---------------------------------------------------------------------------

  `include "tag_cases.svh"

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    errors         = 0;
    checks         = 0;
    fill_fptr      = 0;
    usable_ways    = WAYS;
    tie_skew1      = 1'b0;
    draw_empty     = 1'b0;
    empty_parts    = '0;
    part_bitmap    = '0;
    rcmd_ready_pct = 100;
    dcmd_ready_pct = 100;
    stub_alloc_off = 1'b0;
    stub_lock_on   = 1'b0;
    wbb_avail      = (WBB_W + 1)'(WBB_ENTRIES);
    trk_holds      = '0;
    ready_manual   = 1'b0;
    seen_events    = '0;
    takes          = 0;
    draw_rd        = 0;
    draw_wr        = 0;
    for (int t = 0; t < MISS_ENTRIES; t++) trk_addr[t] = '0;

    do_reset();
    wait_clear();
    check_clear(8);

    test_hit_miss();
    test_placement();
    test_draws();
    test_busy_claimed();
    test_pend_full();
    test_forwarding();
    test_wbb_wait();
    test_stalls();
    test_stale();
    test_random(300);
    test_pairs();
    test_cases();
    test_choice_region();
    test_empty_flag();

    // Reset under traffic, then the clear again over written sets
    put_tag(0, 3, 7, 'hD000, 1, 1700);
    put_tag(1, 2, 11, 'hD001, 1, 1701);
    dcmd_ready_pct = 0;
    step();
    offer(make_req(OP_READ, 'hD000, 1), 3, 2);
    offer(make_req(OP_READ, 'hD001, 1), 3, 2);
    step();
    want(dcmd_valid && u_dut.d_valid_r, "traffic held at reset");
    dcmd_ready_pct = 100;
    do_reset();
    #0.3;
    want(!dcmd_valid && !rcmd_valid && !dec_valid && !credit_valid, "outputs idle in reset");
    r_after_reset();
    check_clear(8);
    want(pairs_done != 0, "two installs retired in one maintenance cycle");

    if (errors == 0) $display("PASS tag_unit (%0d checks)", checks);
    else $display("FAIL tag_unit (%0d errors in %0d checks)", errors, checks);
    if (errors != 0) $fatal(1, "tag_unit failed");
    $finish;
  end

  // A lookup offered through the clear, accepted in its first ready cycle
  task automatic r_after_reset();
    int cycles;
    add_draw(1800, 0, 0);
    clear_seen();
    last   = predict(make_req(OP_READ, 'hD000, 1), 3, 2);
    cycles = 0;
    fork
      offer(make_req(OP_READ, 'hD000, 1), 3, 2);
      while (!clear_done) begin
        step();
        cycles++;
      end
    join
    settle();
    compare(last, "miss after reset");
    want(cycles <= SETS + 1, "clear length under traffic");
    want(last.rcmd.rptr == {1'b0, set_t'(3), way_t'(0)}, "model: empty sets after reset");
    add_draw(1801, 0, 0);
    lookup(make_req(OP_READ, 'hD001, 1), 3, 2, "second miss after reset");
    want(last.rcmd.rptr == {1'b1, set_t'(2), way_t'(0)}, "model: claim after reset");
    engine_all();
    free_trackers();
  endtask

  initial begin
    #2000000;
    $display("FAIL tag_unit (time-out)");
    $fatal(1, "time-out");
  end

endmodule
