// =============================================================================
// dbl_tests_random.svh
// Random, ordering, backpressure and reset tests
// =============================================================================

// -----------------------------------------------------------------------------
// Stimulus helpers
// -----------------------------------------------------------------------------

// Partitions used by the random tests: 0 and 1 split the regions, 2 has none
task setup_partitions();
  set_regions(0, 16'h00FF);
  set_regions(1, 16'hFF00);
  set_domain_part(2, 1);
  set_domain_part(3, 2);
endtask

function ref_req random_request(ref_addr_t pool[$], int domains, bit serial_ok);
  ref_req r;
  ref_addr_t a;
  ref_dom_t dom;
  int op;
  int pick;
  a = pool[$urandom_range(pool.size() - 1)];
  dom = 8'($urandom_range(domains - 1));
  pick = $urandom_range(99);
  if (pick < 45) op = REF_READ;
  else if (pick < 80) op = REF_WRITE;
  else if (pick < 90) op = REF_STASH;
  else op = REF_CLEAN_INV;

  // Concurrent runs write a line only from the domain that owns it
  if (!serial_ok) begin
    if (!owner.exists(a)) owner[a] = dom;
    if (op == REF_WRITE || op == REF_STASH) dom = 8'(owner[a]);
  end
  r = mk(op, a, dom, rand_line(), rand_be());
  if ($urandom_range(49) == 0) begin
    r.malformed = 1;
    r.beats = (req_beats(op) == 1) ? 2 : ($urandom_range(1) ? 1 : 3);
  end
  return r;
endfunction

function void build_pool(output ref_addr_t pool[$], input int size);
  pool.delete();
  for (int i = 0; i < size; i++) pool.push_back(rand_addr());
endfunction

// -----------------------------------------------------------------------------
// Serialized random run
// -----------------------------------------------------------------------------

task test_random_serial();
  ref_addr_t pool[$];
  int count;
  bring_up();
  setup_partitions();
  if ($urandom_range(1)) set_mode(WAYS, $urandom_range(1));
  else set_mode((WAYS < 8) ? WAYS : $urandom_range(WAYS, 8), $urandom_range(1));
  if (!$value$plusargs("COUNT=%d", count)) count = 1500;
  build_pool(pool, (ENTRIES < 64) ? 3 * ENTRIES : 256);
  repeat (count) serial(random_request(pool, 4, 1));
  $display("installs %0d evictions %0d write-backs %0d conflicts %0d uncached %0d",
           model.cnt_installs, model.cnt_evictions, model.cnt_writebacks, model.cnt_conflicts,
           model.cnt_uncached);
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Concurrent random run
// -----------------------------------------------------------------------------

task random_traffic(ref_addr_t pool[$], int count, int domains);
  for (int i = 0; i < count && !traffic_stop; i++) begin
    send(random_request(pool, domains, 0));
    if ($urandom_range(3) == 0) repeat ($urandom_range(4)) @(posedge vif.clk);
    while (drv_q.size() > 8 && !traffic_stop) @(posedge vif.clk);
  end
endtask

task randomize_memory();
  set_memory($urandom_range(100, 20), $urandom_range(100, 40), $urandom_range(1));
  mem.jitter = $urandom_range(40);
  mem.interleave = $urandom_range(1);
endtask

task test_random_concurrent();
  ref_addr_t pool[$];
  int count;
  bring_up();
  setup_partitions();
  serial_mode = 0;
  randomize_memory();
  gap_pct = $urandom_range(30);
  rsp_ready_pct = $urandom_range(100, 50);
  if (!$value$plusargs("COUNT=%d", count)) count = 4000;
  build_pool(pool, (ENTRIES < 64) ? 2 * ENTRIES : 96);
  traffic_stop = 0;
  random_traffic(pool, count, 6);
  wait_idle(200000);
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Backpressure upstream and on AXI
// -----------------------------------------------------------------------------

task test_backpressure();
  ref_addr_t pool[$];
  bring_up();
  serial_mode = 0;
  set_memory(60, 30, 1);
  mem.jitter = 20;
  gap_pct = 50;
  rsp_ready_pct = 30;
  build_pool(pool, 64);
  traffic_stop = 0;
  random_traffic(pool, 1500, 4);
  wait_idle(400000);

  // Response port held off with every slot filled, then released
  rsp_ready_pct = 0;
  gap_pct = 0;
  for (int i = 0; i < POOL_SLOTS + 16; i++) send(mk(REF_READ, pool[i % 16], 8'd0));
  repeat (2000) @(posedge vif.clk);
  rsp_ready_pct = 100;
  wait_idle(400000);
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Two domains on one address
// -----------------------------------------------------------------------------

task test_two_domains_same_addr();
  ref_addr_t a;
  ref_req r1;
  ref_req r2;
  bring_up();

  // Domain 1's dirty copy is never seen by domain 2
  a = pool_addr(9, 1);
  serial_write(a, 8'd1, rand_line());
  serial_read(a, 8'd2);
  serial_read(a, 8'd1);
  serial_write(a, 8'd2, rand_line(), 64'hF0);
  serial_read(a, 8'd1);
  serial_read(a, 8'd2);
  compare_memory();

  // Miss in domain 1, then a hit in domain 2 one cycle later
  serial_mode = 0;
  a = pool_addr(9, 2);
  send(mk(REF_READ, a, 8'd2));
  wait_idle();
  r1 = mk(REF_READ, a, 8'd1);
  r2 = mk(REF_READ, a, 8'd2);
  send(r1);
  send(r2);
  wait_idle();
  if (r2.done_cycle <= r1.done_cycle) fail("domain 2 hit answered before older domain 1 miss");

  // Hit in domain 2, then a miss in domain 1
  a = pool_addr(9, 3);
  send(mk(REF_READ, a, 8'd2));
  wait_idle();
  r2 = mk(REF_READ, a, 8'd2);
  r1 = mk(REF_READ, a, 8'd1);
  send(r2);
  send(r1);
  wait_idle();
  if (r1.done_cycle <= r2.done_cycle) fail("domain 1 miss answered before older domain 2 hit");

  // Both miss, with a write behind them
  a = pool_addr(9, 4);
  send(mk(REF_READ, a, 8'd1));
  send(mk(REF_READ, a, 8'd2));
  send(mk(REF_WRITE, a, 8'd1, rand_line(), 64'hFF00));
  send(mk(REF_READ, a, 8'd2));
  send(mk(REF_READ, a, 8'd1));
  wait_idle();
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Reset in mid traffic
// -----------------------------------------------------------------------------

// Holds a read on the port through the clear and key load, so it is
// accepted in the first ready cycle
task first_ready_access(ref_addr_t a);
  ref_req r;
  longint first_ready;
  serial_mode = 1;
  r = mk(REF_READ, a, 8'd1);
  r.pred = model.predict(r);
  r.exp_status = r.pred.status;
  r.exp_check = CHECK_EXACT;
  r.exp_data = r.pred.data;
  mem.clear_logs();
  send(r);
  first_ready = -1;
  while (first_ready < 0) begin
    @(posedge vif.clk);
    if (vif.req_ready) first_ready = vif.cycle;
    if (vif.cycle > reset_release_cycle + SETS + 8 + 400) begin
      fail("request port never became ready after reset");
      finish_test();
    end
  end
  wait_done(r);
  wait_idle();
  wait_axi(r.pred);
  if (r.accept_cycle != first_ready)
    fail($sformatf("held request accepted in cycle %0d, port first ready in cycle %0d",
                   r.accept_cycle, first_ready));
  compare_axi(r, r.pred);
  serial_read(a, 8'd1);
endtask

task sync_model_memory();
  model.mem.delete();
  foreach (mem.mem[a]) model.mem[a] = mem.mem[a];
  shadow.delete();
  owner.delete();
  touched.delete();
endtask

task test_reset_mid_traffic();
  ref_addr_t pool[$];
  ref_addr_t fresh;
  logic [31:0] id;
  bring_up();
  serial_mode = 0;
  set_memory(60, 80, 1);
  rsp_ready_pct = 70;
  build_pool(pool, 64);

  // Traffic, then reset with requests and AXI transfers in flight
  traffic_stop = 0;
  fork
    random_traffic(pool, 100000, 4);
  join_none
  repeat ($urandom_range(3000, 600)) @(posedge vif.clk);
  traffic_stop = 1;
  @(posedge vif.clk);
  if (inflight.size() == 0 && mem.quiet()) fail("nothing in flight when reset was asserted");
  assert_reset($urandom_range(6, 1));
  sync_model_memory();
  set_memory(60);
  rsp_ready_pct = 100;

  // First run: keys loaded at once, access in the first ready cycle
  fork
    load_keys();
  join_none
  fresh = pool_addr(10, 1);
  first_ready_access(fresh);
  first_ready_access(pool[0]);

  // Second run: APB accessed in the first cycle after reset
  assert_reset(3);
  sync_model_memory();
  apb_expect(REG_ID, ID_VALUE);
  apb_expect(REG_STATUS, 32'h0, 32'h2);
  fork
    load_keys();
  join_none
  first_ready_access(pool_addr(10, 2));
  compare_memory();
endtask
