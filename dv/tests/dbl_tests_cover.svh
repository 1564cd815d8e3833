// =============================================================================
// dbl_tests_cover.svh
// Tests for branches the other tests leave unreached
// =============================================================================

// -----------------------------------------------------------------------------
// Refresh commanded while a region walk scans (128 KB)
// -----------------------------------------------------------------------------

// A region of 128 entries takes the walker longer than the refresh needs to
// stop and drain an idle slice, so the refresh waits for the walker before its
// own walk starts.
task test_cover_refresh_walk();
  ref_dom_t    doms[$];
  ref_dom_t    owners[$];
  ref_addr_t   addrs[$];
  ref_req      marker;
  logic [31:0] status;
  bring_up();
  rf_clear_counts();

  // Clean lines only, so neither walk writes memory
  doms = '{8'd1, 8'd2};
  for (int i = 0; i < 64; i++) check_read(fresh_addr(doms[i%2]), doms[i%2]);
  rf_commit_keys();
  rf_held(doms, addrs, owners);

  start_batch();
  marker = rf_model_refresh();
  set_regions(0, 16'hFFFE);
  apb_write(RF_COMMAND, 32'h1);
  apb_read(REG_STATUS, status);
  if (!status[RF_REFRESH_BUSY] || !status[RF_WALK_BUSY])
    fail($sformatf("stimulus: STATUS %08h, expected a refresh beside a region walk", status));
  rf_wait_refresh();
  settle_writes(marker.pred.writes.size());
  compare_batch_axi();
  rf_check_after_refresh();
  rf_expect_all_miss(addrs, owners);
  compare_memory();
endtask

// -----------------------------------------------------------------------------
// Install read errors of every tracker at once
// -----------------------------------------------------------------------------

// Each failing install gives its entry back through the release port, which
// takes one release at a time, so the later trackers wait for it.
task test_cover_release_queue();
  ref_addr_t a;
  ref_req    r;
  bring_up();
  set_memory(20);
  serial_mode = 0;
  for (int round = 0; round < 16; round++) begin
    for (int i = 0; i < TRACKERS; i++) begin
      a = rand_addr();
      add_read_error(a);
      r = mk(REF_READ, a, 8'(1 + i % 3));
      r.exp_status = ST_MEM_ERR;
      send(r);
    end
    wait_idle();
  end
  compare_memory();
endtask

// -----------------------------------------------------------------------------
// Bitmap writes beside relocations and conflict choices
// -----------------------------------------------------------------------------

// Any bitmap write holds the draw queue for a cycle, so a conflict engine
// that picks in that cycle waits for its generator output.
bit cover_toggle_stop;

task cover_bitmap_toggler();
  while (!cover_toggle_stop) begin
    set_regions(15, 16'h8000);
    repeat ($urandom_range(6)) @(posedge vif.clk);
    set_regions(15, 16'h0000);
    repeat ($urandom_range(6)) @(posedge vif.clk);
  end
endtask

task test_cover_draw_wait();
  ref_addr_t pool[$];
  ref_pred   p;
  bring_up();
  p = new();
  remove_regions(0, 16'h8000, p);
  finish_walk(p);
  serial_mode = 0;
  set_mode(WAYS, 0, 3);
  for (int i = 0; i < ((SETS <= 4) ? 2 * ENTRIES : 4 * 3 * WAYS); i++) begin
    pool.push_back(hot_addr(8'd0));
  end
  traffic_stop = 0;
  cover_toggle_stop = 0;
  fork
    cover_bitmap_toggler();
  join_none
  random_traffic(pool, plusarg_int("COUNT", 3000), 2);
  cover_toggle_stop = 1;
  wait_idle(200000);
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Uncached write behind a failing walker write-back (formal size)
// -----------------------------------------------------------------------------

// Partition 1 owns region 0 alone, so once the region is removed a write of
// its line is served uncached and waits for the walker's write-back, whose
// write response is an error.
task test_cover_uncached_wait_err();
  ref_dom_t  dom;
  ref_addr_t a;
  ref_req    r;
  ref_pred   p;
  bit        seen;
  longint    limit;
  bring_up();
  serial_mode = 1;
  dom = 8'd5;
  p = new();
  remove_regions(0, 16'h0001, p);
  finish_walk(p);
  set_regions(1, 16'h0001);
  set_domain_part(dom, 1);
  for (int round = 0; round < 4; round++) begin
    a = fresh_addr(dom);
    check_write(a, dom, rand_line());
    add_write_error(a);
    mem.wr_latency = 400;
    mem.clear_logs();
    p = new();
    remove_regions(1, 16'h0001, p);

    // Write once the write-back is on the AW channel
    seen  = 0;
    limit = vif.cycle + 20000;
    while (!seen && vif.cycle < limit) begin
      @(posedge vif.clk);
      foreach (mem.aw_log[k]) if (mem.aw_log[k] == a) seen = 1;
    end
    if (!seen) fail($sformatf("stimulus: no write-back of %011h from the walk", a));
    r = mk(REF_WRITE, a, dom, rand_line());
    r.exp_status = ST_MEM_ERR;
    send(r);
    wait_done(r);
    finish_walk(p);
    mem.wr_latency = 20;
    set_regions(1, 16'h0001);
  end
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_cover_test(string name, output bit found);
  found = 1;
  case (name)
    "cover_refresh_walk":      test_cover_refresh_walk();
    "cover_release_queue":     test_cover_release_queue();
    "cover_draw_wait":         test_cover_draw_wait();
    "cover_uncached_wait_err": test_cover_uncached_wait_err();
    default:                   found = 0;
  endcase
endtask
