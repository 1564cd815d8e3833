// =============================================================================
// dbl_tests_miss.svh
// Miss entries, trackers bound at AR issue and refresh replays
// =============================================================================

// -----------------------------------------------------------------------------
// Miss-entry test state
// -----------------------------------------------------------------------------

// Minimum of the partition that sends probe misses beside a streaming one
localparam int V3_MIN = (TRACKERS > 8) ? 8 : TRACKERS / 2;

// The AR port and the resolution of older victims are shared with the
// streaming partition, so a probe's tracker wait may grow by a few cycles
localparam int V3_WAIT_SLACK = 8;

// A read allowed a tracker presents its AR within two cycles of its decision.
// The testbench sees the registered decision outputs, so this is one cycle
// looser than the interface specification's figure.
localparam int AR_AFTER_DECISION = 2;

// Memory latencies that keep every read outstanding and the write-back
// buffer full while a refresh starts
localparam int V1_READ_LATENCY  = 3000;
localparam int V1_WRITE_LATENCY = 600;

// Write latency of the dirty stream beside a region walk, and the pipeline
// cycles of one walker operation outside its write round trip
localparam int V4_WRITE_LATENCY = 200;
localparam int V4_OP_PIPE       = 32;


// -----------------------------------------------------------------------------
// Trackers at the read port
// -----------------------------------------------------------------------------

// Partition of the oldest open request of the address. The tests that use
// this send each line from one partition only.
function int ar_partition(ref_addr_t a);
  ref_req best;
  foreach (inflight[i]) begin
    if (inflight[i].seq == 0 || inflight[i].done || inflight[i].addr != a) continue;
    if (inflight[i].op == REF_CLEAN_INV) continue;
    if (best == null || inflight[i].seq < best.seq) best = inflight[i];
  end
  return (best == null) ? -1 : int'(model.domain_part[best.dom]);
endfunction

function void trk_port_clear();
  trk_port_part.delete();
  foreach (trk_port_count[p]) begin
    trk_port_count[p] = 0;
    trk_port_peak[p] = 0;
  end
  trk_port_busy = 0;
endfunction

// A read may take a tracker while its partition is below its maximum, and
// either below its minimum or while the free trackers exceed the sum of
// every partition's unused minimum. The rule is checked in the first cycle
// each read address is valid, when its tracker has been bound.
function void trk_rule_check(ref_addr_t a);
  int p;
  int free;
  int deficit;
  bit ok;
  p = ar_partition(a);
  if (p < 0) begin
    trk_port_unknown++;
    return;
  end
  free = TRACKERS - trk_port_busy;
  deficit = 0;
  foreach (trk_port_count[q])
    if (trk_port_count[q] < spec_part_min[q]) deficit += spec_part_min[q] - trk_port_count[q];
  ok = trk_port_count[p] < spec_part_max[p] &&
       (trk_port_count[p] < spec_part_min[p] || free > deficit);
  if (!ok) begin
    if (trk_port_broken == 0)
      fail($sformatf({"read of %011h for partition %0d takes a tracker with %0d held, ",
                      "minimum %0d, maximum %0d, %0d free, %0d reserved"}, a, p,
                     trk_port_count[p], spec_part_min[p], spec_part_max[p], free, deficit));
    trk_port_broken++;
  end
endfunction

task trk_port_watch();
  bit pending;
  int t;
  int p;
  ref_addr_t a;
  pending = 0;
  trk_port_clear();
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n) begin
      trk_port_clear();
      pending = 0;
      continue;
    end

    // Last R beats free their trackers first
    if (vif.axi_rvalid && vif.axi_rready && vif.axi_rlast) begin
      t = int'(vif.axi_rid);
      if (trk_port_part.exists(t)) begin
        if (trk_port_part[t] >= 0) trk_port_count[trk_port_part[t]]--;
        trk_port_part.delete(t);
        trk_port_busy--;
      end
    end

    if (vif.axi_arvalid && !pending) trk_rule_check(vif.axi_araddr[47:6]);
    pending = vif.axi_arvalid && !vif.axi_arready;

    if (vif.axi_arvalid && vif.axi_arready) begin
      t = int'(vif.axi_arid);
      a = vif.axi_araddr[47:6];
      if (!trk_ar_at.exists(a)) trk_ar_at[a] = vif.cycle;
      p = ar_partition(a);
      trk_port_part[t] = p;
      trk_port_busy++;
      if (p >= 0) begin
        trk_port_count[p]++;
        if (trk_port_count[p] > trk_port_peak[p]) trk_port_peak[p] = trk_port_count[p];
      end
    end
  end
endtask

task start_trk_port_watch();
  if (trk_port_on) return;
  trk_port_on = 1;
  fork
    trk_port_watch();
  join_none
endtask

function void trk_port_report();
  for (int p = 0; p < PARTITIONS; p++)
    if (trk_port_peak[p] > 0)
      $display("METRIC trk_port_peak_partition%0d %0d", p, trk_port_peak[p]);
  $display("METRIC trk_port_rule_broken %0d unattributed %0d", trk_port_broken, trk_port_unknown);
endfunction

// -----------------------------------------------------------------------------
// Hit latency by phase
// -----------------------------------------------------------------------------

function void phase_metric(string name, string phase, longint values[$]);
  if (values.size() == 0) begin
    $display("METRIC %s_%s none", name, phase);
    return;
  end
  $display("METRIC %s_%s p50 %0d p99 %0d max %0d count %0d", name, phase,
           percentile(values, 50), percentile(values, 99), percentile(values, 100),
           values.size());
endfunction

// Acceptance to admission grant, grant to decision and decision to first
// response beat of each answered request
function void show_hit_phases(string name, ref_req sent[$]);
  longint to_grant[$];
  longint to_decision[$];
  longint to_beat[$];
  longint seq;
  foreach (sent[i]) begin
    seq = sent[i].seq;
    if (seq == 0 || !sent[i].done) continue;
    if (adm_cycle.exists(seq)) to_grant.push_back(adm_cycle[seq] - sent[i].accept_cycle);
    if (adm_cycle.exists(seq) && dec_cycle.exists(seq))
      to_decision.push_back(dec_cycle[seq] - adm_cycle[seq]);
    if (dec_cycle.exists(seq) && sent[i].first_valid_cycle >= 0)
      to_beat.push_back(sent[i].first_valid_cycle - dec_cycle[seq]);
  end
  phase_metric(name, "accept_to_grant", to_grant);
  phase_metric(name, "grant_to_decision", to_decision);
  phase_metric(name, "decision_to_beat", to_beat);
endfunction

// -----------------------------------------------------------------------------
// V1: key refresh with every tracker reading and replays to come
// -----------------------------------------------------------------------------

function int open_accepted(ref_dom_t dom);
  int count;
  count = 0;
  foreach (inflight[i]) if (inflight[i].dom == dom && inflight[i].seq != 0) count++;
  return count;
endfunction

// Partition 0 holds one read per tracker, partial writes among them, with
// merged waiters behind some. Partition 1 streams dirty write misses until
// the write-back buffer is full and misses wait for it. The refresh then
// needs the replays of the partial writes and the waiters to drain.
task test_v1_refresh_replays();
  ref_addr_t lines[$];
  ref_addr_t a;
  ref_req r;
  ref_req waiters[$];
  ref_req writes[$];
  bit queued[ref_addr_t];
  ref_addr_t old_lines[$];
  ref_dom_t old_doms[$];
  ref_dom_t dom;
  longint limit;
  int outstanding;
  int waiting;
  int accepted;
  int admitted_before;
  longint command_at;
  bring_up();
  rf_clear_counts();
  admitted_before = 0;
  set_regions(0, 16'h00FF);
  set_regions(1, 16'h0100);
  set_domain_part(2, 1);
  serial_mode = 0;
  set_memory(60);
  fill_dirty(8'd2, ENTRIES / 16);
  rf_commit_keys();

  mem.rd_latency = V1_READ_LATENCY;
  mem.wr_latency = V1_WRITE_LATENCY;

  // One primary per tracker, every fourth a partial write
  for (int i = 0; i < TRACKERS; i++) lines.push_back(rand_addr());
  foreach (lines[i]) begin
    dom = (i % 2) ? 8'd3 : 8'd1;
    if (i % 4 == 3) r = mk(REF_WRITE, lines[i], dom, rand_line(), rand_partial_be());
    else r = mk(REF_READ, lines[i], dom);
    rf_sent.push_back(r);
    send(r);
  end

  // Waiters behind the first read: the owner's partial write, and at the
  // larger sizes a read of another domain that misses on replay and the
  // owner's read. Each holds a miss entry, and the entries left over go to
  // partition 1.
  waiters.push_back(mk(REF_WRITE, lines[0], 8'd1, rand_line(), rand_partial_be()));
  if (POOL_SLOTS > 8) begin
    waiters.push_back(mk(REF_READ, lines[0], 8'd3));
    waiters.push_back(mk(REF_READ, lines[0], 8'd1));
  end
  foreach (waiters[i]) begin
    rf_sent.push_back(waiters[i]);
    send(waiters[i]);
  end

  limit = vif.cycle + 3000;
  while (mem.reads.size() < TRACKERS && vif.cycle < limit) @(posedge vif.clk);
  outstanding = mem.reads.size();
  if (outstanding < TRACKERS) fail($sformatf("stimulus: only %0d reads outstanding", outstanding));

  // Dirty write misses of partition 1: the first fill the write-back buffer
  // and the rest wait for it
  for (int i = 0; i < WBB_ENTRIES + SPEC_MISS_ENTRIES - TRACKERS; i++) begin
    r = mk(REF_WRITE, rand_addr(), 8'd2, rand_line());
    writes.push_back(r);
    rf_sent.push_back(r);
    send(r);
  end
  limit = vif.cycle + 2000;
  while ((mem.writes.size() + mem.aw_queue.size() < WBB_ENTRIES ||
          open_accepted(8'd2) == 0) && vif.cycle < limit)
    @(posedge vif.clk);
  repeat (50) @(posedge vif.clk);
  waiting = open_accepted(8'd2);
  foreach (waiters[i])
    if (waiters[i].seq == 0) fail("stimulus: a waiter not accepted before the refresh");
  $display("refresh commanded with %0d reads, %0d writes at memory, %0d writes waiting",
           mem.reads.size(), mem.writes.size() + mem.aw_queue.size(), waiting);
  $display("METRIC v1_reads_at_refresh %0d", mem.reads.size());
  $display("METRIC v1_wbb_waiting_at_refresh %0d", waiting);
  if (mem.reads.size() < TRACKERS)
    fail($sformatf("stimulus: %0d reads outstanding at the refresh", mem.reads.size()));
  if (mem.writes.size() + mem.aw_queue.size() < WBB_ENTRIES)
    fail("stimulus: write-back buffer not full at the refresh");
  if (waiting == 0) fail("stimulus: no miss waits for the write-back buffer at the refresh");

  // Refresh, with new requests while it runs
  apb_write(RF_COMMAND, 32'h1);
  command_at = vif.cycle;
  rf_refreshes++;
  mem.wr_latency = 60;
  fork
    rf_wait_refresh();
    begin
      repeat (20) @(posedge vif.clk);
      for (int i = 0; i < 4; i++) begin
        a = rand_addr();
        queued[a] = 1;
        r = mk(REF_READ, a, 8'(1 + 2 * (i % 2)));
        rf_sent.push_back(r);
        send(r);
      end
    end
  join
  $display("METRIC v1_refresh_end_cycle %0d", rf_last_busy);
  mem.rd_latency = 60;
  rf_check_held(rf_walk_first, rf_last_busy, accepted);
  wait_idle(200000);
  rf_check_after_refresh();
  // Every request admitted before the command is answered within the
  // refresh, its replays included. Lines of requests admitted after it are
  // written under the new keys and left out of the memory check.
  foreach (rf_sent[i]) begin
    r = rf_sent[i];
    if (!r.done) fail($sformatf("not answered: %s", r.show()));
    if (adm_cycle.exists(r.seq) && adm_cycle[r.seq] <= command_at) begin
      admitted_before++;
      if (r.done_cycle > rf_last_busy)
        fail($sformatf("request admitted before the refresh answered in cycle %0d, refresh busy until %0d: %s",
                       r.done_cycle, rf_last_busy, r.show()));
    end else begin
      queued[r.addr] = 1;
    end
  end
  $display("METRIC v1_admitted_before_refresh %0d of %0d", admitted_before, rf_sent.size());

  // Dirty data reached memory through the walk
  if (!mem.quiet()) fail("memory transfers outstanding after the refresh");
  foreach (shadow[x])
    if (!queued.exists(x) && mem.read_line(x) !== shadow[x])
      fail($sformatf("memory at %011h after the refresh differs from the data written", x));

  // No line from before the refresh hits
  foreach (touched[d, x]) begin
    if (queued.exists(x) || old_lines.size() >= 48) continue;
    old_lines.push_back(x);
    old_doms.push_back(d);
  end
  foreach (old_lines[i]) begin
    mem.clear_logs();
    r = mk(REF_READ, old_lines[i], old_doms[i]);
    send(r);
    wait_done(r);
    wait_idle();
    if (count_reads(old_lines[i]) != 1)
      fail($sformatf("line %011h of domain %0d hit after the refresh", old_lines[i], old_doms[i]));
  end
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// V2: installed miss behind a failing write-back of another domain's line
// -----------------------------------------------------------------------------

// Domain 2 holds X dirty and an install of its partition evicts it. Its
// write-back is held at memory while domain 1 reads X: the read installs in
// partition 0 and waits for the write. The write fails, so the read and its
// waiter are answered MEM_ERR, and the installed tag and entry are released.
// A read of X by either domain then misses and returns what memory holds.
task test_v2_wb_err_installed();
  ref_addr_t x;
  ref_addr_t installer;
  ref_req first;
  ref_req waiter;
  ref_req evict;
  ref_req reread;
  logic [31:0] errors_before;
  logic [31:0] irq;
  wbb_setup(1);
  find_victim(WBB_DOM_OTHER, WBB_DOM_OTHER, 1, x, installer);
  add_write_error(x);
  wbb_err_addr[x] = 1;
  apb_read(REG_CNT_MEM_ERRORS, errors_before);

  // Eviction of X with its write response held
  start_batch();
  wbb_keep.delete();
  wbb_keep[x] = 1;
  evict = mk(REF_WRITE, installer, WBB_DOM_OTHER, rand_line());
  issue(evict);
  wait_accepted(evict);
  while (!wbb_aw_count.exists(x) && vif.cycle < evict.accept_cycle + WBB_FILL_WAIT)
    @(posedge vif.clk);
  if (!wbb_aw_count.exists(x)) begin
    fail($sformatf("write-back of %011h never reached memory", x));
    finish_test();
  end
  wbb_sync_shadow();
  serial_mode = 0;

  // Domain 1 misses on X and waits for the write; a second read merges
  first = mk(REF_READ, x, WBB_DOM_FILL);
  waiter = mk(REF_READ, x, WBB_DOM_FILL);
  first.exp_status = ST_MEM_ERR;
  waiter.exp_status = ST_MEM_ERR;
  send(first);
  send(waiter);
  wait_accepted(first);
  wait_accepted(waiter);
  repeat (WBB_WAIT_WATCH) @(posedge vif.clk);
  wbb_expect_pending(first, "read waiting for another domain's write-back");
  wbb_expect_pending(waiter, "read merged behind it");
  if (count_reads(x) != 0) fail($sformatf("read of %011h issued before its write response", x));

  // The write fails
  wbb_release_all();
  wbb_wait_answer(first, "read behind the failed write-back");
  wbb_wait_answer(waiter, "read merged behind the failed write-back");
  wait_idle();
  if (!wbb_b_resp.exists(x) || wbb_b_resp[x] == 2'b00)
    fail("stimulus: the write-back did not return an error");
  apb_expect(REG_CNT_MEM_ERRORS, errors_before + 32'd1);
  apb_read(REG_IRQ_STATUS, irq);
  if (!irq[IRQ_MEM_WRITE_ERR]) fail("MEM_WRITE_ERR not raised by the write-back error");
  apb_expect(REG_ERR_ADDR_LO, x[31:0]);
  apb_expect(REG_ERR_ADDR_HI, {22'd0, x[41:32]});

  // Each domain reads X from memory; domain 1's second read hits its new copy
  mem.clear_logs();
  for (int k = 0; k < 3; k++) begin
    reread = mk(REF_READ, x, (k == 1) ? WBB_DOM_OTHER : WBB_DOM_FILL);
    send(reread);
    wait_accepted(reread);
    reread.exp_status = ST_OKAY;
    reread.exp_check = CHECK_EXACT;
    reread.exp_data = mem.read_line(x);
    wait_done(reread);
    wait_idle();
    if (count_reads(x) != ((k == 0) ? 1 : 2))
      fail($sformatf("read %0d of %011h by domain %0d: %0d memory reads, expected %0d", k, x,
                     reread.dom, count_reads(x), (k == 0) ? 1 : 2));
  end
  $display("METRIC v2_reads_of_line %0d", count_reads(x));
  wbb_flush_compare();
endtask

// -----------------------------------------------------------------------------
// V3: tracker wait of a partition at its minimum beside one at its maximum
// -----------------------------------------------------------------------------

// Bursts of misses of partition 1, as many as its minimum. Each wait runs from
// the request's last decision to the handshake of its read address, so a wait
// for a write-back entry (interface section 8.5) before an earlier decision
// is not counted as a wait for a tracker. Such probes are counted.
task v3_probe(int bursts, output longint waits[$], output int unmeasured, output int wbb_waits);
  ref_req burst[$];
  ref_req r;
  longint limit;
  waits.delete();
  unmeasured = 0;
  wbb_waits = 0;
  for (int b = 0; b < bursts; b++) begin
    burst.delete();
    for (int i = 0; i < V3_MIN; i++) begin
      r = mk(REF_READ, rand_addr(), 8'd2);
      burst.push_back(r);
      send(r);
    end
    limit = vif.cycle + 20000;
    foreach (burst[i]) while (!burst[i].done && vif.cycle < limit) @(posedge vif.clk);
    foreach (burst[i]) begin
      if (!burst[i].done) begin
        fail($sformatf("probe miss not answered: %s", burst[i].show()));
        continue;
      end
      if (dec_last_cycle.exists(burst[i].seq) && trk_ar_at.exists(burst[i].addr)) begin
        waits.push_back(trk_ar_at[burst[i].addr] - dec_last_cycle[burst[i].seq]);
        if (dec_last_cycle[burst[i].seq] != dec_cycle[burst[i].seq]) wbb_waits++;
      end else begin
        unmeasured++;
      end
    end
    repeat ($urandom_range(60, 20)) @(posedge vif.clk);
  end
endtask

task test_v3_tracker_min();
  longint alone[$];
  longint loaded[$];
  longint limit;
  int unmeasured;
  int wbb_alone;
  int wbb_loaded;
  int bursts;
  int busy_at_start;
  bring_up();
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
  set_domain_part(2, 1);
  part_max(0, TRACKERS);
  part_min(1, V3_MIN);
  set_memory(60);
  serial_mode = 0;
  start_trk_port_watch();
  if (!$value$plusargs("COUNT=%d", bursts)) bursts = 24;

  v3_probe(bursts, alone, unmeasured, wbb_alone);
  if (unmeasured > 0) fail($sformatf("%0d probe misses alone without a measured wait", unmeasured));

  // Partition 0 keeps as many misses open as it may hold miss entries
  traffic_stop = 0;
  fork
    while (!traffic_stop) begin
      if (open_of(8'd1) < SPEC_MISS_ENTRIES) send(mk(REF_READ, rand_addr(), 8'd1));
      else @(posedge vif.clk);
    end
  join_none
  limit = vif.cycle + 20000;
  while (trk_port_count[0] < TRACKERS - V3_MIN && vif.cycle < limit) @(posedge vif.clk);
  busy_at_start = trk_port_count[0];
  if (busy_at_start < TRACKERS - V3_MIN)
    fail($sformatf("stimulus: partition 0 holds only %0d trackers", busy_at_start));

  v3_probe(bursts, loaded, unmeasured, wbb_loaded);
  traffic_stop = 1;
  wait_idle(400000);
  if (unmeasured > 0) fail($sformatf("%0d probe misses under load without a measured wait", unmeasured));

  trk_port_report();
  $display("METRIC v3_tracker_wait_alone p50 %0d max %0d", percentile(alone, 50),
           percentile(alone, 100));
  $display("METRIC v3_tracker_wait_loaded p50 %0d p99 %0d max %0d count %0d",
           percentile(loaded, 50), percentile(loaded, 99), percentile(loaded, 100),
           loaded.size());
  $display("METRIC v3_wbb_waits alone %0d of %0d loaded %0d of %0d", wbb_alone, alone.size(),
           wbb_loaded, loaded.size());
  figure("ar_after_decision", percentile(alone, 100), AR_AFTER_DECISION,
         percentile(alone, 100) <= AR_AFTER_DECISION,
         "cycles from the decision to the AR of a read of an idle slice");
  figure("min_partition_wait", percentile(loaded, 100), percentile(alone, 100) + V3_WAIT_SLACK,
         percentile(loaded, 100) <= percentile(alone, 100) + V3_WAIT_SLACK,
         $sformatf("cycles a partition at its minimum waited for a tracker, %0d alone",
                   percentile(alone, 100)));
  if (trk_port_peak[0] > TRACKERS - V3_MIN)
    fail($sformatf("partition 0 held %0d trackers, %0d are reserved for partition 1",
                   trk_port_peak[0], V3_MIN));
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// V4: region walk beside a stream of dirty write misses
// -----------------------------------------------------------------------------

// The region's miss entries drain within one read and one write round trip.
// Each group of walker operations then waits at most one write round trip for
// freed entries, which go to the walker first, and one for its own writes.
function longint v4_walk_bound(int lines);
  longint round_trip;
  round_trip = longint'(mem.wr_latency) + MEM_WRITE_TURN + WBB_HOLD_EXTRA;
  return longint'(mem.rd_latency) + round_trip + V4_OP_PIPE +
         longint'((lines + WALK_SLOTS - 1) / WALK_SLOTS) * (2 * round_trip + V4_OP_PIPE);
endfunction

// Removes regions of partition 1 and returns the cycles until WALK_BUSY clears
task v4_walk(logic [15:0] keep, longint limit_cycles, output longint cycles);
  logic [31:0] status;
  longint start;
  apb_write(REG_PART_REGIONS + 16'd16, {16'd0, keep});
  model.part_regions[1] = keep;
  start = vif.cycle;
  do apb_read(REG_STATUS, status);
  while (status[4] && vif.cycle - start < limit_cycles);
  cycles = vif.cycle - start;
  if (status[4]) fail($sformatf("region walk not finished after %0d cycles", cycles));
endtask

task test_v4_walk_dirty_stream();
  longint alone;
  longint loaded;
  longint bound;
  int busy;
  int lines;
  bring_up();
  set_regions(0, 16'h00FF);
  set_regions(1, 16'h0700);
  set_domain_part(2, 1);
  set_memory(60);
  serial_mode = 0;
  lines = ENTRIES / 16;
  fill_dirty(8'd2, 3 * lines);
  mem.wr_latency = V4_WRITE_LATENCY;
  bound = v4_walk_bound(lines);

  // Region 10 walked with partition 1 idle
  v4_walk(16'h0300, 8 * bound, alone);

  // Region 9 walked while partition 1 streams full-line writes over dirty lines
  traffic_stop = 0;
  fork
    while (!traffic_stop) begin
      send(mk(REF_WRITE, rand_addr(), 8'd2, rand_line()));
      while (!traffic_stop && (drv_q.size() > 4 || open_of(8'd2) >= POOL_SLOTS / 2))
        @(posedge vif.clk);
    end
  join_none
  repeat (2000) @(posedge vif.clk);
  busy = mem.writes.size() + mem.aw_queue.size();
  $display("METRIC v4_writes_at_memory_at_removal %0d of %0d", busy, WBB_ENTRIES);
  if (busy < WBB_ENTRIES - 1) fail($sformatf("stimulus: only %0d writes at memory", busy));
  v4_walk(16'h0100, 8 * bound, loaded);
  traffic_stop = 1;
  wait_idle(800000);

  $display("METRIC v4_walk_alone %0d", alone);
  $display("METRIC v4_walk_beside_stream %0d bound %0d", loaded, bound);
  if (loaded > bound)
    fail($sformatf("walk beside the dirty stream took %0d cycles, bound %0d", loaded, bound));
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_miss_test(string name, output bit found);
  found = 1;
  case (name)
    "v1_refresh_replays":  test_v1_refresh_replays();
    "v2_wb_err_installed": test_v2_wb_err_installed();
    "v3_tracker_min":      test_v3_tracker_min();
    "v4_walk_dirty_stream": test_v4_walk_dirty_stream();
    default:               found = 0;
  endcase
endtask
