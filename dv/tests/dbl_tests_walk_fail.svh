// =============================================================================
// dbl_tests_walk_fail.svh
// Walker Clean-Invalidates behind failed memory accesses
// =============================================================================

// -----------------------------------------------------------------------------
// Walk-failure test state
// -----------------------------------------------------------------------------

localparam int WF_READ  = 0;
localparam int WF_WRITE = 1;

// Owner and neighbour share partition 0, the installer's partition 1 owns one
// region and the uncached domain's partition 2 owns none
localparam ref_dom_t WF_OWNER     = 8'd2;
localparam ref_dom_t WF_NEIGHBOUR = 8'd1;
localparam ref_dom_t WF_INSTALLER = 8'd3;
localparam ref_dom_t WF_UNCACHED  = 8'd4;

// Lines of the neighbour placed in the walked region beside the owner's copy
localparam int WF_NEIGHBOUR_LINES = 3;

// The pause of interface section 8.4 ends within D cycles (24,503 at full size
// and 128 KB, 1,868 at the formal size). The specification gives no rate for
// the scan of a region, so the test allows 16 cycles an entry on top.
localparam longint WF_PAUSE_BOUND = (ENTRIES < 64) ? 1868 : 24503;
localparam longint WF_SCAN_LIMIT  = WF_PAUSE_BOUND + 16 * (ENTRIES / 16);

// Cycles the test allows for a port request to be decided or for a held
// access to reach memory
localparam longint WF_DECIDE_LIMIT = 2000;

// Cycles the failing access stays held after the last walker operation was
// counted, with the walk still busy
localparam int WF_MARGIN = 256;

ref_addr_t wf_ar_addr  [int];
ref_addr_t wf_aw_addr  [int];
longint    wf_rlast_at [ref_addr_t];
bit        wf_rlast_err[ref_addr_t];
longint    wf_aw_at    [ref_addr_t][$];
longint    wf_b_at     [ref_addr_t][$];
bit        wf_watch_on;
bit        wf_fast;

// -----------------------------------------------------------------------------
// Memory port events by line
// -----------------------------------------------------------------------------

task wf_watch();
  ref_addr_t a;
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n) continue;

    if (vif.axi_rvalid && vif.axi_rready && vif.axi_rlast &&
        wf_ar_addr.exists(int'(vif.axi_rid))) begin
      a = wf_ar_addr[int'(vif.axi_rid)];
      wf_rlast_at[a] = vif.cycle;
      wf_rlast_err[a] = (vif.axi_rresp != 2'b00);
    end
    if (vif.axi_arvalid && vif.axi_arready) wf_ar_addr[int'(vif.axi_arid)] = vif.axi_araddr[47:6];

    if (vif.axi_bvalid && vif.axi_bready && wf_aw_addr.exists(int'(vif.axi_bid)))
      wf_b_at[wf_aw_addr[int'(vif.axi_bid)]].push_back(vif.cycle);
    if (vif.axi_awvalid && vif.axi_awready) begin
      a = vif.axi_awaddr[47:6];
      wf_aw_addr[int'(vif.axi_awid)] = a;
      wf_aw_at[a].push_back(vif.cycle);
    end
  end
endtask

function int wf_aw_count(ref_addr_t a);
  if (!wf_aw_at.exists(a)) return 0;
  return wf_aw_at[a].size();
endfunction

function int wf_b_count(ref_addr_t a);
  if (!wf_b_at.exists(a)) return 0;
  return wf_b_at[a].size();
endfunction

// -----------------------------------------------------------------------------
// Counters and status
// -----------------------------------------------------------------------------

// Requests decided so far, the walker's included
task wf_decided(output longint total);
  logic [31:0] hits;
  logic [31:0] misses;
  apb_read(REG_CNT_HITS, hits);
  apb_read(REG_CNT_MISSES, misses);
  total = longint'(hits) + longint'(misses);
endtask

task wf_wait_decided(longint wanted, longint timeout, string what);
  longint total;
  longint limit;
  limit = vif.cycle + timeout;
  wf_decided(total);
  while (total < wanted && vif.cycle <= limit) wf_decided(total);
  if (total != wanted) begin
    fail($sformatf("%s: hits and misses %0d, expected %0d within %0d cycles", what, total,
                   wanted, timeout));
    finish_test();
  end
endtask

task wf_wait_held(ref_addr_t a, string what);
  longint limit;
  limit = vif.cycle + WF_DECIDE_LIMIT;
  while (!mem.held(a) && vif.cycle <= limit) @(posedge vif.clk);
  if (!mem.held(a)) begin
    fail($sformatf("stimulus: no held %s of %011h within %0d cycles", what, a, WF_DECIDE_LIMIT));
    finish_test();
  end
endtask

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

// A fast run answers every access at the memory model's minimum latency and
// releases the held one as soon as the walker's operation is counted
task wf_setup(bit fast = 0);
  bring_up();
  dbl_stats_pkg::clear_logs();
  dbl_stats_pkg::logging = 1;
  wf_fast = fast;
  set_memory(fast ? 0 : 2);
  mem.jitter = fast ? 0 : 4;
  if (!wf_watch_on) begin
    wf_watch_on = 1;
    fork
      wf_watch();
    join_none
  end

  set_regions(0, 16'h0001);
  wait_walk_done();
  set_regions(1, 16'h0002);
  set_domain_part(WF_INSTALLER, 1);
  set_domain_part(WF_UNCACHED, 2);
endtask

// Line of the owner in the walked region, with neighbour lines around it
task wf_place(bit dirty, int region, ref_dom_t failer, output ref_addr_t x);
  ref_req r;
  int s;
  int i;
  int w;
  fill_lines(WF_NEIGHBOUR, WF_NEIGHBOUR_LINES);
  do x = fresh_addr(WF_OWNER);
  while (model.holds(failer, x) || sets_full(model, failer, x) ||
         sets_full(model, WF_NEIGHBOUR, x));
  if (dirty) r = mk(REF_WRITE, x, WF_OWNER, rand_line());
  else r = mk(REF_READ, x, WF_OWNER);
  serial_entry(r);
  if (!model.lookup(WF_OWNER, x, s, i, w) || region_of(model.tag_fptr[s][i][w]) != region) begin
    fail($sformatf("stimulus: domain %0d's copy of %011h is not in region %0d", WF_OWNER, x,
                   region));
    finish_test();
  end
  if (model.holds_dirty(WF_OWNER, x) != dirty)
    fail($sformatf("stimulus: domain %0d's copy of %011h is not %s", WF_OWNER, x,
                   dirty ? "dirty" : "clean"));
endtask

// Failing access of X by another domain, its response held until released
task wf_fail_access(int kind, ref_addr_t x, ref_dom_t failer, bit full_line, output ref_req r);
  if (kind == WF_READ) begin
    mem.fail_reads(x, 1);
    mem.hold_read(x, HOLD_UNTIL_RELEASE);
    model.rd_err[x] = 1;
    r = mk(REF_READ, x, failer);
    issue(r);
    model.rd_err.delete(x);
  end else begin
    mem.fail_writes(x, 1);
    mem.hold_write(x, HOLD_UNTIL_RELEASE);
    model.wr_err[x] = 1;
    r = mk(REF_WRITE, x, failer, rand_line(), full_line ? '1 : rand_partial_be());
    issue(r);
    model.wr_err.delete(x);
    if (!r.pred.uncached) fail($sformatf("stimulus: model installs the Write: %s", r.show()));
  end
  if (r.exp_status != ST_MEM_ERR)
    fail($sformatf("stimulus: model does not fail the access: %s", r.show()));
  wf_wait_held(x, (kind == WF_READ) ? "read" : "write");
endtask

// Port Read that joins the failing access's miss entry and is answered MEM_ERR
task wf_waiter(ref_addr_t x, ref_dom_t dom);
  ref_req r;
  r = mk(REF_READ, x, dom);
  r.exp_status = ST_MEM_ERR;
  r.exp_check = CHECK_NONE;
  issue_expected(r);
endtask

// Region leaves partition 0 for the next bitmap, and the model walks it
task wf_move_region(int region, logic [15:0] next_bitmap, ref_pred p);
  apb_write(REG_PART_REGIONS, {16'd0, next_bitmap});
  model.part_regions[0] = next_bitmap;
  model.walk_region(region, p);
  model.hitmiss_known = 0;
endtask

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------

// The walker's write-back of the owner's copy, after the failed access was
// answered at the memory port
task wf_check_writeback(int kind, ref_addr_t x, bit dirty, int aw_before, line_t owner_data);
  int writes;
  int expected;
  int first;
  int last;
  longint answered;
  string what;
  what = (kind == WF_READ) ? "read" : "uncached write";
  writes = wf_aw_count(x) - aw_before;
  expected = int'(kind == WF_WRITE) + int'(dirty);
  if (kind == WF_READ && (!wf_rlast_at.exists(x) || !wf_rlast_err[x]))
    fail($sformatf("stimulus: the read of %011h did not end with an error response", x));
  if (kind == WF_WRITE) begin
    first = -1;
    foreach (mem.aw_log[k]) if (first < 0 && mem.aw_log[k] == x) first = k;
    if (first < 0 || !mem.aw_err_log[first])
      fail($sformatf("stimulus: the uncached write of %011h did not get an error response", x));
  end

  if (dirty && writes < expected) begin
    fail($sformatf({"walker Clean-Invalidate of %011h domain %0d behind the failed %s wrote ",
                    "nothing back: %0d AXI writes of the line, expected %0d"}, x, WF_OWNER,
                   what, writes, expected));
    return;
  end
  if (writes != expected) begin
    fail($sformatf("%0d AXI writes of %011h after the failed %s, expected %0d", writes, x, what,
                   expected));
    return;
  end
  if (!dirty) return;

  last = -1;
  foreach (mem.aw_log[k]) if (mem.aw_log[k] == x) last = k;
  if (last < 0 || mem.aw_data_log[last] !== owner_data)
    fail($sformatf("walker write-back of %011h does not carry domain %0d's data", x, WF_OWNER));
  if (kind == WF_WRITE && wf_b_count(x) < 2) begin
    fail($sformatf("%0d B responses of %011h, expected 2", wf_b_count(x), x));
    return;
  end
  answered = (kind == WF_READ) ? wf_rlast_at[x] : wf_b_at[x][wf_b_count(x) - 2];
  if (wf_aw_at[x][wf_aw_count(x) - 1] <= answered)
    fail($sformatf("walker write-back of %011h at cycle %0d, before the failed %s's answer at %0d",
                   x, wf_aw_at[x][wf_aw_count(x) - 1], what, answered));
endtask

// After the walk the owner's Read of X misses and reads memory
task wf_check_reread(ref_addr_t x);
  ref_req r;
  r = mk(REF_READ, x, WF_OWNER);
  serial_entry(r);
  if (r.pred.hit) fail($sformatf("model still holds walked line %011h", x));
  if (count_reads(x) == 0)
    fail($sformatf("Read of %011h by domain %0d after the walk hit: the walk left that copy valid",
                   x, WF_OWNER));
endtask

// -----------------------------------------------------------------------------
// One walker Clean-Invalidate behind one failing access
// -----------------------------------------------------------------------------

task wf_case(int kind, bit dirty, ref_dom_t failer, int region, logic [15:0] next_bitmap);
  ref_pred p;
  ref_req first;
  ref_req walk;
  ref_addr_t x;
  ref_addr_t addrs[$];
  ref_dom_t doms[$];
  line_t owner_data;
  longint base;
  int ports;
  int lines;
  int dirty_lines;
  int aw_before;
  bit busy;
  $display("walker Clean-Invalidate behind a failed %s, %s copy, domain %0d, region %0d",
           (kind == WF_READ) ? "read" : "uncached write", dirty ? "dirty" : "clean", failer,
           region);

  // Owner's copy in the region
  wf_place(dirty, region, failer, x);
  owner_data = model.ent_data[entry_of(WF_OWNER, x)];
  region_lines(region, addrs, doms, dirty_lines);
  lines = addrs.size();
  wf_decided(base);

  // Failing access held, port waiters behind it
  start_batch();
  aw_before = wf_aw_count(x);
  wf_fail_access(kind, x, failer, !dirty, first);
  wf_waiter(x, (failer == WF_INSTALLER) ? WF_UNCACHED : WF_INSTALLER);
  ports = 2;
  wf_wait_decided(base + ports, WF_DECIDE_LIMIT, "port requests of the line");

  // Region walked while the access is held
  p = new();
  wf_move_region(region, next_bitmap, p);
  walk = mk(REF_CLEAN_INV, x, WF_OWNER);
  walk.pred = p;
  review_batch.push_back(walk);
  wf_wait_decided(base + ports + lines, WF_SCAN_LIMIT, "walker Clean-Invalidates of the region");
  if (!wf_fast) begin
    wf_waiter(x, WF_NEIGHBOUR);
    ports++;
    wf_wait_decided(base + ports + lines, WF_DECIDE_LIMIT, "Read behind the walker's operation");
    repeat (WF_MARGIN) @(posedge vif.clk);
  end

  // Still waiting
  walk_busy(busy);
  if (!busy)
    fail($sformatf("STATUS.WALK_BUSY clear while the walker's operation on %011h waits", x));
  if (!mem.held(x)) fail($sformatf("stimulus: the access of %011h is no longer held", x));
  if (first.done)
    fail($sformatf("failed access answered before its memory response: %s", first.show()));
  if (wf_aw_count(x) - aw_before != int'(kind == WF_WRITE))
    fail($sformatf("stimulus: %0d AXI writes of %011h while the access is held",
                   wf_aw_count(x) - aw_before, x));

  // Released, walk ends
  mem.release_line(x);
  wait_walk_done(WF_SCAN_LIMIT);
  wait_idle(40000);
  wf_check_writeback(kind, x, dirty, aw_before, owner_data);
  finish_batch();

  wf_check_reread(x);
  check_counters();
endtask

function int entry_of(ref_dom_t dom, ref_addr_t a);
  int s;
  int i;
  int w;
  if (!model.lookup(dom, a, s, i, w)) return -1;
  return model.tag_fptr[s][i][w];
endfunction

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------

task test_walk_failed_read();
  wf_setup();
  wf_case(WF_READ, 1, WF_INSTALLER, 0, 16'h0004);
  wf_case(WF_READ, 0, WF_UNCACHED, 2, 16'h0008);
  compare_memory();
  check_counters();
endtask

task test_walk_failed_uncached_write();
  wf_setup();
  wf_case(WF_WRITE, 1, WF_UNCACHED, 0, 16'h0004);
  wf_case(WF_WRITE, 0, WF_UNCACHED, 2, 16'h0008);
  compare_memory();
  check_counters();
endtask

task test_walk_failed_read_fast();
  wf_setup(1);
  wf_case(WF_READ, 1, WF_INSTALLER, 0, 16'h0004);
  wf_case(WF_READ, 1, WF_UNCACHED, 2, 16'h0008);
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Key refresh commanded while walker operations wait
// -----------------------------------------------------------------------------

// A refresh walk starts only after every miss entry has retired, so its own
// operations never wait behind a port request. The region walk's operations
// wait behind a failed read and a failed uncached write instead, with the
// refresh commanded meanwhile, and copies they leave valid show as extra
// operations of the refresh walk.
task test_refresh_failed_read_write();
  ref_pred p;
  ref_req rd;
  ref_req wr;
  ref_req walk;
  ref_req marker;
  ref_addr_t x;
  ref_addr_t y;
  ref_addr_t addrs[$];
  ref_dom_t doms[$];
  logic [31:0] status;
  longint base;
  longint total;
  int lines;
  int dirty_lines;
  int remaining;
  wf_setup();

  // Dirty copies of X and Y in region 0
  wf_place(1, 0, WF_INSTALLER, x);
  wf_place(1, 0, WF_UNCACHED, y);
  region_lines(0, addrs, doms, dirty_lines);
  lines = addrs.size();
  rf_commit_keys();
  wf_decided(base);

  // Failing Read of X and uncached Write of Y, both held
  start_batch();
  wf_fail_access(WF_READ, x, WF_INSTALLER, 0, rd);
  wf_fail_access(WF_WRITE, y, WF_UNCACHED, 0, wr);
  wf_wait_decided(base + 2, WF_DECIDE_LIMIT, "port requests of the lines");

  // Region walked, then the refresh commanded
  p = new();
  wf_move_region(0, 16'h0004, p);
  walk = mk(REF_CLEAN_INV, x, WF_OWNER);
  walk.pred = p;
  review_batch.push_back(walk);
  wf_wait_decided(base + 2 + lines, WF_SCAN_LIMIT, "walker Clean-Invalidates of the region");
  remaining = model.valid_entries();
  apb_write(RF_COMMAND, 32'h1);
  marker = rf_model_refresh();
  repeat (WF_MARGIN) @(posedge vif.clk);
  apb_read(REG_STATUS, status);
  if (!status[RF_REFRESH_BUSY] || !status[RF_WALK_BUSY])
    fail($sformatf("STATUS %08h while walker operations wait behind held accesses", status));
  if (!mem.held(x) || !mem.held(y)) fail("stimulus: an access is no longer held");
  if (rd.done || wr.done) fail("failed access answered before its memory response");

  // Released, refresh ends
  mem.release_line(x);
  mem.release_line(y);
  rf_wait_refresh();
  wait_idle(40000);
  wf_decided(total);
  if (total != base + 2 + lines + remaining)
    fail($sformatf({"hits and misses rose by %0d, expected %0d: the refresh walk cleaned %0d ",
                    "copies that the region walk left valid behind the failed accesses"},
                   total - base, 2 + lines + remaining, total - base - 2 - lines - remaining));
  if (wf_aw_count(x) != 1 || wf_aw_count(y) != 2)
    fail($sformatf("%0d AXI writes of %011h and %0d of %011h, expected 1 and 2", wf_aw_count(x), x,
                   wf_aw_count(y), y));
  finish_batch();
  rf_check_after_refresh();

  wf_check_reread(x);
  wf_check_reread(y);
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Port Clean-Invalidate behind a failed write-back
// -----------------------------------------------------------------------------

task test_port_ci_err_chain();
  ref_req first;
  ref_req second;
  ref_req again;
  ref_addr_t x;
  line_t owner_data;
  longint base;
  wf_setup();

  // Dirty copies of the neighbour and the owner
  do x = fresh_addr(WF_OWNER);
  while (sets_full(model, WF_NEIGHBOUR, x));
  serial_entry(mk(REF_WRITE, x, WF_NEIGHBOUR, rand_line()));
  serial_entry(mk(REF_WRITE, x, WF_OWNER, rand_line()));
  owner_data = model.ent_data[entry_of(WF_OWNER, x)];
  wf_decided(base);

  // Neighbour's write-back fails, the owner's Clean-Invalidate waits behind it
  start_batch();
  mem.fail_writes(x, 1);
  mem.hold_write(x, HOLD_UNTIL_RELEASE);
  model.wr_err[x] = 1;
  first = mk(REF_CLEAN_INV, x, WF_NEIGHBOUR);
  issue(first);
  model.wr_err.delete(x);
  if (first.exp_status != ST_MEM_ERR || first.pred.writes.size() != 1)
    fail($sformatf("stimulus: model does not fail the write-back: %s", first.show()));
  wf_wait_held(x, "write-back");
  second = mk(REF_CLEAN_INV, x, WF_OWNER);
  second.exp_status = ST_MEM_ERR;
  second.exp_check = CHECK_NONE;
  issue_expected(second);
  wf_wait_decided(base + 2, WF_DECIDE_LIMIT, "Clean-Invalidates of the line");
  repeat (WF_MARGIN) @(posedge vif.clk);
  if (first.done || second.done)
    fail("Clean-Invalidate answered while the write-back it waits for is held");

  // Owner's copy unchanged by its failed Clean-Invalidate
  mem.release_line(x);
  finish_batch();
  again = mk(REF_READ, x, WF_OWNER);
  serial_entry(again);
  if (!again.pred.hit) fail($sformatf("model lost domain %0d's copy of %011h", WF_OWNER, x));
  if (again.pred.data !== owner_data) fail("model holds other data for the owner's copy");
  if (count_reads(x) != 0)
    fail($sformatf({"Read of %011h by domain %0d went to memory after its Clean-Invalidate was ",
                    "answered MEM_ERR"}, x, WF_OWNER));
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Walker Clean-Invalidate behind an install failed by its victim's write-back
// -----------------------------------------------------------------------------

localparam ref_dom_t WF_VICTIM = 8'd5;
localparam ref_dom_t WF_FILLER = 8'd6;

task test_walk_err_victim_wb();
  ref_pred p;
  ref_req rd;
  ref_req walk;
  ref_addr_t x;
  ref_addr_t addrs[$];
  ref_dom_t doms[$];
  line_t owner_data;
  longint base;
  int target;
  int lines;
  int dirty_lines;
  int steps;
  int aw_before;
  bit busy;
  wf_setup();
  set_domain_part(WF_VICTIM, 1);
  set_regions(3, 16'h0008);
  set_domain_part(WF_FILLER, 3);

  // Victim (X, domain 5) in region 1, owner's copy in region 0
  do x = fresh_addr(WF_OWNER);
  while (sets_full(model, WF_VICTIM, x) || sets_full(model, WF_INSTALLER, x));
  serial_entry(mk(REF_WRITE, x, WF_VICTIM, rand_line()));
  serial_entry(mk(REF_WRITE, x, WF_OWNER, rand_line()));
  owner_data = model.ent_data[entry_of(WF_OWNER, x)];
  target = entry_of(WF_VICTIM, x);

  // Generator stepped by installs of partition 3 until the installer draws X
  steps = 0;
  while (next_draw_entry(WF_INSTALLER) != target && steps < 40 * (ENTRIES / 16)) begin
    serial_entry(mk(REF_READ, fresh_addr(WF_FILLER), WF_FILLER));
    steps++;
  end
  if (next_draw_entry(WF_INSTALLER) != target || sets_full(model, WF_INSTALLER, x)) begin
    fail($sformatf("stimulus: the installer's draw never reached entry %0d", target));
    finish_test();
  end
  region_lines(0, addrs, doms, dirty_lines);
  lines = addrs.size();
  wf_decided(base);

  // Install of (X, domain 3) evicts (X, domain 5), whose write-back fails
  start_batch();
  aw_before = wf_aw_count(x);
  mem.fail_writes(x, 1);
  mem.hold_write(x, HOLD_UNTIL_RELEASE);
  model.wr_err[x] = 1;
  rd = mk(REF_READ, x, WF_INSTALLER);
  issue(rd);
  model.wr_err.delete(x);
  if (!rd.pred.install || !rd.pred.evicted || rd.pred.victim_addr != x ||
      rd.pred.victim_dom != WF_VICTIM)
    fail($sformatf("stimulus: model does not evict (%011h, domain %0d): %s", x, WF_VICTIM,
                   rd.show()));

  // Failed as on a read error: no read, line not installed
  rd.exp_status = ST_MEM_ERR;
  rd.exp_check = CHECK_NONE;
  rd.pred.reads.delete();
  model.remove_entry(rd.pred.entry);
  wf_wait_held(x, "victim write-back");
  wf_wait_decided(base + 1, WF_DECIDE_LIMIT, "Read of the line");

  // Walk of region 0 while the write-back is held
  p = new();
  wf_move_region(0, 16'h0004, p);
  walk = mk(REF_CLEAN_INV, x, WF_OWNER);
  walk.pred = p;
  review_batch.push_back(walk);
  wf_wait_decided(base + 1 + lines, WF_SCAN_LIMIT, "walker Clean-Invalidates of the region");
  repeat (WF_MARGIN) @(posedge vif.clk);
  walk_busy(busy);
  if (!busy)
    fail($sformatf("STATUS.WALK_BUSY clear while the walker's operation on %011h waits", x));
  if (!mem.held(x)) fail($sformatf("stimulus: the write-back of %011h is no longer held", x));
  if (rd.done) fail($sformatf("Read answered before the write-back it waits for: %s", rd.show()));

  // Released, walk ends
  mem.release_line(x);
  wait_walk_done(WF_SCAN_LIMIT);
  wait_idle(40000);
  if (count_reads(x) != 0)
    fail($sformatf("%0d memory reads of %011h by the install its victim's failed write-back fails",
                   count_reads(x), x));
  if (wf_aw_count(x) - aw_before != 2)
    fail($sformatf({"walker Clean-Invalidate of %011h domain %0d behind the failed victim ",
                    "write-back: %0d AXI writes of the line, expected 2"}, x, WF_OWNER,
                   wf_aw_count(x) - aw_before));
  else if (mem.aw_data_log[mem.aw_log.size() - 1] !== owner_data &&
           mem.aw_log[mem.aw_log.size() - 1] == x)
    fail($sformatf("walker write-back of %011h does not carry domain %0d's data", x, WF_OWNER));
  finish_batch();
  wf_check_reread(x);
  apb_expect(REG_CNT_WRITEBACKS, 32'(model.cnt_writebacks));
  apb_expect(REG_CNT_MEM_ERRORS, 32'(model.cnt_mem_errors));
endtask

// -----------------------------------------------------------------------------
// Miss entries of a failed chain used again
// -----------------------------------------------------------------------------

// Every miss entry is taken again after the failed chain, first by uncached
// Writes that wait for write-back entries, then by uncached Reads
task test_err_flag_reuse();
  ref_req first;
  ref_req waiter;
  ref_req r;
  ref_req late[$];
  ref_addr_t x;
  ref_addr_t held[$];
  longint base;
  int free_entries;
  bring_up();
  dbl_stats_pkg::clear_logs();
  dbl_stats_pkg::logging = 1;
  set_memory(2);
  mem.jitter = 4;
  set_domain_part(WF_UNCACHED, 2);

  // Failed write-back with a waiter
  x = fresh_addr(WF_NEIGHBOUR);
  serial_entry(mk(REF_WRITE, x, WF_NEIGHBOUR, rand_line()));
  wf_decided(base);
  start_batch();
  mem.fail_writes(x, 1);
  mem.hold_write(x, HOLD_UNTIL_RELEASE);
  model.wr_err[x] = 1;
  first = mk(REF_CLEAN_INV, x, WF_NEIGHBOUR);
  issue(first);
  model.wr_err.delete(x);
  if (first.exp_status != ST_MEM_ERR)
    fail($sformatf("stimulus: model does not fail the write-back: %s", first.show()));
  wf_wait_held(x, "write-back");
  waiter = mk(REF_READ, x, WF_OWNER);
  waiter.exp_status = ST_MEM_ERR;
  waiter.exp_check = CHECK_NONE;
  issue_expected(waiter);
  wf_wait_decided(base + 2, WF_DECIDE_LIMIT, "requests of the failed line");
  mem.release_line(x);
  finish_batch();

  // Write-back buffer held full by Clean-Invalidates of dirty lines
  for (int i = 0; i < WBB_ENTRIES; i++) begin
    held.push_back(fresh_addr(WF_NEIGHBOUR));
    serial_entry(mk(REF_WRITE, held[i], WF_NEIGHBOUR, rand_line()));
  end
  start_batch();
  foreach (held[i]) begin
    mem.hold_write(held[i], HOLD_UNTIL_RELEASE);
    issue(mk(REF_CLEAN_INV, held[i], WF_NEIGHBOUR));
  end
  foreach (held[i]) wf_wait_held(held[i], "write-back");

  // Every other miss entry waits for a write-back entry
  free_entries = MISS_ENTRIES - WBB_ENTRIES;
  for (int i = 0; i < free_entries; i++) begin
    r = mk(REF_WRITE, fresh_addr(WF_UNCACHED), WF_UNCACHED, rand_line(),
           (i % 2) ? '1 : rand_partial_be());
    issue(r);
    if (!r.pred.uncached) fail($sformatf("stimulus: model installs the Write: %s", r.show()));
    late.push_back(r);
  end
  repeat (WF_MARGIN) @(posedge vif.clk);
  foreach (late[i])
    if (late[i].done)
      fail($sformatf("uncached Write answered while every write-back entry is held: %s",
                     late[i].show()));
  foreach (held[i]) mem.release_line(held[i]);
  finish_batch();

  // Every miss entry allocated at once by uncached Reads
  start_batch();
  for (int i = 0; i < MISS_ENTRIES; i++) issue(mk(REF_READ, fresh_addr(WF_UNCACHED), WF_UNCACHED));
  finish_batch();
  compare_memory();
  check_counters();
endtask

task automatic run_walk_fail_test(string name, output bit found);
  found = 1;
  case (name)
    "walk_failed_read":           test_walk_failed_read();
    "walk_failed_uncached_write": test_walk_failed_uncached_write();
    "walk_failed_read_fast":      test_walk_failed_read_fast();
    "port_ci_err_chain":          test_port_ci_err_chain();
    "walk_err_victim_wb":         test_walk_err_victim_wb();
    "err_flag_reuse":             test_err_flag_reuse();
    "refresh_failed_read_write":  test_refresh_failed_read_write();
    default:                      found = 0;
  endcase
endtask
