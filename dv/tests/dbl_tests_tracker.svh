// =============================================================================
// dbl_tests_tracker.svh
// Miss-path, tracker and write-back tests
// =============================================================================

// -----------------------------------------------------------------------------
// Tracker test state
// -----------------------------------------------------------------------------

// Hit latency may grow by this much under another partition's load
localparam int ISOLATION_SLACK = 4;

// Hits every five cycles on average fill 40% of the response port, so the
// port leaves room for the other partitions' responses
localparam int HIT_GAP_MIN = 3;
localparam int HIT_GAP_MAX = 7;

// Pipeline cycles allowed on top of the memory round trips of a waiting miss
localparam int WAIT_PIPE_SLACK = 40;

// Stalls of the tag stage hold admission for every partition, so a partition
// below its minimum is bounded by one tracker life at 100-cycle memory rather
// than by one round of the arbiter
localparam int MIN_GRANT_BOUND = 128;

ref_addr_t ar_addr_of   [int];
ref_addr_t aw_addr_of   [int];
longint    rlast_at     [ref_addr_t];
longint    b_at         [ref_addr_t];
bit        axi_watch_on;
longint    held         [PARTITIONS];
longint    held_sum     [PARTITIONS];
longint    held_cycles;
bit        held_window;
longint    starved      [PARTITIONS];
longint    starved_max  [PARTITIONS];
longint    reserve_broken;
longint    first_broken;
bit        covered      [int];
int        hit_runs;

// -----------------------------------------------------------------------------
// Port watchers
// -----------------------------------------------------------------------------

// Cycle of the first last R beat and the first B response of each line address
task axi_watch();
  forever begin
    @(posedge vif.clk);
    if (vif.axi_arvalid && vif.axi_arready) ar_addr_of[int'(vif.axi_arid)] = vif.axi_araddr[47:6];
    if (vif.axi_awvalid && vif.axi_awready) aw_addr_of[int'(vif.axi_awid)] = vif.axi_awaddr[47:6];
    if (vif.axi_rvalid && vif.axi_rready && vif.axi_rlast && ar_addr_of.exists(int'(vif.axi_rid)))
      if (!rlast_at.exists(ar_addr_of[int'(vif.axi_rid)]))
        rlast_at[ar_addr_of[int'(vif.axi_rid)]] = vif.cycle;
    if (vif.axi_bvalid && vif.axi_bready && aw_addr_of.exists(int'(vif.axi_bid)))
      if (!b_at.exists(aw_addr_of[int'(vif.axi_bid)])) b_at[aw_addr_of[int'(vif.axi_bid)]] = vif.cycle;
  end
endtask

task start_axi_watch();
  if (axi_watch_on) return;
  axi_watch_on = 1;
  fork
    axi_watch();
  join_none
endtask

// Miss entries held by each partition, as admission counts them, the cycles
// a partition below its minimum has had a request waiting for admission, and
// the cycles in which the free entries did not cover the partitions below
// their minimums
task held_watch(int mins[PARTITIONS]);
  bit waiting[PARTITIONS];
  longint free;
  longint deficit;
  reserve_broken = 0;
  foreach (held[p]) begin
    held[p] = 0;
    held_sum[p] = 0;
    starved[p] = 0;
    starved_max[p] = 0;
  end
  held_cycles = 0;
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n) continue;
    if (held_window) begin
      held_cycles++;
      foreach (held[p]) held_sum[p] += held[p];
    end
    foreach (waiting[p]) waiting[p] = 0;
    foreach (inflight[i])
      if (inflight[i].seq != 0 && !adm_cycle.exists(inflight[i].seq) &&
          vif.cycle - inflight[i].accept_cycle >= 2)
        waiting[model.domain_part[inflight[i].dom]] = 1;
    free = SPEC_MISS_ENTRIES;
    deficit = 0;
    foreach (held[p]) begin
      if (held[p] > spec_part_max[p] + SPEC_MISS_ENTRIES - TRACKERS) begin
        if (reserve_broken == 0) first_broken = vif.cycle;
        reserve_broken++;
      end
      if (waiting[p] && held[p] < mins[p]) starved[p]++;
      else starved[p] = 0;
      if (starved[p] > starved_max[p]) starved_max[p] = starved[p];
      free -= held[p];
      if (held[p] < mins[p]) deficit += mins[p] - held[p];
    end
    if (free < deficit) begin
      if (reserve_broken == 0) first_broken = vif.cycle;
      reserve_broken++;
    end
    if (vif.adm_fire && !vif.adm_replay) held[vif.adm_part]++;
    if (vif.credit_valid) held[vif.credit_part]--;
    if (vif.trk_free_valid) held[vif.trk_free_part]--;
  end
endtask

task wait_accepted(ref_req r);
  while (r.seq == 0) @(posedge vif.clk);
endtask

task wait_until(longint cycle);
  while (vif.cycle < cycle) @(posedge vif.clk);
endtask

task part_max(int part, int value);
  apb_write(REG_PART_MAX + 16'(16 * part), 32'(value));
  spec_part_max[part] = value;
endtask

function line_be_t partial_be();
  line_be_t be;
  do be = {$urandom, $urandom}; while (be == '1 || be == '0);
  return be;
endfunction

// Dirty lines in every entry of a partition that the domain installs into
task fill_dirty(ref_dom_t dom, int entries);
  for (int i = 0; i < 4 * entries; i++) begin
    send(mk(REF_WRITE, rand_addr(), dom, rand_line()));
    while (drv_q.size() > 16) @(posedge vif.clk);
  end
  wait_idle(800000);
endtask

// Lines the model still holds after serialized reads
task warm_lines(ref_dom_t dom, int base, int count, output ref_addr_t lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++) serial_read(pool_addr(base, i), dom);
  for (int i = 0; i < count; i++)
    if (model.holds(dom, pool_addr(base, i))) lines.push_back(pool_addr(base, i));
endtask

// -----------------------------------------------------------------------------
// Hit latency under load
// -----------------------------------------------------------------------------

// Read hits with random gaps; latency from admission grant or from acceptance
task hit_run(ref_addr_t lines[$], ref_dom_t dom, int count, bit from_accept,
             output longint latencies[$]);
  ref_req sent[$];
  ref_req r;
  longint limit;
  longint granted[$];
  latencies.delete();
  for (int i = 0; i < count; i++) begin
    r = mk(REF_READ, lines[$urandom_range(lines.size() - 1)], dom);
    sent.push_back(r);
    send(r);
    repeat ($urandom_range(HIT_GAP_MAX, HIT_GAP_MIN)) @(posedge vif.clk);
  end
  limit = vif.cycle + 400000;
  foreach (sent[i]) begin
    while (!sent[i].done && vif.cycle < limit) @(posedge vif.clk);
    if (!sent[i].done) begin
      fail($sformatf("hit not answered: %s", sent[i].show()));
      return;
    end
    if (hit_latency(sent[i]) >= 0) granted.push_back(hit_latency(sent[i]));
    if (from_accept) latencies.push_back(sent[i].first_valid_cycle - sent[i].accept_cycle);
    else if (hit_latency(sent[i]) >= 0) latencies.push_back(hit_latency(sent[i]));
  end
  $display("hit p99 %0d cycles from admission grant over %0d hits", percentile(granted, 99),
           sent.size());
  show_hit_phases($sformatf("hit_run%0d", hit_runs), sent);
  hit_runs++;
endtask

// The isolation bound is an error, or with as_figure a figure of that name
function void compare_p99(string name, longint alone[$], longint loaded[$], bit as_figure = 0);
  longint base;
  longint seen;
  base = percentile(alone, 99);
  seen = percentile(loaded, 99);
  $display("METRIC %s_p99_alone %0d", name, base);
  $display("METRIC %s_p99_loaded %0d", name, seen);
  $display("METRIC %s_max_loaded %0d", name, percentile(loaded, 100));
  if (base < 0 || seen < 0) fail($sformatf("%s: no hit latencies measured", name));
  else if (as_figure)
    figure({name, "_p99"}, seen, base + ISOLATION_SLACK, seen <= base + ISOLATION_SLACK,
           $sformatf("p99 hit latency in cycles under load, %0d alone", base));
  else if (seen > base + ISOLATION_SLACK)
    fail($sformatf("%s: p99 hit latency %0d cycles under load, %0d alone", name, seen, base));
endfunction

// -----------------------------------------------------------------------------
// Isolation with writes
// -----------------------------------------------------------------------------

// Partition 1 streams full-line write misses over dirty lines while memory
// holds every write response for 1 us
task test_isolation_with_writes();
  ref_addr_t lines[$];
  longint alone[$];
  longint loaded[$];
  int hits;
  bring_up();
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
  set_domain_part(2, 1);
  set_memory(60);
  if (!$value$plusargs("COUNT=%d", hits)) hits = 600;

  warm_lines(8'd1, 21, 64, lines);
  serial_mode = 0;
  fill_dirty(8'd2, 8 * ENTRIES / 16);

  hit_run(lines, 8'd1, hits, 0, alone);

  mem.wr_latency = 400;
  traffic_stop = 0;
  fork
    while (!traffic_stop) begin
      send(mk(REF_WRITE, rand_addr(), 8'd2, rand_line()));
      while (drv_q.size() > 8 && !traffic_stop) @(posedge vif.clk);
    end
  join_none
  repeat (2000) @(posedge vif.clk);
  hit_run(lines, 8'd1, hits, 0, loaded);
  traffic_stop = 1;
  wait_idle(800000);
  compare_p99("isolation_writes_hit", alone, loaded, 1);
endtask

// -----------------------------------------------------------------------------
// T1: write-back of a line written and cleaned while its victim copy waits
// -----------------------------------------------------------------------------

task test_t1_victim_rewrite();
  ref_dom_t dom;
  ref_addr_t victim;
  ref_addr_t installer;
  ref_req q[$];
  ref_req reread;
  line_t newest;
  int e;
  bit ok;
  bring_up();
  dom = 8'd1;
  for (int round = 0; round < 2; round++) begin
    for (int spacing = 0; spacing <= 4; spacing++) begin
      set_memory(40);
      ok = 0;
      for (int tries = 0; tries < 200 && !ok; tries++) begin
        find_steered_victim(dom, victim, installer);
        e = next_draw_entry(dom);
        newest = rand_line();
        q = '{mk(REF_WRITE, installer, dom, rand_line()), mk(REF_WRITE, victim, dom, newest),
              mk(REF_CLEAN_INV, victim, dom)};
        ok = !batch_may_lock(q) && reinstall_safe(q, dom, victim, model.ent_skew[e]);
        if (!ok) fill_one(dom);
      end
      if (!ok) begin
        fail("no usable victim for the rewrite run");
        finish_test();
      end

      // Slow write addresses keep the stale write-back queued longer
      if (round == 1) begin
        mem.wr_latency = 250;
        mem.awready_pct = 30;
      end
      issue_spaced(q, spacing);
      if (!review_batch[0].pred.evicted || review_batch[0].pred.writes.size() != 1 ||
          review_batch[0].pred.writes[0] != victim)
        fail($sformatf("model does not evict %011h with the installing write", victim));
      finish_batch();
      show_spacing();
      if (mem.read_line(victim) !== newest)
        fail($sformatf("memory at %011h does not hold the newest write after its clean-invalidate",
                       victim));
      reread = mk(REF_READ, victim, dom);
      check_serial(reread);
      if (reread.pred.hit) fail("model still holds the cleaned line");
    end
  end
  check_counters();
endtask

// -----------------------------------------------------------------------------
// T2: decisions around the last R beat and around a write response
// -----------------------------------------------------------------------------

function void check_covered(string what);
  string s;
  s = "";
  foreach (covered[o]) s = {s, $sformatf(" %0d", o)};
  $display("%s decision offsets covered:%s", what, s);
  for (int o = -2; o <= 2; o++)
    if (!covered.exists(o)) fail($sformatf("stimulus: %s offset %0d not covered", what, o));
endfunction

// The unloaded decision falls five cycles after acceptance
localparam int DECISION_AFTER_ACCEPT = 5;

// Clean-Invalidate of a dirty victim, accepted k cycles from the cycle that
// puts its decision on the write-back's B response, or calibration when
// delta is negative
task t2_clean_inv_round(longint k, ref longint delta, output longint offset);
  ref_dom_t dom;
  ref_addr_t victim;
  ref_addr_t installer;
  ref_req first;
  ref_req ci;
  line_t dirty_line;
  longint limit;
  dom = 8'd1;
  set_memory(40);
  find_victim(dom, dom, 1, victim, installer);
  dirty_line = model.ent_data[next_draw_entry(dom)];
  b_at.delete(victim);
  start_batch();
  first = mk(REF_WRITE, installer, dom, rand_line());
  issue(first);
  wait_accepted(first);
  if (delta >= 0) wait_until(first.accept_cycle + delta - DECISION_AFTER_ACCEPT + k - 1);
  ci = mk(REF_CLEAN_INV, victim, dom);
  issue(ci);
  limit = vif.cycle + 20000;
  while (!ci.done && vif.cycle < limit) @(negedge vif.clk);
  if (mem.read_line(victim) !== dirty_line)
    fail($sformatf("memory at %011h not written back when its clean-invalidate was answered",
                   victim));
  finish_batch();
  if (delta < 0) delta = b_at[victim] - first.accept_cycle;
  offset = ci.accept_cycle + DECISION_AFTER_ACCEPT - b_at[victim];
  check_read(victim, dom);
endtask

// Read of a line by the given domain against the last R beat of an older
// read miss of the line, followed by a partial write and a read
task t2_read_round(longint k, ref_dom_t dom, longint delta, output longint offset);
  ref_addr_t x;
  ref_req first;
  ref_req second;
  x = rand_addr();
  first = mk(REF_READ, x, 8'd1);
  second = mk(REF_READ, x, dom);
  send(first);
  wait_accepted(first);
  wait_until(first.accept_cycle + delta - DECISION_AFTER_ACCEPT + k - 1);
  send(second);
  send(mk(REF_WRITE, x, 8'd1, rand_line(), partial_be()));
  send(mk(REF_READ, x, 8'd1));
  wait_idle();
  offset = second.accept_cycle + DECISION_AFTER_ACCEPT - rlast_at[x];
endtask

task test_t2_retire_race();
  ref_addr_t x;
  ref_req first;
  ref_dom_t dom;
  longint delta;
  longint offset;
  longint k;
  bring_up();
  start_axi_watch();

  // Clean-Invalidate against the write response of a victim's write-back.
  // Offsets still missing after the sweep are retried with the error fed back.
  delta = -1;
  t2_clean_inv_round(0, delta, offset);
  for (int step = -8; step <= 6; step++) begin
    t2_clean_inv_round(step, delta, offset);
    covered[int'(offset)] = 1;
  end
  for (int target = -2; target <= 2; target++) begin
    k = target;
    for (int tries = 0; tries < 8 && !covered.exists(target); tries++) begin
      t2_clean_inv_round(k, delta, offset);
      covered[int'(offset)] = 1;
      k += target - offset;
    end
  end
  check_covered("clean-invalidate");
  check_counters();
  covered.delete();

  // Concurrent from here, so the model no longer follows the slice
  serial_mode = 0;
  set_memory(40);
  x = rand_addr();
  first = mk(REF_READ, x, 8'd1);
  send(first);
  wait_idle();
  delta = rlast_at[x] - first.accept_cycle;
  for (int step = -8; step <= 6; step++) begin
    for (int other = 0; other < 2; other++) begin
      dom = other ? 8'd2 : 8'd1;
      t2_read_round(step, dom, delta, offset);
      covered[int'(offset)] = 1;
    end
  end
  for (int target = -2; target <= 2; target++) begin
    k = target;
    for (int tries = 0; tries < 8 && !covered.exists(target); tries++) begin
      dom = (tries % 2) ? 8'd2 : 8'd1;
      t2_read_round(k, dom, delta, offset);
      covered[int'(offset)] = 1;
      k += target - offset;
    end
  end
  check_covered("read");
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// T4: two partitions out of trackers, a third sending hits
// -----------------------------------------------------------------------------

// Every hit holds a credit from admission to decision. Eight reserved credits
// cover the offered hit rate, so only the flooding partitions can slow the hits.
localparam int T4_HIT_MIN = 8;

task test_t4_retry_isolation();
  ref_addr_t lines[$];
  longint alone[$];
  longint loaded[$];
  int hits;
  bring_up();
  set_regions(0, 16'h00FF);
  set_regions(1, 16'h0F00);
  set_regions(2, 16'hF000);
  set_domain_part(2, 1);
  set_domain_part(3, 2);
  part_min(0, T4_HIT_MIN);
  part_max(1, (TRACKERS - T4_HIT_MIN) / 2);
  part_max(2, (TRACKERS - T4_HIT_MIN) / 2);
  set_memory(60);
  if (!$value$plusargs("COUNT=%d", hits)) hits = 600;

  warm_lines(8'd1, 22, 64, lines);
  serial_mode = 0;
  hit_run(lines, 8'd1, hits, 1, alone);

  mem.rd_latency = 200;
  traffic_stop = 0;
  fork
    while (!traffic_stop) begin
      send(mk(REF_READ, rand_addr(), 8'($urandom_range(3, 2))));
      while (drv_q.size() > 8 && !traffic_stop) @(posedge vif.clk);
    end
  join_none
  repeat (2000) @(posedge vif.clk);
  hit_run(lines, 8'd1, hits, 1, loaded);
  traffic_stop = 1;
  wait_idle(800000);
  compare_p99("retry_isolation_hit", alone, loaded, 1);
endtask

// -----------------------------------------------------------------------------
// T5: miss stream with clean victims at 150 ns
// -----------------------------------------------------------------------------

task test_t5_miss_budget();
  int first;
  int count;
  real rate;
  bring_up();
  serial_mode = 0;
  set_regions(0, 16'h000F);
  set_memory(STREAM_READ_LATENCY);

  // Clean lines in every entry, so each miss evicts
  for (int i = 0; i < 4 * 4 * (ENTRIES / 16); i++) begin
    send(mk(REF_READ, rand_addr(), 8'($urandom_range(3))));
    while (drv_q.size() > 16) @(posedge vif.clk);
  end
  wait_idle(400000);

  if (!$value$plusargs("COUNT=%d", count)) count = 2000;
  first = done_log.size();
  fork
    window_between(first, count);
  join_none
  for (int i = 0; i < count; i++) begin
    send(mk(REF_READ, rand_addr(), 8'($urandom_range(3))));
    while (drv_q.size() > 16) @(posedge vif.clk);
  end
  wait_idle(400000);
  tracker_report();
  rate = steady_rate(first, count);
  $display("METRIC clean_victim_miss_lines_per_cycle %0.3f", rate);
  figure("clean_victim_miss_rate", rate, MISS_RATE_MIN, rate >= MISS_RATE_MIN,
         "lines per cycle of read misses with clean victims");
endtask

// -----------------------------------------------------------------------------
// Parked requests
// -----------------------------------------------------------------------------

// Partition 0 at its maximum of one tracker holds its next request back.
// A younger request of partition 1 to the same line follows it, either free
// to move on (index stages) or held by its own partition's maximum (queued).
task test_parked_same_addr(bit queued);
  ref_addr_t x;
  ref_req blocker;
  ref_req parked;
  ref_req younger;
  bring_up();
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
  set_domain_part(2, 1);
  part_max(0, 1);
  if (queued) part_max(1, 1);
  serial_mode = 0;
  for (int round = 0; round < 2; round++) begin
    for (int spacing = 0; spacing <= 8; spacing++) begin
      set_memory(round == 0 ? 80 : 150);
      x = rand_addr();
      blocker = mk(REF_READ, rand_addr(), 8'd1);
      send(blocker);
      if (queued) send(mk(REF_READ, rand_addr(), 8'd2));
      wait_accepted(blocker);
      repeat (8) @(posedge vif.clk);
      parked = mk(REF_READ, x, 8'd1);
      send(parked);
      wait_accepted(parked);
      repeat (spacing) @(posedge vif.clk);
      younger = mk(REF_READ, x, 8'd2);
      send(younger);
      send(mk(REF_WRITE, x, 8'd1, rand_line(), partial_be()));
      send(mk(REF_READ, x, 8'd1));
      if (round == 1) send(mk(REF_CLEAN_INV, x, 8'd1));
      send(mk(REF_READ, x, 8'd2));
      wait_idle(40000);
      if (younger.done_cycle <= parked.done_cycle)
        fail("younger request of another partition answered before the parked one");
    end
  end
  flush_and_compare();
endtask

// Clean-Invalidates held back by the partition maximum, of a dirty line, a
// clean line and a line the domain does not hold
task test_parked_clean_inv();
  ref_addr_t x;
  ref_req blocker;
  ref_req ci;
  ref_req reread;
  line_t expected;
  longint limit;
  bring_up();
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
  set_domain_part(2, 1);
  part_max(0, 1);
  serial_mode = 0;
  for (int round = 0; round < 12; round++) begin
    set_memory(40);
    x = rand_addr();
    case (round % 3)
      0: send(mk(REF_WRITE, x, 8'd1, rand_line(), (round % 2) ? '1 : partial_be()));
      1: send(mk(REF_READ, x, 8'd1));
      default: ;
    endcase
    wait_idle();
    mem.rd_latency = 120;
    blocker = mk(REF_READ, rand_addr(), 8'd1);
    send(blocker);
    wait_accepted(blocker);
    repeat (round % 4 * 3) @(posedge vif.clk);
    ci = mk(REF_CLEAN_INV, x, 8'd1);
    send(ci);
    reread = mk(REF_READ, x, 8'd1);
    send(reread);
    send(mk(REF_READ, x, 8'd2));
    expected = shadow_line(x);
    limit = vif.cycle + 20000;
    while (!ci.done && vif.cycle < limit) @(negedge vif.clk);
    if (mem.read_line(x) !== expected)
      fail($sformatf("memory at %011h stale when its parked clean-invalidate was answered", x));
    if (mem.write_pending(x))
      fail($sformatf("write of %011h outstanding at the clean-invalidate response", x));
    wait_idle(40000);
    if (reread.done_cycle <= ci.done_cycle) fail("read answered before the older clean-invalidate");
  end
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Read error on an install, then the released entry drawn again
// -----------------------------------------------------------------------------

// A one-region partition at the formal size draws the same entry every time,
// so the install after the error takes the entry the error released.
task test_install_read_err();
  ref_dom_t dom;
  ref_addr_t x;
  ref_addr_t y;
  ref_addr_t z;
  ref_req failing;
  ref_req lookup;
  int region;
  int delay_max;
  bring_up();
  start_axi_watch();
  region = $urandom_range(15);
  dom = 8'd4;
  set_regions(0, 16'hFFFF & ~(16'h1 << region));
  set_regions(5, 16'h1 << region);
  set_domain_part(dom, 5);
  set_memory(20);
  serial_mode = 0;
  delay_max = mem.rd_latency + 16;
  for (int delay = 0; delay <= delay_max; delay++) begin
    for (int spacing = 0; spacing <= 3; spacing++) begin
      x = rand_addr();
      add_read_error(x);
      failing = mk(REF_READ, x, dom);
      failing.exp_status = ST_MEM_ERR;
      send(failing);
      wait_accepted(failing);
      wait_until(failing.accept_cycle + delay);

      // Lookup of the same sets without an install, then an install
      if (spacing % 2 == 0) begin
        y = same_sets_addr(dom, model.set_index(0, dom, x), model.set_index(1, dom, x));
        lookup = mk(REF_CLEAN_INV, y, dom);
      end else begin
        lookup = mk(REF_READ, x, dom);
        lookup.exp_status = ST_MEM_ERR;
      end
      send(lookup);
      wait_accepted(lookup);
      repeat (spacing) @(posedge vif.clk);
      z = rand_addr();
      send(mk(REF_WRITE, z, dom, rand_line(), (delay % 2) ? '1 : partial_be()));
      send(mk(REF_READ, z, dom));
      wait_idle();
    end
  end
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Sum of minimums at its limit, every partition saturated
// -----------------------------------------------------------------------------

// Partition with the fewest requests sent and not answered, so that every
// partition keeps requests in the pool
function int least_busy_partition();
  int open[PARTITIONS];
  int best[$];
  int low;
  foreach (open[p]) open[p] = 0;
  foreach (inflight[i]) open[model.domain_part[inflight[i].dom]]++;
  low = open[0];
  foreach (open[p]) if (open[p] < low) low = open[p];
  foreach (open[p]) if (open[p] == low) best.push_back(p);
  return best[$urandom_range(best.size() - 1)];
endfunction

task test_min_sum_saturated();
  int mins[PARTITIONS];
  int base;
  int extra;
  int count;
  int first;
  int done_by_part[PARTITIONS];
  real average;
  longint longest;
  ref_req sent[$];
  ref_req r;
  bring_up();
  set_regions(0, 16'h0001);
  for (int p = 1; p < PARTITIONS; p++) set_regions(p, 16'h1 << p);
  for (int p = 1; p < PARTITIONS; p++) set_domain_part(p, p);
  base = (TRACKERS - 1) / PARTITIONS;
  extra = (TRACKERS - 1) % PARTITIONS;
  foreach (mins[p]) begin
    mins[p] = base + ((p < extra) ? 1 : 0);
    if (mins[p] > 0) part_min(p, mins[p]);
  end
  part_min(PARTITIONS - 1, mins[PARTITIONS - 1] + 1, 1);
  set_memory(100);
  serial_mode = 0;
  if (!$value$plusargs("COUNT=%d", count)) count = 200 * TRACKERS;

  start_trk_port_watch();
  fork
    held_watch(mins);
  join_none
  first = done_log.size();
  for (int i = 0; i < count; i++) begin
    if (i == count / 4) held_window = 1;
    if (i == 3 * count / 4) held_window = 0;
    r = mk(REF_READ, rand_addr(), 8'(least_busy_partition()));
    sent.push_back(r);
    send(r);
    while (drv_q.size() > 4) @(posedge vif.clk);
  end
  held_window = 0;
  wait_idle(400000);

  foreach (done_by_part[p]) done_by_part[p] = 0;
  foreach (sent[i]) if (sent[i].done) done_by_part[int'(sent[i].dom) % PARTITIONS]++;
  longest = 0;
  for (int p = 0; p < PARTITIONS; p++) begin
    average = (held_cycles == 0) ? 0.0 : real'(held_sum[p]) / real'(held_cycles);
    $display("partition %0d minimum %0d held %0.2f answered %0d longest wait below minimum %0d",
             p, mins[p], average, done_by_part[p], starved_max[p]);
    if (starved_max[p] > longest) longest = starved_max[p];
    if (starved_max[p] > MIN_GRANT_BOUND)
      fail($sformatf("partition %0d below its minimum of %0d waited %0d cycles for admission", p,
                     mins[p], starved_max[p]));
    if (done_by_part[p] == 0) fail($sformatf("partition %0d never answered", p));
  end
  $display("METRIC min_wait_longest %0d", longest);
  $display("METRIC min_reserve_broken_cycles %0d", reserve_broken);
  trk_port_report();
  if (reserve_broken > 0)
    fail($sformatf({"miss entries above a partition's limit or free entries below the sum of ",
                    "minimum deficits in %0d cycles, first %0d"}, reserve_broken, first_broken));
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_tracker_test(string name, output bit found);
  found = 1;
  case (name)
    "isolation_with_writes": test_isolation_with_writes();
    "t1_victim_rewrite":     test_t1_victim_rewrite();
    "t2_retire_race":        test_t2_retire_race();
    "t4_retry_isolation":    test_t4_retry_isolation();
    "t5_miss_budget":        test_t5_miss_budget();
    "parked_younger_index":  test_parked_same_addr(0);
    "parked_younger_queued": test_parked_same_addr(1);
    "parked_clean_inv":      test_parked_clean_inv();
    "install_read_err":      test_install_read_err();
    "min_sum_saturated":     test_min_sum_saturated();
    default:                 found = 0;
  endcase
endtask
