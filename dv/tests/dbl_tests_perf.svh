// =============================================================================
// dbl_tests_perf.svh
// Latency and throughput measurements
// =============================================================================

// -----------------------------------------------------------------------------
// Unloaded read-hit latency
// -----------------------------------------------------------------------------

task test_lat_hit();
  ref_req r;
  ref_addr_t a;
  longint latency;
  longint worst;
  bring_up();
  worst = 0;
  for (int i = 0; i < 8; i++) begin
    a = pool_addr(11, i);
    serial_read(a, 8'(i));
    r = mk(REF_READ, a, 8'(i));
    serial(r);
    if (!r.pred.hit) fail("latency probe was not predicted to hit");
    latency = r.first_valid_cycle - r.accept_cycle;
    if (latency > worst) worst = latency;
  end
  $display("METRIC read_hit_latency %0d", worst);
  if (worst > 10) fail($sformatf("read hit latency %0d cycles exceeds 10", worst));
endtask

// -----------------------------------------------------------------------------
// Hit bandwidth from four domains
// -----------------------------------------------------------------------------

task test_bw_hits();
  ref_addr_t lines[$];
  ref_dom_t doms[$];
  longint beats0;
  longint first;
  longint last;
  longint beats;
  real fraction;
  int count;
  bring_up();

  // Warm up serialized and keep the lines the model still holds
  set_memory(4);
  for (int d = 0; d < 4; d++) begin
    for (int i = 0; i < 32; i++) begin
      ref_addr_t a;
      a = pool_addr(12 + d, i);
      serial_read(a, 8'(d + 1));
    end
  end
  for (int d = 0; d < 4; d++) begin
    for (int i = 0; i < 32; i++) begin
      if (model.holds(8'(d + 1), pool_addr(12 + d, i))) begin
        lines.push_back(pool_addr(12 + d, i));
        doms.push_back(8'(d + 1));
      end
    end
  end
  set_memory(60);

  // Back-to-back random hits with the response port always ready
  serial_mode = 0;
  gap_pct = 0;
  rsp_ready_pct = 100;
  if (!$value$plusargs("COUNT=%d", count)) count = 2000;
  beats0 = rsp_beats_total;
  for (int i = 0; i < count; i++) begin
    int k;
    k = $urandom_range(lines.size() - 1);
    send(mk(REF_READ, lines[k], doms[k]));
    while (drv_q.size() > 16) @(posedge vif.clk);
    if (i == 0) begin
      while (rsp_beats_total == beats0) @(posedge vif.clk);
      first = rsp_last_cycle;
    end
  end
  wait_idle();
  last = rsp_last_cycle;
  beats = rsp_beats_total - beats0;
  fraction = real'(beats) / real'(last - first + 1);
  $display("METRIC hit_bandwidth %0.3f", fraction);
  if (fraction < 0.90) fail($sformatf("hit bandwidth %0.3f below 0.90", fraction));
endtask

// -----------------------------------------------------------------------------
// Miss streams
// -----------------------------------------------------------------------------

// Port rate at 150 ns, one response beat a cycle
localparam real MISS_RATE_MIN = 0.5;

// Memory of the stream figures: the first R beat 60 cycles after the AR
// handshake and the B handshake 65 cycles after the AW handshake. The memory
// model presents a beat one cycle after its read latency has run out, and the
// slice's W beats and the B turn add seven cycles to its write latency.
localparam int STREAM_READ_LATENCY  = 59;
localparam int STREAM_WRITE_LATENCY = 58;
localparam int STREAM_WRITE_TRIP    = 65;

// The memory model answers an AW with B five cycles after its write latency
// (two W beats, then B valid and its handshake). With the buffer full an
// entry is held 16 cycles beyond the write round trip, from the hand-off at
// the B response through the waiting miss's replay to the next AW.
localparam int MEM_WRITE_TURN = 5;
localparam int WBB_HOLD_EXTRA = 16;

task test_miss_stream();
  int first;
  int count;
  real rate;
  bring_up();
  serial_mode = 0;
  set_memory(STREAM_READ_LATENCY);
  gap_pct = 0;
  rsp_ready_pct = 100;
  if (!$value$plusargs("COUNT=%d", count)) count = 2000;
  first = done_log.size();
  fork
    window_between(first, count);
  join_none
  for (int i = 0; i < count; i++) begin
    send(mk(REF_READ, rand_addr(), 8'($urandom_range(3))));
    while (drv_q.size() > 16) @(posedge vif.clk);
  end
  wait_idle(400000);
  tracker_report();
  rate = steady_rate(first, count);
  $display("METRIC miss_lines_per_cycle %0.3f", rate);
  if (rate < MISS_RATE_MIN)
    fail($sformatf("miss stream carried %0.3f lines per cycle, below %0.3f", rate,
                   MISS_RATE_MIN));
endtask

// Full-line write misses into a store already filled with dirty lines
task test_dirty_miss_stream();
  int first;
  int count;
  int fill;
  real rate;
  real limit;
  bring_up();
  serial_mode = 0;
  set_regions(0, 16'h000F);
  set_memory(STREAM_READ_LATENCY);
  mem.wr_latency = STREAM_WRITE_LATENCY;
  gap_pct = 0;
  rsp_ready_pct = 100;

  // Fill the partition's four regions with dirty lines
  fill = 8 * 4 * (ENTRIES / 16);
  for (int i = 0; i < fill; i++) begin
    send(mk(REF_WRITE, rand_addr(), 8'd1, rand_line()));
    while (drv_q.size() > 16) @(posedge vif.clk);
  end
  wait_idle(400000);

  if (!$value$plusargs("COUNT=%d", count)) count = 1500;
  first = done_log.size();
  fork
    window_between(first, count);
  join_none
  for (int i = 0; i < count; i++) begin
    send(mk(REF_WRITE, rand_addr(), 8'd1, rand_line()));
    while (drv_q.size() > 16) @(posedge vif.clk);
  end
  wait_idle(400000);
  tracker_report();
  rate = steady_rate(first, count);
  // Longer round trips are W beats that the slice presents late
  if (wr_trip_min != STREAM_WRITE_TRIP)
    fail($sformatf("stimulus: shortest write round trip %0d cycles, expected %0d", wr_trip_min,
                   STREAM_WRITE_TRIP));
  limit = real'(WBB_ENTRIES) / real'(STREAM_WRITE_TRIP + WBB_HOLD_EXTRA);
  $display("METRIC dirty_miss_lines_per_cycle %0.3f", rate);
  figure("dirty_miss_rate", rate, limit, rate >= limit,
         $sformatf("lines per cycle of write misses over dirty lines, write round trip %0d",
                   STREAM_WRITE_TRIP));
endtask
