// =============================================================================
// dbl_tests_walk_err.svh
// Walker Clean-Invalidates behind a failed write-back
// =============================================================================

// -----------------------------------------------------------------------------
// Walk error test state
// -----------------------------------------------------------------------------

localparam int WE_DIRTY_LINES   = 43;
localparam int WE_ATTEMPTS      = 40;
localparam int WE_RELEASE_LIMIT = 400000;

// The later copy must leave this share of the region above it for a line
// whose write-back shows that the walker has passed it
localparam int WE_ROOM_PCT = 25;

// Entries between the first two copies, so a Read sent at the first copy's
// write-back joins ahead of the second walker operation
localparam int WE_WAITER_GAP = (1 << REF_OFFSET_W) / 4;

// B delays of the second write of X and of the write-backs that fill the
// buffer, in cycles
localparam int WE_SECOND_HOLD = 300;
localparam int WE_WBB_HOLD    = 500;

// Clean-Invalidates that fill the write-back buffer, with some left waiting
localparam int WE_FILL_LINES = WBB_ENTRIES + 4;

ref_addr_t we_line;
ref_dom_t  we_doms[$];
line_t     we_data[$];
int        we_entries[$];
int        we_min_gap;
bit        we_after[ref_addr_t];
bit        we_auto_release;
bit        we_passed;
bit        we_released;
longint    we_release_cycle;
longint    we_aw_cycles[$];
longint    we_b_cycles[$];
longint    we_err_b_cycle;
longint    we_other_b_cycle;
bit        we_fill_lines[ref_addr_t];

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

function int we_entry_of(ref_dom_t dom, ref_addr_t a);
  int s;
  int i;
  int w;
  if (!model.lookup(dom, a, s, i, w)) return -1;
  return model.tag_fptr[s][i][w];
endfunction

// Dirty lines of other addresses in region 0 that the walker reaches after
// the last copy
function void we_collect_after();
  bit below[ref_addr_t];
  we_after.delete();
  for (int e = 0; e < (1 << REF_OFFSET_W); e++) begin
    if (!model.ent_valid[e] || entry_addr(e) == we_line) continue;
    if (e <= we_entries[we_entries.size()-1]) below[entry_addr(e)] = 1;
    else if (model.ent_dirty[e] && !below.exists(entry_addr(e))) we_after[entry_addr(e)] = 1;
  end
endfunction

// Removes what is left of rejected copies
task we_drop_line();
  foreach (we_doms[k])
    if (model.holds(we_doms[k], we_line)) serial_entry(mk(REF_CLEAN_INV, we_line, we_doms[k]));
endtask

// The domains write line X in full in turn. Every copy must stay in region 0,
// in the order of the domains unless any order is allowed, with room above
// the last for a later line.
function bit we_copies_placed();
  int limit;
  limit = (1 << REF_OFFSET_W) * (100 - WE_ROOM_PCT) / 100;
  foreach (we_doms[k]) begin
    if (we_entries[k] < 0 || we_entry_of(we_doms[k], we_line) != we_entries[k]) return 0;
    if (k > 0 && we_entries[k] < we_entries[k-1] + ((k == 1) ? we_min_gap : 1)) return 0;
  end
  return we_entries[we_entries.size()-1] < limit;
endfunction

// Copies in entry order, the order the walker reaches them
function void we_sort_copies();
  for (int i = 1; i < we_entries.size(); i++)
    for (int j = i; j > 0 && we_entries[j] < we_entries[j-1]; j--) begin
      int entry;
      ref_dom_t dom;
      line_t data;
      entry = we_entries[j];
      dom = we_doms[j];
      data = we_data[j];
      we_entries[j] = we_entries[j-1];
      we_doms[j] = we_doms[j-1];
      we_data[j] = we_data[j-1];
      we_entries[j-1] = entry;
      we_doms[j-1] = dom;
      we_data[j-1] = data;
    end
endfunction

// Then dirty lines of another domain until one lies above the last copy and
// the slice holds the wanted number of dirty lines
task we_place_copies(ref_dom_t doms[$], ref_dom_t later_dom, int wanted, int min_gap = 1,
                     bit any_order = 0);
  bit placed;
  string where;
  we_doms = doms;
  we_min_gap = min_gap;
  placed = 0;
  for (int n = 0; n < WE_ATTEMPTS && !placed; n++) begin
    bit fresh;
    do begin
      we_line = fresh_addr(we_doms[0]);
      fresh = 1;
      foreach (we_doms[k])
        if (model.holds(we_doms[k], we_line) || sets_full(model, we_doms[k], we_line)) fresh = 0;
    end while (!fresh);
    we_data.delete();
    we_entries.delete();
    we_doms = doms;
    foreach (we_doms[k]) begin
      we_data.push_back(rand_line());
      serial_entry(mk(REF_WRITE, we_line, we_doms[k], we_data[k]));
      we_entries.push_back(we_entry_of(we_doms[k], we_line));
    end
    if (any_order) we_sort_copies();
    we_collect_after();
    for (int m = 0; m < 40 * WE_ATTEMPTS && we_copies_placed() &&
         (we_after.size() == 0 || model.dirty_entries() < wanted); m++) begin
      serial_entry(mk(REF_WRITE, fresh_addr(later_dom), later_dom, rand_line()));
      we_collect_after();
    end
    placed = we_copies_placed() && we_after.size() > 0 && model.dirty_entries() >= wanted;
    if (!placed) we_drop_line();
  end
  if (!placed) begin
    fail($sformatf("stimulus: no line placed its copies in order in %0d attempts", WE_ATTEMPTS));
    finish_test();
  end
  where = "";
  foreach (we_doms[k])
    where = {where, $sformatf(" domain %0d at entry %0d,", we_doms[k], we_entries[k])};
  $display("line %011h:%s %0d dirty lines above", we_line, where, we_after.size());
endtask

// Dirty lines of other addresses in region 0 before the copies are placed
task we_fill_dirty(ref_dom_t dom, int wanted);
  for (int n = 0; n < 4 * wanted && model.dirty_entries() < wanted; n++)
    serial_entry(mk(REF_WRITE, fresh_addr(dom), dom, rand_line()));
  if (model.dirty_entries() < wanted) begin
    fail($sformatf("stimulus: %0d dirty lines, wanted %0d", model.dirty_entries(), wanted));
    finish_test();
  end
endtask

// -----------------------------------------------------------------------------
// Failed write-back held until the walker has passed both copies
// -----------------------------------------------------------------------------

// The first write of X fails, and its B is held until a write-back of a line
// above the last copy has been presented. The walker issues its
// Clean-Invalidates in ascending entry order, so by then it has issued those
// of every copy.
task we_arm(bit auto_release = 1);
  fail_next_writes(we_line, 1);
  mem.hold_write(we_line, HOLD_UNTIL_RELEASE);
  we_auto_release = auto_release;
  we_passed = 0;
  we_released = 0;
  we_release_cycle = -1;
  we_err_b_cycle = -1;
  we_other_b_cycle = -1;
  we_aw_cycles.delete();
  we_b_cycles.delete();
  we_fill_lines.delete();
  fork
    we_release_watch();
    we_line_watch();
  join_none
endtask

task we_release_watch();
  bit seen;
  longint limit;
  seen = 0;
  limit = vif.cycle + WE_RELEASE_LIMIT;
  while (!(seen && mem.held(we_line))) begin
    @(posedge vif.clk);
    if (vif.axi_awvalid && vif.axi_awready && we_after.exists(ref_addr_t'(vif.axi_awaddr >> 6)))
      seen = 1;
    if (vif.cycle > limit) begin
      fail($sformatf("no held write of %011h and later write-back within %0d cycles (%0d, %0d)",
                     we_line, WE_RELEASE_LIMIT, mem.held(we_line), seen));
      break;
    end
  end
  we_passed = 1;
  if (we_auto_release) we_release();
endtask

task we_release();
  mem.release_line(we_line);
  we_released = 1;
  we_release_cycle = vif.cycle;
endtask

// AW and B handshakes of X, and the first B of a buffer-filling line after
// the release
task we_line_watch();
  longint limit;
  ref_addr_t id_addr[int];
  ref_addr_t a;
  limit = vif.cycle + 2 * WE_RELEASE_LIMIT;
  while (vif.cycle < limit) begin
    @(posedge vif.clk);
    if (vif.axi_bvalid && vif.axi_bready && id_addr.exists(int'(vif.axi_bid))) begin
      a = id_addr[int'(vif.axi_bid)];
      id_addr.delete(int'(vif.axi_bid));
      if (a == we_line) begin
        we_b_cycles.push_back(vif.cycle);
        if (vif.axi_bresp == 2'b10 && we_err_b_cycle < 0) we_err_b_cycle = vif.cycle;
      end else if (we_fill_lines.exists(a) && we_released && we_other_b_cycle < 0) begin
        we_other_b_cycle = vif.cycle;
      end
    end
    if (vif.axi_awvalid && vif.axi_awready) begin
      a = ref_addr_t'(vif.axi_awaddr >> 6);
      id_addr[int'(vif.axi_awid)] = a;
      if (a == we_line) we_aw_cycles.push_back(vif.cycle);
    end
  end
endtask

// The walk writes X once for each copy in entry order, the first failing
// and the others answered OKAY
function void we_check_line_writes(string when);
  int seen[$];
  foreach (mem.aw_log[k]) if (mem.aw_log[k] == we_line) seen.push_back(k);
  if (seen.size() != we_doms.size()) begin
    fail($sformatf("%s wrote %011h %0d times, expected %0d (one for each dirty copy)", when,
                   we_line, seen.size(), we_doms.size()));
    return;
  end
  foreach (seen[k]) begin
    if (mem.aw_data_log[seen[k]] !== we_data[k])
      fail($sformatf("%s: write %0d of %011h does not carry domain %0d data", when, k + 1,
                     we_line, we_doms[k]));
    if (mem.aw_err_log[seen[k]] != (k == 0))
      fail($sformatf("%s: write %0d of %011h answered %s", when, k + 1, we_line,
                     mem.aw_err_log[seen[k]] ? "SLVERR" : "OKAY"));
  end
endfunction

// Walker Clean-Invalidates are counted as requests. Every one hits except
// those of the later copies, which wait behind the first copy's write-back.
function void we_count_walk(int lines);
  model.cnt_hits += lines - (we_doms.size() - 1);
  model.cnt_misses += we_doms.size() - 1;
endfunction

task we_expect_write_error();
  logic [31:0] lo;
  logic [31:0] hi;
  apb_expect(REG_IRQ_STATUS, 32'h1 << IRQ_MEM_WRITE_ERR, 32'h1 << IRQ_MEM_WRITE_ERR);
  apb_read(REG_ERR_ADDR_LO, lo);
  apb_read(REG_ERR_ADDR_HI, hi);
  if ({hi[9:0], lo} !== we_line)
    fail($sformatf("ERR_ADDR holds %03h%08h, expected %011h", hi[9:0], lo, we_line));
endtask

// A Read of a walked line by its domain goes to memory
task we_expect_miss(ref_addr_t a, ref_dom_t dom, string when);
  ref_req r;
  r = mk(REF_READ, a, dom);
  serial_entry(r);
  if (r.pred.hit) fail($sformatf("model still holds %011h of domain %0d %s", a, dom, when));
  if (count_reads(a) != 1)
    fail($sformatf("Read of %011h by domain %0d %s made %0d memory reads, expected 1 (copy still valid)",
                   a, dom, when, count_reads(a)));
endtask

// -----------------------------------------------------------------------------
// Region walk
// -----------------------------------------------------------------------------

task we_setup();
  bring_up();
  dbl_stats_pkg::clear_logs();
  dbl_stats_pkg::logging = 1;
  mem.rd_latency = 2;
  mem.wr_latency = 2;
  mem.jitter = 4;
  set_regions(0, 16'h0001);
  wait_walk_done();
endtask

// Region 0 leaves partition 0 for region 2 and is walked
task we_start_walk(output ref_req marker, output int lines);
  lines = 0;
  for (int k = 0; k < (1 << REF_OFFSET_W); k++) if (model.ent_valid[k]) lines++;
  start_batch();
  model.hitmiss_known = 1;
  marker = mk(REF_CLEAN_INV, we_line, '0);
  marker.pred = new();
  review_batch.push_back(marker);
  apb_write(REG_PART_REGIONS, 32'h0004);
  model.part_regions[0] = 16'h0004;
  model.walk_region(0, marker.pred);
  we_count_walk(lines);
endtask

task we_finish_walk(ref_req marker, int lines);
  int writes;
  wait_walk_done();
  if (!we_released) fail("walk ended with the failed write-back still held");
  writes = 0;
  foreach (review_batch[i])
    if (review_batch[i].pred != null) writes += review_batch[i].pred.writes.size();
  settle_writes(writes);
  $display("walk of %0d lines: %0d writes, B of %011h released at cycle %0d", lines,
           mem.aw_log.size(), we_line, we_release_cycle);
  we_check_line_writes("the walk");
  compare_batch_axi();
  we_expect_write_error();
endtask

// Wait for a flag set by a watcher, or fail
task we_wait_flag(ref bit flag, input string what, input longint timeout = WE_RELEASE_LIMIT);
  longint limit;
  limit = vif.cycle + timeout;
  while (!flag) begin
    if (vif.cycle > limit) begin
      fail($sformatf("%s not seen within %0d cycles", what, timeout));
      finish_test();
    end
    @(posedge vif.clk);
  end
endtask

// Port request of X answered MEM_ERR from the failed chain, counted as a miss
task we_port_error(ref_dom_t dom, output ref_req r);
  r = mk(REF_READ, we_line, dom);
  r.exp_status = ST_MEM_ERR;
  r.exp_check = CHECK_NONE;
  model.cnt_misses++;
  issue_expected(r);
endtask

task test_walk_failed_writeback();
  ref_req marker;
  int lines;
  we_setup();
  we_place_copies('{8'd1, 8'd2}, 8'd3, 0);
  check_counters();
  we_arm();
  we_start_walk(marker, lines);
  we_finish_walk(marker, lines);
  foreach (we_doms[k]) we_expect_miss(we_line, we_doms[k], "after the walk");
  compare_memory();
  check_counters();
endtask

// Reads of X by domain 3 join the chain before and after the second walker
// operation and one cycle after the failed B. All are answered MEM_ERR in
// order, and the walker operation still writes its copy back.
task test_walk_err_waiters();
  ref_req marker;
  ref_req early;
  ref_req middle;
  ref_req late;
  bit aw_seen;
  bit b_seen;
  longint limit;
  int lines;
  we_setup();
  we_place_copies('{8'd1, 8'd2}, 8'd3, 0, WE_WAITER_GAP);
  check_counters();
  we_arm(0);
  we_start_walk(marker, lines);

  // Before the second walker operation
  limit = vif.cycle + WE_RELEASE_LIMIT;
  while (we_aw_cycles.size() == 0 && vif.cycle < limit) @(posedge vif.clk);
  we_port_error(8'd3, early);

  // After it, with the second write of X held
  we_wait_flag(we_passed, "write-back of a line above the last copy");
  we_port_error(8'd3, middle);
  while (drv_q.size() > 0) @(posedge vif.clk);
  mem.hold_write(we_line, WE_SECOND_HOLD);
  we_release();

  // One cycle after the failed B
  limit = vif.cycle + WE_RELEASE_LIMIT;
  while (we_err_b_cycle < 0 && vif.cycle < limit) @(posedge vif.clk);
  if (we_err_b_cycle < 0) fail("no SLVERR B handshake of the first write");
  we_port_error(8'd3, late);

  wait_done(late, WE_RELEASE_LIMIT);
  we_finish_walk(marker, lines);
  if (we_b_cycles.size() == 2) begin
    if (middle.done_cycle <= we_b_cycles[1])
      fail($sformatf("Read behind the walker operation answered at cycle %0d, before its B at %0d",
                     middle.done_cycle, we_b_cycles[1]));
    $display("Read behind the walker operation: accepted %0d, failed B %0d, second B %0d, answered %0d",
             middle.accept_cycle, we_err_b_cycle, we_b_cycles[1], middle.done_cycle);
  end
  foreach (we_doms[k]) we_expect_miss(we_line, we_doms[k], "after the walk");
  we_expect_miss(we_line, 8'd3, "after the walk");
  compare_memory();
  check_counters();
endtask

// The buffer is full of held write-backs when the second walker operation
// replays, so it waits for an entry before it writes its copy back
task test_walk_err_wbb_wait();
  ref_req marker;
  ref_req middle;
  ref_req r;
  ref_addr_t lines_b[$];
  int lines;
  int taken;
  longint limit;
  we_setup();
  set_regions(1, 16'h0002);
  set_domain_part(5, 1);
  for (int n = 0; n < 4 * WE_FILL_LINES && lines_b.size() < WE_FILL_LINES; n++) begin
    r = mk(REF_WRITE, fresh_addr(8'd5), 8'd5, rand_line());
    serial_entry(r);
    lines_b.delete();
    for (int e = 0; e < ENTRIES; e++)
      if (model.ent_valid[e] && model.ent_dirty[e] && entry_dom(e) == 8'd5)
        lines_b.push_back(entry_addr(e));
  end
  if (lines_b.size() < WE_FILL_LINES) begin
    fail($sformatf("stimulus: %0d dirty lines in partition 1", lines_b.size()));
    finish_test();
  end
  we_place_copies('{8'd1, 8'd2}, 8'd3, 0);
  check_counters();
  we_arm(0);
  we_start_walk(marker, lines);

  // Read behind the second walker operation, then Clean-Invalidates that fill
  // the buffer while the first write of X is held
  we_wait_flag(we_passed, "write-back of a line above the last copy");
  we_port_error(8'd3, middle);
  foreach (lines_b[i]) begin
    we_fill_lines[lines_b[i]] = 1;
    mem.hold_write(lines_b[i], WE_WBB_HOLD);
    issue(mk(REF_CLEAN_INV, lines_b[i], 8'd5));
  end
  limit = vif.cycle + WE_RELEASE_LIMIT;
  do begin
    @(posedge vif.clk);
    taken = 0;
    foreach (mem.aw_log[k]) if (we_fill_lines.exists(mem.aw_log[k])) taken++;
  end while (taken < WBB_ENTRIES - 1 && vif.cycle < limit);
  if (taken < WBB_ENTRIES - 1) fail($sformatf("only %0d write-backs of partition 1 presented", taken));
  repeat (32) @(posedge vif.clk);
  we_release();

  wait_done(middle, WE_RELEASE_LIMIT);
  we_finish_walk(marker, lines);
  if (we_aw_cycles.size() == 2 && (we_other_b_cycle < 0 || we_aw_cycles[1] <= we_other_b_cycle))
    fail($sformatf("stimulus: second write of %011h at cycle %0d, before the buffer freed an entry at %0d",
                   we_line, we_aw_cycles[1], we_other_b_cycle));
  if (we_b_cycles.size() == 2 && middle.done_cycle <= we_b_cycles[1])
    fail($sformatf("Read behind the walker operation answered at cycle %0d, before its B at %0d",
                   middle.done_cycle, we_b_cycles[1]));
  $display("failed B %0d, first freed entry %0d, second write of X %0d, Read answered %0d",
           we_err_b_cycle, we_other_b_cycle, (we_aw_cycles.size() > 1) ? we_aw_cycles[1] : -1,
           middle.done_cycle);
  foreach (we_doms[k]) we_expect_miss(we_line, we_doms[k], "after the walk");
  compare_memory();
  check_counters();
endtask

// Three copies, the first write-back failing: the later walker operations
// replay one behind the other and each writes its copy back
task test_walk_err_squash();
  ref_req marker;
  int lines;
  we_setup();
  we_place_copies('{8'd1, 8'd2, 8'd4}, 8'd3, 0, 1, 1);
  check_counters();
  we_arm();
  we_start_walk(marker, lines);
  we_finish_walk(marker, lines);
  foreach (we_doms[k]) we_expect_miss(we_line, we_doms[k], "after the walk");
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Key refresh
// -----------------------------------------------------------------------------

task test_refresh_failed_writeback();
  ref_req marker;
  ref_addr_t addrs[$];
  ref_dom_t owners[$];
  int lines;
  we_setup();
  rf_clear_counts();
  we_fill_dirty(8'd4, WE_DIRTY_LINES - 4);
  we_place_copies('{8'd1, 8'd2}, 8'd3, WE_DIRTY_LINES);
  check_counters();
  rf_commit_keys();

  // Every line held before the refresh, by its domain
  for (int e = 0; e < ENTRIES; e++) begin
    if (!model.ent_valid[e]) continue;
    addrs.push_back(entry_addr(e));
    owners.push_back(entry_dom(e));
  end
  lines = addrs.size();
  $display("refresh over %0d lines, %0d dirty", lines, model.dirty_entries());

  we_arm();
  start_batch();
  model.hitmiss_known = 1;
  marker = rf_model_refresh();
  we_count_walk(lines);
  apb_write(RF_COMMAND, 32'h1);
  rf_wait_refresh();
  if (!we_released) fail("refresh ended with the failed write-back still held");
  settle_writes(marker.pred.writes.size());
  $display("refresh: %0d writes, %0d predicted, B of %011h released at cycle %0d",
           mem.aw_log.size(), marker.pred.writes.size(), we_line, we_release_cycle);
  we_check_line_writes("the refresh");
  compare_batch_axi();
  compare_memory();
  rf_check_after_refresh();
  we_expect_write_error();

  // After a refresh no line is valid
  foreach (addrs[i]) we_expect_miss(addrs[i], owners[i], "after the refresh");
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task run_walk_err_test(string name, output bit found);
  found = 1;
  case (name)
    "walk_failed_writeback":    test_walk_failed_writeback();
    "refresh_failed_writeback": test_refresh_failed_writeback();
    "walk_err_waiters":         test_walk_err_waiters();
    "walk_err_wbb_wait":        test_walk_err_wbb_wait();
    "walk_err_squash":          test_walk_err_squash();
    default:                    found = 0;
  endcase
endtask
