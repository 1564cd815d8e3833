// =============================================================================
// tag_pairs.svh
// Two operations on one set against serial execution
// =============================================================================

// -----------------------------------------------------------------------------
// Constants and types
// -----------------------------------------------------------------------------

localparam int unsigned PAIR_SET0 = 44;
localparam int unsigned PAIR_SET1 = 45;
localparam int unsigned PAIR_TRK = 20;
localparam int unsigned PAIR_FPTR = 1900;
localparam int unsigned PAIR_DRAW = 1930;
localparam int unsigned PAIR_ZFPTR = 1940;
localparam int unsigned PAIR_X = 'h2A000;
localparam int unsigned PAIR_W = 'h2A001;
localparam int unsigned PAIR_Y = 'h2A002;
localparam int unsigned PAIR_Z = 'h2AF00;
localparam int unsigned PAIR_SPACING = 4;
localparam int unsigned PAIR_BP = 3;
localparam int unsigned PAIR_MNT = 5;
localparam int unsigned PAIR_REPORTS = 40;

// Maintenance between the two operations, none at 0
localparam int MNT_READ_GAP = 1;
localparam int MNT_READ_AFTER = 2;
localparam int MNT_ENGINE_GAP = 3;
localparam int MNT_ENGINE_AFTER = 4;

// Output backpressure, none at 0
localparam int BP_WINDOW = 1;
localparam int BP_RANDOM = 2;

// Layouts of the two sets
localparam int LAY_BALANCED = 0;
localparam int LAY_FOUR = 1;
localparam int LAY_HOLE = 2;

typedef struct packed {
  int        cycle;
  logic      trk_retire;
  ent_t      ent;
  maint_op_t op0;
  maint_op_t op1;
  logic      retire;
} pair_event_t;

// One accepted operation, from its acceptance to its decision output
typedef struct packed {
  addr_t               addr;
  logic                replay;
  int                  accepted;
  int                  entered;
  int                  decided;
  logic [MISS_ENTRIES-1:0] seen;
  logic [MISS_ENTRIES-1:0] held;
  logic [MISS_ENTRIES-1:0] flagged;
  logic [MISS_ENTRIES-1:0] own;
  logic                unpinned;
} pair_op_t;

// Reference state: the two sets, pending list, trackers and draw position
class pair_state;
  set_t        sets     [   SKEWS];
  tag_t        tags     [   SKEWS] [WAYS];
  pend_t       pend     [       $];
  seq_t        seq;
  bit          active   [MISS_ENTRIES];
  addr_t       addr     [MISS_ENTRIES];
  logic  [1:0] gen      [MISS_ENTRIES];
  bit          holds    [MISS_ENTRIES];
  fptr_t       hold     [MISS_ENTRIES];
  int          draw_pos;
  bit          bad;

  function pair_state copy();
    pair_state c;
    c          = new();
    c.sets     = sets;
    c.tags     = tags;
    c.pend     = pend;
    c.seq      = seq;
    c.active   = active;
    c.addr     = addr;
    c.gen      = gen;
    c.holds    = holds;
    c.hold     = hold;
    c.draw_pos = draw_pos;
    c.bad      = bad;
    return c;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Run state
// -----------------------------------------------------------------------------

bit                         pair_on = 1'b0;
bit                         pair_pin_check;
int                         pair_cycle = 0;
pair_event_t                pair_events              [$];
int                         pair_accept              [$];
int                         pair_counts              [6];
logic        [MISS_ENTRIES-1:0] pair_match_prev;
logic        [MISS_ENTRIES-1:0] pair_retire_req = '0;
pair_op_t                   pair_ops                 [$];
logic        [MISS_ENTRIES-1:0] pair_extra_pins;
req_t                       pair_list                [$];
draw_t                      pair_draws               [$];
int                         pair_pin_errors;
int                         pair_pin_needed;
int                         pair_pin_acted;

int                         pair_runs;
int                         pair_errors;
int                         pair_mismatches;
int                         run_errors;
int                         case_error_runs;
int                         pair_reports;
int                         case_runs;
int                         case_errors;
string                      case_fails;

string                      pair_label;
req_t                       pair_a;
req_t                       pair_b;
bit                         pair_written;
bit                         pair_retire_a;
bit                         pair_retire_armed = 1'b0;
bit                         pair_retire_pre = 1'b0;
int                         pair_draw_delay = 0;
int                         pair_pre_addr;
pair_state                  ref_snapshot_saved;

// -----------------------------------------------------------------------------
// Monitor: accepts, maintenance, events, retirement and pins
// -----------------------------------------------------------------------------

function automatic logic [MISS_ENTRIES-1:0] pair_search_match();
  logic [MISS_ENTRIES-1:0] m;
  m = '0;
  if (!search_valid) return m;
  for (int t = 0; t < MISS_ENTRIES; t++) begin
    bit active;
    active = trk_active[t] || (dec_valid && dec_creates(dec) && dec.ent == ent_t'(t));
    if (active && trk_addr_of(t) == search_addr && !(search_replay && search_trk == ent_t'(t)))
      m[t] = 1'b1;
  end
  return m;
endfunction

// One message per run and kind keeps a repeated fault from flooding the log
task automatic pair_error(input string msg);
  pair_errors++;
  run_errors++;
  if (pair_reports < PAIR_REPORTS && run_errors == 1)
    $display("ERROR %0t: %s: %s", $time, pair_label, msg);
  if (run_errors == 1) pair_reports++;
endtask

always @(posedge clk) begin
  logic        [MISS_ENTRIES-1:0] match_now;
  pair_event_t                ev;
  pair_cycle++;
  match_now = pair_search_match();

  if (rst_n && pair_on) begin
    int decision;
    int compare;

    if (valid && ready) begin
      pair_op_t op;
      op          = '0;
      op.addr     = req.addr;
      op.replay   = req.replay;
      op.accepted = pair_cycle;
      op.entered  = -1;
      op.decided  = -1;
      pair_accept.push_back(pair_cycle);
      pair_ops.push_back(op);
    end

    // Every decision gives a decision record or a credit, both in its output cycle
    if (dec_valid || credit_valid) begin
      bit marked;
      marked = 1'b0;
      foreach (pair_ops[i]) begin
        if (!marked && pair_ops[i].decided < 0) begin
          pair_ops[i].decided = pair_cycle;
          marked              = 1'b1;
        end
      end
      if (!marked) pair_error("decision output with no operation waiting");
    end

    // Stage of each operation: the oldest undecided one holds the decision stage while its
    // valid register is set, and the next one drives the search.
    decision = -1;
    compare  = -1;
    foreach (pair_ops[i]) begin
      if (pair_ops[i].decided < 0 && pair_ops[i].accepted < pair_cycle) begin
        if (decision < 0 && compare < 0 && u_dut.d_valid_r) decision = i;
        else if (compare < 0) compare = i;
      end
    end
    if (decision >= 0 && pair_ops[decision].entered < 0) begin
      pair_ops[decision].entered = pair_cycle;
      pair_ops[decision].held    = pair_match_prev;
      pair_ops[decision].own     = '0;
      if (dec_valid && dec_creates(dec) && dec.addr == pair_ops[decision].addr) begin
        if (pair_ops[decision].replay) pair_ops[decision].own[dec.ent] = 1'b1;
        else pair_ops[decision].held[dec.ent] = 1'b1;
      end
    end
    if (search_valid) begin
      if (compare < 0) pair_error("search with no operation in the compare stage");
      else pair_ops[compare].seen |= match_now;
    end

    if (maint[0].valid && maint[0].write || maint[1].valid && maint[1].write || maint_retire) begin
      ev        = '0;
      ev.cycle  = pair_cycle;
      ev.op0    = maint[0];
      ev.op1    = maint[1];
      ev.retire = maint_retire;
      pair_events.push_back(ev);
    end

    if (events.hit) pair_counts[0]++;
    if (events.miss) pair_counts[1]++;
    if (events.install) pair_counts[2]++;
    if (events.conflict) pair_counts[3]++;
    if (events.uncached) pair_counts[4]++;
    if (events.stash) pair_counts[5]++;

    // Every merge names an active tracker of its own address
    if (dec_valid && dec.kind == DEC_MERGE && !trk_active[dec.ent])
      pair_error($sformatf("merge into tracker %0d after its retirement", dec.ent));
    else if (dec_valid && dec.kind == DEC_MERGE && trk_addr[dec.ent] != dec.addr)
      pair_error($sformatf("merge of %0h into tracker %0d, which holds %0h", dec.addr, dec.ent,
                           trk_addr[dec.ent]));

    // A tracker that the search of an undecided operation matched, or that was forwarded to
    // it, must not meet the retirement rule before that operation's decision is presented.
    foreach (pair_ops[i]) begin
      logic [MISS_ENTRIES-1:0] kept;
      if (pair_ops[i].decided >= 0) continue;
      kept = pair_ops[i].seen | pair_ops[i].held;
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        if (kept[t] && trk_active[t] && !pair_match_prev[t] && !match_now[t] && search_pin[t])
          pair_pin_acted++;
        if (kept[t] && !pair_ops[i].flagged[t] && trk_active[t] && !pair_match_prev[t] &&
            !match_now[t] && !search_pin[t]) begin
          pair_ops[i].flagged[t] = 1'b1;
          pair_pin_errors++;
          pair_error($sformatf(
                     "tracker %0d may retire in cycle %0d before the decision of %0h accepted in cycle %0d",
                     t,
                     pair_cycle,
                     pair_ops[i].addr,
                     pair_ops[i].accepted
                     ));
        end
      end
    end

    // Pins: the decision stage's registered match and forwarded tracker are required from the
    // second decision cycle up to the firing cycle. Any undecided operation in the compare or
    // decision stage may pin what its search matched or what was forwarded to it. A replay may
    // also pin a tracker of its address allocated as it moved on, which is its own and cannot
    // retire under it.
    if (pair_pin_check) begin
      logic [MISS_ENTRIES-1:0] need;
      logic [MISS_ENTRIES-1:0] allow;
      need  = '0;
      allow = '0;
      foreach (pair_ops[i]) begin
        if (pair_ops[i].decided < 0) allow |= pair_ops[i].seen | pair_ops[i].held | pair_ops[i].own;
      end
      if (decision >= 0) begin
        if (pair_cycle > pair_ops[decision].entered) need = pair_ops[decision].held;
      end
      if (need != '0) pair_pin_needed++;
      if ((need & ~search_pin) != '0 && !pair_ops[decision].unpinned) begin
        pair_ops[decision].unpinned = 1'b1;
        pair_pin_errors++;
        pair_error($sformatf(
                   "pins %0h in decision cycle %0d of %0h, want %0h",
                   search_pin,
                   pair_cycle - pair_ops[decision].entered + 1,
                   pair_ops[decision].addr,
                   need
                   ));
      end
      if ((search_pin & ~allow & ~pair_extra_pins) != '0) begin
        pair_pin_errors++;
        pair_error($sformatf(
                   "pins %0h in cycle %0d, undecided operations hold %0h", search_pin, pair_cycle,
                   allow));
        pair_extra_pins |= search_pin & ~allow;
      end
    end
  end

  // Retirement at the end of this cycle, by the rule of the tracker search
  for (int t = 0; t < MISS_ENTRIES; t++) begin
    if (pair_retire_req[t] && trk_active[t] && !pair_match_prev[t] && !match_now[t] &&
        !search_pin[t]) begin
      pair_retire_req[t] = 1'b0;
      trk_active[t] <= 1'b0;
      ev            = '0;
      ev.cycle      = pair_cycle;
      ev.trk_retire = 1'b1;
      ev.ent        = ent_t'(t);
      pair_events.push_back(ev);
    end
  end
  pair_match_prev = match_now;

  // The earlier tracker is asked to retire as soon as a search matches it
  if (pair_on && pair_retire_pre && match_now[PAIR_TRK]) begin
    pair_retire_pre           = 1'b0;
    pair_retire_req[PAIR_TRK] = 1'b1;
  end

  // The first operation's tracker is asked to retire once it is allocated
  if (pair_retire_armed && dec_valid && dec.kind == DEC_ALLOC && dec.addr == pair_a.addr) begin
    pair_retire_armed        = 1'b0;
    pair_retire_req[dec.ent] = 1'b1;
  end
end

// -----------------------------------------------------------------------------
// Serial reference
// -----------------------------------------------------------------------------

function automatic bit ref_busy(input pair_state st, input tag_t t);
  if (!t.valid) return 1'b0;
  foreach (st.pend[e]) if (st.pend[e].busy == t.fptr) return 1'b1;
  return 1'b0;
endfunction

function automatic bit ref_claimed(input pair_state st, input int s, input int w);
  foreach (st.pend[e]) begin
    if (st.pend[e].claim && st.pend[e].loc.skew == 1'(s) && st.pend[e].loc.set == st.sets[s] &&
        st.pend[e].loc.way == way_t'(w))
      return 1'b1;
  end
  return 1'b0;
endfunction

function automatic bit ref_held(input pair_state st, input fptr_t f);
  for (int t = 0; t < MISS_ENTRIES; t++)
  if (st.active[t] && st.holds[t] && st.hold[t] == f) return 1'b1;
  return 1'b0;
endfunction

// One decision on the reference state, by the outcome table
function automatic expect_t ref_decide(input pair_state st, input req_t r);
  expect_t e;
  bit      hit;
  fptr_t   hit_fptr;
  rptr_t   hit_loc;
  int      count     [SKEWS];
  int      first     [SKEWS];
  bit      match;
  ent_t    match_trk;
  bit      creates;
  bit      install;
  bit      uncached;
  fptr_t   fptr;
  rptr_t   loc;
  int      owner;
  int      pick;

  e         = '{default: '0};
  hit       = 1'b0;
  hit_fptr  = '0;
  hit_loc   = '0;
  match     = 1'b0;
  match_trk = '0;
  creates   = 1'b0;
  install   = 1'b0;
  uncached  = 1'b0;
  fptr      = '0;
  loc       = '0;

  // Trackers
  for (int t = 0; t < MISS_ENTRIES; t++) begin
    if (st.active[t] && st.addr[t] == r.addr && !(r.replay && r.ent == ent_t'(t))) begin
      match     = 1'b1;
      match_trk = ent_t'(t);
    end
  end
  owner = -1;
  if (r.replay) owner = int'(r.ent);
  else for (int t = stub_trackers - 1; t >= 0; t--) if (!st.active[t]) owner = t;

  // Tags of both sets
  for (int s = 0; s < SKEWS; s++) begin
    count[s] = 0;
    first[s] = -1;
    for (int w = 0; w < WAYS; w++) begin
      tag_t t;
      t = st.tags[s][w];
      if (t.valid && t.dom == r.dom && t.addr == r.addr && !ref_busy(st, t)) begin
        hit      = 1'b1;
        hit_fptr = t.fptr;
        hit_loc  = {1'(s), st.sets[s], way_t'(w)};
      end
      if (w < int'(usable_ways) && !t.valid && !ref_claimed(st, s, w)) begin
        count[s]++;
        if (first[s] < 0) first[s] = w;
      end
    end
  end

  e.dec.slot     = r.slot;
  e.dec.op       = r.op;
  e.dec.addr     = r.addr;
  e.dec.dom      = r.dom;
  e.dec.id       = r.id;
  e.dec.part     = r.part;
  e.dec.full     = r.full;
  e.dec.ent      = r.ent;
  e.dec.seq      = st.seq;
  e.dcmd.slot    = r.slot;
  e.dcmd.id      = r.id;
  e.dcmd.op      = r.op;
  e.rcmd.ent     = ent_t'(owner);
  e.rcmd.addr    = r.addr;
  e.rcmd.dom     = r.dom;
  e.rcmd.slot    = r.slot;
  e.rcmd.id      = r.id;
  e.rcmd.op      = r.op;
  e.rcmd.seq     = st.seq;
  e.events.stash = !r.replay && !r.malformed && r.op == OP_STASH;

  if (r.replay && st.gen[r.ent] != r.gen) begin
    e.dec_valid = 1'b1;
    e.dec.kind  = DEC_REPLAY_SQUASH;
  end else if (r.replay && r.err) begin
    e.dec_valid   = 1'b1;
    e.dec.kind    = DEC_REPLAY_DONE;
    e.dcmd_valid  = 1'b1;
    e.dcmd.kind   = DC_RESPOND;
    e.dcmd.status = RSP_MEM_ERR;
  end else if (!r.replay && match) begin
    e.dec_valid   = 1'b1;
    e.dec.kind    = DEC_MERGE;
    e.dec.ent     = match_trk;
    e.events.miss = !r.malformed;
  end else if (r.malformed) begin
    e.dcmd_valid  = 1'b1;
    e.dcmd.kind   = DC_RESPOND;
    e.dcmd.status = RSP_REQ_ERR;
  end else if (hit && r.op != OP_CLEAN_INV) begin
    e.dcmd_valid = 1'b1;
    e.dcmd.fptr  = hit_fptr;
    e.events.hit = 1'b1;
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
      st.seq++;
      e.events.hit = 1'b1;
      e.dec.hit    = 1'b1;
      e.dec.fptr   = hit_fptr;
      e.dec.seq    = st.seq;
      e.rcmd_valid = 1'b1;
      e.rcmd.kind  = RC_INVALIDATE;
      e.rcmd.fptr  = hit_fptr;
      e.rcmd.rptr  = hit_loc;
      e.rcmd.seq   = st.seq;
      st.pend.push_back('{busy: hit_fptr, claim: 1'b0, loc: hit_loc});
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
      uncached = 1'b1;
      tie      = 1'b0;
      for (int i = 0; i < int'(DRAW_TRIES) && uncached; i++) begin
        draw_t d;
        if (st.draw_pos + i >= pair_draws.size()) begin
          st.bad = 1'b1;
          break;
        end
        d = pair_draws[st.draw_pos+i];
        if (i == 0) tie = d.tie;
        e.takes++;
        if (!d.locked && !ref_held(st, d.fptr)) begin
          uncached = 1'b0;
          install  = 1'b1;
          fptr     = d.fptr;
        end
      end
      st.draw_pos += e.takes;
      if (install) begin
        if (count[1] > count[0]) pick = 1;
        else if (count[0] > count[1]) pick = 0;
        else pick = (tie_skew1 || tie) ? 1 : 0;
        loc = {1'(pick), st.sets[pick], way_t'(first[pick])};
        st.seq++;
        e.rcmd_valid     = 1'b1;
        e.rcmd.kind      = RC_INSTALL;
        e.rcmd.fptr      = fptr;
        e.rcmd.rptr      = loc;
        e.rcmd.seq       = st.seq;
        e.rcmd.write     = r.op != OP_READ && r.full;
        e.rcmd.dirty     = e.rcmd.write;
        e.dec.seq        = st.seq;
        e.dec.install    = 1'b1;
        e.dec.fptr       = fptr;
        e.events.install = 1'b1;
        st.pend.push_back('{busy: fptr, claim: 1'b1, loc: loc});
      end
    end
    e.dec.uncached    = uncached;
    e.events.uncached = uncached;
  end

  if (creates && owner < 0) st.bad = 1'b1;
  if (creates) begin
    e.dec_valid = 1'b1;
    e.dec.kind  = r.replay ? DEC_REPLAY_PRIMARY : DEC_ALLOC;
    e.dec.ent   = ent_t'(owner);
    e.dec.wbb_take = e.dec.install || e.dec.hit || (e.dec.uncached && r.op != OP_READ);
    if (owner >= 0) begin
      st.active[owner] = 1'b1;
      st.addr[owner]   = r.addr;
      st.holds[owner]  = install || (r.op == OP_CLEAN_INV && hit);
      st.hold[owner]   = install ? fptr : hit_fptr;
      if (r.replay) st.gen[owner] = st.gen[owner] + 1'b1;
    end
  end else if (r.replay && !e.dec_valid) begin
    e.dec_valid = 1'b1;
    e.dec.kind  = DEC_REPLAY_DONE;
  end
  if (r.replay) begin
    e.events.hit  = 1'b0;
    e.events.miss = 1'b0;
    e.credit      = 1'b0;
  end else begin
    e.credit = !creates;
  end
  return e;
endfunction

// One maintenance cycle or retirement on the reference state
function automatic void ref_apply(input pair_state st, input pair_event_t ev);
  maint_op_t ops[2];
  if (ev.trk_retire) begin
    if (!st.active[ev.ent]) st.bad = 1'b1;
    st.active[ev.ent] = 1'b0;
    return;
  end
  ops[0] = ev.op0;
  ops[1] = ev.op1;
  foreach (ops[m]) begin
    if (ops[m].valid && ops[m].write && ops[m].loc.set == st.sets[ops[m].loc.skew])
      st.tags[ops[m].loc.skew][ops[m].loc.way] = ops[m].wdata;
  end
  if (ev.retire) begin
    if (st.pend.size() == 0) st.bad = 1'b1;
    else void'(st.pend.pop_front());
  end
endfunction

// Starting state from the testbench models
function automatic pair_state ref_snapshot();
  pair_state st;
  st         = new();
  st.sets[0] = set_t'(PAIR_SET0);
  st.sets[1] = set_t'(PAIR_SET1);
  for (int s = 0; s < SKEWS; s++)
  for (int w = 0; w < WAYS; w++) st.tags[s][w] = model_tag[s][st.sets[s]][w];
  st.pend = model_pend;
  st.seq  = model_seq;
  for (int t = 0; t < MISS_ENTRIES; t++) begin
    st.active[t] = trk_active[t];
    st.addr[t]   = trk_addr[t];
    st.gen[t]    = trk_gen[t];
    st.holds[t]  = trk_holds[t];
    st.hold[t]   = trk_hold[t];
  end
  st.draw_pos = 0;
  st.bad      = 1'b0;
  return st;
endfunction

// -----------------------------------------------------------------------------
// Expected streams and comparison
// -----------------------------------------------------------------------------

dec_t  exp_dec   [$];
rcmd_t exp_rcmd  [$];
dcmd_t exp_dcmd  [$];
part_t exp_credit[$];
int    exp_counts[6];
int    exp_takes;

function automatic void exp_add(input expect_t e);
  if (e.dec_valid) exp_dec.push_back(e.dec);
  if (e.rcmd_valid) exp_rcmd.push_back(e.rcmd);
  if (e.dcmd_valid) exp_dcmd.push_back(e.dcmd);
  if (e.credit) exp_credit.push_back(e.dec.part);
  if (e.events.hit) exp_counts[0]++;
  if (e.events.miss) exp_counts[1]++;
  if (e.events.install) exp_counts[2]++;
  if (e.events.conflict) exp_counts[3]++;
  if (e.events.uncached) exp_counts[4]++;
  if (e.events.stash) exp_counts[5]++;
  exp_takes += e.takes;
endfunction

// Number of stream items that differ from what was seen
function automatic int exp_diff();
  int n;
  n = 0;
  if (seen_dec.size() != exp_dec.size()) n += 10;
  else foreach (exp_dec[i]) if (dec_mask(seen_dec[i]) != dec_mask(exp_dec[i])) n++;
  if (seen_rcmd.size() != exp_rcmd.size()) n += 10;
  else foreach (exp_rcmd[i]) if (seen_rcmd[i] != exp_rcmd[i]) n++;
  if (seen_dcmd.size() != exp_dcmd.size()) n += 10;
  else foreach (exp_dcmd[i]) if (dcmd_mask(seen_dcmd[i]) != dcmd_mask(exp_dcmd[i])) n++;
  if (seen_credit.size() != exp_credit.size()) n += 10;
  else foreach (exp_credit[i]) if (seen_credit[i] != exp_credit[i]) n++;
  foreach (exp_counts[i]) if (pair_counts[i] != exp_counts[i]) n++;
  if (takes != exp_takes) n++;
  return n;
endfunction

// Serial outcome of the listed operations, event i placed before operation pos[i] (after the
// last one at the list size). Operation n first takes spare[n] locked words.
function automatic pair_state ref_serial(input pair_state start, input int pos[$],
                                         input int spare[$]);
  pair_state st;
  expect_t   e;
  st = start.copy();
  exp_dec.delete();
  exp_rcmd.delete();
  exp_dcmd.delete();
  exp_credit.delete();
  foreach (exp_counts[i]) exp_counts[i] = 0;
  exp_takes = 0;
  for (int n = 0; n <= pair_list.size(); n++) begin
    foreach (pair_events[i]) if (pos[i] == n) ref_apply(st, pair_events[i]);
    if (n < pair_list.size()) begin
      for (int k = 0; k < spare[n]; k++) begin
        if (st.draw_pos >= pair_draws.size()) begin
          st.bad = 1'b1;
          break;
        end
        if (!pair_draws[st.draw_pos].locked && !ref_held(st, pair_draws[st.draw_pos].fptr))
          st.bad = 1'b1;
        st.draw_pos++;
        exp_takes++;
      end
      e = ref_decide(st, pair_list[n]);
      exp_add(e);
    end
  end
  return st;
endfunction

// Next order in which the events keep their time order, false after the last
function automatic bit next_order(ref int pos[$], input int top);
  int i;
  i = pos.size() - 1;
  while (i >= 0 && pos[i] == top) i--;
  if (i < 0) return 1'b0;
  pos[i]++;
  for (int j = i + 1; j < pos.size(); j++) pos[j] = pos[i];
  return 1'b1;
endfunction

function automatic string req_text(input req_t r);
  string s;
  s = $sformatf("%s addr %0h dom %0d", r.op.name(), r.addr, r.dom);
  if (r.op != OP_READ && r.op != OP_CLEAN_INV) s = {s, r.full ? " full" : " partial"};
  if (r.replay) s = {s, $sformatf(" replay trk %0d gen %0d", r.ent, r.gen)};
  return s;
endfunction

function automatic string event_text();
  string s;
  s = "";
  foreach (pair_events[i]) begin
    pair_event_t ev;
    int          writes;
    ev     = pair_events[i];
    writes = int'(ev.op0.valid && ev.op0.write) + int'(ev.op1.valid && ev.op1.write);
    if (ev.trk_retire) s = {s, $sformatf(" [cycle %0d: tracker %0d retires]", ev.cycle, ev.ent)};
    else
      s = {s, $sformatf(" [cycle %0d: %0d tag writes, retire %0b]", ev.cycle, writes, ev.retire)};
  end
  return s;
endfunction

function automatic string dec_text(input dec_t d);
  return $sformatf(
      "%s trk %0d slot %0d hit %0b install %0b uncached %0b fptr %0d seq %0d",
      d.kind.name(),
      d.ent,
      d.slot,
      d.hit,
      d.install,
      d.uncached,
      d.fptr,
      d.seq
  );
endfunction

function automatic string rcmd_text(input rcmd_t c);
  return $sformatf(
      "%s fptr %0d at %0d/%0d/%0d trk %0d slot %0d seq %0d write %0b",
      c.kind.name(),
      c.fptr,
      c.rptr.skew,
      c.rptr.set,
      c.rptr.way,
      c.ent,
      c.slot,
      c.seq,
      c.write
  );
endfunction

function automatic string dcmd_text(input dcmd_t c);
  return $sformatf("%s fptr %0d slot %0d status %0d", c.kind.name(), c.fptr, c.slot, c.status);
endfunction

task automatic show_streams(input string who);
  foreach (exp_dec[i]) $display("    %s dec  %0d: %s", who, i, dec_text(exp_dec[i]));
  foreach (exp_rcmd[i]) $display("    %s rcmd %0d: %s", who, i, rcmd_text(exp_rcmd[i]));
  foreach (exp_dcmd[i]) $display("    %s dcmd %0d: %s", who, i, dcmd_text(exp_dcmd[i]));
  $display("    %s credits %0d, draws %0d, hit %0d miss %0d install %0d", who, exp_credit.size(),
           exp_takes, exp_counts[0], exp_counts[1], exp_counts[2]);
  $display("    %s conflict %0d uncached %0d stash %0d", who, exp_counts[3], exp_counts[4],
           exp_counts[5]);
endtask

// Seen outputs, shown through the expected-stream printer
task automatic show_seen();
  exp_dec = seen_dec;
  exp_rcmd = seen_rcmd;
  exp_dcmd = seen_dcmd;
  exp_credit = seen_credit;
  exp_counts = pair_counts;
  exp_takes = takes;
  show_streams("seen    ");
endtask

// Next count of spare takes per operation, false after the last
function automatic bit next_spare(ref int spare[$], input int top[$]);
  foreach (spare[i]) begin
    if (spare[i] < top[i]) begin
      spare[i]++;
      return 1'b1;
    end
    spare[i] = 0;
  end
  return 1'b0;
endfunction

// Every order of the run's events that real time allows, one of which must match
task automatic pair_check(input string label);
  int        pos       [$];
  int        best_pos  [$];
  int        spare     [$];
  int        spare_top [$];
  int        best_spare[$];
  int        best;
  int        diff;
  bit        matched;
  bit        more;
  bit        more_spare;
  pair_state start;
  pair_state st;
  int        n;

  start   = ref_snapshot_saved;
  n       = pair_events.size();
  matched = 1'b0;
  best    = 1 << 30;

  // A decision that takes a locked candidate and then turns stale in a maintenance cycle keeps
  // that take, and its reload can end without a draw (a hit or another location). Such spare
  // takes are allowed only for an operation that held through a maintenance cycle.
  spare.delete();
  spare_top.delete();
  foreach (pair_list[k]) begin
    bit stalled;
    stalled = 1'b0;
    foreach (pair_events[i]) begin
      if (!pair_events[i].trk_retire && k < pair_ops.size() &&
          pair_ops[k].accepted < pair_events[i].cycle &&
          (pair_ops[k].decided < 0 || pair_events[i].cycle < pair_ops[k].decided))
        stalled = 1'b1;
    end
    spare.push_back(0);
    spare_top.push_back(stalled ? int'(DRAW_TRIES) - 1 : 0);
  end

  more_spare = 1'b1;
  while (more_spare && !matched) begin
    pos.delete();
    for (int i = 0; i < n; i++) pos.push_back(0);
    more = 1'b1;
    while (more && !matched) begin
      bit ok;
      ok = 1'b1;
      for (int i = 0; i < n; i++) begin
        int earlier;
        earlier = 0;
        foreach (pair_accept[j]) if (pair_accept[j] <= pair_events[i].cycle) earlier++;
        if (pos[i] > earlier) ok = 1'b0;
      end
      if (ok) begin
        st = ref_serial(start, pos, spare);
        if (!st.bad) begin
          diff = exp_diff();
          if (diff == 0) begin
            matched = 1'b1;
          end else if (diff < best) begin
            best       = diff;
            best_pos   = pos;
            best_spare = spare;
          end
        end
      end
      if (!matched) more = next_order(pos, pair_list.size());
    end
    if (!matched) more_spare = next_spare(spare, spare_top);
  end

  pair_runs++;
  case_runs++;
  if (!matched) begin
    pair_errors++;
    pair_mismatches++;
    case_errors++;
    if (run_errors == 0) case_fails = {case_fails, " ", label};
    if (pair_reports < PAIR_REPORTS) begin
      $display("ERROR %0t: %s differs from every serial order", $time, label);
      foreach (pair_list[i]) $display("    op %0d: %s", i, req_text(pair_list[i]));
      $display("    events:%s", event_text());
      if (best_pos.size() == n && best < (1 << 30)) begin
        st = ref_serial(start, best_pos, best_spare);
        show_streams("expected");
      end else begin
        $display("    no serial order is possible with these events");
      end
      show_seen();
    end
    pair_reports++;
  end
endtask

// -----------------------------------------------------------------------------
// Setup of one case
// -----------------------------------------------------------------------------

function automatic tag_t pair_filler(input int s, input int w);
  tag_t t;
  t.valid = 1'b1;
  t.dom   = dom_t'(200);
  t.addr  = addr_t'('h2B000 + s * 16 + w);
  t.fptr  = fptr_t'(PAIR_FPTR + s * WAYS + w);
  return t;
endfunction

// Write the two sets so that they hold the layout and the named lines
task automatic pair_build(input int layout, input int x_skew, input int x_way, input int y_skew,
                          input int y_way);
  tag_t want_tag[SKEWS] [WAYS];
  int   filled  [SKEWS];
  case (layout)
    LAY_FOUR: begin
      filled[0] = 8;
      filled[1] = 9;
    end
    LAY_HOLE: begin
      filled[0] = 11;
      filled[1] = 12;
    end
    default: begin
      filled[0] = 9;
      filled[1] = 9;
    end
  endcase
  for (int s = 0; s < SKEWS; s++) begin
    for (int w = 0; w < WAYS; w++) want_tag[s][w] = (w < filled[s]) ? pair_filler(s, w) : '0;
  end
  if (x_skew >= 0) begin
    want_tag[x_skew][x_way].dom  = 1;
    want_tag[x_skew][x_way].addr = PAIR_X;
  end
  if (y_skew >= 0) begin
    want_tag[y_skew][y_way].dom  = 1;
    want_tag[y_skew][y_way].addr = PAIR_Y;
  end
  for (int s = 0; s < SKEWS; s++) begin
    for (int w = 0; w < WAYS; w++) begin
      set_t set;
      set = set_t'(s == 0 ? PAIR_SET0 : PAIR_SET1);
      if (model_tag[s][set][w] != want_tag[s][w])
        maint_cycle(write_op({1'(s), set, way_t'(w)}, want_tag[s][w]), '0, 1'b0);
    end
  end
endtask

// Pending list of the model rebuilt from the commands the engine has taken
task automatic pair_sync_pend();
  model_pend.delete();
  foreach (engine_q[i]) begin
    if (engine_q[i].kind == RC_INSTALL)
      model_pend.push_back('{busy: engine_q[i].fptr, claim: 1'b1, loc: engine_q[i].rptr});
    else if (engine_q[i].kind == RC_INVALIDATE)
      model_pend.push_back('{busy: engine_q[i].fptr, claim: 1'b0, loc: engine_q[i].rptr});
  end
endtask

function automatic req_t pair_req(input op_e op, input int addr, input int dom);
  req_t r;
  r = make_req(op, addr, dom);
  r.slot = slot_t'(op == OP_READ ? 3 : 5 + int'(op));
  r.id = id_t'(addr + dom);
  return r;
endfunction

function automatic req_t pair_replay(input req_t r, input int trk);
  req_t p;
  p        = r;
  p.replay = 1'b1;
  p.ent    = ent_t'(trk);
  p.gen    = trk_gen[trk];
  return p;
endfunction

function automatic int pair_free_trk();
  for (int t = 0; t < stub_trackers; t++) if (!trk_active[t]) return t;
  return 0;
endfunction

function automatic bit pair_victim_case(input string name);
  return name == "victim_read" || name == "victim_write" || name == "victim_invalidate" ||
      name == "victim_replay_read";
endfunction

function automatic bit pair_written_case(input string name);
  return name == "install_written_retired_read" || name == "install_written_replay_read";
endfunction

// Layout and operations of one case
task automatic pair_setup(input string name);
  int owner;
  pair_written = pair_written_case(name);
  pair_retire_a = 1'b0;
  pair_pre_addr = -1;
  pair_retire_pre = name == "merge_pinned_after_hit" || name == "merge_pinned_after_install" ||
      name == "merge_pinned_draw_wait";
  owner = pair_free_trk();
  case (name)
    // Hit after install
    "install_read": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_READ, PAIR_X, 1);
    end
    "install_write_other_domain": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_WRITE, PAIR_X, 2);
    end
    "install_replay_read": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_replay(pair_req(OP_READ, PAIR_X, 1), owner);
    end
    "install_written_retired_read": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_a        = pair_req(OP_STASH, PAIR_X, 1);
      pair_b        = pair_req(OP_READ, PAIR_X, 1);
      pair_retire_a = 1'b1;
    end
    "install_written_replay_read": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_a = pair_req(OP_STASH, PAIR_X, 1);
      pair_b = pair_replay(pair_req(OP_READ, PAIR_X, 1), owner);
    end
    // Install after install
    "install_install_tie": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_READ, PAIR_W, 1);
    end
    "install_install_four": begin
      pair_build(LAY_FOUR, -1, 0, -1, 0);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_WRITE, PAIR_W, 1);
    end
    "install_install_hole": begin
      pair_build(LAY_HOLE, -1, 0, -1, 0);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_READ, PAIR_W, 1);
    end
    "install_install_same_draw": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_READ, PAIR_W, 1);
    end
    "install_replay_install": begin
      pair_build(LAY_FOUR, -1, 0, -1, 0);
      pair_pre_addr = PAIR_W;
      pair_a        = pair_req(OP_READ, PAIR_X, 1);
      pair_b        = pair_replay(pair_req(OP_READ, PAIR_W, 1), PAIR_TRK);
    end
    // Lookup after invalidation
    "invalidate_read": begin
      pair_build(LAY_BALANCED, 1, 2, -1, 0);
      pair_a = pair_req(OP_CLEAN_INV, PAIR_X, 1);
      pair_b = pair_req(OP_READ, PAIR_X, 1);
    end
    "invalidate_replay_read": begin
      pair_build(LAY_BALANCED, 1, 2, -1, 0);
      pair_a = pair_req(OP_CLEAN_INV, PAIR_X, 1);
      pair_b = pair_replay(pair_req(OP_READ, PAIR_X, 1), owner);
    end
    "invalidate_replay_write": begin
      pair_build(LAY_BALANCED, 1, 2, -1, 0);
      pair_a      = pair_req(OP_CLEAN_INV, PAIR_X, 1);
      pair_b      = pair_replay(pair_req(OP_WRITE, PAIR_X, 1), owner);
      pair_b.full = 1'b0;
    end
    "invalidate_replay_invalidate": begin
      pair_build(LAY_BALANCED, 1, 2, -1, 0);
      pair_a = pair_req(OP_CLEAN_INV, PAIR_X, 1);
      pair_b = pair_replay(pair_req(OP_CLEAN_INV, PAIR_X, 1), owner);
    end
    // Lookup after a busy victim draw
    "victim_read", "victim_read_same_draw": begin
      pair_build(LAY_BALANCED, -1, 0, 0, 1);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_READ, PAIR_Y, 1);
    end
    "victim_write": begin
      pair_build(LAY_BALANCED, -1, 0, 0, 1);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_WRITE, PAIR_Y, 1);
    end
    "victim_invalidate": begin
      pair_build(LAY_BALANCED, -1, 0, 0, 1);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_CLEAN_INV, PAIR_Y, 1);
    end
    "victim_other_skew_read": begin
      pair_build(LAY_BALANCED, -1, 0, 1, 4);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_READ, PAIR_Y, 1);
    end
    "victim_replay_read": begin
      pair_build(LAY_BALANCED, -1, 0, 0, 1);
      pair_pre_addr = PAIR_Y;
      pair_a        = pair_req(OP_READ, PAIR_X, 1);
      pair_b        = pair_replay(pair_req(OP_READ, PAIR_Y, 1), PAIR_TRK);
    end
    // Merge after allocation
    "alloc_merge": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_WRITE, PAIR_X, 2);
    end
    "alloc_uncached_merge": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_a = pair_req(OP_READ, PAIR_X, 1);
      pair_b = pair_req(OP_READ, PAIR_X, 2);
    end
    "alloc_invalidate_miss_merge": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_a = pair_req(OP_CLEAN_INV, PAIR_X, 1);
      pair_b = pair_req(OP_READ, PAIR_X, 1);
    end
    "alloc_retire_merge": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_a        = pair_req(OP_READ, PAIR_X, 1);
      pair_b        = pair_req(OP_READ, PAIR_X, 2);
      pair_retire_a = 1'b1;
    end
    "merge_pinned_after_hit": begin
      pair_build(LAY_BALANCED, -1, 0, 0, 1);
      pair_pre_addr = PAIR_X;
      pair_a        = pair_req(OP_WRITE, PAIR_Y, 1);
      pair_b        = pair_req(OP_READ, PAIR_X, 2);
    end
    "merge_pinned_draw_wait": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_pre_addr = PAIR_X;
      pair_a        = pair_req(OP_READ, PAIR_W, 1);
      pair_b        = pair_req(OP_READ, PAIR_X, 2);
    end
    "merge_pinned_after_install": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_pre_addr = PAIR_X;
      pair_a        = pair_req(OP_READ, PAIR_W, 1);
      pair_b        = pair_req(OP_WRITE, PAIR_X, 2);
    end
    "replay_primary_replay": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_pre_addr = PAIR_X;
      pair_a        = pair_replay(pair_req(OP_READ, PAIR_X, 1), PAIR_TRK);
      pair_b        = pair_replay(pair_req(OP_WRITE, PAIR_X, 2), PAIR_TRK);
    end
    "replay_primary_merge": begin
      pair_build(LAY_BALANCED, -1, 0, -1, 0);
      pair_pre_addr = PAIR_X;
      pair_a        = pair_replay(pair_req(OP_READ, PAIR_X, 1), PAIR_TRK);
      pair_b        = pair_req(OP_READ, PAIR_X, 2);
    end
    // Hits on one line
    "write_hit_read": begin
      pair_build(LAY_BALANCED, -1, 0, 0, 1);
      pair_a = pair_req(OP_WRITE, PAIR_Y, 1);
      pair_b = pair_req(OP_READ, PAIR_Y, 1);
    end
    "write_hit_invalidate": begin
      pair_build(LAY_BALANCED, -1, 0, 0, 1);
      pair_a = pair_req(OP_WRITE, PAIR_Y, 1);
      pair_b = pair_req(OP_CLEAN_INV, PAIR_Y, 1);
    end
    default: $fatal(1, "unknown pair case %s", name);
  endcase

  // Distinct slots and ids keep the two operations apart in the streams
  pair_a.slot = slot_t'(10);
  pair_a.id   = id_t'('h40);
  pair_b.slot = slot_t'(11);
  pair_b.id   = id_t'('h41);
endtask

// Draws: the first install takes the victim of the case, later ones fresh entries
task automatic pair_draws_add(input string name);
  if (pair_victim_case(name)) begin
    add_draw(PAIR_FPTR + 1, 0, 0);
  end else if (name == "victim_read_same_draw") begin
    add_draw(PAIR_FPTR + 1, 0, 0);
    add_draw(PAIR_FPTR + 1, 1, 0);
  end else if (name == "victim_other_skew_read") begin
    add_draw(PAIR_FPTR + WAYS + 4, 1, 0);
  end else if (name == "install_install_same_draw") begin
    add_draw(PAIR_DRAW, 1, 0);
    add_draw(PAIR_DRAW, 0, 0);
  end else begin
    add_draw(PAIR_DRAW, 1, 0);
  end
  add_draw(PAIR_DRAW + 1, 1, 0);
  add_draw(PAIR_DRAW + 2, 0, 1);
  add_draw(PAIR_DRAW + 3, 0, 0);
  add_draw(PAIR_DRAW + 4, 1, 0);
endtask

// -----------------------------------------------------------------------------
// One run and the sweep of spacings, backpressure and maintenance
// -----------------------------------------------------------------------------

// An earlier install into the same sets, whose tag the engine writes mid-run
task automatic pair_seed_install();
  add_draw(PAIR_ZFPTR, 0, 0);
  lookup(pair_req(OP_READ, PAIR_Z, 3), set_t'(PAIR_SET0), set_t'(PAIR_SET1), "seed install");
  free_trackers();
  draw_clear();
endtask

task automatic pair_maint(input int mnt);
  if (mnt == MNT_READ_GAP || mnt == MNT_READ_AFTER) begin
    check_read(0, PAIR_SET0, WAYS - 3);
  end else if (mnt == MNT_ENGINE_GAP || mnt == MNT_ENGINE_AFTER) begin
    pair_sync_pend();
    if (engine_q.size() == 0) pair_error("engine has no command for the maintenance cycle");
    else engine_one();
  end
endtask

// Output backpressure, released after a window
int pair_release = 0;

task automatic pair_backpressure(input int bp);
  case (bp)
    BP_WINDOW: begin
      rcmd_ready_pct = 0;
      dcmd_ready_pct = 0;
      pair_release   = 6;
    end
    BP_RANDOM: begin
      rcmd_ready_pct = 50;
      dcmd_ready_pct = 50;
      pair_release   = 12;
    end
    default: begin
      rcmd_ready_pct = 100;
      dcmd_ready_pct = 100;
      pair_release   = 0;
    end
  endcase
endtask

// Draws held back to keep the first decision waiting
always @(posedge clk) begin
  #0.1;
  if (pair_draw_delay > 0) begin
    pair_draw_delay--;
    if (pair_draw_delay == 0)
      foreach (pair_draws[i]) add_draw(pair_draws[i].fptr, pair_draws[i].tie, pair_draws[i].locked);
  end
end

always @(posedge clk) begin
  if (pair_release > 0) begin
    pair_release--;
    if (pair_release == 0) begin
      rcmd_ready_pct = 100;
      dcmd_ready_pct = 100;
    end
  end
end

task automatic pair_settle();
  int quiet;
  int cycles;
  quiet  = 0;
  cycles = 0;
  while ((quiet < SETTLE || pair_release > 0 || pair_draw_delay > 0 || pair_retire_req != '0 ||
          pair_retire_armed) &&
         cycles < TIMEOUT) begin
    step();
    cycles++;
    if (rcmd_valid || dcmd_valid || dec_valid || credit_valid) quiet = 0;
    else quiet++;
  end
  if (cycles >= TIMEOUT) pair_error("pair outputs never drained");
endtask

task automatic pair_steps(input int n);
  int cycles;
  cycles = 0;
  while (cycles < n) begin
    step();
    cycles++;
  end
endtask

task automatic pair_run(input string name, input int spacing, input int bp, input int mnt);
  string label;
  int    cycles;
  label      = $sformatf("%s/s%0d/bp%0d/m%0d", name, spacing, bp, mnt);
  pair_label = label;
  run_errors = 0;

  // Setup
  pair_sync_pend();
  engine_all();
  free_trackers();
  draw_clear();
  draw_empty = 1'b0;
  pair_setup(name);
  if (mnt == MNT_ENGINE_GAP || mnt == MNT_ENGINE_AFTER) pair_seed_install();
  if (pair_pre_addr >= 0) begin
    trk_active[PAIR_TRK] = 1'b1;
    trk_addr[PAIR_TRK]   = addr_t'(pair_pre_addr);
    trk_holds[PAIR_TRK]  = 1'b0;
  end
  draw_empty = name == "alloc_uncached_merge";
  pair_draws_add(name);
  ref_snapshot_saved = ref_snapshot();
  pair_draws.delete();
  for (int i = 0; i < draw_count(); i++) pair_draws.push_back(draw_peek(i));
  if (name == "merge_pinned_draw_wait") draw_clear();

  // Stimulus
  clear_seen();
  foreach (pair_counts[i]) pair_counts[i] = 0;
  pair_events.delete();
  pair_accept.delete();
  pair_extra_pins = '0;
  pair_ops.delete();
  pair_on           = 1'b1;
  pair_retire_armed = pair_retire_a && !pair_written;
  pair_backpressure(bp);
  if (name == "merge_pinned_draw_wait") pair_draw_delay = 8;
  offer(pair_a, set_t'(PAIR_SET0), set_t'(PAIR_SET1));

  // Install written by the engine, then optionally the tracker retired, before B
  if (pair_written) begin
    cycles = 0;
    while (engine_q.size() == 0 && cycles < TIMEOUT) begin
      step();
      cycles++;
    end
    pair_sync_pend();
    if (engine_q.size() == 0) pair_error($sformatf("%s: no install command to write", label));
    else engine_one();
    if (pair_retire_a && seen_dec.size() != 0) begin
      pair_retire_req[seen_dec[0].ent] = 1'b1;
      cycles = 0;
      while (pair_retire_req != '0 && cycles < TIMEOUT) begin
        step();
        cycles++;
      end
    end
  end

  if (spacing > 0 && (mnt == MNT_READ_GAP || mnt == MNT_ENGINE_GAP)) begin
    pair_maint(mnt);
    pair_steps(spacing - 1);
  end else begin
    pair_steps(spacing);
  end
  offer(pair_b, set_t'(PAIR_SET0), set_t'(PAIR_SET1));
  pair_list = '{pair_a, pair_b};
  if (mnt == MNT_READ_AFTER || mnt == MNT_ENGINE_AFTER) pair_maint(mnt);
  pair_settle();
  pair_on = 1'b0;

  // Checks
  if (run_errors != 0) begin
    case_error_runs++;
    case_fails = {case_fails, " ", label};
  end
  pair_check(label);
  want(search_pin == '0, {label, ": pins left after the run"});
  want(!pair_retire_pre, {label, ": no search matched the earlier tracker"});
  want(pair_retire_req == '0 && !pair_retire_armed, {label, ": retirement never allowed"});

  // Model sync and cleanup
  foreach (seen_rcmd[i]) begin
    if (seen_rcmd[i].kind == RC_INSTALL || seen_rcmd[i].kind == RC_INVALIDATE)
      model_seq = seen_rcmd[i].seq;
  end
  pair_retire_req   = '0;
  pair_retire_armed = 1'b0;
  pair_retire_pre   = 1'b0;
  rcmd_ready_pct    = 100;
  dcmd_ready_pct    = 100;
  pair_sync_pend();
  engine_all();
  free_trackers();
  draw_clear();
  draw_empty = 1'b0;
endtask

task automatic pair_case(input string name);
  case_runs = 0;
  case_errors = 0;
  case_error_runs = 0;
  case_fails = "";
  for (int spacing = 0; spacing < PAIR_SPACING; spacing++) begin
    for (int bp = 0; bp < PAIR_BP; bp++) begin
      for (int mnt = 0; mnt < PAIR_MNT; mnt++) begin
        if (spacing == 0 && (mnt == MNT_READ_GAP || mnt == MNT_ENGINE_GAP)) continue;
        if (pair_written_case(name) && (mnt == MNT_ENGINE_GAP || mnt == MNT_ENGINE_AFTER)) continue;
        pair_run(name, spacing, bp, mnt);
      end
    end
  end
  $display("pairs %s: %0d runs, %0d differ from serial, %0d with other errors", name, case_runs,
           case_errors, case_error_runs);
  if (case_errors + case_error_runs != 0) $display("  failing runs:%s", case_fails);
endtask

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------

task automatic test_pairs();
  string names[$];
  pair_runs       = 0;
  pair_errors     = 0;
  pair_mismatches = 0;
  pair_reports    = 0;
  pair_pin_errors = 0;
  pair_pin_needed = 0;
  pair_pin_acted  = 0;
  pair_pin_check  = $test$plusargs("tag_pin");
`ifdef DBL_TAG_PIN
  pair_pin_check = 1'b1;
`endif
  stub_lock_on = 1'b1;
  ready_manual = 1'b0;
  usable_ways  = WAYS;
  tie_skew1    = 1'b0;
  engine_all();
  free_trackers();

  names = '{
      "install_read",
      "install_write_other_domain",
      "install_replay_read",
      "install_written_retired_read",
      "install_written_replay_read",
      "install_install_tie",
      "install_install_four",
      "install_install_hole",
      "install_install_same_draw",
      "install_replay_install",
      "invalidate_read",
      "invalidate_replay_read",
      "invalidate_replay_write",
      "invalidate_replay_invalidate",
      "victim_read",
      "victim_write",
      "victim_invalidate",
      "victim_read_same_draw",
      "victim_other_skew_read",
      "victim_replay_read",
      "alloc_merge",
      "alloc_uncached_merge",
      "alloc_invalidate_miss_merge",
      "alloc_retire_merge",
      "merge_pinned_after_hit",
      "merge_pinned_after_install",
      "merge_pinned_draw_wait",
      "replay_primary_replay",
      "replay_primary_merge",
      "write_hit_read",
      "write_hit_invalidate"
  };
  foreach (names[i]) pair_case(names[i]);

  stub_lock_on = 1'b0;
  $display("tag pairs: %0d cases, %0d runs, %0d differ from serial", names.size(), pair_runs,
           pair_mismatches);
  if (pair_pin_check) $display("tag pairs: pin checks on, %0d pin errors", pair_pin_errors);
  else $display("tag pairs: pin checks off, %0d pin errors", pair_pin_errors);
  $display("tag pairs: pin needed in %0d cycles, kept a tracker in %0d", pair_pin_needed,
           pair_pin_acted);
  $display("tag pairs: %0d other errors", pair_errors - pair_mismatches - pair_pin_errors);
  errors += pair_errors;
endtask
