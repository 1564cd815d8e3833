// =============================================================================
// dbl_resv_check.sv
// Write-back reservation counter invariants
// =============================================================================

module dbl_resv_check
  import dbl_pkg::*;
#(
  localparam int unsigned LIST_W = $clog2(MISS_ENTRIES + 1)
) (
  input logic                     i_clk,
  input logic                     i_rst_n,

  // Counters of the reservation unit
  input logic [WBB_W:0]           i_free,
  input logic [WBB_W:0]           i_resv,
  input logic [WBB_W:0]           i_avail,
  input logic [LIST_W-1:0]        i_waiters,

  // Buffer entries
  input logic [WBB_ENTRIES-1:0]   i_busy
);

  localparam int unsigned COUNT_W = WBB_W + 1;

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0] busy_count;
  logic               entries_ok;
  logic               resv_ok;
  logic               avail_ok;

  always_comb begin
    busy_count = '0;
    for (int w = 0; w < WBB_ENTRIES; w++) busy_count += COUNT_W'(i_busy[w]);
  end

  assign entries_ok = (i_free + busy_count) == COUNT_W'(WBB_ENTRIES);
  assign resv_ok    = i_resv <= i_free;

  // The decision is shown no entry while an operation waits, and never more
  // than the free entries that are not reserved
  assign avail_ok   = (i_avail <= i_free - i_resv) && ((i_waiters == '0) || (i_avail == '0));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_resv_entries :
  assert property (@(posedge i_clk) !i_rst_n || entries_ok);

  a_resv_free :
  assert property (@(posedge i_clk) !i_rst_n || resv_ok);

  a_resv_avail :
  assert property (@(posedge i_clk) !i_rst_n || avail_ok);

endmodule

bind dbl_mshr_resv dbl_resv_check u_resv_check (
  .i_clk     (i_clk),
  .i_rst_n   (i_rst_n),
  .i_free    (free_r),
  .i_resv    (resv_r),
  .i_avail   (avail_r),
  .i_waiters (waiters_r),
  .i_busy    (i_busy)
);
