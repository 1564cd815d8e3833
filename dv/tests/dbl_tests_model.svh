// =============================================================================
// dbl_tests_model.svh
// Cases found by the protocol models
// =============================================================================

// -----------------------------------------------------------------------------
// Limits
// -----------------------------------------------------------------------------

// Cycles from a request's acceptance to its AR when a tracker is free: port,
// admission, index, tag, compare, decision, install and AR registers
localparam int MODEL_AR_SLACK = 40;

// Cycles a walker Clean-Invalidate may wait beyond one write round trip
localparam int MODEL_WALK_SLACK = 200;

// -----------------------------------------------------------------------------
// A1: a partition below its minimum finds a tracker at AR issue
// -----------------------------------------------------------------------------

// Partition 1 (maximum TRACKERS) keeps reads of slow memory outstanding, so it
// holds every tracker that no minimum reserves. Partition 2 (minimum MIN) then
// sends MIN read misses at once. Each must issue its AR while partition 1
// still holds its trackers, because the minimum reserves trackers and not
// only miss entries.
task test_a1_tracker_minimum();
  ref_req probes[$];
  ref_req r;
  longint waits[$];
  longint ar_at;
  longint limit;
  int reserved;
  int rounds;
  bring_up();
  reserved = (TRACKERS >= 16) ? 8 : 1;
  set_regions(0, 16'h000F);
  set_regions(1, 16'h00F0);
  set_regions(2, 16'h0F00);
  set_domain_part(8'd1, 1);
  set_domain_part(8'd2, 2);
  part_min(2, reserved);
  set_memory(600);
  serial_mode = 0;
  rounds = plusarg_int("ROUNDS", 3);

  for (int round = 0; round < rounds; round++) begin
    // Partition 1 floods with reads of new lines
    traffic_stop = 0;
    fork
      while (!traffic_stop) begin
        send(mk(REF_READ, rand_addr(), 8'd1));
        while (drv_q.size() > 4 && !traffic_stop) @(posedge vif.clk);
      end
    join_none
    repeat (400) @(posedge vif.clk);

    // Partition 2 sends its reserved number of reads together
    probes.delete();
    for (int i = 0; i < reserved; i++) begin
      r = mk(REF_READ, rand_addr(), 8'd2);
      probes.push_back(r);
      send(r);
    end
    foreach (probes[i]) begin
      limit = vif.cycle + 4 * mem.rd_latency;
      while (probes[i].seq == 0 && vif.cycle < limit) @(posedge vif.clk);
      while (count_reads(probes[i].addr) == 0 && vif.cycle < limit) @(posedge vif.clk);
      ar_at = vif.cycle;
      if (count_reads(probes[i].addr) == 0) begin
        fail($sformatf("read %0d of the partition below its minimum issued no AR in %0d cycles",
                       i, 4 * mem.rd_latency));
        continue;
      end
      waits.push_back(ar_at - probes[i].accept_cycle);
    end
    traffic_stop = 1;
    wait_idle(800000);
    mem.clear_logs();
  end

  $display("METRIC min_partition_ar_wait_max %0d", percentile(waits, 100));
  if (percentile(waits, 100) > MODEL_AR_SLACK + reserved)
    fail($sformatf("a read below its partition's minimum waited %0d cycles for its AR, bound %0d",
                   percentile(waits, 100), MODEL_AR_SLACK + reserved));
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// A2: a waiting walker operation takes a freed write-back entry first
// -----------------------------------------------------------------------------

// Partition 1 streams full-line writes over dirty lines with slow write
// responses, so the write-back buffer stays full and every install waits for
// a freed entry. A region of partition 1 holding dirty lines is removed. Each
// walker Clean-Invalidate of a dirty line must take the next freed entry, so
// the walk ends within one write round trip per dirty line.
task test_a2_walk_wbb_first();
  logic [31:0] status;
  longint start;
  longint bound;
  longint limit;
  int region;
  bring_up();
  set_regions(0, 16'h000F);
  set_regions(1, 16'h00F0);
  set_domain_part(8'd1, 1);
  set_memory(60);
  serial_mode = 0;
  fill_dirty(8'd1, 4 * ENTRIES / 16);
  region = 5;

  // Write-back buffer kept full by the stream
  mem.wr_latency = 200;
  traffic_stop = 0;
  fork
    while (!traffic_stop) begin
      send(mk(REF_WRITE, rand_addr(), 8'd1, rand_line()));
      while (drv_q.size() > 4 && !traffic_stop) @(posedge vif.clk);
    end
  join_none
  repeat (1500) @(posedge vif.clk);

  set_regions(1, 16'h00F0 & ~(16'h1 << region));
  start = vif.cycle;
  // One write round trip for each line of the region and one for the last
  // Clean-Invalidate's own write
  bound = longint'(ENTRIES / 16 + 1) * (mem.wr_latency + 4 + MODEL_WALK_SLACK);
  limit = start + bound;
  apb_read(REG_STATUS, status);
  while (status[STATUS_WALK_BUSY] && vif.cycle < limit) apb_read(REG_STATUS, status);
  $display("METRIC walk_under_full_wbb %0d cycles, bound %0d", vif.cycle - start, bound);
  if (status[STATUS_WALK_BUSY])
    fail($sformatf("walk of region %0d not done %0d cycles after the removal, with the write-back buffer full",
                   region, bound));
  traffic_stop = 1;
  wait_idle(800000);
  wait_walk_done();
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_model_test(string name, output bit found);
  found = 1;
  case (name)
    "a1_tracker_minimum": test_a1_tracker_minimum();
    "a2_walk_wbb_first":  test_a2_walk_wbb_first();
    default:              found = 0;
  endcase
endtask
