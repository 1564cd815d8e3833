// =============================================================================
// dbl_tests_stream.svh
// Read-miss stream into a sparse tag store
// =============================================================================

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------

// Lines read into the partition's one region before the stream, per entry
localparam int SPARSE_FILL_PER_ENTRY = 4;

localparam int SPARSE_COUNT   = 1600;
localparam int SPARSE_QUEUED  = 16;
localparam int SPARSE_DOMAINS = 4;

// One-region rate at 128 KB, interface section 10
`ifdef DBL_CFG_LAYOUT
localparam real SPARSE_RATE_MIN = 0.45;
`else
localparam real SPARSE_RATE_MIN = MISS_RATE_MIN;
`endif

// -----------------------------------------------------------------------------
// Read misses with one region of clean lines
// -----------------------------------------------------------------------------

task sparse_reads(int count);
  for (int i = 0; i < count; i++) begin
    send(mk(REF_READ, rand_addr(), 8'(1 + $urandom_range(SPARSE_DOMAINS - 1))));
    while (drv_q.size() > SPARSE_QUEUED) @(posedge vif.clk);
  end
endtask

task test_sparse_miss_stream();
  int first;
  int count;
  int fill;
  real rate;
  logic [31:0] installs;
  bring_up();
  serial_mode = 0;
  gap_pct = 0;
  rsp_ready_pct = 100;

  // One region, every entry filled with a clean line
  set_regions(0, 16'h0001);
  wait_walk_done();
  set_memory(STREAM_READ_LATENCY);
  fill = SPARSE_FILL_PER_ENTRY * (ENTRIES / 16);
  sparse_reads(fill);
  wait_idle(400000);
  apb_read(REG_CNT_INSTALLS, installs);
  if (installs < fill / 2)
    fail($sformatf("stimulus: %0d installs from %0d fill reads", installs, fill));

  if (!$value$plusargs("COUNT=%d", count)) count = SPARSE_COUNT;
  first = done_log.size();
  fork
    window_between(first, count);
  join_none
  sparse_reads(count);
  wait_idle(400000);
  tracker_report();
  rate = steady_rate(first, count);
  figure("sparse_miss_rate", rate, SPARSE_RATE_MIN, rate >= SPARSE_RATE_MIN,
         $sformatf({"lines per cycle of Read misses into one region of %0d entries holding ",
                    "clean lines (interface section 10)"}, ENTRIES / 16));
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_stream_test(string name, output bit found);
  found = 1;
  case (name)
    "sparse_miss_stream": test_sparse_miss_stream();
    default:              found = 0;
  endcase
endtask
