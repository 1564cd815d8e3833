// =============================================================================
// dbl_tests_drain.svh
// Region walk beside another partition's hot reader
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------

// Cycles from the region removal within which STATUS.WALK_BUSY clears. This
// is a limit of the test, because the specification bounds only the pause.
localparam int DRAIN_BOUND = 20000;

// Terms of the pause bound: the install's read may wait for the write-backs
// in the buffer and one for every other domain's copy of the line, each
// holding its entry 16 cycles beyond T_w, a read takes up to two cycles to
// present its AR, and 32 cycles cover the pipeline
localparam int DRAIN_COPIES      = (DOMAINS - 1 < ENTRIES) ? DOMAINS - 1 : ENTRIES;
localparam int DRAIN_WRITE_EXTRA = 16;
localparam int DRAIN_READ_EXTRA  = 2;
localparam int DRAIN_PIPE        = 32;

// A request whose partition is no longer paused is granted within one round
// of the weighted round-robin, every weight at its reset value of one
localparam int DRAIN_ROUND = PARTITIONS + (PARTITIONS - 1);

// Service of one Read miss once admitted: the unloaded pipeline up to a hit's
// first beat, the AR within two cycles of the decision, the read round trip
// and the second response beat
localparam int DRAIN_PIPELINE        = 10;
localparam int DRAIN_AR_AFTER_DECIDE = 2;

// Memory answers a few cycles after the AR, except the hot line's first read
// by the removing partition, which is held back
localparam int DRAIN_READ_LATENCY = 4;
localparam int DRAIN_HELD_LATENCY = 200;

// Cycles from the last R beat of the held read to the removal
localparam int DRAIN_REMOVE_DELAY = 200;

// Reads of the hot line that the other partition keeps outstanding
localparam int DRAIN_READERS = 16;

localparam int DRAIN_WALK_DOMAIN   = 10;
localparam int DRAIN_READER_DOMAIN = 20;
localparam int DRAIN_READER_PART   = 1;

// Cycles to wait for the answer once the reader stops
localparam int DRAIN_AFTER_STOP = 100000;

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------

bit     drain_stop;
bit     drain_running;
ref_req drain_open[$];
longint drain_sent;
longint drain_ar_at[int];
longint drain_read_trip_max;
bit     drain_trip_on;

// -----------------------------------------------------------------------------
// Hot reader
// -----------------------------------------------------------------------------

// Keeps a number of Reads of one line outstanding, a new one for each answer
task drain_reader(ref_addr_t x, ref_dom_t dom, int depth);
  ref_req r;
  drain_running = 1;
  while (!drain_stop) begin
    while (drain_open.size() > 0 && drain_open[0].done) void'(drain_open.pop_front());
    if (drain_open.size() < depth) begin
      r = mk(REF_READ, x, dom);
      drain_open.push_back(r);
      drain_sent++;
      send(r);
    end else begin
      @(posedge vif.clk);
    end
  end
  drain_running = 0;
endtask

// Longest read round trip at the port, from the AR handshake to the last R
// beat, since the last clear
task drain_trip_watch();
  forever begin
    @(posedge vif.clk);
    if (vif.axi_rvalid && vif.axi_rready && vif.axi_rlast && drain_ar_at.exists(int'(vif.axi_rid)))
    begin
      if (vif.cycle - drain_ar_at[int'(vif.axi_rid)] > drain_read_trip_max)
        drain_read_trip_max = vif.cycle - drain_ar_at[int'(vif.axi_rid)];
      drain_ar_at.delete(int'(vif.axi_rid));
    end
    if (vif.axi_arvalid && vif.axi_arready) drain_ar_at[int'(vif.axi_arid)] = vif.cycle;
  end
endtask

// Read round trip of this run: the memory model presents the first beat one
// cycle after its latency and the last beat one cycle later
function longint drain_read_trip();
  longint read_trip;
  read_trip = mem.rd_latency + mem.jitter + 2;
  if (drain_read_trip_max > read_trip) read_trip = drain_read_trip_max;
  return read_trip;
endfunction

// Pause bound of interface section 8.4, step 1, from the round trips of this run
function longint drain_pause_bound();
  longint write_trip;
  write_trip = mem.wr_latency + mem.jitter + STREAM_WRITE_TRIP - STREAM_WRITE_LATENCY;
  if (wr_trip_max > write_trip) write_trip = wr_trip_max;
  return (WBB_ENTRIES + DRAIN_COPIES) * (write_trip + DRAIN_WRITE_EXTRA) +
         MISS_ENTRIES * (drain_read_trip() + DRAIN_READ_EXTRA) + DRAIN_PIPE;
endfunction

// -----------------------------------------------------------------------------
// Walk of a region held by a miss entry that another partition keeps joining
// -----------------------------------------------------------------------------

task test_walk_hot_reader();
  ref_addr_t x;
  ref_addr_t y;
  ref_req rx;
  ref_req ry;
  logic [31:0] status;
  logic [AXI_ID_W-1:0] arid;
  longint limit;
  longint ar_cycle;
  longint rlast_cycle;
  longint removed;
  longint answered;
  longint walk_clear;
  longint stopped;
  longint admitted;
  longint pause_bound;
  longint answer_bound;
  bit walk_busy_seen;
  bring_up();
  serial_mode = 0;
  gap_pct = 0;
  rsp_ready_pct = 100;
  set_memory(DRAIN_READ_LATENCY);

  // Partition 0 keeps region 0 and partition 1 takes regions 8 to 15
  set_regions(0, 16'h0001);
  wait_walk_done();
  set_regions(DRAIN_READER_PART, 16'hFF00);
  set_domain_part(DRAIN_READER_DOMAIN, DRAIN_READER_PART);

  // The reader's partition installs line X
  x = rand_addr();
  send(mk(REF_READ, x, 8'(DRAIN_READER_DOMAIN)));
  wait_idle();

  // Domain 10 misses on X into region 0, its read data held back
  mem.rd_latency = DRAIN_HELD_LATENCY;
  rx = mk(REF_READ, x, 8'(DRAIN_WALK_DOMAIN));
  send(rx);
  limit = vif.cycle + 1000;
  while (!(vif.axi_arvalid && vif.axi_arready && vif.axi_araddr[47:6] == x)) begin
    if (vif.cycle > limit) begin
      fail("stimulus: no memory read of line X for domain 10");
      finish_test();
    end
    @(posedge vif.clk);
  end
  arid = vif.axi_arid;
  ar_cycle = vif.cycle;

  // Domain 20 keeps its Reads of X waiting behind domain 10's miss entry
  drain_stop = 0;
  drain_sent = 0;
  drain_open.delete();
  fork
    drain_reader(x, 8'(DRAIN_READER_DOMAIN), DRAIN_READERS);
  join_none
  repeat (2) @(posedge vif.clk);
  mem.rd_latency = DRAIN_READ_LATENCY;

  limit = vif.cycle + 2 * DRAIN_HELD_LATENCY;
  while (!(vif.axi_rvalid && vif.axi_rready && vif.axi_rlast && vif.axi_rid == arid)) begin
    if (vif.cycle > limit) begin
      fail("stimulus: the held read of line X never returned");
      finish_test();
    end
    @(posedge vif.clk);
  end
  rlast_cycle = vif.cycle;
  if (rlast_cycle - ar_cycle < DRAIN_HELD_LATENCY)
    fail($sformatf("stimulus: read of line X returned %0d cycles after its AR",
                   rlast_cycle - ar_cycle));
  repeat (DRAIN_REMOVE_DELAY) @(posedge vif.clk);
  if (!rx.done) fail("stimulus: domain 10's Read of line X not answered before the removal");
  if (drain_open.size() < DRAIN_READERS / 2)
    fail($sformatf("stimulus: only %0d Reads of line X outstanding at the removal",
                   drain_open.size()));

  // Region 0 leaves partition 0 and free region 1 joins it
  if (!drain_trip_on) begin
    drain_trip_on = 1;
    fork
      drain_trip_watch();
    join_none
  end
  drain_read_trip_max = 0;
  clear_write_trips();
  set_regions(0, 16'h0002);
  removed = vif.cycle;
  y = rand_addr();
  ry = mk(REF_READ, y, 8'(DRAIN_WALK_DOMAIN));
  send(ry);

  // Answer and walk end within the bound while domain 20 keeps reading
  answered = -1;
  admitted = -1;
  walk_clear = -1;
  walk_busy_seen = 0;
  limit = removed + DRAIN_BOUND;
  while (vif.cycle <= limit && (answered < 0 || walk_clear < 0)) begin
    apb_read(REG_STATUS, status);
    if (status[STATUS_WALK_BUSY]) walk_busy_seen = 1;
    if (!status[STATUS_WALK_BUSY] && walk_clear < 0) walk_clear = vif.cycle;
    if (ry.done && answered < 0) answered = ry.done_cycle;
    if (admitted < 0 && ry.seq != 0 && adm_cycle.exists(ry.seq)) admitted = adm_cycle[ry.seq];
  end
  pause_bound = drain_pause_bound();
  answer_bound = pause_bound + DRAIN_ROUND + DRAIN_PIPELINE + DRAIN_AR_AFTER_DECIDE +
                 drain_read_trip() + 1;
  if (!walk_busy_seen && walk_clear - removed > 8)
    fail("stimulus: STATUS.WALK_BUSY never seen set after the removal");
  $display("line X %011h: AR at %0d, last R beat at %0d, region 0 removed at %0d", x, ar_cycle,
           rlast_cycle, removed);
  $display("%0d Reads of line X sent by domain 20 until %0d", drain_sent, vif.cycle);
  $display("pause bound %0d, answer bound %0d, longest read trip %0d, longest write trip %0d",
           pause_bound, answer_bound, drain_read_trip_max, wr_trip_max);
  if (admitted < 0 || admitted - removed > pause_bound + DRAIN_ROUND)
    fail($sformatf({"region walk pause (interface section 8.4, step 1): domain 10's Read of ",
                    "another line %s, bound %0d cycles of the pause and %0d of arbitration, ",
                    "while domain 20 keeps %0d Reads of line X outstanding"},
                   (admitted < 0) ? $sformatf("not admitted %0d cycles after the removal",
                                              vif.cycle - removed) :
                                    $sformatf("admitted %0d cycles after the removal",
                                              admitted - removed),
                   pause_bound, DRAIN_ROUND, DRAIN_READERS));
  if (answered < 0 || answered - removed > answer_bound)
    fail($sformatf({"region walk (interface sections 8.4 and 10): domain 10's Read of another ",
                    "line %s, bound %0d cycles (the pause bound, one round of the arbiter and ",
                    "the service of one Read miss), while domain 20 keeps %0d Reads of line X ",
                    "outstanding"},
                   (answered < 0) ? $sformatf("has no response %0d cycles after the removal",
                                              vif.cycle - removed) :
                                    $sformatf("answered %0d cycles after the removal",
                                              answered - removed),
                   answer_bound, DRAIN_READERS));
  if (walk_clear < 0)
    fail($sformatf({"region walk: STATUS.WALK_BUSY still set %0d cycles (the test's limit) ",
                    "after region 0 was removed while domain 20 keeps reading line X"},
                   DRAIN_BOUND));

  // The reader stops, after which both must end
  drain_stop = 1;
  while (drain_running) @(posedge vif.clk);
  stopped = vif.cycle;
  limit = stopped + DRAIN_AFTER_STOP;
  while (vif.cycle <= limit && (!ry.done || walk_clear < 0)) begin
    apb_read(REG_STATUS, status);
    if (!status[STATUS_WALK_BUSY] && walk_clear < 0) walk_clear = vif.cycle;
  end
  if (answered < 0 && ry.done) answered = ry.done_cycle;
  if (admitted < 0 && adm_cycle.exists(ry.seq)) admitted = adm_cycle[ry.seq];
  $display("METRIC walk_hot_admit_cycles %0d", (admitted < 0) ? -1 : admitted - removed);
  $display("METRIC walk_hot_answer_cycles %0d", (answered < 0) ? -1 : answered - removed);
  $display("METRIC walk_hot_walk_cycles %0d", (walk_clear < 0) ? -1 : walk_clear - removed);
  $display("domain 20 stopped %0d cycles after the removal", stopped - removed);
  if (!ry.done || walk_clear < 0) begin
    fail("domain 10's Read or the walk has not ended after domain 20 stopped");
    finish_test();
  end
  wait_idle(DRAIN_AFTER_STOP);
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_drain_test(string name, output bit found);
  found = 1;
  case (name)
    "walk_hot_reader": test_walk_hot_reader();
    default:           found = 0;
  endcase
endtask
