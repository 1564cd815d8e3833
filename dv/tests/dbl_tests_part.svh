// =============================================================================
// dbl_tests_part.svh
// Partition, walker and stash tests
// =============================================================================

// -----------------------------------------------------------------------------
// Partition test state
// -----------------------------------------------------------------------------

localparam logic [15:0] REG_PART_WEIGHT       = 16'h0104;
localparam logic [15:0] R11_CNT_ATTEMPTS      = 16'h0814;
localparam logic [15:0] R11_CNT_SUCCESS       = 16'h0818;
localparam int          STATUS_WALK_BUSY      = 4;

// Weights of the four sharing partitions, in grants per round
localparam int SHARE_WEIGHT[4] = '{4, 2, 1, 1};

// Allowed distance of a partition's share of response beats from its weight
// share, in percent of that share
localparam int SHARE_TOLERANCE_PCT = 10;

// A source keeps this many requests beyond its part of the response room, so
// its queue holds a request whenever admission looks at it
localparam int SHARE_QUEUED = 4;

// The four sources together stay within the request pool. A full pool holds
// the request port in arrival order, and the weights then no longer decide.
localparam int SHARE_POOL_ROOM = 2 * (POOL_SLOTS - 4 * SHARE_QUEUED);
localparam int SHARE_ROOM      = (RSP_ROOM < SHARE_POOL_ROOM) ? RSP_ROOM : SHARE_POOL_ROOM;

// The weight shares hold only while every queue has a request, so a window in
// which a queue was empty for longer is a stimulus failure
localparam int SHARE_BUSY_MIN_PCT = 90;

localparam int SHARE_LINES  = 48;
localparam int SHARE_WARMUP = 2000;

// An install may reach the install engine this many cycles after its draw
localparam int DRAW_TO_INSTALL_SLACK = 16;

// Sets of each skew that the misses of r11_reloc_isolation index
localparam int R11_HOT_SETS = 4;

// At least this share of the missing partition's misses must be conflicts
localparam int R11_CONFLICT_MIN_PCT = 50;

bit        share_stop;
int        share_hot0   [$];
int        share_hot1   [$];
bit        share_window;
ref_req    share_open   [4][$];
ref_req    share_sent   [4][$];
ref_addr_t share_lines  [4][$];
longint    share_busy   [4];
longint    share_cycles;
bit        share_watch_on;
longint    install_cycle[$];
bit        install_clock_on;
longint    trk_held     [PARTITIONS];
longint    trk_held_max;
longint    trk_over;

// -----------------------------------------------------------------------------
// Register helpers
// -----------------------------------------------------------------------------

task part_weight(int part, int value, bit expect_err = 0);
  apb_write(REG_PART_WEIGHT + 16'(16 * part), 32'(value), expect_err);
endtask

// Polls STATUS until no region waits or is walked
task wait_walk_done(longint timeout = 400000);
  logic [31:0] status;
  longint limit;
  limit = vif.cycle + timeout;
  apb_read(REG_STATUS, status);
  while (status[STATUS_WALK_BUSY]) begin
    if (vif.cycle > limit) begin
      fail($sformatf("STATUS.WALK_BUSY still set after %0d cycles", timeout));
      return;
    end
    apb_read(REG_STATUS, status);
  end
endtask

task walk_busy(output bit busy);
  logic [31:0] status;
  apb_read(REG_STATUS, status);
  busy = status[STATUS_WALK_BUSY];
endtask

// Clears regions of a partition, and the model walks them
task remove_regions(int part, logic [15:0] bits, ref_pred p);
  apb_write(REG_PART_REGIONS + 16'(16 * part), {16'd0, model.part_regions[part] & ~bits});
  model.part_regions[part] &= ~bits;
  for (int r = 0; r < 16; r++) if (bits[r]) model.walk_region(r, p);
  model.hitmiss_known = 0;
endtask

// A refused write leaves every bitmap as the model holds it
task refuse_regions(int part, logic [15:0] bitmap);
  apb_write(REG_PART_REGIONS + 16'(16 * part), {16'd0, bitmap}, 1);
  for (int q = 0; q < PARTITIONS; q++)
    apb_expect(REG_PART_REGIONS + 16'(16 * q), {16'd0, model.part_regions[q]});
endtask

// Memory traffic of a walk against the model, once the walker is idle
task finish_walk(ref_pred p);
  ref_req probe;
  wait_walk_done();
  wait_axi(p, 100000);
  probe = mk(REF_CLEAN_INV, '0, '0);
  compare_axi(probe, p);
endtask

function int region_of(int entry);
  return entry >> REF_OFFSET_W;
endfunction

// Lines the model holds in one region
function void region_lines(int region, output ref_addr_t addrs[$], output ref_dom_t doms[$],
                           output int dirty);
  int e;
  addrs.delete();
  doms.delete();
  dirty = 0;
  for (int k = 0; k < (1 << REF_OFFSET_W); k++) begin
    e = region * (1 << REF_OFFSET_W) + k;
    if (!model.ent_valid[e]) continue;
    addrs.push_back(entry_addr(e));
    doms.push_back(entry_dom(e));
    if (model.ent_dirty[e]) dirty++;
  end
endfunction

// Region of the bitmap with the most valid lines
function int fullest_region(logic [15:0] bitmap);
  ref_addr_t addrs[$];
  ref_dom_t doms[$];
  int dirty;
  int best;
  int most;
  best = -1;
  most = -1;
  for (int r = 0; r < 16; r++) begin
    if (!bitmap[r]) continue;
    region_lines(r, addrs, doms, dirty);
    if (addrs.size() + dirty > most) begin
      most = addrs.size() + dirty;
      best = r;
    end
  end
  return best;
endfunction

// -----------------------------------------------------------------------------
// Serialized requests with their install entry
// -----------------------------------------------------------------------------

// The install command of a serialized miss must name the entry the model drew
task serial_entry(ref_req r);
  int prior;
  prior = dbl_stats_pkg::install_log.size();
  serial(r);
  if (r.pred.install) begin
    if (dbl_stats_pkg::install_log.size() != prior + 1)
      fail($sformatf("%0d install commands for one install: %s",
                     dbl_stats_pkg::install_log.size() - prior, r.show()));
    else if (dbl_stats_pkg::install_log[prior].fptr != r.pred.entry)
      fail($sformatf("install into entry %0d, model draws %0d with bitmap %04h: %s",
                     dbl_stats_pkg::install_log[prior].fptr, r.pred.entry,
                     model.part_regions[model.domain_part[r.dom]], r.show()));
  end else if (dbl_stats_pkg::install_log.size() != prior) begin
    fail($sformatf("install command for a request the model does not install: %s", r.show()));
  end
endtask

task fill_lines(ref_dom_t dom, int count);
  ref_req r;
  for (int i = 0; i < count; i++) begin
    case ($urandom_range(3))
      0: r = mk(REF_READ, fresh_addr(dom), dom);
      1: r = mk(REF_WRITE, fresh_addr(dom), dom, rand_line(), rand_partial_be());
      2: r = mk(REF_STASH, fresh_addr(dom), dom, rand_line());
      default: r = mk(REF_WRITE, fresh_addr(dom), dom, rand_line());
    endcase
    serial_entry(r);
  end
endtask

// Dirty lines written into one region until it holds the wanted number
task fill_region_dirty(ref_dom_t dom, int region, int wanted);
  ref_addr_t addrs[$];
  ref_dom_t doms[$];
  int dirty;
  for (int n = 0; n < 100 * wanted + 400; n++) begin
    region_lines(region, addrs, doms, dirty);
    if (dirty >= wanted) return;
    serial_entry(mk(REF_WRITE, fresh_addr(dom), dom, rand_line()));
  end
  fail($sformatf("region %0d never held %0d dirty lines", region, wanted));
  finish_test();
endtask

// Reads of walked lines go to memory; lines whose sets are full are skipped
// because a conflict there is not part of this test
task reread_walked(ref_addr_t addrs[$], ref_dom_t doms[$]);
  ref_req r;
  int done;
  done = 0;
  foreach (addrs[i]) begin
    if (sets_full(model, doms[i], addrs[i])) continue;
    r = mk(REF_READ, addrs[i], doms[i]);
    serial_entry(r);
    if (r.pred.hit) fail($sformatf("model still holds walked line %011h", addrs[i]));
    done++;
  end
  if (addrs.size() > 0 && done == 0) fail("stimulus: no walked line could be read again");
endtask

// -----------------------------------------------------------------------------
// Walker, serialized
// -----------------------------------------------------------------------------

task test_walk_serial();
  ref_pred p;
  ref_addr_t addrs[$];
  ref_addr_t more[$];
  ref_dom_t doms[$];
  ref_dom_t more_doms[$];
  ref_req r;
  bit busy;
  int dirty;
  int fill;
  int first;
  int second;
  int third;
  int fourth;
  bring_up();
  dbl_stats_pkg::clear_logs();
  dbl_stats_pkg::logging = 1;
  set_memory(40);
  set_regions(0, 16'h003F);
  set_regions(1, 16'h0F00);
  set_domain_part(2, 1);
  fill = (ENTRIES < 64) ? 8 : 420;
  for (int i = 0; i < fill; i++) fill_lines((i % 2) ? 8'd5 : 8'd1, 1);
  fill_lines(8'd2, fill / 3);
  check_counters();

  // One region removed: draws stop there, lines cleaned and invalidated
  first = fullest_region(model.part_regions[0]);
  fill_region_dirty(8'd1, first, 1);
  region_lines(first, addrs, doms, dirty);
  $display("walk of region %0d: %0d lines, %0d dirty", first, addrs.size(), dirty);
  mem.wr_latency = 200;
  mem.clear_logs();
  p = new();
  remove_regions(0, 16'h1 << first, p);
  walk_busy(busy);
  if (!busy) fail("STATUS.WALK_BUSY clear right after a region was removed");
  if (dirty == 0) fail("stimulus: the walked region holds no dirty line");

  // Adds of the walked region or of an owned one are refused
  refuse_regions(1, model.part_regions[1] | (16'h1 << first));
  refuse_regions(0, model.part_regions[0] | (16'h1 << first));
  refuse_regions(1, model.part_regions[1] | (model.part_regions[0] & (~model.part_regions[0] + 16'd1)));
  finish_walk(p);
  walk_busy(busy);
  if (busy) fail("STATUS.WALK_BUSY still set after the walk");
  mem.wr_latency = 40;
  reread_walked(addrs, doms);
  fill_lines(8'd1, fill / 4);
  compare_memory();
  check_counters();

  // Two regions removed back to back, the second waiting for the first
  second = fullest_region(model.part_regions[0]);
  region_lines(second, addrs, doms, dirty);
  third = fullest_region(model.part_regions[0] & ~(16'h1 << second));
  region_lines(third, more, more_doms, dirty);
  mem.wr_latency = 200;
  mem.clear_logs();
  p = new();
  remove_regions(0, 16'h1 << second, p);
  remove_regions(0, 16'h1 << third, p);
  walk_busy(busy);
  if (!busy) fail("STATUS.WALK_BUSY clear after two regions were removed");
  refuse_regions(1, model.part_regions[1] | (16'h1 << third));
  refuse_regions(1, model.part_regions[1] | (16'h1 << second));
  finish_walk(p);
  mem.wr_latency = 40;
  reread_walked(addrs, doms);
  reread_walked(more, more_doms);

  // Two regions cleared by one write
  fill_lines(8'd5, fill / 4);
  fourth = fullest_region(model.part_regions[0]);
  third = fullest_region(model.part_regions[0] & ~(16'h1 << fourth));
  region_lines(fourth, addrs, doms, dirty);
  region_lines(third, more, more_doms, dirty);
  mem.wr_latency = 200;
  mem.clear_logs();
  p = new();
  remove_regions(0, (16'h1 << fourth) | (16'h1 << third), p);
  walk_busy(busy);
  if (!busy) fail("STATUS.WALK_BUSY clear after two regions were removed in one write");
  finish_walk(p);
  mem.wr_latency = 40;
  reread_walked(addrs, doms);
  reread_walked(more, more_doms);
  fill_lines(8'd1, fill / 4);
  compare_memory();
  check_counters();

  // A walked region is free and may go to another partition
  set_regions(1, model.part_regions[1] | (16'h1 << first));
  apb_expect(REG_PART_REGIONS + 16'd16, {16'd0, model.part_regions[1]});
  fill_lines(8'd2, fill / 4);

  // Every region of partition 1 removed: its requests are served uncached
  region_lines(first, addrs, doms, dirty);
  mem.clear_logs();
  p = new();
  remove_regions(1, model.part_regions[1], p);
  finish_walk(p);
  for (int i = 0; i < 2; i++) begin
    r = mk(REF_READ, fresh_addr(8'd2), 8'd2);
    serial_entry(r);
    if (!r.pred.uncached) fail("model installs for a partition without regions");
    serial_entry(mk(REF_READ, r.addr, 8'd2));
    serial_entry(mk(REF_WRITE, r.addr, 8'd2, rand_line(), rand_partial_be()));
    serial_entry(mk(REF_STASH, r.addr, 8'd2, rand_line(), rand_partial_be()));
    serial_entry(mk(REF_WRITE, r.addr, 8'd2, rand_line()));
    serial_entry(mk(REF_READ, r.addr, 8'd2));
    serial_entry(mk(REF_CLEAN_INV, r.addr, 8'd2));
  end
  foreach (addrs[i]) if (doms[i] == 8'd2) serial_entry(mk(REF_READ, addrs[i], doms[i]));
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Walker and reset (R5)
// -----------------------------------------------------------------------------

// Cycles from reset release to the end of a walk of empty regions
function longint empty_walk_bound();
  return longint'((SETS > 256) ? SETS : 256) + 8 + 20 * ENTRIES + 2000;
endfunction

task expect_no_memory_traffic(string when);
  foreach (mem.aw_log[i]) fail($sformatf("memory write of %011h %s", mem.aw_log[i], when));
  foreach (mem.ar_log[i]) fail($sformatf("memory read of %011h %s", mem.ar_log[i], when));
endtask

task keys_after_reset();
  load_keys();
  wait_port_ready();
  apb_expect(REG_STATUS, 32'h3, 32'h3);
endtask

task test_walk_reset();
  ref_pred p;
  ref_addr_t addrs[$];
  ref_dom_t doms[$];
  int dirty;
  int region;
  int wanted;
  bit busy;

  // Removed in the first cycle after the power-up reset, RAMs random
  assert_reset(8);
  mem.clear_logs();
  apb_write(REG_PART_REGIONS, 32'h0000_FFFE);
  model.part_regions[0] = 16'hFFFE;
  apb_expect(REG_STATUS, 32'h10, 32'h11);
  apb_write(REG_PART_REGIONS + 16'd16, 32'h0000_0001, 1);
  apb_expect(REG_PART_REGIONS + 16'd16, 32'h0);
  keys_after_reset();
  wait_walk_done(empty_walk_bound());
  repeat (32) @(posedge vif.clk);
  expect_no_memory_traffic("after a walk of cleared RAM");
  dbl_stats_pkg::clear_logs();
  dbl_stats_pkg::logging = 1;
  set_memory(40);
  fill_lines(8'd1, 12);

  // Dirty lines in a region, reset, and the region removed in the first cycle
  region = $urandom_range(15, 1);
  wanted = (ENTRIES < 64) ? 1 : 8;
  mem.clear_logs();
  p = new();
  remove_regions(0, model.part_regions[0] & ~(16'h1 << region), p);
  finish_walk(p);
  fill_region_dirty(8'd1, region, wanted);
  region_lines(region, addrs, doms, dirty);
  assert_reset(3);
  sync_model_memory();
  mem.clear_logs();
  apb_write(REG_PART_REGIONS, {16'd0, 16'hFFFF & ~(16'h1 << region)});
  model.part_regions[0] = 16'hFFFF & ~(16'h1 << region);
  apb_expect(REG_STATUS, 32'h10, 32'h11);
  keys_after_reset();
  wait_walk_done(empty_walk_bound());
  repeat (32) @(posedge vif.clk);
  expect_no_memory_traffic("after a walk of lines lost in reset");
  foreach (addrs[i]) serial_entry(mk(REF_READ, addrs[i], doms[i]));

  // Reset in the middle of a walk, APB read in the first cycle after it
  set_regions(0, 16'h1 << region);
  fill_region_dirty(8'd1, region, (ENTRIES < 64) ? wanted : 2 * wanted);
  region_lines(region, addrs, doms, dirty);
  mem.wr_latency = 400;
  mem.clear_logs();
  p = new();
  remove_regions(0, 16'h1 << region, p);
  walk_busy(busy);
  if (!busy) fail("STATUS.WALK_BUSY clear right after a region was removed");
  repeat (100) @(posedge vif.clk);
  walk_busy(busy);
  if (!busy) fail("stimulus: walk ended before the reset");
  assert_reset(3);
  apb_expect(REG_STATUS, 32'h0, 32'h1F);
  apb_expect(REG_PART_REGIONS, 32'h0000_FFFF);
  sync_model_memory();
  mem.clear_logs();
  mem.wr_latency = 40;
  keys_after_reset();
  repeat (200) @(posedge vif.clk);
  walk_busy(busy);
  if (busy) fail("STATUS.WALK_BUSY set after a reset with no region removed");
  expect_no_memory_traffic("after a reset in the middle of a walk");
  dbl_stats_pkg::clear_logs();
  foreach (addrs[i]) serial_entry(mk(REF_READ, addrs[i], doms[i]));
  fill_lines(8'd3, 12);
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Region reassigned while its partition installs into it
// -----------------------------------------------------------------------------

task install_clock();
  forever begin
    @(posedge vif.clk);
    while (install_cycle.size() < dbl_stats_pkg::install_log.size())
      install_cycle.push_back(vif.cycle);
  end
endtask

task start_install_clock();
  dbl_stats_pkg::clear_logs();
  install_cycle.delete();
  dbl_stats_pkg::logging = 1;
  if (install_clock_on) return;
  install_clock_on = 1;
  fork
    install_clock();
  join_none
endtask

task test_region_reassign();
  ref_addr_t pool[$];
  int event_part[$];
  int event_region[$];
  longint event_start[$];
  longint event_end[$];
  logic [15:0] initial_map[2];
  int from;
  int to;
  int region;
  int count;
  int part;
  int owned;
  longint installed;
  logic [15:0] candidates;
  bring_up();
  set_regions(0, 16'h0003);
  set_regions(1, 16'h000C);
  set_domain_part(2, 1);
  initial_map[0] = 16'h0003;
  initial_map[1] = 16'h000C;
  for (int r = 0; r < 16; r++) begin
    if (initial_map[0][r] || initial_map[1][r]) begin
      event_part.push_back(initial_map[0][r] ? 0 : 1);
      event_region.push_back(r);
      event_start.push_back(0);
      event_end.push_back(-1);
    end
  end
  start_install_clock();
  serial_mode = 0;
  randomize_memory();
  rsp_ready_pct = $urandom_range(100, 60);
  if (!$value$plusargs("COUNT=%d", count)) count = 6000;
  build_pool(pool, (ENTRIES < 64) ? 24 : 3 * ENTRIES / 8);
  traffic_stop = 0;
  fork
    random_traffic(pool, count, 3);
  join_none

  // Regions move between partitions 0 and 1 while both install
  for (int k = 0; k < 6 && !traffic_stop; k++) begin
    repeat ($urandom_range(1500, 400)) @(posedge vif.clk);
    from = (k % 2 == 0) ? 0 : 1;
    to = 1 - from;
    candidates = model.part_regions[from];
    if ($countones(candidates) < 2) begin
      from = to;
      to = 1 - from;
      candidates = model.part_regions[from];
    end
    region = -1;
    for (int r = 0; r < 16; r++) if (candidates[r] && (region < 0 || $urandom_range(1))) region = r;
    apb_write(REG_PART_REGIONS + 16'(16 * from), {16'd0, candidates & ~(16'h1 << region)});
    model.part_regions[from] = candidates & ~(16'h1 << region);
    foreach (event_region[i])
      if (event_region[i] == region && event_end[i] < 0) event_end[i] = vif.cycle;
    wait_walk_done();
    apb_write(REG_PART_REGIONS + 16'(16 * to), {16'd0, model.part_regions[to] | (16'h1 << region)});
    model.part_regions[to] |= 16'h1 << region;
    event_part.push_back(to);
    event_region.push_back(region);
    event_start.push_back(vif.cycle);
    event_end.push_back(-1);
    $display("region %0d moved from partition %0d to %0d at cycle %0d", region, from, to,
             vif.cycle);
  end
  traffic_stop = 1;
  wait_idle(400000);

  // Every install lies in a region its partition owned shortly prior
  foreach (dbl_stats_pkg::install_log[i]) begin
    if (i >= install_cycle.size()) break;
    part = model.domain_part[dbl_stats_pkg::install_log[i].dom];
    region = region_of(dbl_stats_pkg::install_log[i].fptr);
    installed = install_cycle[i];
    owned = 0;
    foreach (event_region[j])
      if (event_region[j] == region && event_part[j] == part && event_start[j] <= installed &&
          (event_end[j] < 0 || installed <= event_end[j] + DRAW_TO_INSTALL_SLACK))
        owned = 1;
    if (!owned)
      fail($sformatf("install in cycle %0d of partition %0d into entry %0d, region %0d not its own",
                     installed, part, dbl_stats_pkg::install_log[i].fptr, region));
  end
  $display("%0d installs checked against region ownership", dbl_stats_pkg::install_log.size());
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Stash into the named domain's partition
// -----------------------------------------------------------------------------

task test_stash_partition();
  ref_addr_t keep[$];
  ref_dom_t keep_dom[$];
  line_t keep_data[$];
  ref_addr_t held[$];
  bit shared[$];
  ref_addr_t a;
  ref_req r;
  ref_req reads[$];
  line_be_t be;
  int count;
  int e;
  bring_up();
  dbl_stats_pkg::clear_logs();
  dbl_stats_pkg::logging = 1;
  set_memory(40);
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
  set_domain_part(2, 1);
  set_domain_part(6, 1);

  // Lines of partition 1, dirty and clean
  count = (ENTRIES < 64) ? 6 : 96;
  for (int i = 0; i < count; i++) fill_lines((i % 2) ? 8'd2 : 8'd6, 1);

  // Stashes of partition 0 domains, every victim predicted
  count = (ENTRIES < 64) ? 24 : 240;
  for (int i = 0; i < count; i++) begin
    be = ($urandom_range(1)) ? '1 : rand_partial_be();
    case ($urandom_range(4))
      0: r = mk(REF_STASH, fresh_addr(8'd1), 8'd1, rand_line(), be);
      1: r = mk(REF_STASH, fresh_addr(8'd4), 8'd4, rand_line(), be);
      2: begin
        if (held.size() == 0) held.push_back(fresh_addr(8'd1));
        r = mk(REF_STASH, held[$urandom_range(held.size() - 1)], 8'd1, rand_line(), be);
      end
      default: begin
        // A partition 1 line stashed by a partition 0 domain is a copy of its own
        e = -1;
        for (int k = 0; k < 64 && e < 0; k++) begin
          e = (8 + $urandom_range(7)) * (1 << REF_OFFSET_W) + $urandom_range((1 << REF_OFFSET_W) - 1);
          if (!model.ent_valid[e] || sets_full(model, 8'd1, entry_addr(e)) ||
              model.holds(8'd1, entry_addr(e)))
            e = -1;
        end
        a = (e < 0) ? fresh_addr(8'd1) : entry_addr(e);
        r = mk(REF_STASH, a, 8'd1, rand_line(), be);
      end
    endcase
    if (sets_full(model, r.dom, r.addr) && !model.holds(r.dom, r.addr)) continue;
    serial_entry(r);
    if (r.pred.install) begin
      if (!model.part_regions[0][region_of(r.pred.entry)])
        fail($sformatf("model installs a partition 0 stash in region %0d", region_of(r.pred.entry)));
      if (r.dom == 8'd1) held.push_back(r.addr);
    end
  end
  for (int k = 0; k < ENTRIES; k++) begin
    if (!model.ent_valid[k] || model.part_regions[0][region_of(k)]) continue;
    keep.push_back(entry_addr(k));
    keep_dom.push_back(entry_dom(k));
    keep_data.push_back(model.ent_data[k]);
    shared.push_back(model.holds(8'd1, entry_addr(k)) || model.holds(8'd4, entry_addr(k)));
  end
  foreach (keep[i]) begin
    r = mk(REF_READ, keep[i], keep_dom[i]);
    serial_entry(r);
    if (!r.pred.hit) fail($sformatf("model lost partition 1 line %011h", keep[i]));
  end
  check_counters();

  // Stash flood of partition 0, then every partition 1 line still hits
  serial_mode = 0;
  mem.clear_logs();
  count = (ENTRIES < 64) ? 64 : ENTRIES * 2;
  for (int i = 0; i < count; i++) begin
    send(mk(REF_STASH, rand_addr(), (i % 2) ? 8'd1 : 8'd4, rand_line(),
            ($urandom_range(1)) ? '1 : rand_partial_be()));
    while (drv_q.size() > 16) @(posedge vif.clk);
  end
  wait_idle(800000);
  // A partition 0 copy of the same address may be written back, so those are left out
  foreach (mem.aw_log[i])
    foreach (keep[j])
      if (mem.aw_log[i] == keep[j] && !shared[j]) fail($sformatf("partition 1 line %011h written back by the flood", keep[j]));
  serial_mode = 1;
  mem.clear_logs();
  foreach (keep[i]) begin
    r = mk(REF_READ, keep[i], keep_dom[i]);
    r.exp_check = CHECK_EXACT;
    r.exp_data = keep_data[i];
    reads.push_back(r);
    send(r);
  end
  wait_idle(40000);
  foreach (mem.ar_log[i]) fail($sformatf("memory read of %011h after the stash flood", mem.ar_log[i]));
  $display("%0d partition 1 lines hit after %0d stashes of partition 0", keep.size(), count);
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// R6: minimum raised while another partition holds every tracker
// -----------------------------------------------------------------------------

// Miss entries held, counted as admission counts them
task tracker_sum_watch();
  longint sum;
  trk_held_max = 0;
  trk_over = 0;
  foreach (trk_held[p]) trk_held[p] = 0;
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n) continue;
    if (vif.adm_fire && !vif.adm_replay) trk_held[vif.adm_part]++;
    if (vif.credit_valid) trk_held[vif.credit_part]--;
    if (vif.trk_free_valid) trk_held[vif.trk_free_part]--;
    sum = 0;
    foreach (trk_held[p]) sum += trk_held[p];
    if (sum > trk_held_max) trk_held_max = sum;
    if (sum > SPEC_MISS_ENTRIES) begin
      if (trk_over == 0)
        fail($sformatf("%0d miss entries held, %0d in the slice", sum, SPEC_MISS_ENTRIES));
      trk_over++;
    end
  end
endtask

function int open_of(ref_dom_t dom);
  int c;
  c = 0;
  foreach (inflight[i]) if (inflight[i].dom == dom) c++;
  return c;
endfunction

task test_r6_min_raise();
  ref_req sent[$];
  ref_req r;
  longint limit;
  longint longest;
  int raise;
  bring_up();
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
  set_domain_part(2, 1);
  serial_mode = 0;
  set_memory(400);
  start_trk_port_watch();
  fork
    tracker_sum_watch();
  join_none

  for (int round = 0; round < 3; round++) begin
    // Partition 1 takes every tracker
    traffic_stop = 0;
    fork
      while (!traffic_stop) begin
        if (open_of(8'd2) < TRACKERS + 8) send(mk(REF_READ, rand_addr(), 8'd2));
        else @(posedge vif.clk);
      end
    join_none
    limit = vif.cycle + 20000;
    while (trk_port_count[1] < TRACKERS && vif.cycle < limit) @(posedge vif.clk);
    if (trk_port_count[1] < TRACKERS) fail("stimulus: partition 1 never held every tracker");

    // Minimum of partition 0 raised, then its misses
    raise = (TRACKERS - 1 < 4) ? TRACKERS - 1 : 4;
    if (round == 2) raise = TRACKERS - 1;
    part_min(0, raise);
    sent.delete();
    for (int i = 0; i < 2 * raise; i++) begin
      r = (i % 3 == 2) ? mk(REF_WRITE, rand_addr(), 8'd1, rand_line(), partial_be()) :
                         mk(REF_READ, rand_addr(), 8'd1);
      sent.push_back(r);
      send(r);
    end
    limit = vif.cycle + 40 * mem.rd_latency;
    foreach (sent[i]) while (!sent[i].done && vif.cycle < limit) @(posedge vif.clk);
    traffic_stop = 1;
    wait_idle(400000);
    longest = 0;
    foreach (sent[i])
      if (sent[i].done_cycle - sent[i].accept_cycle > longest)
        longest = sent[i].done_cycle - sent[i].accept_cycle;
    $display("METRIC r6_partition0_longest_%0d %0d", raise, longest);
    part_min(0, 0);
  end
  $display("METRIC r6_entries_held_max %0d", trk_held_max);
  trk_port_report();
  if (trk_port_peak[1] < TRACKERS) fail("stimulus: every tracker never held");
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Domain moved between partitions with requests queued
// -----------------------------------------------------------------------------

// A maximum of one tracker still lets a partition hold
// 1 + MISS_ENTRIES - TRACKERS miss entries. The queued requests must all be
// accepted before the domain moves, so they fit in the pool beside the reads
// (4 at the formal size).
localparam int MOVE_BLOCKERS  = 1 + SPEC_MISS_ENTRIES - TRACKERS;
localparam int MOVE_POOL_ROOM = POOL_SLOTS - WALK_SLOTS - MOVE_BLOCKERS;
localparam int MOVE_QUEUED    = (MOVE_POOL_ROOM < 10) ? MOVE_POOL_ROOM : 10;

function ref_req move_request(ref_addr_t addrs[$]);
  ref_addr_t a;
  a = addrs[$urandom_range(addrs.size() - 1)];
  case ($urandom_range(5))
    0, 1: return mk(REF_READ, a, 8'd1);
    2: return mk(REF_WRITE, a, 8'd1, rand_line(), partial_be());
    3: return mk(REF_WRITE, a, 8'd1, rand_line());
    4: return mk(REF_STASH, a, 8'd1, rand_line(), rand_be());
    default: return mk(REF_CLEAN_INV, a, 8'd1);
  endcase
endfunction

task test_domain_move();
  ref_addr_t lines[$];
  ref_addr_t addrs[$];
  ref_req r;
  ref_req prior[$];
  int queued;
  int to;
  bring_up();
  dbl_stats_pkg::clear_logs();
  dbl_stats_pkg::logging = 1;
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
  set_domain_part(2, 1);
  set_memory(40);

  // Lines stay where they are and hit after their domain moves
  for (int i = 0; i < 8; i++) begin
    r = mk(REF_WRITE, fresh_addr(8'd5), 8'd5, rand_line(), (i % 2) ? '1 : rand_partial_be());
    serial_entry(r);
    lines.push_back(r.addr);
  end
  set_domain_part(5, 1);
  foreach (lines[i]) begin
    if (!model.holds(8'd5, lines[i])) continue;
    r = mk(REF_READ, lines[i], 8'd5);
    serial_entry(r);
    if (!r.pred.hit) fail("model misses a line of a moved domain");
  end
  for (int i = 0; i < 8; i++) begin
    r = mk(REF_WRITE, fresh_addr(8'd5), 8'd5, rand_line());
    serial_entry(r);
    if (r.pred.install && !model.part_regions[1][region_of(r.pred.entry)])
      fail("model installs a moved domain outside its new partition");
  end
  check_counters();

  // Requests of domain 1 held in their queue by a maximum of one tracker
  serial_mode = 0;
  part_max(0, 1);
  part_max(1, 1);
  for (int round = 0; round < 10; round++) begin
    set_memory((round % 2) ? 150 : 80);
    // Domain 2 may reach a line before domain 1 does, so domain 1 is made
    // the owner whose writes the data checks follow
    addrs.delete();
    for (int i = 0; i < 3; i++) begin
      addrs.push_back(rand_addr());
      owner[addrs[i]] = 8'd1;
    end

    // Reads of other lines take every miss entry the partition may hold and
    // wait for its one tracker, and the requests behind them stay queued
    // until the domain moves
    for (int i = 0; i < MOVE_BLOCKERS; i++) begin
      send(mk(REF_READ, rand_addr(), 8'd1));
    end
    prior.delete();
    for (int i = 0; i < MOVE_QUEUED; i++) begin
      r = move_request(addrs);
      prior.push_back(r);
      send(r);
    end
    wait_accepted(prior[$]);
    queued = 0;
    foreach (prior[i]) if (!adm_cycle.exists(prior[i].seq)) queued++;
    if (queued < 2) fail($sformatf("stimulus: %0d requests queued when the domain moved", queued));
    to = 1 - int'(model.domain_part[1]);
    set_domain_part(1, to);
    for (int i = 0; i < 10; i++) begin
      send(move_request(addrs));
      if (i % 3 == 0) send(mk(REF_READ, addrs[$urandom_range(addrs.size() - 1)], 8'd2));
      if (round % 3 == 0) repeat ($urandom_range(3)) @(posedge vif.clk);
    end
    wait_idle(80000);
  end
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Weighted shares and hit latency of saturating partitions
// -----------------------------------------------------------------------------

function ref_dom_t share_dom(int part);
  return 8'(part + 1);
endfunction

task share_setup(logic [15:0] bitmaps[4]);
  for (int p = 0; p < 4; p++) set_regions(p, bitmaps[p]);
  for (int p = 0; p < 4; p++) part_weight(p, SHARE_WEIGHT[p]);
  for (int p = 0; p < 4; p++) set_domain_part(share_dom(p), p);
endtask

// New line, within the hot sets when they are set
function ref_addr_t share_miss_addr(ref_dom_t dom);
  if (share_hot0.size() == 0) return rand_addr();
  return addr_in_sets(dom, share_hot0[$urandom_range(share_hot0.size() - 1)], share_hot1);
endfunction

// Closed-loop source: a new request as soon as one of its own is answered
task share_source(int part, int depth, bit miss);
  ref_req r;
  while (!share_stop) begin
    for (int i = share_open[part].size() - 1; i >= 0; i--)
      if (share_open[part][i].done) share_open[part].delete(i);
    if (share_open[part].size() < depth) begin
      if (miss) r = mk(REF_READ, share_miss_addr(share_dom(part)), share_dom(part));
      else r = mk(REF_READ, share_lines[part][$urandom_range(share_lines[part].size() - 1)],
                  share_dom(part));
      share_open[part].push_back(r);
      share_sent[part].push_back(r);
      send(r);
    end else begin
      @(posedge vif.clk);
    end
  end
endtask

// Cycles of the window in which each partition had a request waiting for admission
task share_watch();
  bit waiting[4];
  int part;
  forever begin
    @(posedge vif.clk);
    if (!share_window) continue;
    share_cycles++;
    foreach (waiting[p]) waiting[p] = 0;
    foreach (inflight[i]) begin
      if (inflight[i].seq == 0 || adm_cycle.exists(inflight[i].seq)) continue;
      part = model.domain_part[inflight[i].dom];
      if (part < 4) waiting[part] = 1;
    end
    foreach (waiting[p]) if (waiting[p]) share_busy[p]++;
  end
endtask

task share_run(bit active[4], bit miss[4], int depth[4], int cycles, output real share[4],
               output longint p99[4], output real busy[4]);
  longint start;
  longint stop;
  longint answered[4];
  longint total;
  longint latencies[$];
  if (!share_watch_on) begin
    share_watch_on = 1;
    fork
      share_watch();
    join_none
  end
  share_stop = 0;
  share_cycles = 0;
  for (int p = 0; p < 4; p++) begin
    share_open[p].delete();
    share_sent[p].delete();
    share_busy[p] = 0;
  end
  for (int p = 0; p < 4; p++) begin
    if (active[p]) begin
      fork
        automatic int part = p;
        share_source(part, depth[part], miss[part]);
      join_none
    end
  end
  repeat (SHARE_WARMUP) @(posedge vif.clk);
  start = vif.cycle;
  share_window = 1;
  repeat (cycles) @(posedge vif.clk);
  share_window = 0;
  stop = vif.cycle;
  share_stop = 1;
  wait_idle(400000);

  // Responses answered and requests granted inside the window
  total = 0;
  for (int p = 0; p < 4; p++) begin
    answered[p] = 0;
    latencies.delete();
    foreach (share_sent[p][i]) begin
      if (share_sent[p][i].done_cycle >= start && share_sent[p][i].done_cycle < stop) answered[p]++;
      if (adm_cycle.exists(share_sent[p][i].seq) && adm_cycle[share_sent[p][i].seq] >= start &&
          adm_cycle[share_sent[p][i].seq] < stop && hit_latency(share_sent[p][i]) >= 0)
        latencies.push_back(hit_latency(share_sent[p][i]));
    end
    p99[p] = percentile(latencies, 99);
    busy[p] = (share_cycles == 0) ? 0.0 : 100.0 * real'(share_busy[p]) / real'(share_cycles);
    total += answered[p];
  end
  for (int p = 0; p < 4; p++) share[p] = (total == 0) ? 0.0 : real'(answered[p]) / real'(total);
endtask

// Every partition alone, its queue kept non-empty, for the latency it has alone
task share_alone(bit hitters[4], int cycles, output longint alone[4]);
  bit active[4];
  bit miss[4];
  int depth[4];
  real share[4];
  longint p99[4];
  real busy[4];
  for (int p = 0; p < 4; p++) begin
    alone[p] = -1;
    if (!hitters[p]) continue;
    foreach (active[q]) begin
      active[q] = (q == p);
      miss[q] = 0;
      depth[q] = RSP_ROOM / 2 + 2 * SHARE_QUEUED;
    end
    share_run(active, miss, depth, cycles, share, p99, busy);
    alone[p] = p99[p];
    $display("partition %0d alone: p99 %0d cycles from admission grant, queue busy %0.1f%%", p,
             p99[p], busy[p]);
    if (busy[p] < SHARE_BUSY_MIN_PCT)
      fail($sformatf("stimulus: partition %0d alone had a request queued in %0.1f%% of the window",
                     p, busy[p]));
  end
endtask

task share_warm(bit hitters[4]);
  set_memory(40);
  for (int p = 0; p < 4; p++) if (hitters[p]) warm_lines(share_dom(p), 40 + p, SHARE_LINES, share_lines[p]);
  set_memory(60);
endtask

task test_partition_shares();
  logic [15:0] bitmaps[4];
  bit hitters[4];
  bit miss[4];
  int depth[4];
  int cycles;
  longint alone[4];
  longint p99[4];
  real share[4];
  real busy[4];
  real target;
  bitmaps = '{16'h000F, 16'h00F0, 16'h0F00, 16'hF000};
  bring_up();
  share_setup(bitmaps);
  if (!$value$plusargs("COUNT=%d", cycles)) cycles = 20000;
  hitters = '{1, 1, 1, 1};
  share_warm(hitters);
  serial_mode = 0;
  share_alone(hitters, cycles / 4, alone);

  // All four together, each source sized to its part of the response room
  foreach (depth[p]) begin
    miss[p] = 0;
    depth[p] = SHARE_ROOM / 2 * SHARE_WEIGHT[p] / 8 + SHARE_QUEUED;
  end
  share_run(hitters, miss, depth, cycles, share, p99, busy);
  for (int p = 0; p < 4; p++) begin
    target = real'(SHARE_WEIGHT[p]) / 8.0;
    $display("partition %0d weight %0d: share %0.4f, target %0.4f, p99 %0d alone %0d, queue busy %0.1f%%",
             p, SHARE_WEIGHT[p], share[p], target, p99[p], alone[p], busy[p]);
    $display("METRIC share_p%0d %0.4f", p, share[p]);
    $display("METRIC share_p%0d_p99_alone %0d", p, alone[p]);
    $display("METRIC share_p%0d_p99_loaded %0d", p, p99[p]);
    if (busy[p] < SHARE_BUSY_MIN_PCT)
      fail($sformatf("stimulus: partition %0d had a request queued in %0.1f%% of the window", p,
                     busy[p]));
    if (share[p] < target * (100 - SHARE_TOLERANCE_PCT) / 100.0 ||
        share[p] > target * (100 + SHARE_TOLERANCE_PCT) / 100.0)
      fail($sformatf("partition %0d share %0.4f of response beats, weight share %0.4f", p,
                     share[p], target));
    if (alone[p] < 0 || p99[p] < 0) fail($sformatf("partition %0d: no latencies measured", p));
    else if (p99[p] > alone[p] + ISOLATION_SLACK)
      fail($sformatf("partition %0d p99 hit latency %0d cycles beside the others, %0d alone", p,
                     p99[p], alone[p]));
  end
endtask

// R11: the same run with one partition missing at 9 usable ways, relocation on
task test_r11_reloc_isolation();
  logic [15:0] bitmaps[4];
  bit hitters[4];
  bit active[4];
  bit miss[4];
  int depth[4];
  int cycles;
  int fill;
  longint alone[4];
  longint base[4];
  longint still[4];
  longint p99[4];
  real share[4];
  real busy[4];
  logic [31:0] conflicts[2];
  logic [31:0] attempts[2];
  logic [31:0] moved[2];
  logic [31:0] misses[2];
  bitmaps = '{16'h0001, 16'h0002, 16'h0004, 16'hFFF8};
  bring_up();
  share_setup(bitmaps);
  apb_write(REG_MODE, 32'h0000_0039);
  model.usable_ways = 9;
  if (!$value$plusargs("COUNT=%d", cycles)) cycles = 20000;
  hitters = '{1, 1, 1, 0};
  share_warm(hitters);
  serial_mode = 0;

  // The missing partition's regions filled first
  fill = 3 * 13 * (ENTRIES / 16);
  for (int i = 0; i < fill; i++) begin
    send(mk(REF_READ, rand_addr(), share_dom(3)));
    while (drv_q.size() > 16) @(posedge vif.clk);
  end
  wait_idle(800000);
  share_alone(hitters, cycles / 4, alone);

  // Baseline with the loaded run's sources and partition 3 idle. The three
  // sources then fill the response room, so its queues may run empty.
  foreach (depth[p]) begin
    active[p] = hitters[p];
    miss[p] = 0;
    depth[p] = SHARE_ROOM / 2 * SHARE_WEIGHT[p] / 8 + SHARE_QUEUED;
  end
  share_run(active, miss, depth, cycles, share, base, busy);
  for (int p = 0; p < 3; p++) begin
    $display("partition %0d with partition 3 idle: p99 %0d cycles, share %0.4f, queue busy %0.1f%%",
             p, base[p], share[p], busy[p]);
  end

  // Random misses at this load almost never fill both sets, so the misses
  // index a few sets of each skew, where every miss conflicts and relocation
  // runs out of free ways
  pick_sets(R11_HOT_SETS, share_hot0);
  pick_sets(R11_HOT_SETS, share_hot1);
  foreach (depth[p]) begin
    active[p] = 1;
    miss[p] = !hitters[p];
    depth[p] = hitters[p] ? SHARE_ROOM / 2 * SHARE_WEIGHT[p] / 8 + SHARE_QUEUED : 16;
  end

  // The same misses with relocation off hold the same response room
  apb_write(REG_MODE, 32'h0000_0009);
  model.reloc_attempts = 0;
  share_run(active, miss, depth, cycles, share, still, busy);
  for (int p = 0; p < 4; p++)
    $display("partition %0d with relocation off: p99 %0d cycles, share %0.4f, queue busy %0.1f%%",
             p, still[p], share[p], busy[p]);
  apb_write(REG_MODE, 32'h0000_0039);
  model.reloc_attempts = 3;

  apb_read(REG_CNT_CONFLICTS, conflicts[0]);
  apb_read(R11_CNT_ATTEMPTS, attempts[0]);
  apb_read(R11_CNT_SUCCESS, moved[0]);
  apb_read(REG_CNT_MISSES, misses[0]);
  share_run(active, miss, depth, cycles, share, p99, busy);
  share_hot0.delete();
  share_hot1.delete();
  apb_read(REG_CNT_CONFLICTS, conflicts[1]);
  apb_read(R11_CNT_ATTEMPTS, attempts[1]);
  apb_read(R11_CNT_SUCCESS, moved[1]);
  apb_read(REG_CNT_MISSES, misses[1]);
  $display("METRIC r11_misses %0d", misses[1] - misses[0]);
  $display("METRIC r11_conflicts %0d", conflicts[1] - conflicts[0]);
  $display("METRIC r11_reloc_attempts %0d", attempts[1] - attempts[0]);
  $display("METRIC r11_reloc_success %0d", moved[1] - moved[0]);
  $display("METRIC r11_miss_share %0.4f", share[3]);
  if (conflicts[1] == conflicts[0]) fail("stimulus: no conflict while partition 3 was missing");
  else if (100 * (conflicts[1] - conflicts[0]) < R11_CONFLICT_MIN_PCT * (misses[1] - misses[0]))
    fail($sformatf("stimulus: %0d conflicts in %0d misses, at least %0d%% wanted",
                   conflicts[1] - conflicts[0], misses[1] - misses[0], R11_CONFLICT_MIN_PCT));
  if (attempts[1] == attempts[0]) fail("stimulus: no relocation attempt while partition 3 was missing");
  for (int p = 0; p < 3; p++) begin
    $display("partition %0d: p99 %0d cycles beside the missing partition, %0d without relocation, %0d with it idle, %0d alone, share %0.4f",
             p, p99[p], still[p], base[p], alone[p], share[p]);
    $display("METRIC r11_p%0d_p99_alone %0d", p, alone[p]);
    $display("METRIC r11_p%0d_p99_idle %0d", p, base[p]);
    $display("METRIC r11_p%0d_p99_no_reloc %0d", p, still[p]);
    $display("METRIC r11_p%0d_p99_loaded %0d", p, p99[p]);
    if (alone[p] < 0 || base[p] < 0 || still[p] < 0 || p99[p] < 0) begin
      fail($sformatf("partition %0d: no latencies measured", p));
      continue;
    end
    figure($sformatf("p%0d_p99_vs_alone", p), p99[p], alone[p] + ISOLATION_SLACK,
           p99[p] <= alone[p] + ISOLATION_SLACK,
           $sformatf("p99 hit latency in cycles beside conflicting misses, %0d alone", alone[p]));
    figure($sformatf("p%0d_p99_vs_idle", p), p99[p], base[p] + ISOLATION_SLACK,
           p99[p] <= base[p] + ISOLATION_SLACK,
           $sformatf("p99 hit latency in cycles beside conflicting misses, %0d with partition 3 idle",
                     base[p]));
    figure($sformatf("p%0d_p99_vs_no_reloc", p), p99[p], still[p] + ISOLATION_SLACK,
           p99[p] <= still[p] + ISOLATION_SLACK,
           $sformatf("p99 hit latency in cycles beside relocating misses, %0d with relocation off",
                     still[p]));
  end
endtask

// -----------------------------------------------------------------------------
// S5: region removed under a hot line whose fill is outstanding
// -----------------------------------------------------------------------------

// The hot line's read is held long enough for its waiters to queue up and for
// the removal to land before the read returns
localparam int HOT_READ_LATENCY = 600;
localparam int HOT_DEPTH        = (TRACKERS < 8) ? 2 : 8;
localparam int HOT_OTHER_DEPTH  = (TRACKERS < 8) ? 1 : 2;
localparam int HOT_TAIL         = 200;

// Admission may still grant in the cycles that sample the APB write
localparam int HOT_GRANT_SLACK = 2;

bit        hot_stop;
bit        hot_watch_on;
ref_req    hot_sent [2][$];
longint    hot_adm  [2][$];

// New requests of partitions 0 and 1 at the admission grant
task hot_adm_watch();
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n || !vif.adm_fire || vif.adm_replay) continue;
    if (int'(vif.adm_part) < 2) hot_adm[int'(vif.adm_part)].push_back(vif.cycle);
  end
endtask

// Closed-loop reads of clean lines, each expected to return memory's data
task hot_source(ref_addr_t lines[$], ref_dom_t dom, int depth, int index);
  ref_req r;
  ref_req open[$];
  while (!hot_stop) begin
    for (int i = open.size() - 1; i >= 0; i--) if (open[i].done) open.delete(i);
    if (open.size() < depth) begin
      r = mk(REF_READ, lines[$urandom_range(lines.size() - 1)], dom);
      r.exp_check = CHECK_EXACT;
      r.exp_data = model.mem_line(r.addr);
      open.push_back(r);
      hot_sent[index].push_back(r);
      issue_expected(r);
    end else begin
      @(posedge vif.clk);
    end
  end
endtask

function int hot_count(int part, longint first, longint last);
  int c;
  c = 0;
  foreach (hot_adm[part][i]) if (hot_adm[part][i] > first && hot_adm[part][i] <= last) c++;
  return c;
endfunction

task test_walker_hot_line();
  ref_pred p;
  ref_req rx;
  ref_req again;
  ref_req walk;
  ref_req queued[$];
  ref_addr_t x;
  ref_addr_t hot[$];
  ref_addr_t others[$];
  ref_addr_t addrs[$];
  ref_dom_t doms[$];
  ref_addr_t rest[$];
  ref_dom_t rest_doms[$];
  logic [31:0] status;
  int region;
  int entry;
  int dirty;
  int waiters;
  int prior;
  longint removed;
  longint rlast;
  longint walked;
  longint limit;
  bring_up();
  dbl_stats_pkg::clear_logs();
  dbl_stats_pkg::logging = 1;
  set_memory(40);
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
  set_domain_part(2, 1);
  start_axi_watch();
  if (!hot_watch_on) begin
    hot_watch_on = 1;
    fork
      hot_adm_watch();
    join_none
  end

  // Clean lines of partition 1 for the bystander reads, those still held
  for (int i = 0; i < ((ENTRIES < 64) ? 4 : 16); i++) begin
    again = mk(REF_READ, fresh_addr(8'd2), 8'd2);
    serial_entry(again);
    rest.push_back(again.addr);
  end
  foreach (rest[i]) if (model.holds(8'd2, rest[i])) others.push_back(rest[i]);
  if (others.size() == 0) fail("stimulus: partition 1 holds none of its lines");

  // Dirty lines of partition 0 until the next draw of domain 1 lands in a
  // region that holds a dirty line in another entry, where the build has one
  fill_lines(8'd1, (ENTRIES < 64) ? 6 : 200);
  for (int n = 0; n < 400; n++) begin
    entry = next_draw_entry(8'd1);
    region = region_of(entry);
    region_lines(region, addrs, doms, dirty);
    if (ENTRIES / 16 == 1 || dirty > int'(model.ent_valid[entry] && model.ent_dirty[entry]))
      break;
    serial_entry(mk(REF_WRITE, fresh_addr(8'd1), 8'd1, rand_line()));
  end
  if (ENTRIES / 16 > 1 && dirty <= int'(model.ent_valid[entry] && model.ent_dirty[entry]))
    fail("stimulus: the region of the hot line holds no other dirty line");

  // Hot line X missing into the region, its waiters merged behind the read
  prior = dbl_stats_pkg::install_log.size();
  start_batch();
  mem.rd_latency = HOT_READ_LATENCY;
  x = fresh_addr(8'd1);
  rx = mk(REF_READ, x, 8'd1);
  issue(rx);
  if (!rx.pred.install || region_of(rx.pred.entry) != region)
    fail($sformatf("model installs the hot line into entry %0d, outside region %0d",
                   rx.pred.entry, region));
  region_lines(region, addrs, doms, dirty);
  limit = vif.cycle + 400;
  while (count_reads(x) == 0 && vif.cycle < limit) @(posedge vif.clk);
  if (count_reads(x) == 0) fail("no memory read of the hot line");

  hot.push_back(x);
  foreach (hot_sent[k]) hot_sent[k].delete();
  foreach (hot_adm[k]) hot_adm[k].delete();
  hot_stop = 0;
  fork
    hot_source(hot, 8'd1, HOT_DEPTH, 0);
    hot_source(others, 8'd2, HOT_OTHER_DEPTH, 1);
  join_none
  limit = vif.cycle + 400;
  do begin
    @(posedge vif.clk);
    waiters = 0;
    foreach (hot_sent[0][i])
      if (hot_sent[0][i].seq != 0 && adm_cycle.exists(hot_sent[0][i].seq) && !hot_sent[0][i].done)
        waiters++;
  end while (waiters < HOT_DEPTH && vif.cycle < limit);
  if (waiters == 0) fail("stimulus: no request waits on the hot line when its region is removed");
  if (rlast_at.exists(x)) fail("stimulus: the hot line's read returned before the removal");

  // Region removed, then the walk must start while the line stays hot. The
  // waiters are all admitted by now, so a read of the line and a
  // Clean-Invalidate of a line not held are sent to be held in the queue.
  p = new();
  remove_regions(0, 16'h1 << region, p);
  removed = vif.cycle;
  queued.delete();
  queued.push_back(mk(REF_READ, x, 8'd1));
  queued[0].exp_check = CHECK_EXACT;
  queued[0].exp_data = model.mem_line(x);
  issue_expected(queued[0]);
  queued.push_back(mk(REF_CLEAN_INV, fresh_addr(8'd1), 8'd1));
  issue(queued[1]);
  limit = removed + HOT_READ_LATENCY + 40 * (ENTRIES / 16) + 4000;
  do apb_read(REG_STATUS, status);
  while (status[STATUS_WALK_BUSY] && vif.cycle < limit);
  walked = vif.cycle;
  if (status[STATUS_WALK_BUSY])
    fail($sformatf("walk of region %0d not finished %0d cycles after its removal, hot line %011h",
                   region, walked - removed, x));
  repeat (HOT_TAIL) @(posedge vif.clk);
  hot_stop = 1;
  wait_idle(100000);
  mem.rd_latency = 40;

  // Admission of partition 0 paused until the hot line's read returned
  rlast = rlast_at.exists(x) ? rlast_at[x] : walked;
  $display("hot line %011h in region %0d: %0d waiters, removed at %0d, read returned at %0d, walk ended by %0d",
           x, region, waiters, removed, rlast, walked);
  $display("METRIC hot_walk_cycles %0d", walked - removed);
  $display("METRIC hot_admitted_p0_paused %0d", hot_count(0, removed + HOT_GRANT_SLACK, rlast));
  $display("METRIC hot_admitted_p1_paused %0d", hot_count(1, removed, rlast));
  foreach (queued[i])
    if (queued[i].seq == 0 || queued[i].accept_cycle >= rlast)
      fail("stimulus: a request of partition 0 was accepted only after the hot line's read returned");
  if (hot_count(0, removed + HOT_GRANT_SLACK, rlast) != 0)
    fail($sformatf("%0d new requests of partition 0 admitted after the removal while the hot line's tracker held the region",
                   hot_count(0, removed + HOT_GRANT_SLACK, rlast)));
  if (hot_count(1, removed, rlast) == 0)
    fail("partition 1 was not admitted while partition 0 paused");
  if (hot_count(0, rlast, walked + HOT_TAIL) == 0)
    fail("admission of partition 0 did not resume after the walk started");

  // The walk removed the hot line, so exactly one more install read it again
  walk = mk(REF_CLEAN_INV, '0, '0);
  walk.pred = p;
  review_batch.push_back(walk);
  again = mk(REF_READ, x, 8'd1);
  again.pred = model.predict(again);
  review_batch.push_back(again);
  if (!again.pred.install) fail("model did not install the hot line again after the walk");

  finish_batch();
  if (dbl_stats_pkg::install_log.size() != prior + 2) begin
    fail($sformatf("%0d install commands around the walk, expected 2",
                   dbl_stats_pkg::install_log.size() - prior));
    for (int i = prior; i < dbl_stats_pkg::install_log.size(); i++)
      $display("  install of %011h domain %0d into entry %0d", dbl_stats_pkg::install_log[i].addr,
               dbl_stats_pkg::install_log[i].dom, dbl_stats_pkg::install_log[i].fptr);
  end else begin
    if (dbl_stats_pkg::install_log[prior].fptr != rx.pred.entry)
      fail($sformatf("hot line installed into entry %0d, model draws %0d",
                     dbl_stats_pkg::install_log[prior].fptr, rx.pred.entry));
    if (dbl_stats_pkg::install_log[prior + 1].fptr != again.pred.entry)
      fail($sformatf("hot line installed again into entry %0d, model draws %0d",
                     dbl_stats_pkg::install_log[prior + 1].fptr, again.pred.entry));
  end
  check_counters();

  // Lines of the walked region read from memory, the hot line hits
  rest.delete();
  rest_doms.delete();
  foreach (addrs[i]) begin
    if (addrs[i] == x && doms[i] == 8'd1) continue;
    rest.push_back(addrs[i]);
    rest_doms.push_back(doms[i]);
  end
  reread_walked(rest, rest_doms);
  again = mk(REF_READ, x, 8'd1);
  serial_entry(again);
  if (!again.pred.hit) fail("model misses the hot line after its install");
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Victims within partitions whose bitmaps shrank at run time
// -----------------------------------------------------------------------------

// Bitmaps of partitions 0 to 2 (1, 5 and 10 regions) and the regions taken
// from 1 and 2 before the draws are counted
localparam logic [15:0] PART_STATS_START[3]  = '{16'h0001, 16'h003E, 16'hFFC0};
localparam logic [15:0] PART_STATS_REMOVE[3] = '{16'h0000, 16'h0008, 16'h1080};

task test_part_victim_stats();
  int count;
  int part;
  int region;
  int regions;
  int span;
  int group;
  int rank;
  int positions[3][$];
  longint entry_counts[$];
  longint region_counts[$];
  logic [15:0] bitmap;
  ref_dom_t dom;
  bring_up();
  for (int q = 0; q < 3; q++) set_regions(q, PART_STATS_START[q]);
  set_domain_part(8'h11, 1);
  set_domain_part(8'h22, 2);
  serial_mode = 0;
  if (!$value$plusargs("COUNT=%d", count)) count = 4096;

  // Lines in every region, then regions taken away under them
  for (int i = 0; i < ENTRIES / 2; i++) begin
    send(mk((i % 3) ? REF_READ : REF_STASH, rand_addr(), (i % 2) ? 8'h11 : 8'h22, rand_line()));
    while (drv_q.size() > 16) @(posedge vif.clk);
  end
  wait_idle(400000);
  for (int q = 1; q < 3; q++) begin
    apb_write(REG_PART_REGIONS + 16'(16 * q), {16'd0, PART_STATS_START[q] & ~PART_STATS_REMOVE[q]});
    model.part_regions[q] = PART_STATS_START[q] & ~PART_STATS_REMOVE[q];
  end
  wait_walk_done();

  // Reads and stashes of new lines
  dbl_stats_pkg::clear_logs();
  dbl_stats_pkg::logging = 1;
  for (int i = 0; i < count; i++) begin
    for (int k = 0; k < 2; k++) begin
      dom = k ? 8'h22 : 8'h11;
      if (i % 4 == 3) send(mk(REF_STASH, rand_addr(), dom, rand_line(), rand_be()));
      else send(mk(REF_READ, rand_addr(), dom));
    end
    while (drv_q.size() > 16) @(posedge vif.clk);
  end
  wait_idle(800000);
  dbl_stats_pkg::logging = 0;

  foreach (dbl_stats_pkg::install_log[i]) begin
    part = int'(model.domain_part[dbl_stats_pkg::install_log[i].dom]);
    bitmap = model.part_regions[part];
    region = region_of(dbl_stats_pkg::install_log[i].fptr);
    if (part < 1 || part > 2 || !bitmap[region]) begin
      fail($sformatf("install %0d of partition %0d into entry %0d, region %0d outside %04h", i,
                     part, dbl_stats_pkg::install_log[i].fptr, region, bitmap));
      continue;
    end
    rank = 0;
    for (int r = 0; r < region; r++) if (bitmap[r]) rank++;
    positions[part].push_back((rank << REF_OFFSET_W) +
                              (dbl_stats_pkg::install_log[i].fptr & ((1 << REF_OFFSET_W) - 1)));
  end

  // Entries and regions of each partition in equal bins
  for (int q = 1; q <= 2; q++) begin
    regions = $countones(model.part_regions[q]);
    span = regions << REF_OFFSET_W;
    group = stats_group(positions[q].size(), span);
    entry_counts.delete();
    region_counts.delete();
    for (int b = 0; b < span / group; b++) entry_counts.push_back(0);
    for (int r = 0; r < regions; r++) region_counts.push_back(0);
    foreach (positions[q][i]) begin
      entry_counts[positions[q][i] / group]++;
      region_counts[positions[q][i] >> REF_OFFSET_W]++;
    end
    stats_uniform($sformatf("partition %0d entries, %0d installs in %0d bins of %0d", q,
                            positions[q].size(), span / group, group), entry_counts);
    stats_uniform($sformatf("partition %0d regions, %0d installs in %0d regions", q,
                            positions[q].size(), regions), region_counts);
  end
  stats_judge();
endtask

// -----------------------------------------------------------------------------
// Conflict choice while the partition's bitmap changes
// -----------------------------------------------------------------------------

localparam int       CHOICE_PART = 1;
localparam ref_dom_t CHOICE_DOM  = 8'd6;
localparam int       CHOICE_TAG  = 167;

// Access-phase cycle of the PART_REGIONS write minus the decision cycle of the
// conflict, swept by the rounds. Much earlier writes could let the walker
// reach a tag of the conflict's sets before the conflict is looked up.
localparam int CHOICE_OFFSETS[12] = '{-8, -7, -6, -5, -4, -3, -2, -1, 0, 1, 2, 3};
localparam int CHOICE_REACH_MIN   = -6;
localparam int CHOICE_REACH_MAX   = 2;
localparam int CHOICE_REACH_COUNT = 8;

// First guess of the cycles from the start edge to the decision, less the two
// APB phases
localparam int CHOICE_LEAD = 13;

// Walked lines read again per round
localparam int CHOICE_REREAD = 8;

longint choice_dec_at[longint];
bit     choice_watch_on;

// First decision cycle of each accepted request. The record shows the
// registered decision output, so the decision fired one cycle earlier.
task choice_dec_watch();
  int id;
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n) continue;
    id = int'(vif.dec_id);
    if (vif.dec_fire && inflight.exists(id) && inflight[id].seq != 0 &&
        !choice_dec_at.exists(inflight[id].seq))
      choice_dec_at[inflight[id].seq] = vif.cycle - 1;
  end
endtask

task start_choice_watch();
  if (choice_watch_on) return;
  choice_watch_on = 1;
  fork
    choice_dec_watch();
  join_none
endtask

// PART_REGIONS write that returns the cycle of its access phase
task regions_write_timed(int part, logic [15:0] bitmap, output longint access);
  vif.apb_psel <= 1;
  vif.apb_penable <= 0;
  vif.apb_pwrite <= 1;
  vif.apb_paddr <= REG_PART_REGIONS + 16'(16 * part);
  vif.apb_pwdata <= {16'd0, bitmap};
  vif.apb_pstrb <= 4'hF;
  vif.apb_pprot <= 3'b000;
  @(posedge vif.clk);
  vif.apb_penable <= 1;
  @(posedge vif.clk);
  access = vif.cycle;
  if (!vif.apb_pready) fail("wait state on a PART_REGIONS write");
  if (vif.apb_pslverr) fail($sformatf("PART_REGIONS[%0d] write of %04h refused", part, bitmap));
  vif.apb_psel <= 0;
  vif.apb_penable <= 0;
endtask

// Requester tag chosen by the test, so a decision of the walker is not taken
// for the request's own
task send_tagged(ref_req r, int id);
  if (inflight.exists(id)) begin
    fail($sformatf("requester tag %0d already in flight", id));
    return;
  end
  r.id = 8'(id);
  r.exp_beats = rsp_beats(r.op);
  inflight[id] = r;
  review_batch.push_back(r);
  drv_q.push_back(r);
endtask

// Valid tags of the two sets in usable ways
function void set_tags(int s0, int s1, output ref_addr_t addrs[$], output ref_dom_t doms[$],
                       output int entries[$]);
  int i;
  addrs.delete();
  doms.delete();
  entries.delete();
  for (int s = 0; s < 2; s++) begin
    i = (s == 0) ? s0 : s1;
    for (int w = 0; w < model.usable_ways; w++) begin
      if (!model.tag_valid[s][i][w]) continue;
      addrs.push_back(model.tag_addr[s][i][w]);
      doms.push_back(model.tag_dom[s][i][w]);
      entries.push_back(model.tag_fptr[s][i][w]);
    end
  end
endfunction

// Shapes the two sets of Y until its conflict choice takes an entry of one
// region of the partition while another region still offers a candidate. The
// outcomes with the old and the new bitmap are kept in two model copies.
// Region -1 is returned when the sets of Y never reach that state.
task shape_choice(ref_req y, output int region, output ref_model old_model,
                  output ref_model new_model, output ref_pred po, output ref_pred pn);
  ref_addr_t addrs[$];
  ref_dom_t doms[$];
  int entries[$];
  int pick[$];
  logic [15:0] bitmap;
  int s0;
  int s1;
  int k;
  s0 = model.set_index(0, y.dom, y.addr);
  s1 = model.set_index(1, y.dom, y.addr);
  bitmap = model.part_regions[CHOICE_PART];
  for (int n = 0; n < 80 * WAYS; n++) begin
    if (!sets_full(model, y.dom, y.addr)) begin
      if ($urandom_range(3) == 0) check_write(pair_addr(8'd0, s0, s1), 8'd0, rand_line());
      else check_write(pair_addr(y.dom, s0, s1), y.dom, rand_line());
      continue;
    end

    old_model = new model;
    po = old_model.predict(y);
    region = po.conflict_evict ? region_of(po.entry) : 0;
    new_model = new model;
    new_model.part_regions[CHOICE_PART] = bitmap & ~(16'h1 << region);
    pn = new_model.predict(y);
    if (po.conflict_evict && !po.relocated && pn.conflict_evict) return;

    // A tag that offers no candidate after the removal leaves, or the
    // generator moves on
    set_tags(s0, s1, addrs, doms, entries);
    pick.delete();
    foreach (entries[i]) begin
      if (po.uncached && !bitmap[region_of(entries[i])]) pick.push_back(i);
      if (po.conflict_evict && !pn.conflict_evict && region_of(entries[i]) == region)
        pick.push_back(i);
    end
    if (pick.size() > 0) begin
      k = pick[$urandom_range(pick.size() - 1)];
      check_serial(mk(REF_CLEAN_INV, addrs[k], doms[k]));
    end else begin
      filler_write(y.dom, '{s0}, '{s1});
    end
  end
  region = -1;
endtask

task choice_restart();
  bring_up();
  sync_model_memory();
  set_memory(20);
  set_mode(WAYS, 0, plusarg_int("RELOC", 0));
  set_regions(0, 16'h00FF);
  set_regions(CHOICE_PART, (ENTRIES < 64) ? 16'hFF00 : 16'h0700);
  set_domain_part(CHOICE_DOM, CHOICE_PART);
  fill_lines(CHOICE_DOM, (ENTRIES < 64) ? 6 : 48);
  fill_lines(8'd0, (ENTRIES < 64) ? 4 : 24);
endtask

task test_conflict_region_removed();
  ref_model old_model;
  ref_model new_model;
  ref_pred po;
  ref_pred pn;
  ref_pred p;
  ref_pred pw;
  ref_req y;
  ref_req r;
  ref_req walk;
  ref_addr_t addrs[$];
  ref_dom_t doms[$];
  logic [15:0] owned;
  longint access;
  longint decided;
  int region;
  int seen;
  int prior;
  int rounds;
  int offset;
  int measured;
  int delay;
  int op;
  int dirty;
  int k;
  int lead[4];
  int late_rounds;
  bit reached[int];
  int lowest;
  int highest;
  bit fault;
  // Every faulty offset is reported with up to two errors
  error_limit = 40;
  start_choice_watch();
  start_install_clock();
  choice_restart();
  foreach (lead[i]) lead[i] = CHOICE_LEAD;
  rounds = plusarg_int("ROUNDS", 2 * $size(CHOICE_OFFSETS));
  late_rounds = 0;

  for (int round = 0; round < rounds; round++) begin
    offset = CHOICE_OFFSETS[round%$size(CHOICE_OFFSETS)];
    op = round % 4;
    // Sets that cannot offer such a choice at the formal size are left for
    // another line of the same opcode
    region = -1;
    for (int attempt = 0; attempt < 8 && region < 0; attempt++) begin
      case (op)
        0: y = mk(REF_READ, fresh_addr(CHOICE_DOM), CHOICE_DOM);
        1: y = mk(REF_WRITE, fresh_addr(CHOICE_DOM), CHOICE_DOM, rand_line(), rand_partial_be());
        2: y = mk(REF_WRITE, fresh_addr(CHOICE_DOM), CHOICE_DOM, rand_line());
        default: y = mk(REF_STASH, fresh_addr(CHOICE_DOM), CHOICE_DOM, rand_line(), rand_be());
      endcase
      shape_choice(y, region, old_model, new_model, po, pn);
    end
    if (region < 0) begin
      fail("stimulus: the conflict never took an entry of a region that could be removed");
      finish_test();
    end
    owned = model.part_regions[CHOICE_PART];
    y.exp_status = po.status;
    y.exp_check = po.check_data ? CHECK_EXACT : CHECK_NONE;
    y.exp_data = po.data;

    // Conflict and region removal started from one edge
    delay = offset + lead[op];
    prior = dbl_stats_pkg::install_log.size();
    start_batch();
    @(posedge vif.clk);
    fork
      begin
        if (delay < 0) repeat (-delay) @(posedge vif.clk);
        send_tagged(y, CHOICE_TAG);
      end
      begin
        if (delay > 0) repeat (delay) @(posedge vif.clk);
        regions_write_timed(CHOICE_PART, owned & ~(16'h1 << region), access);
      end
    join
    wait_done(y);
    decided = choice_dec_at.exists(y.seq) ? choice_dec_at[y.seq] : -1;
    measured = int'(access - decided);
    if (decided >= 0) begin
      lead[op] += offset - measured;
      reached[measured] = 1;
    end

    seen = -1;
    for (int i = prior; i < dbl_stats_pkg::install_log.size(); i++)
      if (dbl_stats_pkg::install_log[i].addr == y.addr && dbl_stats_pkg::install_log[i].dom == y.dom)
        seen = dbl_stats_pkg::install_log[i].fptr;
    $display("round %0d: op %0d accepted at %0d, write access at %0d, decision at %0d (offset %0d), region %0d removed, choice entry %0d before and %0d after, installed into %0d",
             round, y.op, y.accept_cycle, access, decided, measured, region, po.entry, pn.entry,
             seen);

    // From the cycle after the access phase only the new bitmap may be used
    fault = 0;
    if (decided < 0) begin
      fail("no decision seen for the conflict");
    end else if (decided > access) begin
      late_rounds++;
      if (seen == po.entry) begin
        fault = 1;
        fail($sformatf("conflict decided %0d cycles after the access phase of the PART_REGIONS write installs into entry %0d of removed region %0d, expected entry %0d: %s",
                       decided - access, seen, region, pn.entry, y.show()));
      end else if (seen != pn.entry) begin
        fail($sformatf("conflict installs into entry %0d, model picks %0d without region %0d: %s",
                       seen, pn.entry, region, y.show()));
      end
    end else if (seen != po.entry && seen != pn.entry) begin
      fail($sformatf("conflict installs into entry %0d, model picks %0d with region %0d or %0d without: %s",
                     seen, po.entry, region, pn.entry, y.show()));
    end

    // The walk may have passed the entry before the late install, so the line
    // is read once more and the slice is reset to go on with the sweep
    if (fault) begin
      wait_walk_done();
      wait_idle(40000);
      mem.clear_logs();
      r = mk(REF_READ, y.addr, y.dom);
      send(r);
      wait_done(r);
      wait_idle();
      if (count_reads(y.addr) == 0)
        fail($sformatf("line %011h of domain %0d still hits after the walk of region %0d, from entry %0d",
                       y.addr, y.dom, region, seen));
      choice_restart();
      continue;
    end

    if (seen == po.entry) begin
      model = old_model;
      p = po;
    end else begin
      model = new_model;
      p = pn;
    end
    model.part_regions[CHOICE_PART] = owned & ~(16'h1 << region);
    model.hitmiss_known = 0;
    y.pred = p;

    // Walk of the removed region, with the lines it holds after the conflict
    region_lines(region, addrs, doms, dirty);
    pw = new();
    model.walk_region(region, pw);
    walk = mk(REF_CLEAN_INV, '0, '0);
    walk.pred = pw;
    review_batch.push_back(walk);
    wait_walk_done();
    finish_batch();

    // Walked lines, the conflict's line and both candidate victims read back
    for (int n = 0; n < CHOICE_REREAD && addrs.size() > 0; n++) begin
      k = $urandom_range(addrs.size() - 1);
      r = mk(REF_READ, addrs[k], doms[k]);
      serial_entry(r);
      if (r.pred.hit && addrs[k] != y.addr)
        fail($sformatf("model still holds walked line %011h", addrs[k]));
      addrs.delete(k);
      doms.delete(k);
    end
    serial_entry(mk(REF_READ, y.addr, y.dom));
    serial_entry(mk(REF_READ, po.victim_addr, po.victim_dom));
    serial_entry(mk(REF_READ, pn.victim_addr, pn.victim_dom));
    compare_memory();
    check_counters();
    set_regions(CHOICE_PART, owned);
  end

  // The write can move the decision by a cycle, so a few offsets may be missed
  lowest = CHOICE_OFFSETS[$size(CHOICE_OFFSETS)-1];
  highest = CHOICE_OFFSETS[0];
  foreach (reached[aim]) begin
    if (aim < lowest) lowest = aim;
    if (aim > highest) highest = aim;
  end
  if (reached.size() < CHOICE_REACH_COUNT || lowest > CHOICE_REACH_MIN ||
      highest < CHOICE_REACH_MAX)
    fail($sformatf("stimulus: writes reached %0d offsets from %0d to %0d", reached.size(),
                   lowest, highest));
  if (late_rounds == 0) fail("stimulus: no conflict decided after the write");
  conflict_counters_expect('{8'd0, CHOICE_DOM});
endtask

// -----------------------------------------------------------------------------
// Conflict of a partition without regions behind another partition's hit
// -----------------------------------------------------------------------------

localparam int       EMPTY_PART = 2;
localparam ref_dom_t EMPTY_DOM  = 8'd5;

// Tags of X's sets read back per round
localparam int EMPTY_REREAD = 8;

// Last decision output of each request, and the last R beat of each line
longint    empty_dec_at  [longint];
longint    empty_fill_end[ref_addr_t];
ref_addr_t empty_ar_addr [int];
bit        empty_watch_on;

task empty_watch();
  int id;
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n) continue;
    id = int'(vif.dec_id);
    if (vif.dec_fire && inflight.exists(id) && inflight[id].seq != 0)
      empty_dec_at[inflight[id].seq] = vif.cycle;
    id = int'(vif.dcmd_id);
    if (vif.dcmd_fire && inflight.exists(id) && inflight[id].seq != 0)
      empty_dec_at[inflight[id].seq] = vif.cycle;
    if (vif.axi_arvalid && vif.axi_arready) empty_ar_addr[int'(vif.axi_arid)] = vif.axi_araddr[47:6];
    if (vif.axi_rvalid && vif.axi_rready && vif.axi_rlast && empty_ar_addr.exists(int'(vif.axi_rid)))
      empty_fill_end[empty_ar_addr[int'(vif.axi_rid)]] = vif.cycle;
  end
endtask

task start_empty_watch();
  if (empty_watch_on) return;
  empty_watch_on = 1;
  fork
    empty_watch();
  join_none
endtask

// A request that found no free write-back entry consumes no generator output
// and is placed when it is decided again after its replay, so the batch is
// predicted again with each such request at its last decision. A partial
// Write also replays after its fill, but it was placed at its first decision.
// By the later decision the fill of an earlier miss may have ended, and its
// entry is a conflict candidate again.
function void empty_predict_again(ref_req q[$], int prior, ref_model start,
                                  ref longint outputs_before[$], ref ref_model snapshots[$]);
  int order[$];
  longint key[$];
  int fetch_entry[$];
  ref_addr_t fetch_addr[$];
  longint at;
  bit waited;
  bit late;
  ref_pred p;
  waited = 0;
  foreach (q[k]) begin
    if (!dec_cycle.exists(q[k].seq) || !empty_dec_at.exists(q[k].seq)) begin
      fail($sformatf("no decision seen: %s", q[k].show()));
      return;
    end
    late = 0;
    if (replay_cycle.exists(q[k].seq))
      for (int i = prior; i < dbl_stats_pkg::install_log.size(); i++)
        if (dbl_stats_pkg::install_log[i].addr == q[k].addr &&
            dbl_stats_pkg::install_log[i].dom == q[k].dom && install_cycle[i] > replay_cycle[q[k].seq])
          late = 1;
    waited |= late;
    if (late) $display("  placed after its replay: %s", q[k].show());
    key.push_back(late ? empty_dec_at[q[k].seq] : dec_cycle[q[k].seq]);
    order.push_back(k);
  end
  if (!waited) return;
  order.sort() with (key[item] * q.size() + item);

  model = new start;
  foreach (order[i]) begin
    int k;
    k = order[i];
    at = key[k];
    for (int j = fetch_entry.size() - 1; j >= 0; j--)
      if (empty_fill_end.exists(fetch_addr[j]) && empty_fill_end[fetch_addr[j]] < at - 1) begin
        model.hold_entry(fetch_entry[j], 0);
        fetch_entry.delete(j);
        fetch_addr.delete(j);
      end
    outputs_before[k] = model.gen_count;
    snapshots[k] = new model;
    p = model.predict(q[k]);
    q[k].pred = p;
    if (p.install && !q[k].full_line()) begin
      model.hold_entry(p.entry, 1);
      fetch_entry.push_back(p.entry);
      fetch_addr.push_back(q[k].addr);
    end
  end
  foreach (fetch_entry[j]) model.hold_entry(fetch_entry[j], 0);
endfunction

// Line of the domain held outside the two sets and not in the list
function bit held_line(ref_model m, ref_dom_t dom, int s0, int s1, ref_addr_t avoid[$],
                       output ref_addr_t a);
  ref_addr_t found[$];
  ref_addr_t b;
  int s;
  for (int e = 0; e < ENTRIES; e++) begin
    if (!m.ent_valid[e]) continue;
    s = m.ent_skew[e];
    if (m.tag_dom[s][m.ent_set[e]][m.ent_way[e]] != dom) continue;
    if (m.ent_set[e] == ((s == 0) ? s0 : s1)) continue;
    b = m.tag_addr[s][m.ent_set[e]][m.ent_way[e]];
    if (b inside {avoid}) continue;
    found.push_back(b);
  end
  if (found.size() == 0) return 0;
  a = found[$urandom_range(found.size() - 1)];
  return 1;
endfunction

// Both sets of X filled with lines of partitions 0 and 1, the installing
// domain first
task empty_shape(ref_addr_t x, ref_dom_t dom);
  ref_dom_t d;
  int s0;
  int s1;
  s0 = model.set_index(0, EMPTY_DOM, x);
  s1 = model.set_index(1, EMPTY_DOM, x);
  for (int n = 0; n < 16 * WAYS && !sets_full(model, EMPTY_DOM, x); n++) begin
    d = (n % 2) ? ((dom == 8'd1) ? 8'd3 : 8'd1) : dom;
    check_write(pair_addr(d, s0, s1), d, rand_line());
  end
  if (!sets_full(model, EMPTY_DOM, x)) begin
    fail("stimulus: the sets of the empty partition's line never filled");
    finish_test();
  end
endtask

// Miss M of the installing partition, its hit or Clean-Invalidate H, X, and
// misses of both partitions behind. Returns 0 when a draw of the batch could be
// locked, or when M's victim or H's line lies in X's sets.
function bit empty_batch(int round, ref_dom_t dom, ref_dom_t other, ref_addr_t x,
                         output ref_req q[$]);
  ref_model copy;
  ref_pred pm;
  ref_req m;
  ref_req h;
  ref_req xr;
  ref_addr_t a;
  ref_addr_t avoid[$];
  int s0;
  int s1;
  s0 = model.set_index(0, EMPTY_DOM, x);
  s1 = model.set_index(1, EMPTY_DOM, x);
  q.delete();
  case ((round / 64) % 4)
    0: m = mk(REF_READ, pair_addr(dom, s0, s1), dom);
    1: m = mk(REF_WRITE, pair_addr(dom, s0, s1), dom, rand_line(), rand_partial_be());
    2: m = mk(REF_READ, fresh_addr(dom), dom);
    default: m = mk(REF_WRITE, fresh_addr(dom), dom, rand_line());
  endcase
  copy = new model;
  pm = copy.predict(m);
  if (!pm.install || !sets_full(copy, EMPTY_DOM, x)) return 0;
  avoid.push_back(m.addr);

  case ((round / 4) % 4)
    0: begin
      if (!held_line(copy, dom, s0, s1, avoid, a)) return 0;
      h = mk(REF_READ, a, dom);
    end
    1: begin
      if (!held_line(copy, dom, s0, s1, avoid, a)) return 0;
      h = mk(REF_WRITE, a, dom, rand_line(), rand_partial_be());
    end
    2: begin
      if (!held_line(copy, dom, s0, s1, avoid, a)) return 0;
      h = mk(REF_CLEAN_INV, a, dom);
    end
    default: h = mk(REF_CLEAN_INV, fresh_addr(dom), dom);
  endcase

  case ((round + round / 4 + round / 16) % 4)
    0: xr = mk(REF_READ, x, EMPTY_DOM);
    1: xr = mk(REF_WRITE, x, EMPTY_DOM, rand_line(), rand_partial_be());
    2: xr = mk(REF_WRITE, x, EMPTY_DOM, rand_line());
    default: xr = mk(REF_STASH, x, EMPTY_DOM, rand_line(), rand_be());
  endcase

  q.push_back(m);
  q.push_back(h);
  q.push_back(xr);
  // With relocation on, whether M's new tag may move while its entry's old
  // line is written back is left open, so F1 then misses elsewhere
  if ((round / 2 + round / 8 + round / 32) % 2 && !(model.reloc_attempts > 0 && pm.conflict))
    q.push_back(mk(REF_READ, pair_addr(dom, s0, s1), dom));
  else q.push_back(mk(REF_READ, fresh_addr(dom), dom));

  // Four trackers at the formal size: a fifth request would wait for a credit,
  // and admission could then reorder the two partitions' installs
  if (TRACKERS > 4) q.push_back(mk(REF_WRITE, fresh_addr(other), other, rand_line()));
  return !batch_may_lock(q, 1) && full_write_stable(q);
endfunction

// A full-line Write M holds its entry only until its data is written, which
// can come before or after a later miss of the batch is decided. Its entry is
// then a conflict candidate of that miss or not (section 5.7), so the later
// predictions must be the same both ways.
function bit full_write_stable(ref_req q[$]);
  ref_model freed;
  ref_model held;
  ref_pred pm;
  ref_pred pf;
  ref_pred ph;
  if (q[0].op != REF_WRITE || !q[0].full_line()) return 1;
  freed = new model;
  pm = freed.predict(q[0]);
  if (!pm.install) return 1;
  held = new freed;
  held.hold_entry(pm.entry, 1);
  for (int k = 1; k < q.size(); k++) begin
    pf = freed.predict(q[k]);
    ph = held.predict(q[k]);
    if (pf.install != ph.install || pf.uncached != ph.uncached || pf.entry != ph.entry ||
        pf.conflict != ph.conflict || pf.outputs != ph.outputs)
      return 0;
  end
  return 1;
endfunction

function bit in_sets(ref_req r, int s0, int s1);
  return model.set_index(0, r.dom, r.addr) == s0 && model.set_index(1, r.dom, r.addr) == s1;
endfunction

// Generator outputs near the model's, and entries that if held, under which
// the model would install where the slice did
function string install_alternatives(ref_model snap, ref_req r, longint out_before, int seen);
  ref_model alt;
  ref_pred pa;
  string near;
  near = "";
  for (int j = -2; j <= 2; j++) begin
    if (j == 0 || out_before + j < 0) continue;
    alt = new snap;
    alt.gen_count = out_before + j;
    pa = alt.predict(r);
    if (pa.install && pa.entry == seen) near = {near, $sformatf(" %0d", out_before + j)};
  end
  for (int e = 0; e < ENTRIES; e++) begin
    alt = new snap;
    if (alt.ent_held[e] || !alt.ent_valid[e] || alt.ent_set[e] != alt.set_index(alt.ent_skew[e], r.dom, r.addr))
      continue;
    alt.hold_entry(e, 1);
    pa = alt.predict(r);
    if (pa.install && pa.entry == seen) near = {near, $sformatf(" (held %0d)", e)};
  end
  return near;
endfunction

// Serialized request whose wrong install entry is explained
task serial_explained(ref_req r);
  ref_model snap;
  longint out_before;
  int prior;
  snap = new model;
  out_before = model.gen_count;
  prior = dbl_stats_pkg::install_log.size();
  serial_entry(r);
  if (r.pred.install && dbl_stats_pkg::install_log.size() == prior + 1 &&
      dbl_stats_pkg::install_log[prior].fptr != r.pred.entry)
    $display("  install of %011h from output %0d: seen entry also from%s", r.addr, out_before,
             install_alternatives(snap, r, out_before, dbl_stats_pkg::install_log[prior].fptr));
endtask

// Install commands of a batch against the installs the model predicts. A
// wrong entry is looked up among the neighbouring generator outputs.
function void check_batch_installs(int prior, ref_req q[$], longint outputs_before[$],
                                   ref_model snapshots[$]);
  ref_model alt;
  ref_pred pa;
  bit used[int];
  int found;
  int last;
  int drawn;
  string near;
  logic [15:0] bitmap;
  last = dbl_stats_pkg::install_log.size();
  for (int i = prior; i < last; i++)
    if (model.domain_part[dbl_stats_pkg::install_log[i].dom] == EMPTY_PART)
      fail($sformatf("install of %011h for domain %0d of the partition without regions, entry %0d",
                     dbl_stats_pkg::install_log[i].addr, dbl_stats_pkg::install_log[i].dom,
                     dbl_stats_pkg::install_log[i].fptr));
  foreach (q[k]) begin
    if (q[k].pred == null || !q[k].pred.install) continue;
    found = -1;
    for (int i = prior; i < last; i++)
      if (found < 0 && !used.exists(i) && dbl_stats_pkg::install_log[i].addr == q[k].addr &&
          dbl_stats_pkg::install_log[i].dom == q[k].dom)
        found = i;
    if (found < 0) begin
      fail($sformatf("no install command, model draws entry %0d: %s", q[k].pred.entry, q[k].show()));
      continue;
    end
    used[found] = 1;
    if (dbl_stats_pkg::install_log[found].fptr != q[k].pred.entry) begin
      bitmap = model.part_regions[model.domain_part[q[k].dom]];
      near = "";
      for (int j = -2; j <= 2 && !q[k].pred.conflict; j++) begin
        if (outputs_before[k] + j < 0) continue;
        drawn = model.draw_entry(perm(model.key_gen, 8'd0, 42'(outputs_before[k] + j)), bitmap);
        if (drawn == dbl_stats_pkg::install_log[found].fptr)
          near = {near, $sformatf(" %0d", outputs_before[k] + j)};
      end
      near = {near, install_alternatives(snapshots[k], q[k], outputs_before[k],
                                         dbl_stats_pkg::install_log[found].fptr)};
      if (q[k].pred.conflict) begin
        alt = new snapshots[k];
        for (int s = 0; s < 2; s++) begin
          int i;
          i = alt.set_index(s, q[k].dom, q[k].addr);
          for (int w = 0; w < WAYS; w++)
            $display("  skew %0d set %0d way %0d valid %0d line %011h dom %0d entry %0d held %0d dirty %0d",
                     s, i, w, alt.tag_valid[s][i][w], alt.tag_addr[s][i][w], alt.tag_dom[s][i][w],
                     alt.tag_fptr[s][i][w], alt.ent_held[alt.tag_fptr[s][i][w]],
                     alt.ent_dirty[alt.tag_fptr[s][i][w]]);
        end
        foreach (q[j])
          if (q[j].pred != null)
            $display("  batch %0d: %s install %0d entry %0d conflict %0d victim %011h dom %0d hit %0d",
                     j, q[j].show(), q[j].pred.install, q[j].pred.entry, q[j].pred.conflict,
                     q[j].pred.victim_addr, q[j].pred.victim_dom, q[j].pred.hit);
      end
      fail($sformatf("install into entry %0d, model %s %0d from output %0d (seen entry drawn by output%s): %s",
                     dbl_stats_pkg::install_log[found].fptr,
                     q[k].pred.conflict ? "picks conflict entry" : "draws", q[k].pred.entry,
                     outputs_before[k], (near == "") ? " none near" : near, q[k].show()));
    end
  end
  for (int i = prior; i < last; i++)
    if (!used.exists(i))
      fail($sformatf("install of %011h domain %0d into entry %0d that the model does not predict",
                     dbl_stats_pkg::install_log[i].addr, dbl_stats_pkg::install_log[i].dom,
                     dbl_stats_pkg::install_log[i].fptr));
endfunction

task empty_restart();
  bring_up();
  sync_model_memory();
  set_memory(40);
  set_mode(WAYS, 0, plusarg_int("RELOC", 0));
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
  set_domain_part(8'd3, 1);
  set_domain_part(EMPTY_DOM, EMPTY_PART);
  apb_expect(REG_PART_REGIONS + 16'(16 * EMPTY_PART), 32'h0);
  fill_lines(8'd1, (ENTRIES < 64) ? 4 : 40);
  fill_lines(8'd3, (ENTRIES < 64) ? 4 : 40);
endtask

task test_conflict_empty_partition();
  ref_req q[$];
  ref_req r;
  ref_addr_t x;
  ref_addr_t addrs[$];
  ref_dom_t doms[$];
  int entries[$];
  ref_dom_t dom;
  ref_dom_t other;
  int spacing;
  int prior;
  int rounds;
  int s0;
  int s1;
  int k;
  longint gap;
  longint outputs_before[$];
  ref_model snapshots[$];
  ref_model snap;
  int errors_before;
  int failed_rounds;
  int lag;
  bit ready;
  // Every failing round is reported, up to a few errors each
  error_limit = 40;
  start_choice_watch();
  start_empty_watch();
  start_install_clock();
  empty_restart();
  rounds = plusarg_int("ROUNDS", 512);
  failed_rounds = 0;

  for (int round = 0; round < rounds; round++) begin
    spacing = round % 4;
    lag = (round / 16) % 4;
    dom = (round % 3 == 0) ? 8'd3 : 8'd1;
    other = (dom == 8'd1) ? 8'd3 : 8'd1;
    do x = rand_addr(); while (model.holds(EMPTY_DOM, x));
    s0 = model.set_index(0, EMPTY_DOM, x);
    s1 = model.set_index(1, EMPTY_DOM, x);
    ready = 0;
    for (int tries = 0; tries < 200 && !ready; tries++) begin
      empty_shape(x, dom);
      ready = empty_batch(round, dom, other, x, q);
      if (ready) break;

      // The generator moves on, and now and then a tag of the sets leaves so
      // that the installing domain's lines take its place
      if (tries % 4 == 3) begin
        set_tags(s0, s1, addrs, doms, entries);
        k = $urandom_range(addrs.size() - 1);
        check_serial(mk(REF_CLEAN_INV, addrs[k], doms[k]));
      end else begin
        filler_write(dom, '{s0}, '{s1});
      end
    end
    if (!ready) begin
      fail("stimulus: no batch without locked draws behind a full pair of sets");
      finish_test();
    end

    // M and H back to back, X after the spacing, the misses right behind
    $display("round %0d: M op %0d %s, %0d idle, H op %0d, %0d idle, X op %0d, then op %0d %s",
             round, q[0].op, in_sets(q[0], s0, s1) ? "in X's sets" : "elsewhere", lag, q[1].op,
             spacing, q[2].op, q[3].op, in_sets(q[3], s0, s1) ? "in X's sets" : "elsewhere");
    errors_before = errors;
    prior = dbl_stats_pkg::install_log.size();
    outputs_before.delete();
    snapshots.delete();
    empty_dec_at.delete();
    empty_fill_end.delete();
    start_batch();
    foreach (q[i]) begin
      if ((i == 1 && lag > 0) || (i == 2 && spacing > 0)) begin
        while (drv_q.size() != 0) @(negedge vif.clk);
        repeat (((i == 1) ? lag : spacing) - 1) @(negedge vif.clk);
      end
      outputs_before.push_back(model.gen_count);
      snap = new model;
      snapshots.push_back(snap);
      issue(q[i]);

      // M reads memory for 40 cycles, so its entry is held while the batch is
      // decided and is no conflict candidate
      if (i == 0 && q[0].pred.install && !q[0].full_line()) model.hold_entry(q[0].pred.entry, 1);
    end
    if (!q[2].pred.uncached || q[2].pred.outputs != 0)
      fail("model does not serve the empty partition's miss uncached without outputs");
    wait_idle(40000);
    if (q[0].pred.install) model.hold_entry(q[0].pred.entry, 0);
    empty_predict_again(q, prior, snapshots[0], outputs_before, snapshots);
    finish_batch();
    check_batch_installs(prior, q, outputs_before, snapshots);
    check_counters();
    apb_expect(REG_CNT_RELOC_ATTEMPTS, 32'(model.cnt_reloc_attempts));
    apb_expect(REG_CNT_RELOC_SUCCESS, 32'(model.cnt_reloc_success));
    domain_conflicts_expect(EMPTY_DOM);
    gap = choice_dec_at.exists(q[2].seq) ? choice_dec_at[q[2].seq] - q[1].accept_cycle : -1;
    $display("  M %s, H %s, accepted at %0d, %0d and %0d, X decided %0d cycles after H's acceptance",
             q[0].pred.conflict ? "conflict" : "miss", q[1].pred.hit ? "hit" : "miss",
             q[0].accept_cycle, q[1].accept_cycle, q[2].accept_cycle, gap);

    // After a failure the slice no longer follows the model, so it is reset
    // and the sweep goes on
    if (errors > errors_before) begin
      failed_rounds++;
      empty_restart();
      continue;
    end

    // Tags of X's sets still hit, X again, then placements of both partitions
    set_tags(s0, s1, addrs, doms, entries);
    for (int n = 0; n < EMPTY_REREAD && addrs.size() > 0; n++) begin
      k = $urandom_range(addrs.size() - 1);
      r = mk(REF_READ, addrs[k], doms[k]);
      serial_entry(r);
      if (!r.pred.hit) fail($sformatf("model misses tag %011h of the full sets", addrs[k]));
      addrs.delete(k);
      doms.delete(k);
    end
    serial_entry(mk(REF_READ, x, EMPTY_DOM));
    serial_explained(mk(REF_WRITE, pair_addr(dom, s0, s1), dom, rand_line()));
    serial_explained(mk(REF_READ, pair_addr(other, s0, s1), other));
    fill_lines(dom, 1);
    fill_lines(other, 1);
    serial_entry(mk(REF_WRITE, fresh_addr(EMPTY_DOM), EMPTY_DOM, rand_line(), rand_partial_be()));
    compare_memory();
    check_counters();
    if (errors > errors_before) begin
      failed_rounds++;
      empty_restart();
    end
  end
  if (failed_rounds > 0) $display("%0d of %0d rounds failed", failed_rounds, rounds);
  conflict_counters_expect('{8'd1, 8'd3, EMPTY_DOM});
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_part_test(string name, output bit found);
  found = 1;
  case (name)
    "walk_serial":                test_walk_serial();
    "walk_reset":                 test_walk_reset();
    "region_reassign":            test_region_reassign();
    "stash_partition":            test_stash_partition();
    "r6_min_raise":               test_r6_min_raise();
    "domain_move":                test_domain_move();
    "partition_shares":           test_partition_shares();
    "r11_reloc_isolation":        test_r11_reloc_isolation();
    "walker_hot_line":            test_walker_hot_line();
    "part_victim_stats":          test_part_victim_stats();
    "conflict_region_removed":    test_conflict_region_removed();
    "conflict_empty_partition":   test_conflict_empty_partition();
    default:                      found = 0;
  endcase
endtask
