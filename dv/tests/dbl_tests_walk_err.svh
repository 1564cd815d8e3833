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

ref_addr_t we_line;
ref_dom_t  we_doms[2];
line_t     we_data[2];
int        we_entries[2];
bit        we_after[ref_addr_t];
bit        we_released;
longint    we_release_cycle;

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

// Dirty lines of other addresses that the walker reaches after the later copy
function void we_collect_after();
  bit below[ref_addr_t];
  we_after.delete();
  for (int e = 0; e < ENTRIES; e++) begin
    if (!model.ent_valid[e] || entry_addr(e) == we_line) continue;
    if (e <= we_entries[1]) below[entry_addr(e)] = 1;
    else if (model.ent_dirty[e] && !below.exists(entry_addr(e))) we_after[entry_addr(e)] = 1;
  end
endfunction

// Removes what is left of a rejected pair of copies
task we_drop_line();
  foreach (we_doms[k])
    if (model.holds(we_doms[k], we_line)) serial_entry(mk(REF_CLEAN_INV, we_line, we_doms[k]));
endtask

// Domain 1 and then domain 2 write line X in full. Both copies must stay in
// region 0, domain 1's below domain 2's, with room above for a later line.
function bit we_copies_placed();
  int limit;
  limit = (1 << REF_OFFSET_W) * (100 - WE_ROOM_PCT) / 100;
  foreach (we_doms[k]) if (we_entry_of(we_doms[k], we_line) != we_entries[k]) return 0;
  return we_entries[0] >= 0 && we_entries[0] < we_entries[1] && we_entries[1] < limit;
endfunction

// Then dirty lines of another domain until one lies above the later copy and
// the slice holds the wanted number of dirty lines
task we_place_copies(ref_dom_t later_dom, int wanted);
  bit placed;
  we_doms[0] = 8'd1;
  we_doms[1] = 8'd2;
  placed = 0;
  for (int n = 0; n < WE_ATTEMPTS && !placed; n++) begin
    do we_line = fresh_addr(we_doms[0]);
    while (model.holds(we_doms[1], we_line) || sets_full(model, we_doms[1], we_line));
    foreach (we_doms[k]) begin
      we_data[k] = rand_line();
      serial_entry(mk(REF_WRITE, we_line, we_doms[k], we_data[k]));
      we_entries[k] = we_entry_of(we_doms[k], we_line);
    end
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
    fail($sformatf("stimulus: no line placed two copies in order in %0d attempts", WE_ATTEMPTS));
    finish_test();
  end
  $display("line %011h: domain %0d at entry %0d, domain %0d at entry %0d, %0d dirty lines above",
           we_line, we_doms[0], we_entries[0], we_doms[1], we_entries[1], we_after.size());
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
// above the later copy has been presented. The walker issues its
// Clean-Invalidates in ascending entry order, so by then it has issued the one
// of the later copy as well.
task we_arm();
  fail_next_writes(we_line, 1);
  mem.hold_write(we_line, HOLD_UNTIL_RELEASE);
  we_released = 0;
  we_release_cycle = -1;
  fork
    we_release_watch();
  join_none
endtask

task we_release_watch();
  bit passed;
  longint limit;
  passed = 0;
  limit = vif.cycle + WE_RELEASE_LIMIT;
  while (!(passed && mem.held(we_line))) begin
    @(posedge vif.clk);
    if (vif.axi_awvalid && vif.axi_awready && we_after.exists(ref_addr_t'(vif.axi_awaddr >> 6)))
      passed = 1;
    if (vif.cycle > limit) begin
      fail($sformatf("no held write of %011h and later write-back within %0d cycles (%0d, %0d)",
                     we_line, WE_RELEASE_LIMIT, mem.held(we_line), passed));
      break;
    end
  end
  mem.release_line(we_line);
  we_released = 1;
  we_release_cycle = vif.cycle;
endtask

// The walk writes X twice, the first failing with the earlier copy's data,
// the second with the later copy's data and answered OKAY
function void we_check_line_writes(string when);
  int seen[$];
  foreach (mem.aw_log[k]) if (mem.aw_log[k] == we_line) seen.push_back(k);
  if (seen.size() != 2) begin
    fail($sformatf("%s wrote %011h %0d times, expected 2 (one for each dirty copy, domains %0d and %0d)",
                   when, we_line, seen.size(), we_doms[0], we_doms[1]));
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

// Walker Clean-Invalidates are counted as requests. Every one hits except the
// later copy's, which waits behind the earlier copy's write-back.
function void we_count_walk(int lines);
  model.cnt_hits += lines - 1;
  model.cnt_misses += 1;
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

task test_walk_failed_writeback();
  ref_req marker;
  int lines;
  bring_up();
  dbl_stats_pkg::clear_logs();
  dbl_stats_pkg::logging = 1;
  mem.rd_latency = 2;
  mem.wr_latency = 2;
  mem.jitter = 4;
  set_regions(0, 16'h0001);
  wait_walk_done();
  we_place_copies(8'd3, 0);
  check_counters();

  // Region 0 leaves partition 0 and is walked
  lines = 0;
  for (int k = 0; k < (1 << REF_OFFSET_W); k++) if (model.ent_valid[k]) lines++;
  we_arm();
  start_batch();
  model.hitmiss_known = 1;
  marker = mk(REF_CLEAN_INV, we_line, '0);
  marker.pred = new();
  review_batch.push_back(marker);
  apb_write(REG_PART_REGIONS, 32'h0004);
  model.part_regions[0] = 16'h0004;
  model.walk_region(0, marker.pred);
  we_count_walk(lines);
  wait_walk_done();
  if (!we_released) fail("walk ended with the failed write-back still held");
  settle_writes(marker.pred.writes.size());
  $display("walk of %0d lines: %0d writes, B of %011h released at cycle %0d", lines,
           mem.aw_log.size(), we_line, we_release_cycle);
  we_check_line_writes("the walk");
  compare_batch_axi();
  we_expect_write_error();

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
  bring_up();
  dbl_stats_pkg::clear_logs();
  dbl_stats_pkg::logging = 1;
  rf_clear_counts();
  mem.rd_latency = 2;
  mem.wr_latency = 2;
  mem.jitter = 4;
  set_regions(0, 16'h0001);
  wait_walk_done();
  we_fill_dirty(8'd4, WE_DIRTY_LINES - 4);
  we_place_copies(8'd3, WE_DIRTY_LINES);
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
    default:                    found = 0;
  endcase
endtask
