// =============================================================================
// dbl_tests_basic.svh
// Directed tests of the slice
// =============================================================================

// -----------------------------------------------------------------------------
// Smoke
// -----------------------------------------------------------------------------

task test_smoke();
  ref_addr_t a;
  ref_req r;
  bring_up();
  apb_expect(REG_ID, ID_VALUE);
  a = rand_addr();

  r = mk(REF_READ, a, 8'd5);
  serial(r);
  if (!r.pred.install) fail("first read was not predicted to install");

  r = mk(REF_READ, a, 8'd5);
  serial(r);
  if (!r.pred.hit) fail("second read was not predicted to hit");

  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Reads and writes
// -----------------------------------------------------------------------------

task test_rw_basic();
  ref_addr_t a[8];
  ref_dom_t dom;
  bring_up();
  dom = 8'd3;
  foreach (a[i]) a[i] = pool_addr(1, i);

  // Full-line write miss, then read
  serial_write(a[0], dom, rand_line());
  serial_read(a[0], dom);

  // Partial write miss reads memory and merges
  serial_write(a[1], dom, rand_line(), 64'h0000_0000_FFFF_0F0F);
  serial_read(a[1], dom);

  // Partial and full write hits
  serial_write(a[0], dom, rand_line(), 64'h8000_0000_0000_0001);
  serial_read(a[0], dom);
  serial_write(a[1], dom, rand_line());
  serial_read(a[1], dom);
  serial_write(a[2], dom, rand_line(), 64'hFFFF_FFFF_0000_0000);
  serial_read(a[2], dom);

  // Mixed traffic on a few lines
  repeat (60) begin
    int i;
    i = $urandom_range(7);
    if ($urandom_range(1)) serial_read(a[i], dom);
    else serial_write(a[i], dom, rand_line(), rand_be());
  end

  // Clean-invalidate writes back, the next read goes to memory
  serial(mk(REF_CLEAN_INV, a[0], dom));
  serial_read(a[0], dom);

  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Evictions
// -----------------------------------------------------------------------------

// Runs until the model has seen enough evictions of the wanted kind
task test_evict(bit dirty);
  int n;
  int target;
  ref_addr_t a;
  ref_addr_t used[$];
  ref_dom_t dom;
  bring_up();
  target = 40;
  n = 0;
  while ((dirty ? model.cnt_writebacks : model.cnt_evictions) < target && n < 40 * ENTRIES + 400) begin
    dom = 8'($urandom_range(1));
    if (used.size() > 0 && $urandom_range(3) == 0) a = used[$urandom_range(used.size() - 1)];
    else begin
      a = rand_addr();
      used.push_back(a);
    end
    if (dirty) serial_write(a, dom, rand_line(), $urandom_range(1) ? '1 : rand_be());
    else serial_read(a, dom);
    n++;
  end
  if ((dirty ? model.cnt_writebacks : model.cnt_evictions) < target)
    fail($sformatf("only %0d evictions after %0d requests", model.cnt_evictions, n));

  // Read back everything the model still holds or has written back
  foreach (used[i]) serial_read(used[i], 8'd0);
  $display("evictions %0d write-backs %0d conflicts %0d", model.cnt_evictions,
           model.cnt_writebacks, model.cnt_conflicts);
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Merged reads during a miss
// -----------------------------------------------------------------------------

task test_merge();
  ref_addr_t a;
  ref_addr_t b;
  int reads_of_a;
  bring_up();
  serial_mode = 0;
  a = pool_addr(2, 1);
  b = pool_addr(2, 2);

  // Several reads to one line while its miss is in flight
  mem.clear_logs();
  repeat (6) send(mk(REF_READ, a, 8'd1));
  wait_idle();
  reads_of_a = 0;
  foreach (mem.ar_log[i]) if (mem.ar_log[i] == a) reads_of_a++;
  if (reads_of_a != 1) fail($sformatf("%0d memory reads for merged reads, expected 1", reads_of_a));

  // Reads and a partial write merged behind one miss
  mem.clear_logs();
  send(mk(REF_READ, b, 8'd1));
  send(mk(REF_READ, b, 8'd1));
  send(mk(REF_WRITE, b, 8'd1, rand_line(), 64'h00FF_0000_0000_FF00));
  send(mk(REF_READ, b, 8'd1));
  wait_idle();

  // Response port held off while a miss collects merged reads
  rsp_ready_pct = 0;
  b = pool_addr(2, 3);
  repeat (8) send(mk(REF_READ, b, 8'd1));
  repeat (4) send(mk(REF_READ, pool_addr(2, 4), 8'd1));
  repeat (400) @(posedge vif.clk);
  rsp_ready_pct = 100;
  wait_idle();
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Clean-Invalidate
// -----------------------------------------------------------------------------

task test_clean_inv();
  ref_addr_t a;
  ref_addr_t x;
  ref_req r;
  ref_req ci;
  ref_pred p;
  ref_dom_t dom;
  int n;
  bit done;
  bring_up();
  dom = 8'd7;

  // Hit clean
  a = pool_addr(3, 1);
  serial_read(a, dom);
  r = mk(REF_CLEAN_INV, a, dom);
  serial(r);
  if (!r.pred.hit || r.pred.writes.size() != 0) fail("clean hit was not predicted");
  serial_read(a, dom);

  // Hit dirty
  a = pool_addr(3, 2);
  serial_write(a, dom, rand_line(), 64'h0F0F_0000_FFFF_0001);
  r = mk(REF_CLEAN_INV, a, dom);
  serial(r);
  if (r.pred.writes.size() != 1) fail("dirty clean-invalidate was not predicted to write");
  serial_read(a, dom);

  // Miss
  serial(mk(REF_CLEAN_INV, pool_addr(3, 3), dom));

  // Another domain's copy stays
  a = pool_addr(3, 4);
  serial_write(a, 8'd8, rand_line());
  serial(mk(REF_CLEAN_INV, a, dom));
  serial_read(a, 8'd8);

  // Miss while the write-back of the address is outstanding
  a = pool_addr(3, 5);
  serial_write(a, dom, rand_line());
  mem.wr_latency = 400;
  done = 0;
  n = 0;
  while (!done && n < 200 * ENTRIES) begin
    x = rand_addr();
    r = mk(REF_WRITE, x, dom, rand_line());
    p = model.predict(r);
    if (p.writes.size() == 1 && p.writes[0] == a) begin
      r.pred = p;
      r.exp_status = p.status;
      mem.clear_logs();
      send(r);
      wait_done(r);
      ci = mk(REF_CLEAN_INV, a, dom);
      ci.pred = model.predict(ci);
      send(ci);
      wait_done(ci, 2000);
      if (!mem.b_cycle.exists(a) || mem.b_cycle[a] > ci.done_cycle)
        fail("clean-invalidate answered before the write-back of its line completed");
      wait_idle();
      wait_axi(p);
      compare_axi(r, p);
      done = 1;
    end else begin
      r.pred = p;
      r.exp_status = p.status;
      mem.clear_logs();
      send(r);
      wait_done(r);
      wait_idle();
      wait_axi(p);
      compare_axi(r, p);
    end
    n++;
  end
  if (!done) fail("the dirty line was never evicted");
  mem.wr_latency = 60;
  serial_read(a, dom);
  compare_memory();
endtask

// -----------------------------------------------------------------------------
// Stash
// -----------------------------------------------------------------------------

task test_stash();
  ref_addr_t a;
  ref_req r;
  bring_up();

  // Full-line stash installs without a memory read
  a = pool_addr(4, 1);
  r = mk(REF_STASH, a, 8'd4, rand_line());
  serial(r);
  if (r.pred.reads.size() != 0) fail("full-line stash predicted a read");
  serial_read(a, 8'd4);

  // Partial stash miss and hit
  a = pool_addr(4, 2);
  serial(mk(REF_STASH, a, 8'd4, rand_line(), 64'h0000_FFFF_0000_00F0));
  serial(mk(REF_STASH, a, 8'd4, rand_line(), 64'h1000_0000_0000_0001));
  serial_read(a, 8'd4);

  // Only the named domain holds the line
  serial_read(a, 8'd5);

  // Partition without regions is served uncached
  set_domain_part(9, 3);
  a = pool_addr(4, 3);
  r = mk(REF_STASH, a, 8'd9, rand_line(), 64'hFFFF_0000_0000_FFFF);
  serial(r);
  if (!r.pred.uncached) fail("stash without regions was not predicted uncached");
  serial_read(a, 8'd9);

  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Memory errors
// -----------------------------------------------------------------------------

task test_mem_read_err();
  ref_addr_t a;
  ref_addr_t b;
  ref_req r;
  ref_req rs[4];
  bring_up();
  apb_write(REG_IRQ_ENABLE, 32'h1);

  // Read miss with an error is not installed
  a = pool_addr(5, 1);
  add_read_error(a);
  r = mk(REF_READ, a, 8'd2);
  serial(r);
  apb_expect(REG_IRQ_STATUS, 32'h1, 32'h1);
  if (vif.irq !== 1'b1) fail("interrupt not raised for a memory read error");
  apb_write(REG_IRQ_STATUS, 32'h1);
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'h1);
  repeat (2) @(posedge vif.clk);
  if (vif.irq !== 1'b0) fail("interrupt still high after clearing its cause");
  serial_read(a, 8'd2);

  // Partial write miss with a read error writes nothing
  serial_write(a, 8'd2, rand_line(), 64'hFF);

  // Waiters behind a failing miss are answered with errors in order
  serial_mode = 0;
  b = pool_addr(5, 2);
  add_read_error(b);
  foreach (rs[i]) begin
    rs[i] = mk(REF_READ, b, 8'd2);
    rs[i].exp_status = ST_MEM_ERR;
    send(rs[i]);
  end
  wait_idle();
  compare_memory();
endtask

task test_mem_write_err();
  ref_addr_t a;
  ref_addr_t x;
  ref_req r;
  ref_req w;
  ref_pred p;
  int n;
  int e;
  bit done;
  logic [31:0] lo;
  logic [31:0] hi;
  bring_up();
  apb_write(REG_IRQ_ENABLE, 32'h2);

  // Uncached write with an error
  set_domain_part(6, 2);
  a = pool_addr(6, 1);
  add_write_error(a);
  r = mk(REF_WRITE, a, 8'd6, rand_line(), 64'hFFFF);
  serial(r);
  if (r.exp_status != ST_MEM_ERR) fail("model did not predict the uncached write error");
  apb_expect(REG_IRQ_STATUS, 32'h2, 32'h2);
  if (vif.irq !== 1'b1) fail("interrupt not raised for a memory write error");
  apb_write(REG_IRQ_STATUS, 32'h2);

  // Dirty victim whose write-back fails, with a read waiting for it
  a = pool_addr(6, 2);
  add_write_error(a);
  serial_write(a, 8'd1, rand_line());
  mem.wr_latency = 300;
  done = 0;
  n = 0;
  while (!done && n < 200 * ENTRIES) begin
    x = rand_addr();
    w = mk(REF_WRITE, x, 8'd1, rand_line());
    p = model.predict(w);
    w.pred = p;
    w.exp_status = p.status;
    mem.clear_logs();
    send(w);
    wait_done(w);
    if (p.writes.size() == 1 && p.writes[0] == a) begin
      // The read may install before it waits for the failing write (interface
      // section 9), and its victim is then written back as well
      e = next_draw_entry(8'd1);
      r = mk(REF_READ, a, 8'd1);
      r.exp_status = ST_MEM_ERR;
      serial_mode = 0;
      send(r);
      wait_done(r, 2000);
      done = 1;
    end
    wait_idle();
    wait_axi(p);
    if (done && model.ent_valid[e] && model.ent_dirty[e]) begin
      foreach (mem.aw_log[i]) begin
        if (mem.aw_log[i] == entry_addr(e) && entry_addr(e) != a) begin
          mem.aw_log.delete(i);
          mem.aw_data_log.delete(i);
          mem.aw_strb_log.delete(i);
          break;
        end
      end
    end
    compare_axi(w, p);
    n++;
  end
  if (!done) fail("the dirty line was never evicted");
  apb_expect(REG_IRQ_STATUS, 32'h2, 32'h2);
  apb_read(REG_ERR_ADDR_LO, lo);
  apb_read(REG_ERR_ADDR_HI, hi);
  if ({hi[9:0], lo} !== a)
    fail($sformatf("ERR_ADDR holds %03h%08h, expected %011h", hi[9:0], lo, a));
  apb_expect(REG_CNT_MEM_ERRORS, 32'd2);
endtask

// -----------------------------------------------------------------------------
// Malformed requests
// -----------------------------------------------------------------------------

task test_malformed();
  ref_addr_t a;
  ref_req r;
  int beats[5];
  int ops[5];
  bring_up();
  apb_write(REG_IRQ_ENABLE, 32'h4);
  a = pool_addr(7, 1);
  serial_write(a, 8'd1, rand_line());

  ops = '{REF_READ, REF_WRITE, REF_WRITE, REF_CLEAN_INV, REF_STASH};
  beats = '{2, 1, 3, 2, 1};
  foreach (ops[i]) begin
    r = mk(ops[i], a, 8'd1, rand_line(), '1);
    r.beats = beats[i];
    r.malformed = 1;
    serial(r);
  end
  apb_expect(REG_IRQ_STATUS, 32'h4, 32'h4);
  if (vif.irq !== 1'b1) fail("interrupt not raised for a malformed request");
  apb_write(REG_IRQ_STATUS, 32'h4);

  // Nothing changed
  serial_read(a, 8'd1);
  serial_read(pool_addr(7, 2), 8'd1);
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------

task test_registers();
  logic [31:0] cfg;
  logic [31:0] status;
  longint release_cycle;

  // RAM clear ends within SETS + 8 cycles of reset; APB is served from the first cycle
  vif.rst_n <= 0;
  repeat (4) @(posedge vif.clk);
  vif.rst_n <= 1;
  release_cycle = vif.cycle + 1;
  status = '0;
  while (!status[0] && vif.cycle < release_cycle + SETS + 100) apb_read(REG_STATUS, status);
  if (!status[0]) fail("CLEAR_DONE never set");
  else if (vif.cycle - release_cycle > SETS + 8 + 2)
    fail($sformatf("CLEAR_DONE seen %0d cycles after reset, limit %0d", vif.cycle - release_cycle,
                   SETS + 8));
  if (status[1]) fail("KEYS_VALID set before any key commit");

  // No request is taken without an active key set
  repeat (20) begin
    @(posedge vif.clk);
    if (vif.req_ready !== 1'b0) fail("request port ready before a key set is active");
  end

  bring_up();
  apb_expect(REG_ID, ID_VALUE);

  // First commit makes the keys active and leaves nothing committed; a later
  // commit waits for a refresh until a shadow write withdraws it
  apb_expect(REG_STATUS, 32'h3, 32'h7);
  apb_write(REG_KEY_COMMIT, 32'h1);
  repeat (4) @(posedge vif.clk);
  apb_expect(REG_STATUS, 32'h7, 32'h7);
  apb_write(REG_KEY_SKEW0_LO, 32'h0);
  repeat (4) @(posedge vif.clk);
  apb_expect(REG_STATUS, 32'h3, 32'h7);
  cfg = {8'(TRACKERS), 3'd0, 5'($clog2(ENTRIES)), 4'd0, 4'(WAYS), 3'd0, 5'($clog2(SETS))};
  apb_expect(REG_CONFIG, cfg);
  apb_expect(REG_MODE, 32'(WAYS), 32'h1FF);

  // Illegal accesses
  apb_write(REG_ID, 32'h0, 1);
  apb_write(16'h0300, 32'h0, 1);
  apb_write(REG_MODE, 32'(WAYS + 1), 1);
  apb_write(REG_MODE, 32'(WAYS) | 32'h30, 0);
  apb_write(REG_MODE, 32'(WAYS), 0);
  apb_write(REG_PART_REGIONS + 16'd16, 32'h1, 1);
  begin
    logic [31:0] rdata;
    bit err;
    apb_access(1, REG_MODE, 32'(WAYS) | 32'h100, rdata, err, 4'h3);
    if (!err) fail("write with partial strobes was accepted");
  end
  apb_expect(REG_MODE, 32'(WAYS), 32'h1FF);

  // Write-only fields read as zero
  apb_expect(REG_KEY_SKEW0_LO, 32'h0);
  apb_expect(REG_KEY_COMMIT, 32'h0);
  apb_expect(16'h0014, 32'h0);

  // Partition tables and their illegal values
  apb_write(16'h0014, 32'h2, 1);
  apb_write(16'h0104, 32'h0, 1);
  apb_write(16'h010C, 32'h0, 1);
  apb_write(16'h010C, 32'(TRACKERS + 1), 1);
  apb_write(16'h0118, 32'(TRACKERS), 1);
  apb_write(16'h0108, 32'(TRACKERS - 1), 0);
  apb_write(16'h0118, 32'h1, 1);
  apb_write(16'h0108, 32'h0, 0);
  apb_expect(16'h0104, 32'h1, 32'hF);
  apb_expect(16'h010C, 32'(TRACKERS), 32'h3F);
  apb_expect(REG_PART_REGIONS, 32'hFFFF, 32'hFFFF);
  apb_expect(REG_PART_REGIONS + 16'd16, 32'h0, 32'hFFFF);
  apb_write(REG_DOMAIN_PART + 16'd40, 32'h5);
  apb_expect(REG_DOMAIN_PART + 16'd40, 32'h5, 32'hF);
  apb_write(REG_DOMAIN_PART + 16'd40, 32'h0);
  serial_read(pool_addr(8, 1), 8'd0);
endtask

// -----------------------------------------------------------------------------
// Index function against the independent vectors
// -----------------------------------------------------------------------------

task test_perm_vectors();
  int fd;
  int kind;
  int lines;
  string text;
  logic [63:0] key;
  logic [63:0] keys[3];
  logic [7:0] tweak;
  logic [41:0] x;
  logic [41:0] y0;
  logic [41:0] y1;
  fd = $fopen("dv/tests/cases/perm_vectors.txt", "r");
  if (fd == 0) begin
    fail("cannot open dv/tests/cases/perm_vectors.txt");
    return;
  end
  lines = 0;
  while ($fgets(text, fd)) begin
    if (text.len() == 0 || text[0] == "#") continue;
    void'($sscanf(text, "%d", kind));
    case (kind)
      0: begin
        void'($sscanf(text, "%d %h %h %h %h", kind, key, tweak, x, y0));
        if (perm(key, tweak, x) !== y0)
          fail($sformatf("P(%016h, %02h, %011h) = %011h, vector gives %011h", key, tweak, x,
                         perm(key, tweak, x), y0));
      end
      1: void'($sscanf(text, "%d %h %h %h", kind, keys[0], keys[1], keys[2]));
      2: begin
        void'($sscanf(text, "%d %h %h %h %h", kind, tweak, x, y0, y1));
        if (perm(keys[0], tweak, x) !== y0 || perm(keys[1], tweak, x) !== y1)
          fail($sformatf("skew outputs of %011h domain %02h differ from the vector", x, tweak));
      end
      default: fail($sformatf("unknown vector line: %s", text));
    endcase
    lines++;
  end
  $fclose(fd);
  $display("%0d vectors checked", lines);
  if (lines < 100) fail("too few vectors");
endtask
