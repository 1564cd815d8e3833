// =============================================================================
// dbl_tests_order.svh
// Per-address order of responses that bypass the data store
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------

// Pairs of a Read hit and a younger Read miss of the same line per run
localparam int ORDER_TRIALS = 32;

// Partial Writes queued in the data store ahead of the hit, one lane each
localparam int ORDER_PARTIALS = 8;

// Domains of the hit and of the younger miss, and the partition without regions
localparam int ORDER_HIT_DOMAIN  = 7;
localparam int ORDER_MISS_DOMAIN = 5;
localparam int ORDER_EMPTY_PART  = 3;

// Memory presents the first R beat in the cycle after the AR handshake (no
// added latency in the memory model), and B a few cycles after the last W beat
localparam int ORDER_READ_LATENCY  = 0;
localparam int ORDER_WRITE_LATENCY = 4;

// Random run: memory answers 1 to 1 + jitter cycles after the address, with
// few lines and domains
localparam int ORDER_RANDOM_JITTER  = 5;
localparam int ORDER_RANDOM_LINES   = 16;
localparam int ORDER_RANDOM_DOMAINS = 6;
localparam int ORDER_RANDOM_COUNT   = 20000;

// Mix of the random run in percent: partial Writes of one lane keep the data
// store's command queue busy, Clean-Invalidates remove copies so that Reads
// keep missing, and a request often follows one of the same line
localparam int ORDER_PARTIAL_PCT = 60;
localparam int ORDER_FULL_PCT    = 5;
localparam int ORDER_READ_PCT    = 30;
localparam int ORDER_SAME_PCT    = 40;

localparam logic [15:0] ORDER_CNT_HITS     = 16'h0800;
localparam logic [15:0] ORDER_CNT_MISSES   = 16'h0804;
localparam logic [15:0] ORDER_CNT_INSTALLS = 16'h0808;
localparam logic [15:0] ORDER_CNT_UNCACHED = 16'h0820;

// -----------------------------------------------------------------------------
// Order check
// -----------------------------------------------------------------------------

// Counts responses that left before an older request of their line address
// had its last beat, and names the first. The list is in send order, which is
// the order of acceptance.
function int order_breaks(ref_req sent[$], output string first);
  ref_req by_addr[ref_addr_t][$];
  ref_req latest;
  longint first_cycle;
  int breaks;
  breaks = 0;
  first_cycle = 0;
  first = "";
  foreach (sent[i]) begin
    if (sent[i].seq == 0 || !sent[i].done) continue;
    if (by_addr.exists(sent[i].addr) && by_addr[sent[i].addr][$].seq > sent[i].seq)
      fail($sformatf("order check: request %0d listed after younger request %0d", sent[i].seq,
                     by_addr[sent[i].addr][$].seq));
    by_addr[sent[i].addr].push_back(sent[i]);
  end
  foreach (by_addr[a]) begin
    latest = null;
    foreach (by_addr[a][i]) begin
      if (latest != null && by_addr[a][i].done_cycle < latest.done_cycle) begin
        breaks++;
        if (first == "" || by_addr[a][i].done_cycle < first_cycle) begin
          first_cycle = by_addr[a][i].done_cycle;
          first = $sformatf({"line %011h: request %0d (domain %0d, op %0d) accepted at %0d, ",
                             "answered at %0d, before request %0d (domain %0d, op %0d) accepted ",
                             "at %0d, answered at %0d"},
                            a, by_addr[a][i].seq, by_addr[a][i].dom, by_addr[a][i].op,
                            by_addr[a][i].accept_cycle, by_addr[a][i].done_cycle, latest.seq,
                            latest.dom, latest.op, latest.accept_cycle, latest.done_cycle);
        end
      end
      if (latest == null || by_addr[a][i].done_cycle > latest.done_cycle) latest = by_addr[a][i];
    end
  end
  return breaks;
endfunction

task order_counters(output logic [31:0] values[4]);
  apb_read(ORDER_CNT_HITS, values[0]);
  apb_read(ORDER_CNT_MISSES, values[1]);
  apb_read(ORDER_CNT_INSTALLS, values[2]);
  apb_read(ORDER_CNT_UNCACHED, values[3]);
endtask

function ref_addr_t order_fresh_line();
  ref_addr_t a;
  do a = rand_addr(); while (owner.exists(a));
  return a;
endfunction

// -----------------------------------------------------------------------------
// Read hit ahead of a younger Read miss of the same line
// -----------------------------------------------------------------------------

// One trial: domain 7 installs lines A and B, queues partial Writes of B in
// the data store, then reads A (a hit), and domain 5 reads A one cycle later
// (a miss that installs, or an uncached read when its partition has no region)
task order_trial(bit uncached, output ref_req hit, output ref_req miss);
  ref_addr_t a;
  ref_addr_t b;
  ref_req first_write;
  logic [31:0] counts_start[4];
  logic [31:0] counts_mid[4];
  logic [31:0] counts_end[4];
  a = order_fresh_line();
  do b = order_fresh_line(); while (b == a);

  order_counters(counts_start);
  send(mk(REF_WRITE, b, 8'(ORDER_HIT_DOMAIN), rand_line()));
  send(mk(REF_WRITE, a, 8'(ORDER_HIT_DOMAIN), rand_line()));
  wait_idle();
  order_counters(counts_mid);
  if (counts_mid[2] - counts_start[2] != 2)
    fail("stimulus: the full-line Writes of lines A and B did not install");

  for (int i = 0; i < ORDER_PARTIALS; i++) begin
    ref_req w;
    w = mk(REF_WRITE, b, 8'(ORDER_HIT_DOMAIN), rand_line(), 64'hFF << (8 * i));
    if (i == 0) first_write = w;
    send(w);
  end
  hit = mk(REF_READ, a, 8'(ORDER_HIT_DOMAIN));
  miss = mk(REF_READ, a, 8'(ORDER_MISS_DOMAIN));
  send(hit);
  send(miss);
  wait_idle();

  // The burst must reach the port back to back and decide as the case states
  order_counters(counts_end);
  if (hit.accept_cycle - first_write.accept_cycle != 2 * ORDER_PARTIALS ||
      miss.accept_cycle != hit.accept_cycle + 1)
    fail($sformatf("stimulus: first partial Write accepted at %0d, hit at %0d, miss at %0d",
                   first_write.accept_cycle, hit.accept_cycle, miss.accept_cycle));
  if (counts_end[0] - counts_mid[0] != ORDER_PARTIALS + 1 || counts_end[1] - counts_mid[1] != 1)
    fail($sformatf("stimulus: %0d hits and %0d misses, expected %0d and 1",
                   counts_end[0] - counts_mid[0], counts_end[1] - counts_mid[1],
                   ORDER_PARTIALS + 1));
  if (uncached && counts_end[3] - counts_mid[3] != 1)
    fail("stimulus: the miss of domain 5 was not served uncached");
  if (!uncached && counts_end[2] - counts_mid[2] != 1)
    fail("stimulus: the miss of domain 5 did not install");
endtask

task test_order_hit_before_miss(bit uncached);
  ref_req hit;
  ref_req miss;
  ref_req sent[$];
  string first;
  string kind;
  int swapped;
  int breaks;
  int trials;
  bring_up();
  serial_mode = 0;
  gap_pct = 0;
  rsp_ready_pct = 100;
  if (!$value$plusargs("TRIALS=%d", trials)) trials = ORDER_TRIALS;
  set_memory(ORDER_READ_LATENCY);
  mem.wr_latency = ORDER_WRITE_LATENCY;
  if (uncached) set_domain_part(ORDER_MISS_DOMAIN, ORDER_EMPTY_PART);
  kind = uncached ? "uncached read" : "miss";

  // Every broken pair is counted before the test ends
  error_limit = 4 * trials + 10;
  swapped = 0;
  for (int t = 0; t < trials; t++) begin
    order_trial(uncached, hit, miss);
    sent.push_back(hit);
    sent.push_back(miss);
    $display("trial %0d: hit accepted %0d answered %0d, %s accepted %0d answered %0d", t,
             hit.accept_cycle, hit.done_cycle, kind, miss.accept_cycle, miss.done_cycle);
    if (miss.done_cycle < hit.done_cycle) swapped++;
  end
  breaks = order_breaks(sent, first);
  $display("METRIC order_swapped_pairs %0d of %0d", swapped, trials);
  if (breaks != 0)
    fail($sformatf({"per-address order (interface section 4.1): %0d of %0d younger Reads of ",
                    "domain %0d answered before the older Read hit of domain %0d, first %s"},
                   swapped, trials, ORDER_MISS_DOMAIN, ORDER_HIT_DOMAIN, first));
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Random traffic on few lines with a fast memory
// -----------------------------------------------------------------------------

// Writes come from the line's owner, as the scoreboard needs
function ref_req order_random_request(ref_addr_t pool[$], ref_addr_t last);
  ref_addr_t a;
  ref_dom_t dom;
  int pick;
  a = ($urandom_range(99) < ORDER_SAME_PCT) ? last : pool[$urandom_range(pool.size() - 1)];
  dom = 8'($urandom_range(ORDER_RANDOM_DOMAINS - 1));
  if (!owner.exists(a)) owner[a] = dom;
  pick = $urandom_range(99);
  if (pick < ORDER_PARTIAL_PCT)
    return mk(REF_WRITE, a, 8'(owner[a]), rand_line(), 64'hFF << (8 * $urandom_range(7)));
  if (pick < ORDER_PARTIAL_PCT + ORDER_FULL_PCT)
    return mk(REF_WRITE, a, 8'(owner[a]), rand_line());
  if (pick < ORDER_PARTIAL_PCT + ORDER_FULL_PCT + ORDER_READ_PCT) return mk(REF_READ, a, dom);
  return mk(REF_CLEAN_INV, a, dom);
endfunction

// Requests not yet answered, by line address in acceptance order
ref_req order_open[ref_addr_t][$];

// Stops the run at the first response that leaves before an older request of
// its line address
task order_watch();
  forever begin
    @(posedge vif.clk);
    foreach (order_open[a]) begin
      while (order_open[a].size() > 0 && order_open[a][0].done) void'(order_open[a].pop_front());
      for (int i = 1; i < order_open[a].size(); i++) begin
        if (order_open[a][i].done) begin
          fail($sformatf({"per-address order (interface section 4.1): line %011h, request %0d ",
                          "(domain %0d, op %0d) accepted at %0d answered at %0d, while request ",
                          "%0d (domain %0d, op %0d) accepted at %0d is not answered"},
                         a, order_open[a][i].seq, order_open[a][i].dom, order_open[a][i].op,
                         order_open[a][i].accept_cycle, order_open[a][i].done_cycle,
                         order_open[a][0].seq, order_open[a][0].dom, order_open[a][0].op,
                         order_open[a][0].accept_cycle));
          finish_test();
        end
      end
    end
  end
endtask

task test_order_random_fast_memory();
  ref_addr_t pool[$];
  ref_req sent[$];
  ref_req r;
  logic [31:0] counts[4];
  string first;
  int count;
  int breaks;
  bring_up();
  setup_partitions();
  serial_mode = 0;
  gap_pct = 0;
  rsp_ready_pct = 100;
  set_memory(ORDER_READ_LATENCY);
  mem.jitter = ORDER_RANDOM_JITTER;
  if (!$value$plusargs("COUNT=%d", count)) count = ORDER_RANDOM_COUNT;
  build_pool(pool, ORDER_RANDOM_LINES);
  fork
    order_watch();
  join_none

  for (int i = 0; i < count; i++) begin
    r = order_random_request(pool, (i == 0) ? pool[0] : sent[$].addr);
    sent.push_back(r);
    order_open[r.addr].push_back(r);
    send(r);
    while (drv_q.size() > 8) @(posedge vif.clk);
  end
  wait_idle(200000);
  order_counters(counts);
  $display("hits %0d misses %0d installs %0d uncached %0d", counts[0], counts[1], counts[2],
           counts[3]);
  breaks = order_breaks(sent, first);
  $display("METRIC order_breaks %0d of %0d", breaks, count);
  if (breaks != 0)
    fail($sformatf({"per-address order (interface section 4.1): %0d of %0d responses left ",
                    "before an older request of their line, first %s"}, breaks, count, first));
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_order_test(string name, output bit found);
  found = 1;
  case (name)
    "order_hit_before_miss":     test_order_hit_before_miss(0);
    "order_hit_before_uncached": test_order_hit_before_miss(1);
    "order_random_fast_memory":  test_order_random_fast_memory();
    default:                     found = 0;
  endcase
endtask
