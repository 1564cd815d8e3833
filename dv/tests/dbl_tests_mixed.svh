// =============================================================================
// dbl_tests_mixed.svh
// Random traffic with every feature at once
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------

localparam int MX_RANDOM_LINES = (SETS > 4) ? 64 : 2 * ENTRIES;
localparam int MX_ERR_LINES    = (SETS > 4) ? 6 : 4;

// Each domain's hot lines index two sets of each skew, more lines than those
// sets hold at the lowest usable count, so conflicts and relocations happen in
// a large build as well
localparam int MX_HOT_SETS  = 2;
localparam int MX_HOT_LINES = (SETS > 4) ? 2 * MX_HOT_SETS * 8 + 8 : 0;

// Cycles of traffic between two configuration steps
localparam int MX_GAP_MIN = (SETS > 4) ? 10000 : 15000;
localparam int MX_GAP_MAX = (SETS > 4) ? 20000 : 30000;

localparam logic [15:0] MX_COMMAND        = 16'h0014;
localparam logic [15:0] MX_PART_WEIGHT    = 16'h0104;
localparam logic [15:0] MX_CNT_ATTEMPTS   = 16'h0814;
localparam logic [15:0] MX_CNT_REFRESHES  = 16'h0824;
localparam int          MX_USABLE_MIN     = (WAYS < 8) ? WAYS : 8;

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------

ref_addr_t   mx_pool[$];
bit          mx_stop;
bit          mx_running;
longint      mx_sent;
longint      mx_rd_errors;
longint      mx_wr_errors;
logic [15:0] mx_regions[3];

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

// Writes to a line whose writes fail are full-line, so every value its owner can
// read back is one it wrote or one memory held
function ref_req mx_request();
  ref_req r;
  r = random_request(mx_pool, 4, 0);
  if (mem.wr_err.exists(r.addr) && (r.op == REF_WRITE || r.op == REF_STASH)) r.be = '1;
  return r;
endfunction

task mx_traffic();
  mx_running = 1;
  while (!mx_stop) begin
    send(mx_request());
    mx_sent++;
    if ($urandom_range(3) == 0) repeat ($urandom_range(4)) @(posedge vif.clk);
    while (drv_q.size() > 8 && !mx_stop) @(posedge vif.clk);
  end
  mx_running = 0;
endtask

task mx_start();
  mx_stop = 0;
  fork
    mx_traffic();
  join_none
  @(posedge vif.clk);
endtask

task mx_halt();
  mx_stop = 1;
  while (mx_running) @(posedge vif.clk);
endtask

task mx_gap();
  repeat ($urandom_range(MX_GAP_MAX, MX_GAP_MIN)) @(posedge vif.clk);
endtask

// Memory error responses seen at the AXI port since the last reset
task mx_axi_watch();
  forever begin
    @(posedge vif.clk);
    if (!vif.rst_n) continue;
    if (vif.axi_rvalid && vif.axi_rready && vif.axi_rresp != 2'b00 && vif.axi_rlast)
      mx_rd_errors++;
    if (vif.axi_bvalid && vif.axi_bready && vif.axi_bresp != 2'b00) mx_wr_errors++;
  end
endtask

function void mx_build_pool();
  ref_addr_t a;
  int sets0[$];
  int sets1[$];
  mx_pool.delete();
  for (int i = 0; i < MX_RANDOM_LINES; i++) mx_pool.push_back(rand_addr());

  // Hot lines, owned by the domain whose sets they index
  for (int d = 0; d < 4 && MX_HOT_LINES > 0; d++) begin
    pick_sets(MX_HOT_SETS, sets0);
    pick_sets(MX_HOT_SETS, sets1);
    for (int i = 0; i < MX_HOT_LINES; i++) begin
      a = addr_in_sets(8'(d), sets0[i % MX_HOT_SETS], sets1);
      owner[a] = 8'(d);
      mx_pool.push_back(a);
    end
  end

  // Lines whose memory reads fail, then lines whose memory writes fail
  for (int i = 0; i < MX_ERR_LINES; i++) begin
    a = rand_addr();
    if (i < MX_ERR_LINES / 2) add_read_error(a);
    else add_write_error(a);
    err_line[a] = 1;
    mx_pool.push_back(a);
    if (i < MX_ERR_LINES / 2) $display("line %011h fails every memory read", a);
    else $display("line %011h fails every memory write", a);
  end
endfunction

// Domains 0 and 1 in partition 0, domain 2 in partition 1, domain 3 in 2
task mx_partitions();
  for (int p = 0; p < 3; p++) set_regions(p, mx_regions[p]);
  set_domain_part(2, 1);
  set_domain_part(3, 2);
  for (int p = 0; p < 3; p++)
    apb_write(MX_PART_WEIGHT + 16'(16 * p), 32'($urandom_range(4, 1)));
endtask

task mx_mode(int usable);
  set_mode(usable, $urandom_range(1), $urandom_range(3, 1));
  $display("cycle %0d: usable ways %0d, relocation attempts %0d, tie to skew 1 %0d", vif.cycle,
           model.usable_ways, model.reloc_attempts, model.tie_skew1);
endtask

function int mx_lowered();
  return (WAYS > MX_USABLE_MIN) ? $urandom_range(WAYS - 1, MX_USABLE_MIN) : WAYS;
endfunction

// Usable ways of the two lowered phases, drawn before any traffic so that the
// slice's timing cannot move them. Only the lowest count makes the hot lines
// conflict for certain, so phase 1 always takes it.
int mx_phase_ways[2];

// One region leaves a partition through the walker and joins another
task mx_move_region(int from, int to);
  int region;
  region = -1;
  for (int r = 0; r < 16; r++)
    if (mx_regions[from][r] && (region < 0 || $urandom_range(1))) region = r;
  mx_regions[from][region] = 0;
  set_regions(from, mx_regions[from]);
  mx_regions[to][region] = 1;
  set_regions(to, mx_regions[to]);
  $display("cycle %0d: region %0d moved from partition %0d to %0d", vif.cycle, region, from, to);
endtask

task mx_refresh();
  rf_commit_keys();
  apb_write(MX_COMMAND, 32'h1);
  rf_wait_refresh();
  model.set_keys(rf_keys[0], rf_keys[1], rf_keys[2]);
  apb_expect(MX_CNT_REFRESHES, 32'h1);
  $display("cycle %0d: key refresh done", vif.cycle);
endtask

// Placement counters before the refresh and after the reset, which clear them.
// A phase that lowered the ways to the minimum must have relocated.
task mx_counters(int phase);
  logic [31:0] value;
  apb_read(REG_CNT_CONFLICTS, value);
  $display("METRIC all_features_phase%0d_conflicts %0d", phase, value);
  apb_read(MX_CNT_ATTEMPTS, value);
  $display("METRIC all_features_phase%0d_reloc_attempts %0d", phase, value);
  if (value == 0 && mx_phase_ways[phase-1] == MX_USABLE_MIN)
    fail($sformatf("stimulus: no relocation attempt in phase %0d at %0d usable ways", phase,
                   MX_USABLE_MIN));
  apb_read(REG_CNT_UNCACHED, value);
  $display("METRIC all_features_phase%0d_uncached %0d", phase, value);
  apb_read(REG_CNT_STASHES, value);
  $display("METRIC all_features_phase%0d_stashes %0d", phase, value);
endtask

// Dirty lines are lost in the reset, so every copy is what memory holds
function void mx_resync();
  foreach (shadow[a]) shadow[a] = mem.read_line(a);
  err_versions.delete();
endfunction

// A read held on the port from the first cycle after reset
task mx_first_access();
  ref_req r;
  longint first_ready;
  longint limit;
  r = mk(REF_READ, mx_pool[0], owner.exists(mx_pool[0]) ? 8'(owner[mx_pool[0]]) : 8'd1);
  send(r);
  first_ready = -1;
  limit = vif.cycle + SETS + 8 + 4000;
  while (!r.done) begin
    @(posedge vif.clk);
    if (first_ready < 0 && vif.rst_n && vif.req_ready) first_ready = vif.cycle;
    if (vif.cycle > limit) begin
      fail($sformatf("request held through reset not answered: %s", r.show()));
      finish_test();
    end
  end
  if (r.accept_cycle != first_ready)
    fail($sformatf("held request accepted in cycle %0d, port first ready in cycle %0d",
                   r.accept_cycle, first_ready));
endtask

task mx_reset();
  mx_halt();
  if (inflight.size() == 0 && mem.quiet()) fail("stimulus: nothing in flight at the reset");
  $display("cycle %0d: reset with %0d requests in flight", vif.cycle, inflight.size());
  assert_reset($urandom_range(6, 1));
  mx_resync();
  mx_rd_errors = 0;
  mx_wr_errors = 0;
  fork
    load_keys();
  join_none
  mx_first_access();
endtask

// Every touched copy cleaned, then memory against each owner's data
task mx_flush_compare();
  foreach (touched[d, a]) send(mk(REF_CLEAN_INV, a, d));
  wait_idle(400000);
  foreach (shadow[a]) begin
    if (mem.wr_err.exists(a)) continue;
    if (mem.read_line(a) !== shadow[a])
      fail($sformatf("memory at %011h after clean-invalidate differs from domain %0d data", a,
                     owner[a]));
  end
endtask

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------

task test_random_all_features();
  logic [31:0] irq;
  mx_phase_ways[0] = MX_USABLE_MIN;
  mx_phase_ways[1] = mx_lowered();
  bring_up();
  mx_regions = '{16'h00FF, 16'h0F00, 16'hF000};
  mx_partitions();
  wait_walk_done();
  mx_mode(WAYS);
  serial_mode = 0;
  mx_build_pool();
  randomize_memory();
  set_memory($urandom_range(100, 20), $urandom_range(90, 40), 1);
  gap_pct = $urandom_range(30);
  rsp_ready_pct = $urandom_range(90, 40);
  $display("memory latency %0d ready %0d%%, response ready %0d%%, pool %0d lines",
           mem.rd_latency, mem.arready_pct, rsp_ready_pct, mx_pool.size());
  fork
    mx_axi_watch();
  join_none

  // Ways, a region move and a key refresh under traffic
  mx_start();
  mx_gap();
  mx_mode(mx_phase_ways[0]);
  mx_gap();
  mx_move_region(0, 1);
  mx_gap();
  mx_mode(WAYS);
  mx_gap();
  mx_counters(1);
  mx_refresh();
  mx_gap();

  // Reset, then the same under traffic again from the reset configuration
  mx_reset();
  mx_start();
  mx_regions = '{16'h00FF, 16'h0F00, 16'hF000};
  mx_partitions();
  mx_mode(mx_phase_ways[1]);
  mx_gap();
  mx_move_region(1, 2);
  mx_gap();
  mx_mode(WAYS);
  mx_gap();
  mx_halt();
  wait_idle(400000);
  mx_counters(2);

  // Errors were raised since the reset
  apb_read(REG_IRQ_STATUS, irq);
  $display("METRIC all_features_requests %0d", mx_sent);
  $display("METRIC all_features_mem_err_responses %0d", err_rsp_count);
  $display("METRIC all_features_err_line_reads_checked %0d", err_read_checks);
  $display("METRIC all_features_axi_read_errors %0d", mx_rd_errors);
  $display("METRIC all_features_axi_write_errors %0d", mx_wr_errors);
  if (mx_rd_errors == 0) fail("stimulus: no memory read error after the reset");
  else if (!irq[IRQ_MEM_READ_ERR]) fail("IRQ_STATUS.MEM_READ_ERR clear after a read error");
  mx_flush_compare();
  if (mx_wr_errors == 0) fail("stimulus: no memory write error after the reset");
  apb_read(REG_IRQ_STATUS, irq);
  if (mx_wr_errors > 0 && !irq[IRQ_MEM_WRITE_ERR])
    fail("IRQ_STATUS.MEM_WRITE_ERR clear after a write error");
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_mixed_test(string name, output bit found);
  found = 1;
  case (name)
    "random_all_features": test_random_all_features();
    default:               found = 0;
  endcase
endtask
