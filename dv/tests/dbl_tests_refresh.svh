// =============================================================================
// dbl_tests_refresh.svh
// Key refresh and register tests
// =============================================================================

// -----------------------------------------------------------------------------
// Register map additions
// -----------------------------------------------------------------------------

localparam logic [15:0] RF_THRESHOLD          = 16'h000C;
localparam logic [15:0] RF_COMMAND            = 16'h0014;
localparam logic [15:0] RF_KEY_WORDS          = 16'h0040;
localparam logic [15:0] RF_PART_WEIGHT        = 16'h0104;
localparam logic [15:0] RF_PART_MIN           = 16'h0108;
localparam logic [15:0] RF_PART_MAX           = 16'h010C;
localparam logic [15:0] RF_CNT_RELOC_ATTEMPTS = 16'h0814;
localparam logic [15:0] RF_CNT_RELOC_SUCCESS  = 16'h0818;
localparam logic [15:0] RF_CNT_REFRESHES      = 16'h0824;
localparam logic [15:0] RF_CNT_DOMAIN         = 16'h0C00;

localparam int RF_CLEAR_DONE       = 0;
localparam int RF_KEYS_VALID       = 1;
localparam int RF_SHADOW_COMMITTED = 2;
localparam int RF_REFRESH_BUSY     = 3;
localparam int RF_WALK_BUSY        = 4;
localparam int RF_KEY_REQUEST      = 3;

// Wait states allowed on a read of a per-domain conflict counter
localparam int RF_DOMAIN_WAITS = 4;

// Longest RAM clear after reset
localparam int RF_CLEAR_CYCLES = ((SETS > 256) ? SETS : 256) + 8;

// -----------------------------------------------------------------------------
// Refresh test state
// -----------------------------------------------------------------------------

ref_key_t    rf_keys[3];
int          rf_key_sets;
int          rf_refreshes;
longint      rf_dom_conflicts[DOMAINS];
bit          rf_busy_seen;
longint      rf_walk_first;
longint      rf_last_busy;
longint      rf_max_waits;
ref_req      rf_sent[$];
longint      rf_win_walk[$];
longint      rf_win_busy[$];

// -----------------------------------------------------------------------------
// APB access with wait states
// -----------------------------------------------------------------------------

task rf_apb(bit write, logic [15:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
            output bit err, output int waits, input logic [3:0] strb = 4'hF,
            input logic [2:0] prot = 3'b000);
  vif.apb_psel <= 1;
  vif.apb_penable <= 0;
  vif.apb_pwrite <= write;
  vif.apb_paddr <= addr;
  vif.apb_pwdata <= wdata;
  vif.apb_pstrb <= write ? strb : 4'h0;
  vif.apb_pprot <= prot;
  @(posedge vif.clk);
  vif.apb_penable <= 1;
  waits = 0;
  @(posedge vif.clk);
  while (!vif.apb_pready && waits < 32) begin
    waits++;
    @(posedge vif.clk);
  end
  rdata = vif.apb_prdata;
  err = vif.apb_pslverr;
  vif.apb_psel <= 0;
  vif.apb_penable <= 0;
endtask

// Write expected to fail with PSLVERR
task rf_write_err(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  logic [31:0] rdata;
  bit err;
  int waits;
  rf_apb(1, addr, data, rdata, err, waits, strb);
  if (!err)
    fail($sformatf("APB write %04h=%08h strobes %h accepted, expected PSLVERR", addr, data, strb));
  if (waits != 0) fail($sformatf("APB write %04h took %0d wait states", addr, waits));
endtask

task rf_read_err(logic [15:0] addr);
  logic [31:0] rdata;
  bit err;
  int waits;
  rf_apb(0, addr, '0, rdata, err, waits);
  if (!err) fail($sformatf("APB read of unmapped %04h returned no PSLVERR", addr));
endtask

task rf_domain_read(int dom, output logic [31:0] value);
  bit err;
  int waits;
  rf_apb(0, RF_CNT_DOMAIN + 16'(4 * dom), '0, value, err, waits);
  if (err) fail($sformatf("CNT_DOMAIN_CONFLICTS[%0d] read returned PSLVERR", dom));
  if (waits > RF_DOMAIN_WAITS)
    fail($sformatf("CNT_DOMAIN_CONFLICTS[%0d] read took %0d wait states, limit %0d", dom, waits,
                   RF_DOMAIN_WAITS));
  if (waits > rf_max_waits) rf_max_waits = waits;
endtask

task rf_domain_expect(int dom, longint value);
  logic [31:0] seen;
  rf_domain_read(dom, seen);
  if (seen !== 32'(value))
    fail($sformatf("CNT_DOMAIN_CONFLICTS[%0d] reads %0d, expected %0d", dom, seen, value));
endtask

// -----------------------------------------------------------------------------
// Keys and refresh
// -----------------------------------------------------------------------------

function void rf_next_keys();
  for (int i = 0; i < 3; i++)
    rf_keys[i] = mix64(64'(seed) * 64'd131 + 64'(rf_key_sets) * 64'd7 + 64'(i) + 64'h77);
  rf_key_sets++;
endfunction

// Loads a new shadow set and commits it; with keys active it waits for a refresh
task rf_commit_keys(bit expect_committed = 1);
  rf_next_keys();
  for (int i = 0; i < 3; i++) begin
    apb_write(RF_KEY_WORDS + 16'(8 * i), rf_keys[i][31:0]);
    apb_write(RF_KEY_WORDS + 16'(8 * i + 4), rf_keys[i][63:32]);
  end
  apb_write(REG_KEY_COMMIT, 32'h1);
  if (expect_committed) begin
    repeat (2) @(posedge vif.clk);
    apb_expect(REG_STATUS, 32'h1 << RF_SHADOW_COMMITTED, 32'h1 << RF_SHADOW_COMMITTED);
  end
endtask

// Applies the refresh to the model and adds its write-backs to the batch
function ref_req rf_model_refresh();
  ref_req marker;
  marker = new();
  marker.pred = new();
  model.refresh(rf_keys[0], rf_keys[1], rf_keys[2], marker.pred);
  rf_refreshes++;
  review_batch.push_back(marker);
  return marker;
endfunction

// Polls STATUS until REFRESH_BUSY is clear
task rf_wait_refresh(longint timeout = 400000);
  logic [31:0] status;
  longint limit;
  limit = vif.cycle + timeout;
  rf_busy_seen = 0;
  rf_walk_first = -1;
  rf_last_busy = -1;
  do begin
    apb_read(REG_STATUS, status);
    if (status[RF_REFRESH_BUSY]) begin
      rf_busy_seen = 1;
      rf_last_busy = vif.cycle;
    end
    if (status[RF_WALK_BUSY] && rf_walk_first < 0) rf_walk_first = vif.cycle;
    if (status[RF_WALK_BUSY] && !status[RF_REFRESH_BUSY] && rf_busy_seen)
      fail("WALK_BUSY set after REFRESH_BUSY cleared");
    if (vif.cycle > limit) begin
      fail($sformatf("refresh not finished after %0d cycles, STATUS %08h", timeout, status));
      finish_test();
    end
  end while (status[RF_REFRESH_BUSY]);
endtask

task rf_check_after_refresh();
  apb_expect(REG_STATUS, 32'h3, 32'h1F);
  apb_expect(RF_CNT_REFRESHES, 32'(rf_refreshes));
  apb_expect(REG_CNT_CONFLICTS, 32'h0);
endtask

// Serialized refresh by command, every write-back predicted
task rf_refresh_serial();
  ref_req marker;
  start_batch();
  marker = rf_model_refresh();
  apb_write(RF_COMMAND, 32'h1);
  rf_wait_refresh();
  if (marker.pred.writes.size() > 0 && !rf_busy_seen)
    fail("STATUS.REFRESH_BUSY not seen during a refresh with dirty lines");
  if (marker.pred.writes.size() > 0 && rf_walk_first < 0)
    fail("STATUS.WALK_BUSY not seen during a refresh with dirty lines");
  settle_writes(marker.pred.writes.size());
  compare_batch_axi();
  compare_memory();
  rf_check_after_refresh();
  $display("refresh %0d: %0d write-backs", rf_refreshes, marker.pred.writes.size());
endtask

// -----------------------------------------------------------------------------
// Stimulus helpers
// -----------------------------------------------------------------------------

// Lines of the given domains held by the model
function void rf_held(ref_dom_t doms[$], output ref_addr_t addrs[$], output ref_dom_t owners[$]);
  addrs.delete();
  owners.delete();
  for (int e = 0; e < ENTRIES; e++) begin
    if (!model.ent_valid[e]) continue;
    foreach (doms[i]) begin
      if (entry_dom(e) == doms[i]) begin
        addrs.push_back(entry_addr(e));
        owners.push_back(doms[i]);
      end
    end
  end
endfunction

// Serialized fill without conflicts, about half of it dirty
task rf_fill(ref_dom_t doms[$], int count);
  ref_dom_t dom;
  ref_addr_t a;
  for (int i = 0; i < count; i++) begin
    dom = doms[$urandom_range(doms.size() - 1)];
    a = fresh_addr(dom);
    case ($urandom_range(3))
      0: check_read(a, dom);
      1: check_write(a, dom, rand_line(), rand_partial_be());
      default: check_write(a, dom, rand_line());
    endcase
  end
endtask

// Serialized mixed run on lines that hit or install without a conflict
task rf_mixed_serial(ref_dom_t doms[$], int count, ref_addr_t pool[$]);
  ref_dom_t dom;
  ref_addr_t a;
  ref_req r;
  for (int i = 0; i < count; i++) begin
    dom = doms[$urandom_range(doms.size() - 1)];
    a = pool[$urandom_range(pool.size() - 1)];
    if (!model.holds(dom, a) && sets_full(model, dom, a)) a = fresh_addr(dom);
    case ($urandom_range(9))
      0, 1, 2, 3: r = mk(REF_READ, a, dom);
      4, 5:       r = mk(REF_WRITE, a, dom, rand_line());
      6, 7:       r = mk(REF_WRITE, a, dom, rand_line(), rand_partial_be());
      8:          r = mk(REF_STASH, a, dom, rand_line(), rand_be());
      default:    r = mk(REF_CLEAN_INV, a, dom);
    endcase
    serial(r);
  end
endtask

// Fills both candidate sets of the address with lines of the domain
task rf_fill_sets(ref_dom_t dom, ref_addr_t a);
  int set0;
  int set1;
  int n;
  set0 = model.set_index(0, dom, a);
  set1 = model.set_index(1, dom, a);
  n = 0;
  while (!sets_full(model, dom, a) && n < 400) begin
    check_write(same_sets_addr(dom, set0, set1), dom, rand_line());
    n++;
  end
  if (!sets_full(model, dom, a)) begin
    fail("candidate sets never filled");
    finish_test();
  end
endtask

// Serialized request that must be a conflict event
task rf_conflict(ref_dom_t dom, ref_addr_t a, int op = REF_READ);
  ref_req r;
  r = (op == REF_READ) ? mk(REF_READ, a, dom) : mk(op, a, dom, rand_line(), rand_partial_be());
  check_serial(r);
  if (!r.pred.conflict) fail("model did not predict a conflict");
  rf_dom_conflicts[dom]++;
endtask

// Region walks must end before a removed region is given to another partition
task rf_wait_walk(longint timeout = 200000);
  logic [31:0] status;
  longint limit;
  limit = vif.cycle + timeout;
  do begin
    apb_read(REG_STATUS, status);
    if (vif.cycle > limit) begin
      fail("region walk never ended");
      finish_test();
    end
  end while (status[RF_WALK_BUSY]);
endtask

// Partition 1 owns the last region and takes the conflicting domain, so the
// filled sets hold no conflict candidate and every conflict is served uncached
task rf_conflict_partitions();
  set_regions(0, 16'h7FFF);
  rf_wait_walk();
  set_regions(1, 16'h8000);
endtask

// A conflict of the request would have a conflict candidate
function bit rf_has_candidate(ref_dom_t dom, ref_addr_t a);
  logic [15:0] bitmap;
  int set;
  int e;
  if (model.holds(dom, a) || !sets_full(model, dom, a)) return 0;
  bitmap = model.part_regions[model.domain_part[dom]];
  for (int s = 0; s < 2; s++) begin
    set = model.set_index(s, dom, a);
    for (int w = 0; w < model.usable_ways; w++) begin
      e = model.tag_fptr[s][set][w];
      if (model.tag_valid[s][set][w] && bitmap[e >> REF_OFFSET_W]) return 1;
    end
  end
  return 0;
endfunction

// Cleared counters are not known to the model
function void rf_clear_counts();
  foreach (rf_dom_conflicts[d]) rf_dom_conflicts[d] = 0;
  rf_refreshes = 0;
endfunction

// Reads every held line of the domains once; each must go to memory
task rf_expect_all_miss(ref_addr_t addrs[$], ref_dom_t owners[$], int limit = 200);
  ref_req r;
  foreach (addrs[i]) begin
    if (i >= limit) break;
    if (model.holds(owners[i], addrs[i])) begin
      fail($sformatf("model still holds %011h of domain %0d after the refresh", addrs[i],
                     owners[i]));
      continue;
    end
    if (sets_full(model, owners[i], addrs[i])) continue;
    r = mk(REF_READ, addrs[i], owners[i]);
    check_serial(r);
    if (r.pred.hit || count_reads(addrs[i]) != 1)
      fail($sformatf("line %011h of domain %0d not read from memory after the refresh",
                     addrs[i], owners[i]));
  end
endtask

// -----------------------------------------------------------------------------
// Refresh by command, placements under the new keys
// -----------------------------------------------------------------------------

task test_refresh_command();
  ref_dom_t doms[$];
  ref_dom_t owners[$];
  ref_addr_t addrs[$];
  ref_addr_t err_line;
  ref_addr_t pool[$];
  logic [15:0] bitmap;
  logic [31:0] lo;
  logic [31:0] hi;
  ref_req r;
  int fill;
  bring_up();
  rf_clear_counts();
  apb_write(REG_IRQ_ENABLE, 32'h1 << IRQ_MEM_WRITE_ERR);
  doms = '{8'd1, 8'd2, 8'd7};
  fill = (ENTRIES < 64) ? ENTRIES / 2 : 120;
  rf_fill(doms, fill);

  // One dirty line fails its write-back during the walk
  err_line = '0;
  for (int e = 0; e < ENTRIES && err_line == '0; e++)
    if (model.ent_valid[e] && model.ent_dirty[e]) err_line = entry_addr(e);
  if (err_line != '0) add_write_error(err_line);

  // A commit alone changes no placement
  rf_commit_keys();
  rf_held(doms, addrs, owners);
  foreach (addrs[i]) begin
    if (i >= 8) break;
    r = mk(REF_READ, addrs[i], owners[i]);
    check_serial(r);
    if (!r.pred.hit) fail("held line not predicted to hit before the refresh");
  end

  rf_refresh_serial();

  // Write-back error reported, refresh finished anyway
  if (err_line != '0) begin
    apb_expect(REG_IRQ_STATUS, 32'h1 << IRQ_MEM_WRITE_ERR, 32'hF);
    if (vif.irq !== 1'b1) fail("interrupt not raised for the failed write-back of the walk");
    apb_read(REG_ERR_ADDR_LO, lo);
    apb_read(REG_ERR_ADDR_HI, hi);
    if ({hi[9:0], lo} !== err_line)
      fail($sformatf("ERR_ADDR holds %03h%08h, expected %011h", hi[9:0], lo, err_line));
    apb_write(REG_IRQ_STATUS, 32'h1 << IRQ_MEM_WRITE_ERR);
  end

  // Old lines miss
  foreach (addrs[i]) begin
    if (addrs[i] == err_line) begin
      addrs.delete(i);
      owners.delete(i);
      break;
    end
  end
  rf_expect_all_miss(addrs, owners);

  // Placements and victims under the new keys in a small partition
  bitmap = (ENTRIES < 64) ? 16'h00F0 : 16'h0010;
  set_regions(0, ~bitmap);
  rf_wait_walk();
  set_regions(1, bitmap);
  doms = '{8'd3, 8'd4};
  set_domain_part(3, 1);
  set_domain_part(4, 1);
  rf_commit_keys();
  rf_refresh_serial();
  if (model.gen_count != 0) fail("model generator not restarted");
  for (int i = 0; i < ((ENTRIES < 64) ? 24 : 3 * ENTRIES / 16); i++) pool.push_back(rand_addr());
  rf_mixed_serial(doms, (ENTRIES < 64) ? 300 : 400, pool);
  $display("after the refresh: installs %0d evictions %0d write-backs %0d", model.cnt_installs,
           model.cnt_evictions, model.cnt_writebacks);
  if (ENTRIES < 64 && model.cnt_evictions == 0) fail("stimulus: no eviction under the new keys");
  compare_memory();
  check_counters();
  apb_expect(RF_CNT_REFRESHES, 32'(rf_refreshes));
endtask

// -----------------------------------------------------------------------------
// Refresh by the conflict threshold (formal size)
// -----------------------------------------------------------------------------

task test_refresh_threshold();
  ref_dom_t dom;
  ref_addr_t a;
  ref_req r;
  ref_req marker;
  int threshold;
  logic [31:0] status;
  bring_up();
  rf_clear_counts();
  dom = 8'd2;
  threshold = 3;
  rf_conflict_partitions();
  apb_expect(REG_MODE, 32'(WAYS), 32'h3F);
  apb_write(RF_THRESHOLD, 32'(threshold));
  apb_expect(RF_THRESHOLD, 32'(threshold));
  rf_commit_keys();

  // Both sets filled while the domain is in partition 0, then moved
  a = rand_addr();
  rf_fill_sets(dom, a);
  set_domain_part(dom, 1);

  // Conflicts below the threshold
  for (int k = 1; k < threshold; k++) begin
    rf_conflict(dom, a, (k % 2) ? REF_READ : REF_WRITE);
    apb_expect(REG_CNT_CONFLICTS, 32'(k));
    rf_domain_expect(dom, rf_dom_conflicts[dom]);
    apb_expect(REG_STATUS, 32'h0, 32'h1 << RF_REFRESH_BUSY);
  end

  // The conflict that reaches the threshold starts the refresh
  start_batch();
  r = mk(REF_READ, a, dom);
  issue(r);
  if (!r.pred.conflict) fail("model did not predict the last conflict");
  rf_dom_conflicts[dom]++;
  marker = rf_model_refresh();
  wait_done(r);
  rf_wait_refresh();
  settle_writes(r.pred.writes.size() + marker.pred.writes.size());
  compare_batch_axi();
  compare_memory();
  rf_check_after_refresh();
  rf_domain_expect(dom, rf_dom_conflicts[dom]);
  check_counters();

  // Threshold reached again without a committed set: the refresh waits for keys
  apb_write(REG_IRQ_ENABLE, 32'h1 << RF_KEY_REQUEST);
  a = rand_addr();
  set_domain_part(dom, 0);
  rf_fill_sets(dom, a);
  set_domain_part(dom, 1);
  for (int k = 1; k <= threshold; k++) rf_conflict(dom, a);
  repeat (4) @(posedge vif.clk);
  apb_read(REG_STATUS, status);
  if (!status[RF_REFRESH_BUSY]) fail("threshold reached again without REFRESH_BUSY");
  apb_expect(REG_IRQ_STATUS, 32'h1 << RF_KEY_REQUEST, 32'h1 << RF_KEY_REQUEST);
  if (vif.irq !== 1'b1) fail("KEY_REQUEST interrupt not raised");
  apb_expect(REG_CNT_CONFLICTS, 32'(threshold));

  // A conflict while the refresh waits adds nothing
  rf_conflict(dom, a);
  rf_commit_keys(0);
  start_batch();
  marker = rf_model_refresh();
  rf_wait_refresh();
  settle_writes(marker.pred.writes.size());
  compare_batch_axi();
  rf_check_after_refresh();
  rf_domain_expect(dom, rf_dom_conflicts[dom]);
  apb_write(REG_IRQ_STATUS, 32'h1 << RF_KEY_REQUEST);
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'hF);
  repeat (2) @(posedge vif.clk);
  if (vif.irq !== 1'b0) fail("interrupt high after KEY_REQUEST cleared");

  // Threshold zero disables it
  apb_write(RF_THRESHOLD, 32'h0);
  a = rand_addr();
  set_domain_part(dom, 0);
  rf_fill_sets(dom, a);
  set_domain_part(dom, 1);
  for (int k = 0; k < threshold + 2; k++) rf_conflict(dom, a);
  apb_expect(REG_STATUS, 32'h0, 32'h1 << RF_REFRESH_BUSY);
  apb_expect(REG_CNT_CONFLICTS, 32'(threshold + 2));
  apb_expect(RF_CNT_REFRESHES, 32'(rf_refreshes));
  rf_domain_expect(dom, rf_dom_conflicts[dom]);
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Refresh requested without a committed set (KEY_REQUEST)
// -----------------------------------------------------------------------------

task test_refresh_key_request();
  ref_dom_t doms[$];
  ref_dom_t owners[$];
  ref_addr_t addrs[$];
  ref_req r;
  logic [31:0] status;
  bring_up();
  rf_clear_counts();
  doms = '{8'd5, 8'd6};
  rf_fill(doms, (ENTRIES < 64) ? ENTRIES / 2 : 60);

  // Cause raised but masked
  apb_write(RF_COMMAND, 32'h1);
  repeat (4) @(posedge vif.clk);
  apb_read(REG_STATUS, status);
  if (!status[RF_REFRESH_BUSY]) fail("REFRESH_BUSY not set by the command");
  if (status[RF_WALK_BUSY]) fail("walk started without a committed key set");
  apb_expect(REG_IRQ_STATUS, 32'h1 << RF_KEY_REQUEST, 32'hF);
  if (vif.irq !== 1'b0) fail("interrupt high with KEY_REQUEST not enabled");
  apb_write(REG_IRQ_ENABLE, 32'h1 << RF_KEY_REQUEST);
  repeat (2) @(posedge vif.clk);
  if (vif.irq !== 1'b1) fail("KEY_REQUEST interrupt not raised once enabled");

  // Requests are still served while the refresh waits
  rf_held(doms, addrs, owners);
  foreach (addrs[i]) begin
    if (i >= 6) break;
    r = mk(REF_READ, addrs[i], owners[i]);
    check_serial(r);
    if (!r.pred.hit) fail("held line not predicted to hit while the refresh waits");
  end
  rf_fill(doms, 4);

  // A second command adds nothing
  apb_write(RF_COMMAND, 32'h1);
  apb_expect(RF_CNT_REFRESHES, 32'h0);

  // Keys committed: the refresh runs
  rf_held(doms, addrs, owners);
  rf_commit_keys(0);
  start_batch();
  void'(rf_model_refresh());
  rf_wait_refresh();
  settle_writes(review_batch[0].pred.writes.size());
  compare_batch_axi();
  compare_memory();
  rf_check_after_refresh();
  repeat (200) @(posedge vif.clk);
  apb_expect(RF_CNT_REFRESHES, 32'h1);
  apb_expect(REG_STATUS, 32'h0, 32'h1 << RF_REFRESH_BUSY);

  // Cause stays until cleared
  apb_expect(REG_IRQ_STATUS, 32'h1 << RF_KEY_REQUEST, 32'hF);
  apb_write(REG_IRQ_STATUS, 32'h1 << RF_KEY_REQUEST);
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'hF);
  repeat (2) @(posedge vif.clk);
  if (vif.irq !== 1'b0) fail("interrupt high after KEY_REQUEST cleared");
  rf_expect_all_miss(addrs, owners);
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Refresh requested before the RAM clear ends (finding R5)
// -----------------------------------------------------------------------------

// Commands a refresh in the first cycle after reset and checks that nothing
// reaches memory before the refresh has run under a committed set
task rf_refresh_from_reset(bit remove_region);
  logic [31:0] status;
  bit held;
  bit err;
  int waits;
  longint deadline;
  ref_req marker;
  rf_apb(1, RF_COMMAND, 32'h1, status, err, waits);
  if (err) fail("refresh command in the first cycle after reset returned PSLVERR");
  if (remove_region) set_regions(0, 16'hFFFE);
  rf_refreshes = 0;
  mem.clear_logs();
  deadline = reset_release_cycle + RF_CLEAR_CYCLES + 8;
  status = '0;
  held = 1;
  while (!status[RF_CLEAR_DONE]) begin
    apb_read(REG_STATUS, status);
    if (!status[RF_REFRESH_BUSY] && held) fail("REFRESH_BUSY not set while the request is held");
    held = status[RF_REFRESH_BUSY];
    if (vif.cycle > deadline) begin
      fail("RAM clear not done in time");
      break;
    end
  end

  // First commit makes the keys active; the refresh still waits
  load_keys();
  repeat (200) @(posedge vif.clk);
  apb_read(REG_STATUS, status);
  if (!status[RF_REFRESH_BUSY] || !status[RF_KEYS_VALID] || status[RF_SHADOW_COMMITTED])
    fail($sformatf("STATUS %08h after the first commit, expected a waiting refresh", status));
  apb_expect(REG_IRQ_STATUS, 32'h1 << RF_KEY_REQUEST, 32'h1 << RF_KEY_REQUEST);
  if (mem.ar_log.size() != 0 || mem.aw_log.size() != 0)
    fail($sformatf("%0d reads and %0d writes reached memory before any request",
                   mem.ar_log.size(), mem.aw_log.size()));

  // Second commit: the refresh walks an empty cache
  rf_commit_keys();
  start_batch();
  marker = rf_model_refresh();
  rf_wait_refresh();
  repeat (100) @(posedge vif.clk);
  if (mem.ar_log.size() != 0 || mem.aw_log.size() != 0)
    fail($sformatf("refresh after reset made %0d reads and %0d writes, expected none",
                   mem.ar_log.size(), mem.aw_log.size()));
  rf_check_after_refresh();
  apb_write(REG_IRQ_STATUS, 32'h1 << RF_KEY_REQUEST);
endtask

task test_refresh_after_reset();
  ref_dom_t doms[$];
  ref_addr_t pool[$];

  // From the random start state of every RAM
  rf_clear_counts();
  assert_reset(8);
  rf_refresh_from_reset(0);
  doms = '{8'd1, 8'd9};
  for (int i = 0; i < 16; i++) pool.push_back(rand_addr());
  rf_mixed_serial(doms, 40, pool);
  compare_memory();

  // Dirty lines left in the RAMs by a reset
  rf_fill(doms, (ENTRIES < 64) ? ENTRIES : 100);
  if (model.dirty_entries() == 0) fail("stimulus: no dirty line before the reset");
  assert_reset(3);
  sync_model_memory();
  rf_refresh_from_reset(1);
  rf_mixed_serial(doms, 40, pool);
  compare_memory();
endtask

// -----------------------------------------------------------------------------
// Requests sent during refreshes under load
// -----------------------------------------------------------------------------

task rf_traffic(ref_addr_t pool[$], int count, int domains);
  ref_req r;
  for (int i = 0; i < count && !traffic_stop; i++) begin
    r = random_request(pool, domains, 0);
    rf_sent.push_back(r);
    send(r);
    if ($urandom_range(3) == 0) repeat ($urandom_range(4)) @(posedge vif.clk);
    while (drv_q.size() > 8 && !traffic_stop) @(posedge vif.clk);
  end
endtask

// Requests accepted once the walk was seen are answered after the refresh
function void rf_check_held(longint walk_first, longint last_busy, output int accepted);
  accepted = 0;
  if (walk_first < 0) return;
  foreach (rf_sent[i]) begin
    if (rf_sent[i].seq == 0 || rf_sent[i].accept_cycle < walk_first) continue;
    if (rf_sent[i].accept_cycle <= last_busy) accepted++;
    if (rf_sent[i].done && rf_sent[i].done_cycle < last_busy - 1)
      fail($sformatf("request accepted in cycle %0d during the walk answered in cycle %0d, refresh busy until %0d: %s",
                     rf_sent[i].accept_cycle, rf_sent[i].done_cycle, last_busy,
                     rf_sent[i].show()));
  end
endfunction

task test_refresh_traffic();
  ref_addr_t pool[$];
  int accepted;
  int count;
  bring_up();
  rf_clear_counts();
  setup_partitions();
  rf_wait_walk();
  serial_mode = 0;
  randomize_memory();
  rsp_ready_pct = $urandom_range(100, 60);
  if (!$value$plusargs("COUNT=%d", count)) count = 3000;
  build_pool(pool, (ENTRIES < 64) ? 2 * ENTRIES : 160);
  traffic_stop = 0;
  fork
    rf_traffic(pool, count, 6);
    begin
      for (int k = 0; k < 3; k++) begin
        repeat ($urandom_range(1500, 400)) @(posedge vif.clk);
        rf_commit_keys();
        repeat ($urandom_range(200)) @(posedge vif.clk);
        apb_write(RF_COMMAND, 32'h1);
        rf_refreshes++;
        rf_wait_refresh();
        rf_check_held(rf_walk_first, rf_last_busy, accepted);
        rf_win_walk.push_back(rf_walk_first);
        rf_win_busy.push_back(rf_last_busy);
        $display("refresh %0d: walk seen at %0d, busy until %0d, %0d requests accepted meanwhile",
                 k + 1, rf_walk_first, rf_last_busy, accepted);
        apb_expect(RF_CNT_REFRESHES, 32'(rf_refreshes));
        apb_expect(REG_STATUS, 32'h3, 32'h1F);
      end
      traffic_stop = 1;
    end
  join
  wait_idle(200000);
  foreach (rf_win_walk[k]) rf_check_held(rf_win_walk[k], rf_win_busy[k], accepted);
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Refresh with every tracker busy
// -----------------------------------------------------------------------------

task test_refresh_outstanding();
  ref_addr_t lines[$];
  ref_addr_t err_line;
  ref_addr_t a;
  ref_addr_t old_lines[$];
  ref_dom_t old_doms[$];
  bit queued[ref_addr_t];
  ref_req r;
  longint limit;
  int outstanding;
  int accepted;
  bring_up();
  rf_clear_counts();
  serial_mode = 0;
  set_memory(60);

  // Dirty lines across the cache, full-line writes from four domains
  for (int i = 0; i < ((ENTRIES < 64) ? ENTRIES : 600); i++) begin
    a = rand_addr();
    send(mk(REF_WRITE, a, 8'($urandom_range(3)), rand_line()));
  end
  wait_idle(200000);
  rf_commit_keys();

  // One miss per tracker, with merged requests and a read error among them
  mem.rd_latency = 600;
  mem.wr_latency = 150;
  for (int i = 0; i < TRACKERS; i++) lines.push_back(rand_addr());
  err_line = lines[5];
  add_read_error(err_line);
  foreach (lines[i]) begin
    r = mk(REF_READ, lines[i], 8'(i % 4));
    if (lines[i] == err_line) r.exp_status = ST_MEM_ERR;
    rf_sent.push_back(r);
    send(r);
  end
  // Every tracker is taken, so these wait in their queues and are admitted
  // after the refresh, under the new keys. Their lines are left out of the
  // checks of old lines below.
  for (int i = 0; i < 8; i++) begin
    a = lines[4 * i + 1];
    queued[a] = 1;
    r = mk(REF_WRITE, a, 8'((4 * i + 1) % 4), rand_line(), rand_partial_be());
    if (a == err_line) r = mk(REF_READ, a, 8'(i % 4));
    if (a == err_line) r.exp_status = ST_MEM_ERR;
    rf_sent.push_back(r);
    send(r);
    r = mk(REF_READ, a, 8'((i + 2) % 4));
    if (a == err_line) r.exp_status = ST_MEM_ERR;
    rf_sent.push_back(r);
    send(r);
  end
  r = mk(REF_READ, err_line, 8'd3);
  r.exp_status = ST_MEM_ERR;
  rf_sent.push_back(r);
  send(r);

  limit = vif.cycle + 3000;
  while (mem.reads.size() < TRACKERS && vif.cycle < limit) @(posedge vif.clk);
  outstanding = mem.reads.size();
  $display("%0d memory reads outstanding when the refresh is commanded", outstanding);
  if (outstanding < TRACKERS) fail($sformatf("stimulus: only %0d misses outstanding", outstanding));

  // Refresh, and more requests while it runs
  apb_write(RF_COMMAND, 32'h1);
  rf_refreshes++;
  fork
    rf_wait_refresh();
    begin
      repeat (20) @(posedge vif.clk);
      for (int i = 0; i < 8; i++) begin
        queued[lines[i + 8]] = 1;
        r = mk(REF_READ, lines[i + 8], 8'(i % 4));
        rf_sent.push_back(r);
        send(r);
      end
    end
  join
  rf_check_held(rf_walk_first, rf_last_busy, accepted);
  wait_idle(200000);
  rf_check_after_refresh();

  // Dirty data reached memory without any Clean-Invalidate
  if (!mem.quiet()) fail("memory transfers outstanding after the refresh ended");
  foreach (shadow[x])
    if (!queued.exists(x) && !mem.write_pending(x) && mem.read_line(x) !== shadow[x])
      fail($sformatf("memory at %011h after the refresh differs from the data written", x));

  // No old line hits
  mem.rd_latency = 60;
  mem.wr_latency = 60;
  foreach (touched[d, x]) begin
    if (queued.exists(x) || old_lines.size() >= 200) continue;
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
// Register reset values
// -----------------------------------------------------------------------------

task rf_expect_reset_values(bit clear_ended);
  logic [31:0] cfg;
  cfg = {8'(TRACKERS), 3'd0, 5'($clog2(ENTRIES)), 4'd0, 4'(WAYS), 3'd0, 5'($clog2(SETS))};
  apb_expect(REG_ID, ID_VALUE);
  apb_expect(REG_CONFIG, cfg);
  apb_expect(REG_MODE, 32'(WAYS), 32'h13F);
  apb_expect(RF_THRESHOLD, 32'h0);
  apb_expect(REG_STATUS, clear_ended ? 32'h1 : 32'h0, 32'h1F);
  apb_expect(RF_COMMAND, 32'h0);
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'hF);
  apb_expect(REG_IRQ_ENABLE, 32'h0, 32'hF);
  for (int i = 0; i < 7; i++) apb_expect(RF_KEY_WORDS + 16'(4 * i), 32'h0);
  for (int p = 0; p < PARTITIONS; p++) begin
    apb_expect(REG_PART_REGIONS + 16'(16 * p), (p == 0) ? 32'hFFFF : 32'h0, 32'hFFFF);
    apb_expect(RF_PART_WEIGHT + 16'(16 * p), 32'h1, 32'hF);
    apb_expect(RF_PART_MIN + 16'(16 * p), 32'h0, 32'h3F);
    apb_expect(RF_PART_MAX + 16'(16 * p), 32'(TRACKERS), 32'h3F);
  end
  for (int d = 0; d < DOMAINS; d++) apb_expect(REG_DOMAIN_PART + 16'(4 * d), 32'h0, 32'hF);
  for (int i = 0; i < 12; i++) apb_expect(REG_CNT_HITS + 16'(4 * i), 32'h0);
  if (clear_ended)
    for (int d = 0; d < DOMAINS; d++) rf_domain_expect(d, 0);
endtask

task rf_wait_clear();
  logic [31:0] status;
  longint deadline;
  deadline = reset_release_cycle + RF_CLEAR_CYCLES + 8;
  status = '0;
  while (!status[RF_CLEAR_DONE]) begin
    apb_read(REG_STATUS, status);
    if (vif.cycle > deadline) begin
      fail("RAM clear not done in time");
      finish_test();
    end
  end
endtask

task test_reg_reset_values();
  ref_dom_t dom;
  ref_addr_t a;

  // From the random start state; the clear takes longer than this first pass
  rf_clear_counts();
  assert_reset(8);
  apb_expect(REG_STATUS, 32'h0, 32'h1F);
  apb_expect(REG_ID, ID_VALUE);
  rf_wait_clear();
  rf_expect_reset_values(1);

  // Everything changed, then reset again
  load_keys();
  wait_port_ready();
  dom = 8'd4;
  rf_conflict_partitions();
  a = rand_addr();
  rf_fill_sets(dom, a);
  set_domain_part(dom, 1);
  rf_conflict(dom, a);
  rf_conflict(dom, a);
  rf_domain_expect(dom, 2);
  set_mode(WAYS, 1);
  apb_write(RF_THRESHOLD, 32'd77);
  apb_write(REG_IRQ_ENABLE, 32'hF);
  apb_write(RF_PART_WEIGHT + 16'd32, 32'd9);
  apb_write(RF_PART_MAX + 16'd48, 32'd3);
  apb_write(RF_PART_MIN + 16'd48, 32'd1);
  set_domain_part(200, 7);
  rf_commit_keys();
  apb_write(RF_COMMAND, 32'h1);
  repeat (3) @(posedge vif.clk);
  assert_reset(4);
  sync_model_memory();
  rf_wait_clear();
  rf_expect_reset_values(1);
endtask

// -----------------------------------------------------------------------------
// Register access types
// -----------------------------------------------------------------------------

task test_reg_access();
  logic [15:0] ro[$];
  logic [15:0] unmapped[$];
  logic [31:0] prior;
  logic [31:0] later;
  logic [31:0] rdata;
  bit err;
  int waits;
  ref_req r;
  bring_up();

  // Read-only registers refuse writes and keep their value
  serial_write(pool_addr(11, 1), 8'd1, rand_line());
  serial_read(pool_addr(11, 2), 8'd1);
  ro = '{REG_ID, REG_CONFIG, REG_STATUS, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI};
  for (int i = 0; i < 12; i++) ro.push_back(REG_CNT_HITS + 16'(4 * i));
  foreach (ro[i]) begin
    apb_read(ro[i], prior);
    rf_write_err(ro[i], ~prior);
    apb_read(ro[i], later);
    if (later !== prior) fail($sformatf("read-only %04h changed from %08h to %08h", ro[i], prior,
                                         later));
  end
  for (int d = 0; d < DOMAINS; d += 51) begin
    rf_domain_read(d, prior);
    rf_write_err(RF_CNT_DOMAIN + 16'(4 * d), 32'hFFFF_FFFF);
    rf_domain_read(d, later);
    if (later !== prior) fail($sformatf("CNT_DOMAIN_CONFLICTS[%0d] changed by a write", d));
  end

  // Addresses outside the map
  unmapped = '{16'h0028, 16'h002C, 16'h003C, 16'h005C, 16'h0060, 16'h00FC, 16'h0200,
               16'h02F0, 16'h03FC, 16'h0830, 16'h0BFC, 16'h1000, 16'h8000, 16'hFFFC};
  foreach (unmapped[i]) begin
    rf_read_err(unmapped[i]);
    rf_write_err(unmapped[i], 32'hFFFF_FFFF);
  end
  rf_expect_config_unchanged();

  // Bits 1:0 of the address and PPROT are ignored
  rf_apb(0, REG_ID | 16'h3, '0, rdata, err, waits, 4'h0, 3'b111);
  if (err || rdata !== ID_VALUE) fail("ID read with address bits 1:0 set or PPROT set failed");
  rf_apb(1, REG_IRQ_ENABLE | 16'h2, 32'h5, rdata, err, waits, 4'hF, 3'b101);
  if (err) fail("IRQ_ENABLE write with address bits 1:0 set returned PSLVERR");
  apb_expect(REG_IRQ_ENABLE, 32'h5, 32'hF);

  // Write data outside the fields is ignored
  apb_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  apb_expect(REG_IRQ_ENABLE, 32'hF, 32'hF);
  apb_write(REG_IRQ_ENABLE, 32'h0);
  apb_write(REG_MODE, 32'hFFFF_FE00 | 32'(WAYS));
  apb_expect(REG_MODE, 32'(WAYS), 32'h13F);
  apb_write(REG_DOMAIN_PART + 16'd8, 32'hFFFF_FFF0);
  apb_expect(REG_DOMAIN_PART + 16'd8, 32'h0, 32'hF);
  apb_write(RF_THRESHOLD, 32'h0000_1234);
  apb_expect(RF_THRESHOLD, 32'h0000_1234);
  apb_write(RF_THRESHOLD, 32'h0);

  // Write-only registers read as zero
  for (int i = 0; i < 6; i++) apb_write(RF_KEY_WORDS + 16'(4 * i), 32'hA5A5_0000 + 32'(i));
  for (int i = 0; i < 7; i++) apb_expect(RF_KEY_WORDS + 16'(4 * i), 32'h0);
  apb_expect(RF_COMMAND, 32'h0);

  // IRQ_STATUS is write-one-to-clear and cannot be set
  apb_write(REG_IRQ_STATUS, 32'hF);
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'hF);
  r = mk(REF_READ, pool_addr(11, 3), 8'd1);
  r.beats = 2;
  r.malformed = 1;
  serial(r);
  apb_expect(REG_IRQ_STATUS, 32'h1 << IRQ_MALFORMED, 32'hF);
  apb_write(REG_IRQ_STATUS, 32'h0);
  apb_write(REG_IRQ_STATUS, ~(32'h1 << IRQ_MALFORMED));
  apb_expect(REG_IRQ_STATUS, 32'h1 << IRQ_MALFORMED, 32'hF);
  apb_write(REG_IRQ_STATUS, 32'h1 << IRQ_MALFORMED);
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'hF);
  serial_read(pool_addr(11, 1), 8'd1);
  compare_memory();
endtask

task rf_expect_config_unchanged();
  apb_expect(REG_MODE, 32'(WAYS), 32'h13F);
  apb_expect(RF_THRESHOLD, 32'h0);
  apb_expect(REG_IRQ_ENABLE, 32'h0, 32'hF);
  apb_expect(REG_PART_REGIONS, 32'hFFFF, 32'hFFFF);
  apb_expect(REG_STATUS, 32'h3, 32'h1F);
  apb_expect(RF_CNT_REFRESHES, 32'h0);
endtask

// -----------------------------------------------------------------------------
// Every PSLVERR case
// -----------------------------------------------------------------------------

task test_reg_illegal();
  ref_addr_t old_addrs[$];
  ref_dom_t old_doms[$];
  int low;
  bring_up();
  low = (WAYS < 8) ? WAYS : 8;

  // MODE
  rf_write_err(REG_MODE, 32'(low - 1));
  rf_write_err(REG_MODE, 32'(WAYS + 1));
  rf_write_err(REG_MODE, 32'h0);
  rf_write_err(REG_MODE, 32'hF);
  rf_write_err(REG_MODE, 32'h0000_013F & ~32'hF);
  apb_expect(REG_MODE, 32'(WAYS), 32'h13F);
  apb_write(REG_MODE, 32'(low));
  apb_expect(REG_MODE, 32'(low), 32'h13F);
  apb_write(REG_MODE, 32'(WAYS));

  // Overlapping region bitmaps
  rf_write_err(REG_PART_REGIONS + 16'd16, 32'h0000_0001);
  set_regions(0, 16'h00FF);
  rf_wait_walk();
  set_regions(1, 16'h0F00);
  rf_write_err(REG_PART_REGIONS + 16'd32, 32'h0000_0180);
  rf_write_err(REG_PART_REGIONS, 32'h0000_01FF);
  apb_write(REG_PART_REGIONS + 16'd32, 32'h0000_F000);
  apb_expect(REG_PART_REGIONS, 32'h00FF, 32'hFFFF);
  apb_expect(REG_PART_REGIONS + 16'd16, 32'h0F00, 32'hFFFF);
  apb_expect(REG_PART_REGIONS + 16'd32, 32'hF000, 32'hFFFF);

  // Weight, maximum and minimum
  rf_write_err(RF_PART_WEIGHT + 16'd16, 32'h0);
  rf_write_err(RF_PART_MAX + 16'd16, 32'h0);
  rf_write_err(RF_PART_MAX + 16'd16, 32'(TRACKERS + 1));
  rf_write_err(RF_PART_MAX + 16'd16, 32'h3F);
  apb_write(RF_PART_MAX + 16'd16, 32'd2);
  rf_write_err(RF_PART_MIN + 16'd16, 32'd3);
  apb_write(RF_PART_MIN + 16'd16, 32'd2);
  rf_write_err(RF_PART_MAX + 16'd16, 32'd1);
  apb_expect(RF_PART_WEIGHT + 16'd16, 32'h1, 32'hF);
  apb_expect(RF_PART_MAX + 16'd16, 32'd2, 32'h3F);
  apb_expect(RF_PART_MIN + 16'd16, 32'd2, 32'h3F);

  // Sum of minimums above TRACKERS - 1
  apb_write(RF_PART_MIN, 32'(TRACKERS - 3));
  rf_write_err(RF_PART_MIN + 16'd32, 32'd1);
  rf_write_err(RF_PART_MIN, 32'(TRACKERS - 2));
  apb_expect(RF_PART_MIN, 32'(TRACKERS - 3), 32'h3F);
  apb_expect(RF_PART_MIN + 16'd32, 32'h0, 32'h3F);
  apb_write(RF_PART_MIN, 32'h0);
  apb_write(RF_PART_MIN + 16'd16, 32'h0);

  // COMMAND with another bit set starts nothing
  rf_write_err(RF_COMMAND, 32'h2);
  rf_write_err(RF_COMMAND, 32'h3);
  rf_write_err(RF_COMMAND, 32'h8000_0001);
  repeat (4) @(posedge vif.clk);
  apb_expect(REG_STATUS, 32'h3, 32'h1F);
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'hF);

  // Partial strobes change nothing, not even a shadow key word
  rf_commit_keys();
  rf_write_err(RF_KEY_WORDS, 32'h1234_5678, 4'h7);
  rf_write_err(RF_KEY_WORDS + 16'd4, 32'h1234_5678, 4'h0);
  rf_write_err(REG_KEY_COMMIT, 32'h1, 4'h1);
  apb_expect(REG_STATUS, 32'h7, 32'h1F);
  rf_write_err(RF_COMMAND, 32'h1, 4'h1);
  rf_write_err(REG_MODE, 32'(low), 4'h1);
  rf_write_err(REG_IRQ_ENABLE, 32'hF, 4'hE);
  rf_write_err(REG_IRQ_STATUS, 32'hF, 4'h8);
  rf_write_err(RF_THRESHOLD, 32'h5, 4'h3);
  rf_write_err(REG_DOMAIN_PART + 16'd12, 32'h2, 4'h1);
  rf_write_err(RF_PART_WEIGHT, 32'h3, 4'h1);
  repeat (4) @(posedge vif.clk);
  apb_expect(REG_STATUS, 32'h7, 32'h1F);
  apb_expect(REG_MODE, 32'(WAYS), 32'h13F);
  apb_expect(REG_IRQ_ENABLE, 32'h0, 32'hF);
  apb_expect(RF_THRESHOLD, 32'h0);
  apb_expect(REG_DOMAIN_PART + 16'd12, 32'h0, 32'hF);
  apb_expect(RF_PART_WEIGHT, 32'h1, 32'hF);
  apb_expect(RF_CNT_REFRESHES, 32'h0);

  // The committed set is the one loaded before the refused writes
  rf_refreshes = 0;
  old_addrs.push_back(pool_addr(12, 1));
  old_doms.push_back(8'd1);
  serial_write(old_addrs[0], old_doms[0], rand_line());
  rf_refresh_serial();
  rf_expect_all_miss(old_addrs, old_doms);
  for (int i = 0; i < 8; i++) serial_read(pool_addr(12, 2 + i), 8'd1);
  compare_memory();
endtask

// -----------------------------------------------------------------------------
// Per-domain conflict counters
// -----------------------------------------------------------------------------

task test_reg_domain_conflicts();
  ref_dom_t doms[3];
  ref_dom_t traffic[$];
  ref_addr_t a;
  int counts[3];
  logic [31:0] value;
  bring_up();
  rf_clear_counts();
  rf_max_waits = 0;
  doms = '{8'd3, 8'd130, 8'd255};
  counts = '{5, 3, 1};
  rf_conflict_partitions();

  // Each domain fills its sets in partition 0, then conflicts from partition 1
  foreach (doms[i]) begin
    a = rand_addr();
    rf_fill_sets(doms[i], a);
    set_domain_part(doms[i], 1);
    for (int k = 0; k < counts[i]; k++)
      rf_conflict(doms[i], a, (k % 3 == 1) ? REF_WRITE : REF_READ);
  end

  // Every counter, back to back
  for (int d = 0; d < DOMAINS; d++) rf_domain_expect(d, rf_dom_conflicts[d]);
  apb_expect(REG_CNT_CONFLICTS, 32'd9);

  // Reads interleaved with other registers
  for (int k = 0; k < 6; k++) begin
    rf_domain_expect(doms[k % 3], rf_dom_conflicts[doms[k % 3]]);
    apb_expect(REG_ID, ID_VALUE);
  end

  // Reads while requests are decided
  traffic = '{8'd7};
  fork
    rf_fill(traffic, 6);
    for (int k = 0; k < 40; k++) rf_domain_read(doms[1], value);
  join
  foreach (doms[i]) rf_domain_expect(doms[i], rf_dom_conflicts[doms[i]]);
  $display("most wait states on a per-domain counter read: %0d", rf_max_waits);
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Counters against the scoreboard after a mixed serialized run
// -----------------------------------------------------------------------------

task test_reg_counters();
  ref_addr_t pool[$];
  ref_addr_t rd_err_line;
  ref_addr_t wr_err_line;
  ref_addr_t a;
  ref_dom_t dom;
  ref_req r;
  longint conflicts_before;
  int count;
  bring_up();
  rf_clear_counts();
  apb_write(REG_IRQ_ENABLE, 32'h7);

  // Partition 1 owns one region, partition 2 none
  rf_conflict_partitions();
  set_domain_part(2, 1);
  set_domain_part(3, 2);
  if (!$value$plusargs("COUNT=%d", count)) count = 600;
  build_pool(pool, (ENTRIES < 64) ? 3 * ENTRIES : 256);
  rd_err_line = pool[1];
  wr_err_line = pool[2];
  add_read_error(rd_err_line);
  add_write_error(wr_err_line);

  // Conflicts of domain 2 in filled sets
  a = rand_addr();
  set_domain_part(2, 0);
  for (int n = 0; n < 400 && !sets_full(model, 8'd2, a); n++)
    serial_write(same_sets_addr(8'd2, model.set_index(0, 8'd2, a), model.set_index(1, 8'd2, a)),
                 8'd2, rand_line());
  set_domain_part(2, 1);

  for (int i = 0; i < count; i++) begin
    if (i % 25 == 0 && sets_full(model, 8'd2, a)) r = mk(REF_READ, a, 8'd2);
    else r = random_request(pool, 4, 1);
    if (r.addr != a && rf_has_candidate(r.dom, r.addr)) r.addr = fresh_addr(r.dom);
    conflicts_before = model.cnt_conflicts;
    serial(r);
    if (model.cnt_conflicts > conflicts_before) rf_dom_conflicts[r.dom]++;
  end

  // Both error lines once more through the uncached partition, so that the
  // error counter is reached whatever the random requests took
  serial(mk(REF_READ, rd_err_line, 8'd3));
  serial(mk(REF_WRITE, wr_err_line, 8'd3, rand_line()));
  $display("hits %0d misses %0d installs %0d evictions %0d write-backs %0d conflicts %0d uncached %0d errors %0d stashes %0d",
           model.cnt_hits, model.cnt_misses, model.cnt_installs, model.cnt_evictions,
           model.cnt_writebacks, model.cnt_conflicts, model.cnt_uncached, model.cnt_mem_errors,
           model.cnt_stashes);
  if (model.cnt_conflicts == 0 || model.cnt_uncached == 0 || model.cnt_mem_errors == 0 ||
      model.cnt_stashes == 0 || model.cnt_evictions == 0)
    fail("stimulus: a counter was not exercised");
  check_counters();
  apb_expect(RF_CNT_RELOC_ATTEMPTS, 32'h0);
  apb_expect(RF_CNT_RELOC_SUCCESS, 32'h0);
  apb_expect(RF_CNT_REFRESHES, 32'h0);
  for (int d = 0; d < 4; d++) rf_domain_expect(d, rf_dom_conflicts[d]);
  compare_memory();
endtask

// -----------------------------------------------------------------------------
// Interrupt causes
// -----------------------------------------------------------------------------

// Cause set, masked, enabled, cleared
task rf_irq_cause(int cause);
  logic [31:0] mask;
  mask = 32'h1 << cause;
  apb_expect(REG_IRQ_STATUS, mask, 32'hF);
  apb_write(REG_IRQ_ENABLE, 32'hF & ~mask);
  repeat (2) @(posedge vif.clk);
  if (vif.irq !== 1'b0) fail($sformatf("interrupt high with cause %0d masked", cause));
  apb_write(REG_IRQ_ENABLE, mask);
  repeat (2) @(posedge vif.clk);
  if (vif.irq !== 1'b1) fail($sformatf("interrupt low with cause %0d enabled", cause));
  apb_write(REG_IRQ_STATUS, mask);
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'hF);
  repeat (2) @(posedge vif.clk);
  if (vif.irq !== 1'b0) fail($sformatf("interrupt high after cause %0d cleared", cause));
  apb_write(REG_IRQ_ENABLE, 32'h0);
endtask

task test_reg_irq();
  ref_addr_t a;
  ref_req r;
  bring_up();
  rf_clear_counts();
  set_regions(0, 16'h7FFF);
  set_domain_part(9, 2);

  // Memory read error
  a = pool_addr(13, 1);
  add_read_error(a);
  serial_read(a, 8'd1);
  rf_irq_cause(IRQ_MEM_READ_ERR);

  // Memory write error on an uncached write
  a = pool_addr(13, 2);
  add_write_error(a);
  serial_write(a, 8'd9, rand_line());
  rf_irq_cause(IRQ_MEM_WRITE_ERR);

  // Malformed request
  r = mk(REF_WRITE, pool_addr(13, 3), 8'd1, rand_line());
  r.beats = 1;
  r.malformed = 1;
  serial(r);
  rf_irq_cause(IRQ_MALFORMED);

  // Key request, cleared once the refresh has run
  apb_write(RF_COMMAND, 32'h1);
  repeat (4) @(posedge vif.clk);
  apb_expect(REG_IRQ_STATUS, 32'h1 << RF_KEY_REQUEST, 32'hF);
  rf_commit_keys(0);
  start_batch();
  void'(rf_model_refresh());
  rf_wait_refresh();
  finish_batch();
  rf_irq_cause(RF_KEY_REQUEST);

  // Every cause at once, each cleared on its own
  a = pool_addr(13, 4);
  add_read_error(a);
  serial_read(a, 8'd1);
  serial_write(pool_addr(13, 2), 8'd9, rand_line());
  r = mk(REF_CLEAN_INV, pool_addr(13, 3), 8'd1);
  r.beats = 2;
  r.malformed = 1;
  serial(r);
  apb_expect(REG_IRQ_STATUS, 32'h7, 32'hF);
  apb_write(REG_IRQ_ENABLE, 32'hF);
  for (int c = 0; c < 3; c++) begin
    repeat (2) @(posedge vif.clk);
    if (vif.irq !== 1'b1) fail("interrupt low with enabled causes pending");
    apb_write(REG_IRQ_STATUS, 32'h1 << c);
    apb_expect(REG_IRQ_STATUS, 32'h7 & ~((32'h2 << c) - 1), 32'hF);
  end
  repeat (2) @(posedge vif.clk);
  if (vif.irq !== 1'b0) fail("interrupt high with no cause pending");
  compare_memory();
endtask

// -----------------------------------------------------------------------------
// C header against the register map
// -----------------------------------------------------------------------------

// Numbers in a macro body in order of appearance, hexadecimal or decimal
function void rf_numbers(string text, output longint values[$]);
  longint v;
  int i;
  int digit;
  bit hex;
  values.delete();
  i = 0;
  while (i < text.len()) begin
    if (text[i] >= "0" && text[i] <= "9" &&
        (i == 0 || !((text[i-1] >= "A" && text[i-1] <= "Z") || (text[i-1] >= "a" && text[i-1] <= "z") ||
                     text[i-1] == "_"))) begin
      v = 0;
      hex = (text[i] == "0" && i + 1 < text.len() && (text[i+1] == "x" || text[i+1] == "X"));
      if (hex) i += 2;
      while (i < text.len()) begin
        if (text[i] >= "0" && text[i] <= "9") digit = text[i] - "0";
        else if (hex && text[i] >= "a" && text[i] <= "f") digit = text[i] - "a" + 10;
        else if (hex && text[i] >= "A" && text[i] <= "F") digit = text[i] - "A" + 10;
        else break;
        v = hex ? v * 16 + digit : v * 10 + digit;
        i++;
      end
      values.push_back(v);
    end else begin
      i++;
    end
  end
endfunction

task test_reg_header();
  int fd;
  string text;
  string name;
  string body;
  int space;
  longint values[$];
  longint want[string][$];
  bit seen[string];
  string fields[$];

  // Map and fields of the specification, section 7
  want["DBL_ID"] = '{'h0000};
  want["DBL_CONFIG"] = '{'h0004};
  want["DBL_MODE"] = '{'h0008};
  want["DBL_CONFLICT_THRESHOLD"] = '{'h000C};
  want["DBL_STATUS"] = '{'h0010};
  want["DBL_COMMAND"] = '{'h0014};
  want["DBL_IRQ_STATUS"] = '{'h0018};
  want["DBL_IRQ_ENABLE"] = '{'h001C};
  want["DBL_ERR_ADDR_LO"] = '{'h0020};
  want["DBL_ERR_ADDR_HI"] = '{'h0024};
  want["DBL_KEY_SKEW0_LO"] = '{'h0040};
  want["DBL_KEY_SKEW0_HI"] = '{'h0044};
  want["DBL_KEY_SKEW1_LO"] = '{'h0048};
  want["DBL_KEY_SKEW1_HI"] = '{'h004C};
  want["DBL_KEY_GEN_LO"] = '{'h0050};
  want["DBL_KEY_GEN_HI"] = '{'h0054};
  want["DBL_KEY_COMMIT"] = '{'h0058};
  want["DBL_PART_REGIONS"] = '{'h0100, 16};
  want["DBL_PART_WEIGHT"] = '{'h0104, 16};
  want["DBL_PART_MIN"] = '{'h0108, 16};
  want["DBL_PART_MAX"] = '{'h010C, 16};
  want["DBL_DOMAIN_PART"] = '{'h0400, 4};
  want["DBL_CNT_HITS"] = '{'h0800};
  want["DBL_CNT_MISSES"] = '{'h0804};
  want["DBL_CNT_INSTALLS"] = '{'h0808};
  want["DBL_CNT_EVICTIONS"] = '{'h080C};
  want["DBL_CNT_WRITEBACKS"] = '{'h0810};
  want["DBL_CNT_RELOC_ATTEMPTS"] = '{'h0814};
  want["DBL_CNT_RELOC_SUCCESS"] = '{'h0818};
  want["DBL_CNT_CONFLICTS"] = '{'h081C};
  want["DBL_CNT_UNCACHED"] = '{'h0820};
  want["DBL_CNT_REFRESHES"] = '{'h0824};
  want["DBL_CNT_MEM_ERRORS"] = '{'h0828};
  want["DBL_CNT_STASHES"] = '{'h082C};
  want["DBL_CNT_DOMAIN_CONFLICTS"] = '{'h0C00, 4};
  want["DBL_ID_VALUE"] = '{'h44424C01};
  want["DBL_PARTITIONS"] = '{16};
  want["DBL_DOMAINS"] = '{256};
  fields = '{"CONFIG_SETS_LOG2 0 5", "CONFIG_WAYS 8 4", "CONFIG_ENTRIES_LOG2 16 5",
             "CONFIG_TRACKERS 24 8", "MODE_USABLE_WAYS 0 4", "MODE_RELOC_ATTEMPTS 4 2",
             "MODE_TIE_SKEW1 8 1", "STATUS_CLEAR_DONE 0 1", "STATUS_KEYS_VALID 1 1",
             "STATUS_SHADOW_COMMITTED 2 1", "STATUS_REFRESH_BUSY 3 1", "STATUS_WALK_BUSY 4 1",
             "COMMAND_REFRESH 0 1", "IRQ_MEM_READ_ERR 0 1", "IRQ_MEM_WRITE_ERR 1 1",
             "IRQ_MALFORMED 2 1", "IRQ_KEY_REQUEST 3 1", "ERR_ADDR_HI_ADDR 0 10",
             "KEY_COMMIT_COMMIT 0 1", "PART_REGIONS_REGIONS 0 16", "PART_WEIGHT_WEIGHT 0 4",
             "PART_MIN_MIN 0 6", "PART_MAX_MAX 0 6", "DOMAIN_PART_PARTITION 0 4"};
  foreach (fields[i]) begin
    string field;
    int shift;
    int width;
    void'($sscanf(fields[i], "%s %d %d", field, shift, width));
    want[{"DBL_", field, "_SHIFT"}] = '{shift};
    want[{"DBL_", field, "_MASK"}] = '{((64'h1 << width) - 1) << shift};
  end

  fd = $fopen("sw/dbl_regs.h", "r");
  if (fd == 0) begin
    fail("cannot open sw/dbl_regs.h");
    return;
  end
  while ($fgets(text, fd)) begin
    if (text.len() < 8 || text.substr(0, 6) != "#define") continue;
    text = text.substr(7, text.len() - 1);
    while (text.len() > 0 && text[0] == " ") text = text.substr(1, text.len() - 1);
    space = 0;
    while (space < text.len() && text[space] != " " && text[space] != "(" && text[space] != "\n")
      space++;
    name = text.substr(0, space - 1);
    body = (space < text.len()) ? text.substr(space, text.len() - 1) : "";
    if (body.len() > 3 && body.substr(0, 2) == "(p)" || body.len() > 3 && body.substr(0, 2) == "(d)")
      body = body.substr(3, body.len() - 1);
    rf_numbers(body, values);
    if (!want.exists(name)) begin
      if (values.size() > 0)
        fail($sformatf("sw/dbl_regs.h defines %s, which the register map does not have", name));
      continue;
    end
    seen[name] = 1;
    if (values.size() != want[name].size()) begin
      fail($sformatf("sw/dbl_regs.h: %s has %0d numbers, expected %0d", name, values.size(),
                     want[name].size()));
      continue;
    end
    foreach (values[i])
      if (values[i] != want[name][i])
        fail($sformatf("sw/dbl_regs.h: %s gives %0h, the map gives %0h", name, values[i],
                       want[name][i]));
  end
  $fclose(fd);
  foreach (want[n]) if (!seen.exists(n)) fail($sformatf("sw/dbl_regs.h lacks %s", n));
  $display("%0d header definitions checked", seen.num());
  bring_up();
  apb_expect(REG_ID, ID_VALUE);
endtask

// -----------------------------------------------------------------------------
// Reset in mid refresh and mid walk
// -----------------------------------------------------------------------------

// APB access and a held request from the first cycle after reset
task rf_after_reset(ref_addr_t a);
  assert_reset($urandom_range(4, 1));
  sync_model_memory();
  model.set_keys(key_skew0, key_skew1, key_gen);
  rf_refreshes = 0;
  apb_expect(REG_STATUS, 32'h0, 32'h1E);
  fork
    begin
      apb_expect(RF_CNT_REFRESHES, 32'h0);
      load_keys();
    end
  join_none
  first_ready_access(a);
  apb_expect(REG_STATUS, 32'h3, 32'h1F);
  set_memory(60);
endtask

task rf_dirty_fill(int count);
  ref_dom_t doms[$];
  doms = '{8'd1, 8'd2};
  for (int i = 0; i < count; i++) check_write(fresh_addr(doms[i % 2]), doms[i % 2], rand_line());
endtask

// Waits for a STATUS bit, then a few cycles more
task rf_wait_status(int bit_index, longint timeout = 20000);
  logic [31:0] status;
  longint limit;
  limit = vif.cycle + timeout;
  status = '0;
  while (!status[bit_index]) begin
    apb_read(REG_STATUS, status);
    if (vif.cycle > limit) begin
      fail($sformatf("STATUS bit %0d never set", bit_index));
      return;
    end
  end
endtask

task test_reset_mid_refresh();
  ref_addr_t pool[$];
  ref_dom_t doms[$];
  ref_req r;
  int fill;
  bring_up();
  rf_clear_counts();
  fill = (ENTRIES < 64) ? ENTRIES / 2 : 200;

  // Reset during the walk of a refresh
  rf_dirty_fill(fill);
  rf_commit_keys();
  mem.wr_latency = 400;
  apb_write(RF_COMMAND, 32'h1);
  rf_wait_status(RF_WALK_BUSY);
  repeat ($urandom_range(40, 2)) @(posedge vif.clk);
  rf_after_reset(pool_addr(14, 1));

  // Reset while the refresh drains misses in flight
  serial_mode = 0;
  mem.rd_latency = 300;
  for (int i = 0; i < TRACKERS; i++) send(mk(REF_READ, rand_addr(), 8'(i % 3)));
  repeat (80) @(posedge vif.clk);
  rf_commit_keys();
  apb_write(RF_COMMAND, 32'h1);
  repeat ($urandom_range(20, 1)) @(posedge vif.clk);
  rf_after_reset(pool_addr(14, 2));

  // Reset during the walk of a removed region
  rf_dirty_fill(fill);
  mem.wr_latency = 400;
  set_regions(0, 16'hFFFE);
  rf_wait_status(RF_WALK_BUSY);
  repeat ($urandom_range(20, 1)) @(posedge vif.clk);
  rf_after_reset(pool_addr(14, 3));
  apb_expect(REG_PART_REGIONS, 32'hFFFF, 32'hFFFF);

  // The refresh runs normally afterwards
  rf_dirty_fill(fill / 2);
  rf_commit_keys();
  rf_refresh_serial();
  for (int i = 0; i < 8; i++) pool.push_back(rand_addr());
  doms = '{8'd1, 8'd2};
  rf_mixed_serial(doms, 30, pool);
  compare_memory();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_refresh_test(string name, output bit found);
  found = 1;
  case (name)
    "refresh_command":       test_refresh_command();
    "refresh_threshold":     test_refresh_threshold();
    "refresh_key_request":   test_refresh_key_request();
    "refresh_after_reset":   test_refresh_after_reset();
    "refresh_traffic":       test_refresh_traffic();
    "refresh_outstanding":   test_refresh_outstanding();
    "reset_mid_refresh":     test_reset_mid_refresh();
    "reg_reset_values":      test_reg_reset_values();
    "reg_access":            test_reg_access();
    "reg_illegal":           test_reg_illegal();
    "reg_domain_conflicts":  test_reg_domain_conflicts();
    "reg_counters":          test_reg_counters();
    "reg_irq":               test_reg_irq();
    "reg_header":            test_reg_header();
    default:                 found = 0;
  endcase
endtask
