// =============================================================================
// dbl_tests_resv.svh
// Write-back reservation tests
// =============================================================================

// -----------------------------------------------------------------------------
// Reservation test settings
// -----------------------------------------------------------------------------

// The hand-off of a write-back entry is not visible at the ports. The waiting
// request's replay is granted one hand-over cycle and at most four admission
// cycles after it, so the tests bound that grant and add these cycles.
localparam int RESV_HANDOFF_TO_GRANT = 5;

// Write latency of the loaded runs, counted by memory from the last W beat
localparam int RESV_WRITE_LATENCY = 200;
localparam int RESV_LONG_LATENCY  = 400;

// Mean writes at memory over the loaded cycles, in percent of the entries.
// An entry also spends up to 16 cycles of each round trip outside memory.
localparam int RESV_FULL_PCT        = 75;
localparam int RESV_RANDOM_FULL_PCT = 50;

// Cycles given to the requests and the walker operation to reach their
// decisions before an entry is freed
localparam int RESV_SETTLE = 300;

localparam logic [7:0] RESV_DOM_A         = 8'd1;
localparam logic [7:0] RESV_DOM_B         = 8'd2;
localparam logic [7:0] RESV_DOM_UNCACHED  = 8'd3;
localparam logic [7:0] RESV_DOM_CI        = 8'd4;
localparam int         RESV_PART_UNCACHED = 2;
localparam int         RESV_PART_CI       = 3;

longint    resv_write_sum;
longint    resv_window_cycles;
bit        resv_window;
bit        resv_watch_on;
ref_addr_t resv_aw_log[$];
longint    resv_aw_at[$];
longint    resv_b_at[$];
longint    resv_grant_at[$];
bit        resv_live_on;
bit        resv_live_seen[longint];
longint    resv_live_limit;
longint    resv_live_max;

// -----------------------------------------------------------------------------
// Port watchers
// -----------------------------------------------------------------------------

// Write addresses in handshake order, and the writes at memory summed over
// the window
task resv_port_watch();
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n) continue;
    if (vif.axi_awvalid && vif.axi_awready) resv_aw_log.push_back(vif.axi_awaddr[47:6]);
    if (!resv_window) continue;
    if (vif.axi_awvalid && vif.axi_awready) resv_aw_at.push_back(vif.cycle);
    if (vif.axi_bvalid && vif.axi_bready) resv_b_at.push_back(vif.cycle);
    if (vif.adm_fire && vif.adm_replay) resv_grant_at.push_back(vif.cycle);
    resv_window_cycles++;
    resv_write_sum += wr_outstanding;
  end
endtask

task resv_start();
  if (resv_watch_on) return;
  resv_watch_on = 1;
  fork
    resv_port_watch();
  join_none
endtask

function void resv_window_open();
  resv_write_sum = 0;
  resv_aw_at.delete();
  resv_b_at.delete();
  resv_grant_at.delete();
  resv_window_cycles = 0;
  resv_window = 1;
endfunction

function void resv_window_close(string name, int min_pct);
  longint pct;
  resv_window = 0;
  pct = (resv_window_cycles > 0) ?
        100 * resv_write_sum / (resv_window_cycles * WBB_ENTRIES) : 0;
  $display("METRIC %s_buffer_writing %0d%% over %0d cycles", name, pct, resv_window_cycles);
  if (pct < min_pct)
    fail($sformatf("stimulus: %0d%% of the entries writing over the loaded cycles, the test needs %0d%%",
                   pct, min_pct));
endfunction

// A request still open this long after its acceptance is taken as waiting
// forever
task resv_live_watch();
  forever begin
    repeat (64) @(posedge vif.clk);
    if (!resv_live_on || !vif.rst_n) continue;
    foreach (inflight[i]) begin
      longint age;
      if (inflight[i].seq == 0 || resv_live_seen.exists(inflight[i].seq)) continue;
      age = vif.cycle - inflight[i].accept_cycle;
      if (age > resv_live_max) resv_live_max = age;
      if (age > resv_live_limit) begin
        resv_live_seen[inflight[i].seq] = 1;
        fail($sformatf("request open %0d cycles after its acceptance: %s", age,
                       inflight[i].show()));
      end
    end
  end
endtask

// -----------------------------------------------------------------------------
// Stimulus helpers
// -----------------------------------------------------------------------------

// Three disjoint groups of regions, one for each loaded partition
function logic [15:0] resv_regions(int group);
  if (ENTRIES / 16 > 8) return 16'h0003 << (2 * group);
  return 16'h000F << (4 * group);
endfunction

function int resv_entries(int group);
  return $countones(resv_regions(group)) * (ENTRIES / 16);
endfunction

// Full-line writes one at a time, so the model knows which lines the
// partition still holds dirty
task resv_dirty_lines(ref_dom_t dom, int count, output ref_addr_t held[$]);
  ref_addr_t written[$];
  ref_addr_t a;
  line_t data;
  held.delete();
  for (int i = 0; i < count; i++) begin
    a = rand_addr();
    data = rand_line();
    serial_write(a, dom, data);
    shadow[a] = data;
    owner[a] = dom;
    touched[dom][a] = 1;
    written.push_back(a);
  end
  foreach (written[i]) if (model.holds_dirty(dom, written[i])) held.push_back(written[i]);
endtask

function int resv_open_count(ref_dom_t dom);
  int n;
  n = 0;
  foreach (inflight[i]) if (inflight[i].dom == dom) n++;
  return n;
endfunction

// Uncached writes of one domain, at most limit of them open at once
task resv_uncached_stream(int limit);
  ref_req r;
  while (!traffic_stop) begin
    if (resv_open_count(RESV_DOM_UNCACHED) < limit) begin
      r = mk(REF_WRITE, rand_addr(), RESV_DOM_UNCACHED, rand_line(),
             $urandom_range(1) ? '1 : partial_be());
      send(r);
    end
    @(posedge vif.clk);
  end
endtask

task resv_counters(output logic [31:0] values[6]);
  apb_read(REG_CNT_HITS, values[0]);
  apb_read(REG_CNT_MISSES, values[1]);
  apb_read(REG_CNT_INSTALLS, values[2]);
  apb_read(REG_CNT_EVICTIONS, values[3]);
  apb_read(REG_CNT_WRITEBACKS, values[4]);
  apb_read(REG_CNT_UNCACHED, values[5]);
endtask

// Turnaround of a freed entry while requests wait, split at the ports: from a
// B response to the next replay grant, and from a replay grant to the next
// write address. Interface section 10 allows 5 and 10 cycles.
function void resv_turnaround(string name);
  longint to_grant[$];
  longint to_aw[$];
  int b;
  int w;
  b = 0;
  w = 0;
  foreach (resv_grant_at[i]) begin
    while (b + 1 < resv_b_at.size() && resv_b_at[b+1] < resv_grant_at[i]) b++;
    if (b < resv_b_at.size() && resv_b_at[b] < resv_grant_at[i])
      to_grant.push_back(resv_grant_at[i] - resv_b_at[b]);
    while (w < resv_aw_at.size() && resv_aw_at[w] <= resv_grant_at[i]) w++;
    if (w < resv_aw_at.size()) to_aw.push_back(resv_aw_at[w] - resv_grant_at[i]);
  end
  $display("METRIC %s_b_to_replay_grant p50 %0d max %0d count %0d", name, percentile(to_grant, 50),
           percentile(to_grant, 100), to_grant.size());
  $display("METRIC %s_replay_grant_to_aw p50 %0d max %0d count %0d", name, percentile(to_aw, 50),
           percentile(to_aw, 100), to_aw.size());
endfunction

// -----------------------------------------------------------------------------
// Wait bound
// -----------------------------------------------------------------------------

// A request granted a replay waited for a write-back entry, since every
// address of the run has one request at a time. N counts the requests
// decided before it whose own replay came after its decision, which may
// include one already handed its entry and so only loosens the bound.
function void resv_check_waits(string name, ref_req sent[$], output int waited);
  ref_req waits[$];
  longint dec_at;
  longint bound;
  longint seen;
  longint worst;
  longint worst_bound;
  int n;
  int n_max;
  int over;
  int by_op[4];
  longint inversion;
  waited = 0;
  worst = -1;
  worst_bound = 0;
  n_max = 0;
  over = 0;
  foreach (by_op[k]) by_op[k] = 0;
  if (wr_trip_count == 0) begin
    fail("no write round trip seen at the port");
    return;
  end

  foreach (sent[i]) begin
    if (sent[i].seq == 0 || !replay_cycle.exists(sent[i].seq)) continue;
    if (!dec_cycle.exists(sent[i].seq) || dec_cycle[sent[i].seq] >= replay_cycle[sent[i].seq]) begin
      fail($sformatf("replay granted with no decision recorded before it: %s", sent[i].show()));
      continue;
    end
    waits.push_back(sent[i]);
  end
  waited = waits.size();

  foreach (waits[i]) begin
    dec_at = dec_cycle[waits[i].seq];
    n = 0;
    foreach (waits[j])
      if (j != i && dec_cycle[waits[j].seq] < dec_at && replay_cycle[waits[j].seq] > dec_at) n++;
    bound = longint'(1 + n / WBB_ENTRIES) * (wr_trip_max + WBB_HOLD_EXTRA) + RESV_HANDOFF_TO_GRANT;
    seen = replay_cycle[waits[i].seq] - dec_at;
    if (n > n_max) n_max = n;
    if (seen - bound > worst - worst_bound || worst < 0) begin
      worst = seen;
      worst_bound = bound;
    end
    if (waits[i].op == REF_WRITE && waits[i].dom == RESV_DOM_UNCACHED) by_op[1]++;
    else if (waits[i].op == REF_CLEAN_INV) by_op[2]++;
    else by_op[0]++;
    if (seen > bound) begin
      over++;
      if (over <= 5)
        $display("over bound: replay granted %0d cycles after the decision with %0d waiting ahead, bound %0d: %s",
                 seen, n, bound, waits[i].show());
    end
  end

  $display("METRIC %s_write_round_trip min %0d max %0d over %0d writes", name, wr_trip_min,
           wr_trip_max, wr_trip_count);
  $display("METRIC %s_waits %0d of %0d requests (installs %0d uncached %0d clean-invalidates %0d)",
           name, waited, sent.size(), by_op[0], by_op[1], by_op[2]);
  $display("METRIC %s_waiting_ahead_max %0d", name, n_max);
  $display("METRIC %s_worst_wait %0d cycles to the replay grant, bound %0d", name, worst,
           worst_bound);
  $display("METRIC %s_over_bound %0d", name, over);

  // Entries are handed over in decision order, one a cycle, and a grant
  // follows its hand-off by one to five cycles
  inversion = 0;
  foreach (waits[i])
    foreach (waits[j])
      if (dec_cycle[waits[i].seq] < dec_cycle[waits[j].seq] &&
          replay_cycle[waits[i].seq] - replay_cycle[waits[j].seq] > inversion)
        inversion = replay_cycle[waits[i].seq] - replay_cycle[waits[j].seq];
  $display("METRIC %s_order_inversion %0d cycles", name, inversion);
  if (inversion > RESV_HANDOFF_TO_GRANT - 1)
    fail($sformatf("a request decided earlier was granted its replay %0d cycles after a later one",
                   inversion));
  figure("replay_wait_bound", worst, worst_bound, over == 0,
         $sformatf("cycles from the decision to the replay grant, %0d of %0d waiting requests over the bound",
                   over, waited));
endfunction

// Partitions 0 and 1 stream full-line write misses over dirty lines, the
// empty partition 2 sends uncached writes and partition 3 cleans its own
// dirty lines, with slow write responses. Every request that waits for a
// write-back entry must be granted its replay within the bound.
task test_t3_wbb_wait_bound();
  ref_addr_t targets[$];
  ref_req sent[$];
  ref_req r;
  int count;
  int latency;
  int every;
  int pick;
  int waited;
  bring_up();
  resv_start();
  set_regions(0, resv_regions(0));
  set_regions(1, resv_regions(1));
  set_regions(RESV_PART_CI, resv_regions(2));
  set_domain_part(RESV_DOM_B, 1);
  set_domain_part(RESV_DOM_UNCACHED, RESV_PART_UNCACHED);
  set_domain_part(RESV_DOM_CI, RESV_PART_CI);
  set_memory(60);
  if (!$value$plusargs("COUNT=%d", count)) count = (ENTRIES > 64) ? 1500 : 300;
  if (!$value$plusargs("WR_LATENCY=%d", latency)) latency = RESV_WRITE_LATENCY;

  resv_dirty_lines(RESV_DOM_CI, (resv_entries(2) > 85) ? 64 : resv_entries(2) * 3 / 4, targets);
  if (targets.size() == 0) begin
    fail("stimulus: no dirty line left for the clean-invalidates");
    finish_test();
  end
  serial_mode = 0;
  fill_dirty(RESV_DOM_A, resv_entries(0));
  fill_dirty(RESV_DOM_B, resv_entries(1));

  // Load
  mem.wr_latency = latency;
  clear_write_trips();
  resv_window_open();
  every = count / (targets.size() + 1);
  if (every < 1) every = 1;
  for (int i = 0; i < count; i++) begin
    pick = $urandom_range(99);
    if (i % every == every - 1 && targets.size() > 0)
      r = mk(REF_CLEAN_INV, targets.pop_front(), RESV_DOM_CI);
    else if (pick < 15)
      r = mk(REF_WRITE, rand_addr(), RESV_DOM_UNCACHED, rand_line(),
             $urandom_range(1) ? '1 : partial_be());
    else
      r = mk(REF_WRITE, rand_addr(), (pick < 58) ? RESV_DOM_A : RESV_DOM_B, rand_line());
    sent.push_back(r);
    send(r);
    while (drv_q.size() > 4) @(posedge vif.clk);
  end
  resv_window_close("t3", RESV_FULL_PCT);
  wait_idle(800000);
  resv_turnaround("t3");

  resv_check_waits("t3", sent, waited);
  if (waited == 0)
    fail("no request waited for a write-back entry with the buffer full");
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Hits beside uncached writes
// -----------------------------------------------------------------------------

// Partition 2 has no region, so its writes are uncached and each holds an
// entry until its response. They are kept below half the pool, because a
// full pool closes the request port to every partition.
task test_wbb_hits_beside_uncached();
  ref_addr_t lines[$];
  longint alone[$];
  longint loaded[$];
  int hits;
  bring_up();
  resv_start();
  set_regions(0, 16'h00FF);
  set_domain_part(RESV_DOM_UNCACHED, RESV_PART_UNCACHED);
  part_max(RESV_PART_UNCACHED, TRACKERS / 2);
  set_memory(60);
  if (!$value$plusargs("COUNT=%d", hits)) hits = 600;

  warm_lines(RESV_DOM_A, 25, (ENTRIES > 64) ? 64 : 8, lines);
  serial_mode = 0;
  hit_run(lines, RESV_DOM_A, hits, 0, alone);

  mem.wr_latency = RESV_LONG_LATENCY;
  traffic_stop = 0;
  fork
    resv_uncached_stream(POOL_SLOTS * 3 / 8);
  join_none
  repeat (2000) @(posedge vif.clk);
  resv_window_open();
  hit_run(lines, RESV_DOM_A, hits, 0, loaded);
  resv_window_close("uncached_hit", RESV_FULL_PCT);
  traffic_stop = 1;
  wait_idle(800000);
  compare_p99("uncached_writes_hit", alone, loaded);
endtask

// -----------------------------------------------------------------------------
// Clean-Invalidate hit on a dirty line with the buffer full
// -----------------------------------------------------------------------------

// Uncached writes hold every entry. The Clean-Invalidate is counted as a hit
// at its first decision, a read of the line waits behind it and counts as a
// miss, and both are answered once the writes are released. Neither is
// counted again on replay.
task test_wbb_clean_inv_wait();
  ref_addr_t held[$];
  ref_addr_t line;
  ref_req fillers[$];
  ref_req ci;
  ref_req reread;
  logic [31:0] start[6];
  logic [31:0] seen[6];
  longint model_start[4];
  int rounds;
  int done_rounds;
  bring_up();
  wbb_start();
  resv_start();
  set_domain_part(RESV_DOM_UNCACHED, RESV_PART_UNCACHED);
  if (!$value$plusargs("COUNT=%d", rounds)) rounds = 4;
  resv_dirty_lines(RESV_DOM_A, (ENTRIES > 64) ? 16 : 6, held);
  done_rounds = 0;

  for (int round = 0; round < rounds; round++) begin
    line = '0;
    while (held.size() > 0 && line == '0) begin
      line = held.pop_front();
      if (!model.holds_dirty(RESV_DOM_A, line)) line = '0;
    end
    if (line == '0) break;

    wbb_fill_uncached(RESV_DOM_UNCACHED, WBB_ENTRIES, 0, fillers);
    repeat (16) @(posedge vif.clk);
    resv_counters(start);
    model_start = '{model.cnt_installs, model.cnt_evictions, model.cnt_writebacks,
                     model.cnt_uncached};
    start_batch();

    // The hit is counted while it waits
    ci = mk(REF_CLEAN_INV, line, RESV_DOM_A);
    issue(ci);
    repeat (RESV_SETTLE) @(posedge vif.clk);
    wbb_expect_pending(ci, "clean-invalidate hit");
    if (wbb_aw_count.exists(line))
      fail($sformatf("write of %011h started with every entry held", line));
    resv_counters(seen);
    if (seen[0] - start[0] != 1 || seen[1] != start[1])
      fail($sformatf("waiting clean-invalidate hit counted as %0d hits and %0d misses, expected 1 and 0",
                     seen[0] - start[0], seen[1] - start[1]));

    // A read of the line waits behind it
    reread = mk(REF_READ, line, RESV_DOM_A);
    issue(reread);
    repeat (RESV_SETTLE) @(posedge vif.clk);
    wbb_expect_pending(reread, "read behind the waiting clean-invalidate");
    resv_counters(seen);
    if (seen[0] - start[0] != 1 || seen[1] - start[1] != 1)
      fail($sformatf("waiting clean-invalidate and read behind it counted as %0d hits and %0d misses, expected 1 and 1",
                     seen[0] - start[0], seen[1] - start[1]));

    wbb_release_all();
    wbb_watch_answer(ci, line, shadow[line], "clean-invalidate hit");
    wait_done(reread, 40000);
    wait_idle(40000);

    // Each request counted once
    resv_counters(seen);
    if (seen[0] - start[0] != 1 || seen[1] - start[1] != 1)
      fail($sformatf("clean-invalidate and read counted as %0d hits and %0d misses, expected 1 and 1",
                     seen[0] - start[0], seen[1] - start[1]));
    if (seen[2] - start[2] != model.cnt_installs - model_start[0])
      fail($sformatf("CNT_INSTALLS grew by %0d, expected %0d", seen[2] - start[2],
                     model.cnt_installs - model_start[0]));
    if (seen[3] - start[3] != model.cnt_evictions - model_start[1])
      fail($sformatf("CNT_EVICTIONS grew by %0d, expected %0d", seen[3] - start[3],
                     model.cnt_evictions - model_start[1]));
    if (seen[4] - start[4] != model.cnt_writebacks - model_start[2])
      fail($sformatf("CNT_WRITEBACKS grew by %0d, expected %0d", seen[4] - start[4],
                     model.cnt_writebacks - model_start[2]));
    if (seen[5] != start[5])
      fail($sformatf("CNT_UNCACHED grew by %0d, expected 0", seen[5] - start[5]));
    done_rounds++;
  end

  $display("METRIC clean_inv_wait_rounds %0d", done_rounds);
  if (done_rounds == 0) fail("stimulus: no dirty line held for the clean-invalidate");
  wbb_leak_check(1, RESV_DOM_UNCACHED);
endtask

// -----------------------------------------------------------------------------
// Walker operation first
// -----------------------------------------------------------------------------

// Writes of partition 0 hold every entry and more of its write misses wait.
// A region of partition 1 holding dirty lines is then removed, so the
// walker's Clean-Invalidate waits too, decided after the misses. The one
// entry freed next must carry the walker's write-back.
task test_wbb_walker_first();
  logic [15:0] walk;
  logic [31:0] status;
  ref_req blocked[$];
  ref_req r;
  ref_addr_t first;
  longint limit;
  int waiting;
  int rounds;
  int walked;
  int region;
  bring_up();
  wbb_start();
  resv_start();
  set_regions(0, resv_regions(0));
  walk = (ENTRIES / 16 > 8) ? 16'h003C : 16'h0F00;
  set_regions(1, walk);
  set_domain_part(RESV_DOM_B, 1);
  serial_mode = 0;
  fill_dirty(RESV_DOM_A, resv_entries(0));
  fill_dirty(RESV_DOM_B, $countones(walk) * (ENTRIES / 16));
  waiting = (SPEC_MISS_ENTRIES > 8) ? 8 : 3;
  if (!$value$plusargs("COUNT=%d", rounds)) rounds = 3;
  walked = 0;

  for (int round = 0; round < rounds && walk != '0; round++) begin
    region = 0;
    while (!walk[region]) region++;

    wbb_fill_installs(RESV_DOM_A);
    blocked.delete();
    for (int i = 0; i < waiting; i++) begin
      r = mk(REF_WRITE, rand_addr(), RESV_DOM_A, rand_line());
      blocked.push_back(r);
      send(r);
    end
    repeat (RESV_SETTLE) @(posedge vif.clk);
    foreach (blocked[i]) wbb_expect_pending(blocked[i], "write miss with every entry held");

    walk[region] = 1'b0;
    set_regions(1, walk);
    repeat (RESV_SETTLE) @(posedge vif.clk);
    apb_read(REG_STATUS, status);
    if (!status[STATUS_WALK_BUSY]) begin
      $display("region %0d held no line, walk already done", region);
      wbb_release_all();
      wait_idle(200000);
      continue;
    end
    walked++;

    // One entry freed
    resv_aw_log.delete();
    void'(wbb_release_oldest());
    limit = vif.cycle + RESV_SETTLE;
    while (resv_aw_log.size() == 0 && vif.cycle < limit) @(posedge vif.clk);
    if (resv_aw_log.size() == 0) begin
      fail($sformatf("no write %0d cycles after an entry was freed", RESV_SETTLE));
    end else begin
      first = resv_aw_log[0];
      $display("round %0d: region %0d walked, first write after the release %011h of domain %0d",
               round, region, first, owner.exists(first) ? owner[first] : -1);
      if (!owner.exists(first) || owner[first] != RESV_DOM_B)
        fail($sformatf("freed entry wrote %011h of a waiting miss, not the walker's line of region %0d",
                       first, region));
    end

    wbb_release_all();
    wait_idle(200000);
    wait_walk_done();
  end

  $display("METRIC walker_first_rounds %0d", walked);
  if (walked == 0) fail("stimulus: no walked region held a line");
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Random traffic on a two-entry buffer
// -----------------------------------------------------------------------------

// One region moves from partition 1 to partition 0 and back under traffic
task resv_region_moves();
  repeat (4000) @(posedge vif.clk);
  set_regions(1, 16'hFE00);
  set_regions(0, 16'h01FF);
  repeat (4000) @(posedge vif.clk);
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
endtask

task test_wbb_random_small();
  ref_addr_t pool[$];
  int count;
  int latency;
  bring_up();
  resv_start();
  setup_partitions();
  serial_mode = 0;
  set_memory(60, 90, 1);
  if (!$value$plusargs("WR_LATENCY=%d", latency)) latency = 300;
  if (!$value$plusargs("COUNT=%d", count)) count = 3000;
  mem.wr_latency = latency;
  mem.jitter = 40;
  mem.interleave = 1;
  gap_pct = 10;
  rsp_ready_pct = 80;
  build_pool(pool, (ENTRIES < 64) ? 2 * ENTRIES : 96);

  // Every request ahead of one in the pool and the miss entries may need a
  // write and a read round trip, and twice that is taken as forever
  resv_live_limit = 2 * longint'(POOL_SLOTS + SPEC_MISS_ENTRIES + WALK_SLOTS) *
                    (latency + 2 * mem.jitter + mem.rd_latency + 2 * WBB_HOLD_EXTRA);
  resv_live_max = 0;
  resv_live_on = 1;
  fork
    resv_live_watch();
  join_none

  traffic_stop = 0;
  resv_window_open();
  fork
    random_traffic(pool, count, 6);
    resv_region_moves();
  join
  resv_window_close("random_small", RESV_RANDOM_FULL_PCT);
  wait_idle(400000);
  wait_walk_done();
  resv_live_on = 0;
  $display("METRIC random_small_replays %0d", replay_cycle.size());
  $display("METRIC random_small_oldest_open %0d cycles, limit %0d", resv_live_max,
           resv_live_limit);
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_resv_test(string name, output bit found);
  found = 1;
  case (name)
    "t3_wbb_wait_bound":        test_t3_wbb_wait_bound();
    "wbb_hits_beside_uncached": test_wbb_hits_beside_uncached();
    "wbb_clean_inv_wait":       test_wbb_clean_inv_wait();
    "wbb_walker_first":         test_wbb_walker_first();
    "wbb_random_small":         test_wbb_random_small();
    default:                    found = 0;
  endcase
endtask
