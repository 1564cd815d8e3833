// =============================================================================
// dbl_tests_conflict.svh
// Relocation, conflict and mode tests
// =============================================================================

// -----------------------------------------------------------------------------
// Registers and limits
// -----------------------------------------------------------------------------

localparam logic [15:0] REG_CNT_RELOC_ATTEMPTS   = 16'h0814;
localparam logic [15:0] REG_CNT_RELOC_SUCCESS    = 16'h0818;
localparam logic [15:0] REG_CNT_DOMAIN_CONFLICTS = 16'h0C00;

localparam int DOMAIN_COUNTER_WAITS = 4;

// Cycles from acceptance to the memory read of a request whose four draws
// are locked, and the slack allowed after that read returns
localparam int LOCKED_READ_BOUND = 64;
localparam int LOCKED_RSP_SLACK  = 40;

// Installs per conflict may differ from the model by this fraction
localparam real CONFLICT_RATE_TOLERANCE = 0.15;
localparam int  CONFLICT_RATE_EVENTS    = 400;

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------

// Reads of the per-domain conflict counters may take wait states
task apb_read_waits(logic [15:0] addr, int max_waits, output logic [31:0] data);
  int waits;
  vif.apb_psel <= 1;
  vif.apb_penable <= 0;
  vif.apb_pwrite <= 0;
  vif.apb_paddr <= addr;
  vif.apb_pwdata <= '0;
  vif.apb_pstrb <= 4'h0;
  vif.apb_pprot <= 3'b000;
  @(posedge vif.clk);
  vif.apb_penable <= 1;
  waits = 0;
  @(posedge vif.clk);
  while (!vif.apb_pready && waits < 16) begin
    waits++;
    @(posedge vif.clk);
  end
  data = vif.apb_prdata;
  if (waits > max_waits)
    fail($sformatf("APB read of %04h took %0d wait states, at most %0d", addr, waits, max_waits));
  if (vif.apb_pslverr) fail($sformatf("APB read %04h: PSLVERR", addr));
  vif.apb_psel <= 0;
  vif.apb_penable <= 0;
endtask

task domain_conflicts_expect(ref_dom_t dom);
  logic [31:0] value;
  apb_read_waits(REG_CNT_DOMAIN_CONFLICTS + 16'(4 * dom), DOMAIN_COUNTER_WAITS, value);
  if (value !== 32'(model.cnt_dom_conflicts[dom]))
    fail($sformatf("CNT_DOMAIN_CONFLICTS[%0d] reads %0d, expected %0d", dom, value,
                   model.cnt_dom_conflicts[dom]));
endtask

task conflict_counters_expect(ref_dom_t doms[$]);
  check_counters();
  apb_expect(REG_CNT_RELOC_ATTEMPTS, 32'(model.cnt_reloc_attempts));
  apb_expect(REG_CNT_RELOC_SUCCESS, 32'(model.cnt_reloc_success));
  foreach (doms[i]) domain_conflicts_expect(doms[i]);
endtask

function int plusarg_int(string name, int default_value);
  int value;
  if (!$value$plusargs({name, "=%d"}, value)) value = default_value;
  return value;
endfunction

// -----------------------------------------------------------------------------
// Addresses in chosen sets
// -----------------------------------------------------------------------------

// Line of the domain that indexes the given skew-0 set and a skew-1 set of the list
function ref_addr_t addr_in_sets(ref_dom_t dom, int set0, int sets1[$]);
  ref_addr_t a;
  int set1;
  for (int n = 0; n < 4000000; n++) begin
    a = model.addr_for_set(0, dom, set0);
    if (model.set_index(0, dom, a) != set0) begin
      fail("inverse index function does not return the chosen set");
      finish_test();
    end
    set1 = model.set_index(1, dom, a);
    foreach (sets1[i]) if (set1 == sets1[i] && !model.holds(dom, a)) return a;
  end
  fail("no address found for the chosen sets");
  finish_test();
  return '0;
endfunction

function ref_addr_t pair_addr(ref_dom_t dom, int set0, int set1);
  int sets1[$];
  sets1.push_back(set1);
  return addr_in_sets(dom, set0, sets1);
endfunction

function int free_ways(ref_model m, ref_dom_t dom, ref_addr_t a);
  return m.count_invalid(0, m.set_index(0, dom, a)) + m.count_invalid(1, m.set_index(1, dom, a));
endfunction

// Distinct random sets of one skew
function void pick_sets(int count, output int sets[$]);
  int s;
  sets.delete();
  while (sets.size() < count) begin
    s = $urandom_range(SETS - 1);
    if (!(s inside {sets})) sets.push_back(s);
  end
endfunction

// -----------------------------------------------------------------------------
// Serialized traffic on a few hot sets
// -----------------------------------------------------------------------------

// Domains 0 and 1 share partition 0, domain 2 installs into partition 1, whose
// regions hold none of the other domains' lines.
task conflict_setup(output ref_dom_t doms[$]);
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
  set_domain_part(2, 1);
  doms = '{8'd0, 8'd1, 8'd2};
endtask

int hot0_sets[$];
int hot1_sets[$];

// Lines of three sets per skew, two at the formal size. Every
// domain uses the same sets.
function ref_addr_t hot_addr(ref_dom_t dom);
  int hot_sets;
  if (hot0_sets.size() == 0) begin
    hot_sets = (SETS <= 4) ? 2 : 3;
    pick_sets(hot_sets, hot0_sets);
    pick_sets(hot_sets, hot1_sets);
  end
  return addr_in_sets(dom, hot0_sets[$urandom_range(hot0_sets.size() - 1)], hot1_sets);
endfunction

function ref_req hot_request(ref_addr_t pool[$], ref_dom_t pool_dom[$]);
  int k;
  int pick;
  int op;
  k = $urandom_range(pool.size() - 1);
  pick = $urandom_range(99);
  if (pick < 45) op = REF_READ;
  else if (pick < 75) op = REF_WRITE;
  else if (pick < 85) op = REF_STASH;
  else op = REF_CLEAN_INV;
  return mk(op, pool[k], pool_dom[k], rand_line(), rand_be());
endfunction

// Way of the line in the model, -1 when not held
function int line_way(ref_dom_t dom, ref_addr_t a);
  int s;
  int i;
  int w;
  if (!model.lookup(dom, a, s, i, w)) return -1;
  return w;
endfunction

task hot_traffic(int reloc, bit tie_skew1, int lower);
  ref_dom_t doms[$];
  ref_addr_t pool[$];
  ref_dom_t pool_dom[$];
  ref_req r;
  int count;
  int per_dom;
  int upper_hits;
  int conflict_evictions;
  int uncached_conflicts;
  int reloc_fails;
  int reloc_successes;
  int reloc_tries;
  bring_up();
  conflict_setup(doms);
  set_mode(WAYS, tie_skew1, reloc);
  set_memory(20);
  count = plusarg_int("COUNT", (SETS <= 4) ? 1200 : 900);

  // Pool twice the ways of the hot sets, so the sets stay full
  per_dom = (SETS <= 4) ? 2 * ENTRIES / doms.size() : 2 * 2 * 3 * WAYS / doms.size();
  hot0_sets.delete();
  foreach (doms[d]) begin
    for (int i = 0; i < per_dom; i++) begin
      pool.push_back(hot_addr(doms[d]));
      pool_dom.push_back(doms[d]);
    end
  end

  upper_hits = 0;
  conflict_evictions = 0;
  uncached_conflicts = 0;
  reloc_fails = 0;
  reloc_successes = 0;
  reloc_tries = 0;
  for (int n = 0; n < count; n++) begin
    if (lower > 0 && n == count / 2) set_mode(lower, tie_skew1, reloc);
    r = hot_request(pool, pool_dom);
    if (line_way(r.dom, r.addr) >= model.usable_ways && r.op != REF_CLEAN_INV) upper_hits++;
    serial(r);
    if (r.pred.conflict_evict) conflict_evictions++;
    if (r.pred.conflict && r.pred.uncached) uncached_conflicts++;
    reloc_tries += r.pred.reloc_tries;
    if (r.pred.relocated) reloc_successes++;
    if (r.pred.reloc_tries > 0 && !r.pred.relocated) reloc_fails++;
    if (errors > 0) break;
  end
  $display("conflict evictions %0d uncached conflicts %0d relocation attempts %0d successes %0d failed requests %0d upper-way hits %0d",
           conflict_evictions, uncached_conflicts, reloc_tries, reloc_successes, reloc_fails,
           upper_hits);
  compare_memory();
  conflict_counters_expect(doms);

  // Stimulus must reach the cases it is run for
  if (conflict_evictions == 0) fail("stimulus made no conflict eviction");
  if (reloc > 0 && reloc_successes == 0) fail("stimulus made no successful relocation");
  if (reloc > 0 && reloc_fails == 0) fail("stimulus made no failed relocation");
  if (lower > 0 && upper_hits == 0) fail("no access to a line above the usable ways");
endtask

task test_relocation_serial();
  hot_traffic(plusarg_int("RELOC", 0), 1'(plusarg_int("TIE", 0)), 0);
endtask

// Usable ways lowered halfway while lines sit in the upper ways
task test_usable_ways_lowered();
  int lower;
  lower = (WAYS > 8) ? plusarg_int("LOWER", 8) : 0;
  if (lower == 0) begin
    fail("usable ways cannot be lowered in this build");
    return;
  end
  hot_traffic(plusarg_int("RELOC", 0), 1'(plusarg_int("TIE", 0)), lower);
endtask

// Full-line write of a new line outside the given sets, one generator output
task filler_write(ref_dom_t dom, int avoid0[$], int avoid1[$]);
  ref_addr_t a;
  do a = fresh_addr(dom);
  while (model.set_index(0, dom, a) inside {avoid0} || model.set_index(1, dom, a) inside {avoid1});
  check_write(a, dom, rand_line());
endtask

// -----------------------------------------------------------------------------
// Relocation of a tag whose fill is in flight
// -----------------------------------------------------------------------------

// Sets S0 and S1 are full with lines of the pair (S0, S1), set T0 has one free
// way, so a miss X of (T0, S1) breaks the tie to skew 1 and fills S1. A conflict
// Y of (S0, S1) relocates X's tag to T0 while X's memory read is outstanding.
function bit in_flight_sets_ready(int s0, int t0, int s1);
  return model.count_invalid(0, s0) == 0 && model.count_invalid(1, s1) == 1 &&
         model.count_invalid(0, t0) == 1;
endfunction

// Installs elsewhere draw victims in these sets, so the shape is restored
// whenever the search finds it broken
task shape_in_flight_sets(ref_dom_t dom, int s0, int t0, int s1, int u1);
  ref_addr_t lines[$];
  for (int round = 0; round < 8 && !in_flight_sets_ready(s0, t0, s1); round++) begin
    // S0 and S1 full, T0 and U1 full
    for (int n = 0; n < 4 * WAYS && free_ways(model, dom, pair_addr(dom, s0, s1)) > 0; n++)
      check_write(pair_addr(dom, s0, s1), dom, rand_line());
    for (int n = 0; n < 4 * WAYS && free_ways(model, dom, pair_addr(dom, t0, u1)) > 0; n++)
      check_write(pair_addr(dom, t0, u1), dom, rand_line());

    // One way free in T0 and in S1
    lines.delete();
    for (int w = 0; w < WAYS; w++)
      if (model.tag_valid[0][t0][w]) lines.push_back(model.tag_addr[0][t0][w]);
    if (model.count_invalid(0, t0) == 0)
      check_serial(mk(REF_CLEAN_INV, lines[$urandom_range(lines.size() - 1)], dom));
    lines.delete();
    for (int w = 0; w < WAYS; w++)
      if (model.tag_valid[1][s1][w]) lines.push_back(model.tag_addr[1][s1][w]);
    if (model.count_invalid(1, s1) == 0)
      check_serial(mk(REF_CLEAN_INV, lines[$urandom_range(lines.size() - 1)], dom));
  end
endtask

task test_relocation_miss_in_flight();
  ref_dom_t doms[$];
  ref_dom_t dom;
  ref_addr_t x;
  ref_addr_t y;
  ref_addr_t b;
  ref_model copy;
  ref_pred px;
  ref_pred py;
  ref_req rx;
  ref_req ry;
  int s0;
  int s1;
  int t0;
  int u1;
  int sets[$];
  int rounds;
  int found;
  int tries;
  int reshaped;
  int to_skew1;
  int conflicts;
  longint limit;
  bring_up();
  dom = 8'd0;
  doms.push_back(dom);
  set_mode(WAYS, 1, plusarg_int("RELOC", 1));
  set_memory(20);
  rounds = plusarg_int("ROUNDS", 3);

  for (int round = 0; round < rounds; round++) begin
    pick_sets(2, sets);
    s0 = sets[0];
    t0 = sets[1];
    pick_sets(2, sets);
    s1 = sets[0];
    u1 = sets[1];
    x = pair_addr(dom, t0, s1);
    y = pair_addr(dom, s0, s1);

    // Generator moved on by installs elsewhere until Y's attempt picks X
    found = 0;
    reshaped = 0;
    to_skew1 = 0;
    conflicts = 0;
    for (tries = 0; tries < 2000 && !found; tries++) begin
      if (!in_flight_sets_ready(s0, t0, s1)) begin
        shape_in_flight_sets(dom, s0, t0, s1, u1);
        reshaped++;
        if (!in_flight_sets_ready(s0, t0, s1)) continue;
      end
      copy = new model;
      px = copy.predict(mk(REF_READ, x, dom));
      copy.hold_entry(px.entry, 1);
      py = copy.predict(mk(REF_READ, y, dom));
      if (px.install && px.skew == 1) to_skew1++;
      if (px.install && px.skew == 1 && py.conflict) conflicts++;
      if (px.install && px.skew == 1 && py.relocated && py.reloc_addr == x) found = 1;
      else filler_write(dom, '{s0, t0}, '{s1, u1});
    end
    $display("round %0d: %0d tries, sets shaped %0d times, X to skew 1 in %0d, Y a conflict in %0d",
             round, tries, reshaped, to_skew1, conflicts);
    if (!found) begin
      fail("generator never picked the tag in flight");
      finish_test();
    end

    // X's read outstanding while Y is decided
    mem.rd_latency = 300;
    start_batch();
    rx = mk(REF_READ, x, dom);
    issue(rx);
    model.hold_entry(rx.pred.entry, 1);
    limit = vif.cycle + 200;
    while (count_reads(x) == 0 && vif.cycle < limit) @(negedge vif.clk);
    if (count_reads(x) == 0) fail("no memory read of the first miss");
    ry = mk(REF_READ, y, dom);
    issue(ry);
    if (!ry.pred.relocated || ry.pred.reloc_addr != x) fail("model did not relocate the tag in flight");
    if (rx.done) fail("first miss completed before the relocation was decided");
    wait_done(rx);
    model.hold_entry(rx.pred.entry, 0);
    finish_batch();
    mem.rd_latency = 20;

    // X hits at its new place with its own data
    rx = mk(REF_READ, x, dom);
    check_serial(rx);
    if (!rx.pred.hit || rx.pred.skew != 0 || rx.pred.set != t0)
      fail("model does not hold the relocated line at its new place");
    check_read(y, dom);
    for (int w = 0; w < WAYS; w++) begin
      b = model.tag_addr[0][s0][w];
      if (model.tag_valid[0][s0][w]) check_read(b, model.tag_dom[0][s0][w]);
    end
  end
  compare_memory();
  conflict_counters_expect(doms);
endtask

// -----------------------------------------------------------------------------
// R2: conflict choice skips the tag of a line whose fill is in flight
// -----------------------------------------------------------------------------

// Shapes the two sets of Y until a miss X of the same sets takes their last free
// way and Y's conflict choice would pick X's tag if its entry were not held.
task shape_r2(ref_dom_t dom, ref_addr_t y, output ref_addr_t x);
  ref_model copy;
  ref_pred px;
  ref_pred py;
  ref_pred pfree;
  ref_addr_t lines[$];
  int s0;
  int s1;
  s0 = model.set_index(0, dom, y);
  s1 = model.set_index(1, dom, y);
  for (int n = 0; n < 1000; n++) begin
    if (free_ways(model, dom, y) == 0) begin
      lines.delete();
      for (int s = 0; s < 2; s++)
        for (int w = 0; w < WAYS; w++)
          if (model.tag_valid[s][s == 0 ? s0 : s1][w])
            lines.push_back(model.tag_addr[s][s == 0 ? s0 : s1][w]);
      check_serial(mk(REF_CLEAN_INV, lines[$urandom_range(lines.size() - 1)], dom));
      continue;
    end
    x = pair_addr(dom, s0, s1);
    if (free_ways(model, dom, y) == 1) begin
      copy = new model;
      px = copy.predict(mk(REF_READ, x, dom));
      if (px.install && free_ways(copy, dom, y) == 0) begin
        copy.hold_entry(px.entry, 1);
        py = copy.predict(mk(REF_READ, y, dom));
        copy = new model;
        void'(copy.predict(mk(REF_READ, x, dom)));
        pfree = copy.predict(mk(REF_READ, y, dom));
        if (py.conflict_evict && pfree.conflict_evict && pfree.victim_addr == x &&
            py.victim_addr != x)
          return;
      end
    end
    check_write(x, dom, rand_line(), ($urandom_range(1)) ? '1 : rand_partial_be());
  end
  fail("sets of the conflict never reached the wanted state");
  finish_test();
endtask

task test_conflict_eviction();
  ref_dom_t doms[$];
  ref_dom_t dom;
  ref_addr_t x;
  ref_addr_t y;
  ref_req rx;
  ref_req ry;
  longint limit;
  bring_up();
  dom = 8'd3;
  doms.push_back(dom);
  set_mode(WAYS, 0, 0);
  set_memory(20);

  for (int round = 0; round < plusarg_int("ROUNDS", 4); round++) begin
    y = rand_addr();
    shape_r2(dom, y, x);

    // X's fill outstanding while Y is decided
    mem.rd_latency = 300;
    start_batch();
    rx = mk(REF_READ, x, dom);
    issue(rx);
    model.hold_entry(rx.pred.entry, 1);
    limit = vif.cycle + 200;
    while (count_reads(x) == 0 && vif.cycle < limit) @(negedge vif.clk);
    if (count_reads(x) == 0) fail("no memory read of the first miss");
    ry = (round % 2 == 0) ? mk(REF_READ, y, dom) :
                            mk(REF_WRITE, y, dom, rand_line(), rand_partial_be());
    issue(ry);
    if (!ry.pred.conflict_evict || ry.pred.victim_addr == x)
      fail("model did not skip the tag in flight");
    if (rx.done) fail("first miss completed before the conflict was decided");
    wait_done(rx);
    model.hold_entry(rx.pred.entry, 0);
    finish_batch();
    mem.rd_latency = 20;

    check_read(x, dom);
    check_read(y, dom);
    check_read(ry.pred.victim_addr, ry.pred.victim_dom);
  end
  compare_memory();
  conflict_counters_expect(doms);
endtask

// -----------------------------------------------------------------------------
// R7: one-region partition whose entry is held (formal size)
// -----------------------------------------------------------------------------

// Tag of one of the two sets that a relocation could move, or that holds an
// entry of the region, so the conflict would not end uncached
function bit dead_end_breaker(int set0, int set1, int region, output ref_addr_t a,
                              output ref_dom_t d);
  int i;
  int j;
  for (int s = 0; s < 2; s++) begin
    i = (s == 0) ? set0 : set1;
    for (int w = 0; w < model.usable_ways; w++) begin
      if (!model.tag_valid[s][i][w]) continue;
      a = model.tag_addr[s][i][w];
      d = model.tag_dom[s][i][w];
      j = model.set_index(1 - s, d, a);
      if (model.count_invalid(1 - s, j) > 0 ||
          model.tag_fptr[s][i][w] / (ENTRIES / 16) == region)
        return 1;
    end
  end
  return 0;
endfunction

// Fills both sets of the line with domain 0 lines of the same two sets, so
// every relocation attempt finds its other set full and no tag is a candidate
task shape_dead_end(ref_dom_t dom, ref_addr_t a, int region);
  ref_model copy;
  ref_pred p;
  ref_addr_t b;
  ref_dom_t d;
  int set0;
  int set1;
  set0 = model.set_index(0, dom, a);
  set1 = model.set_index(1, dom, a);
  for (int n = 0; n < 40 * WAYS; n++) begin
    copy = new model;
    p = copy.predict(mk(REF_READ, a, dom));
    if (p.conflict && p.uncached && !p.relocated) return;
    if (!sets_full(model, dom, a))
      check_write(same_sets_addr(8'd0, set0, set1), 8'd0, rand_line());
    else if (dead_end_breaker(set0, set1, region, b, d))
      check_serial(mk(REF_CLEAN_INV, b, d));
    else
      break;
  end
  fail("stimulus: sets never reached a conflict without relocation or candidate");
  finish_test();
endtask

task test_conflict_locked();
  ref_dom_t doms[$];
  ref_dom_t dom;
  ref_addr_t x;
  ref_addr_t a;
  ref_req rx;
  ref_req locked[$];
  ref_req r;
  int region;
  int uncached_conflicts;
  longint limit;
  bring_up();
  dom = 8'd4;
  doms = '{8'd0, dom};
  uncached_conflicts = 0;
  region = $urandom_range(15);
  set_regions(0, 16'hFFFF & ~(16'h1 << region));
  set_regions(5, 16'h1 << region);
  set_domain_part(dom, 5);
  set_mode(WAYS, 0, plusarg_int("RELOC", 0));
  set_memory(20);
  for (int i = 0; i < 24; i++) fill_one(8'd0);

  for (int round = 0; round < 3; round++) begin
    mem.rd_latency = 400;
    start_batch();
    x = fresh_addr(dom);
    rx = mk(REF_READ, x, dom);
    issue(rx);
    if (!rx.pred.install || rx.pred.entry / (ENTRIES / 16) != region)
      fail("model did not install into the region");
    model.hold_entry(rx.pred.entry, 1);
    limit = vif.cycle + 200;
    while (count_reads(x) == 0 && vif.cycle < limit) @(negedge vif.clk);

    // Four locked draws, then uncached: a read, a partial write and a stash
    locked.delete();
    locked.push_back(mk(REF_READ, fresh_addr(dom), dom));
    locked.push_back(mk(REF_WRITE, fresh_addr(dom), dom, rand_line(), rand_partial_be()));
    locked.push_back(mk(REF_STASH, fresh_addr(dom), dom, rand_line(), '1));
    foreach (locked[i]) begin
      issue(locked[i]);
      if (!locked[i].pred.uncached || locked[i].pred.outputs != 4)
        fail("model did not predict four locked draws");
    end
    while (drv_q.size() != 0) @(negedge vif.clk);
    repeat (LOCKED_READ_BOUND) @(negedge vif.clk);
    if (rx.done) fail("first miss completed before the locked requests were decided");
    foreach (locked[i]) begin
      wait_done(locked[i], 2 * LOCKED_READ_BOUND + 2 * mem.rd_latency);
      if (locked[i].done_cycle - locked[i].accept_cycle >
          LOCKED_READ_BOUND + mem.rd_latency + LOCKED_RSP_SLACK)
        fail($sformatf("locked request answered after %0d cycles, bound %0d",
                       locked[i].done_cycle - locked[i].accept_cycle,
                       LOCKED_READ_BOUND + mem.rd_latency + LOCKED_RSP_SLACK));
    end
    wait_done(rx);
    model.hold_entry(rx.pred.entry, 0);
    finish_batch();
    mem.rd_latency = 20;

    // A conflict whose tags all lie outside the partition is served uncached
    do a = fresh_addr(dom);
    while (model.set_index(rx.pred.skew, dom, a) == rx.pred.set);
    shape_dead_end(dom, a, region);
    r = mk(REF_READ, a, dom);
    check_serial(r);
    if (!r.pred.conflict || !r.pred.uncached || r.pred.relocated)
      fail("model did not predict an uncached conflict");
    if (r.pred.outputs != model.reloc_attempts)
      fail($sformatf("uncached conflict took %0d generator outputs, expected one per attempt (%0d)",
                     r.pred.outputs, model.reloc_attempts));
    uncached_conflicts++;

    check_read(x, dom);
    for (int i = 0; i < 8; i++) fill_one(8'd0);
  end
  if (uncached_conflicts == 0) fail("stimulus made no conflict without candidates");
  compare_memory();
  conflict_counters_expect(doms);
endtask

// -----------------------------------------------------------------------------
// Modes changed under concurrent traffic
// -----------------------------------------------------------------------------

bit mode_stop;

task mode_changer();
  int usable;
  while (!mode_stop) begin
    repeat ($urandom_range(400, 100)) @(posedge vif.clk);
    if (mode_stop) break;
    usable = (WAYS > 8) ? $urandom_range(WAYS, 8) : WAYS;
    set_mode(usable, $urandom_range(1), $urandom_range(3));
  end
endtask

task test_mode_change_concurrent();
  ref_addr_t pool[$];
  logic [31:0] attempts;
  logic [31:0] conflicts;
  int count;
  bring_up();
  serial_mode = 0;
  randomize_memory();
  rsp_ready_pct = $urandom_range(100, 60);
  set_mode(WAYS, 0, 2);
  count = plusarg_int("COUNT", 4000);

  // Lines of domain 0's hot sets, also used by domain 1
  for (int i = 0; i < ((SETS <= 4) ? 2 * ENTRIES : 4 * 3 * WAYS); i++) pool.push_back(hot_addr(8'd0));
  traffic_stop = 0;
  mode_stop = 0;
  fork
    mode_changer();
  join_none
  random_traffic(pool, count, 2);
  mode_stop = 1;
  wait_idle(200000);
  flush_and_compare();
  apb_read(REG_CNT_RELOC_ATTEMPTS, attempts);
  apb_read(REG_CNT_CONFLICTS, conflicts);
  $display("relocation attempts %0d conflicts %0d", attempts, conflicts);
  if (attempts == 0) fail("traffic made no relocation attempt");
  if (conflicts == 0) fail("traffic made no conflict");
endtask

// -----------------------------------------------------------------------------
// Installs per conflict against the buckets-and-balls model
// -----------------------------------------------------------------------------

task rate_counters(output logic [31:0] misses, output logic [31:0] conflicts,
                   output logic [31:0] installs);
  apb_read(REG_CNT_MISSES, misses);
  apb_read(REG_CNT_CONFLICTS, conflicts);
  apb_read(REG_CNT_INSTALLS, installs);
endtask

// Fresh reads keep the store full. Every miss makes an install or a conflict,
// so installs per conflict is misses over conflicts, as the model counts it.
task test_conflict_rate();
  real model_rate;
  real rate;
  int usable;
  int warm;
  logic [31:0] misses0;
  logic [31:0] conflicts0;
  logic [31:0] installs0;
  logic [31:0] misses1;
  logic [31:0] conflicts1;
  logic [31:0] installs1;
  logic [31:0] evictions;
  bring_up();
  if (!$value$plusargs("MODEL_RATE=%f", model_rate)) begin
    fail("no +MODEL_RATE given from dv/model/buckets.py");
    return;
  end
  usable = plusarg_int("RATE_WAYS", 10);
  set_mode(usable, 0, 0);
  serial_mode = 0;
  set_memory(20);
  gap_pct = 0;

  // Fill every data entry, as the model starts full. Victims are drawn at
  // random, so the fill takes about ENTRIES * ln(ENTRIES) misses, and a
  // store that is not yet full has too few conflicts.
  do begin
    for (int i = 0; i < 1000; i++) begin
      send(mk(REF_READ, rand_addr(), 8'($urandom_range(3))));
      while (drv_q.size() > 16) @(posedge vif.clk);
    end
    wait_idle(400000);
    apb_read(REG_CNT_INSTALLS, installs0);
    apb_read(REG_CNT_EVICTIONS, evictions);
  end while (installs0 - evictions < 32'(ENTRIES));

  // Warm-up of two installs per entry, as the model's
  warm = 2 * ENTRIES;
  for (int i = 0; i < warm; i++) begin
    send(mk(REF_READ, rand_addr(), 8'($urandom_range(3))));
    while (drv_q.size() > 16) @(posedge vif.clk);
  end
  wait_idle(400000);
  rate_counters(misses0, conflicts0, installs0);

  conflicts1 = conflicts0;
  while (conflicts1 - conflicts0 < CONFLICT_RATE_EVENTS) begin
    for (int i = 0; i < 1000; i++) begin
      send(mk(REF_READ, rand_addr(), 8'($urandom_range(3))));
      while (drv_q.size() > 16) @(posedge vif.clk);
    end
    wait_idle(400000);
    rate_counters(misses1, conflicts1, installs1);
  end

  rate = real'(misses1 - misses0) / real'(conflicts1 - conflicts0);
  $display("METRIC installs_per_conflict %0.2f model %0.2f ways %0d misses %0d conflicts %0d installs %0d",
           rate, model_rate, usable, misses1 - misses0, conflicts1 - conflicts0,
           installs1 - installs0);
  if (rate < model_rate * (1.0 - CONFLICT_RATE_TOLERANCE) ||
      rate > model_rate * (1.0 + CONFLICT_RATE_TOLERANCE))
    fail($sformatf("%0.2f installs per conflict, model %0.2f, allowed %0.0f%%", rate, model_rate,
                   100.0 * CONFLICT_RATE_TOLERANCE));
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_conflict_test(string name, output bit found);
  found = 1;
  case (name)
    "relocation_serial":         test_relocation_serial();
    "usable_ways_lowered":       test_usable_ways_lowered();
    "relocation_miss_in_flight": test_relocation_miss_in_flight();
    "conflict_eviction":         test_conflict_eviction();
    "conflict_locked":           test_conflict_locked();
    "mode_change_concurrent":    test_mode_change_concurrent();
    "conflict_rate":             test_conflict_rate();
    default: found = 0;
  endcase
endtask
