// =============================================================================
// dbl_quota_check.sv
// Tracker quota invariants of the read issue unit
// =============================================================================

module dbl_quota_check
  import dbl_pkg::*;
#(
  parameter int unsigned REFUSALS = 2
) (
  input logic                                  i_clk,
  input logic                                  i_rst_n,

  // Quota registers
  input logic    [PARTITIONS-1:0][TRK_W:0]     i_part_min,
  input logic    [PARTITIONS-1:0][TRK_W:0]     i_part_max,

  // Reads waiting for a tracker
  input logic    [MISS_ENTRIES-1:0]            i_ar_req,
  input part_t   [MISS_ENTRIES-1:0]            i_part,

  // Trackers and their counts
  input logic    [TRACKERS-1:0]                i_busy,
  input part_t   [TRACKERS-1:0]                i_bound_part,
  input logic    [PARTITIONS-1:0][TRK_W:0]     i_held,
  input logic    [TRK_W:0]                     i_free,
  input logic    [PARTITIONS-1:0]              i_quota,

  // Age order of the waiting reads
  input logic    [MISS_ENTRIES-1:0]            i_waiting,
  input logic    [MISS_ENTRIES-1:0]            i_older      [MISS_ENTRIES]
);

  localparam int unsigned COUNT_W = TRK_W + 1;
  localparam int unsigned SUM_W   = COUNT_W + PART_W;

  // ---------------------------------------------------------------------------
  // Settled minimums
  // ---------------------------------------------------------------------------

  // A raised minimum cannot take back trackers already bound, so the checks
  // wait after a change of the minimums until every tracker is free.
  logic [PARTITIONS-1:0][TRK_W:0] min_r;
  logic                           settled_r;
  logic                           settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      min_r     <= '0;
      settled_r <= 1'b1;
    end else begin
      min_r     <= i_part_min;
      settled_r <= settled;
    end
  end

  assign settled = (min_r == i_part_min) && (settled_r || (i_free == COUNT_W'(TRACKERS)));

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  logic                  counts_ok;
  logic [SUM_W-1:0]      reserve;
  logic                  reserve_ok;
  logic [PARTITIONS-1:0] waiting;
  logic [PARTITIONS-1:0] below;
  logic [PARTITIONS-1:0] above;
  logic [PARTITIONS-1:0] refused;
  logic [1:0]            refused_r [PARTITIONS];
  logic                  starve_ok;

  always_comb begin
    logic [COUNT_W-1:0] busy_count;
    busy_count = '0;
    counts_ok  = 1'b1;
    for (int t = 0; t < TRACKERS; t++) busy_count += COUNT_W'(i_busy[t]);
    counts_ok &= (busy_count + i_free) == COUNT_W'(TRACKERS);
    for (int p = 0; p < PARTITIONS; p++) begin
      logic [COUNT_W-1:0] bound;
      bound = '0;
      for (int t = 0; t < TRACKERS; t++) begin
        bound += COUNT_W'(i_busy[t] && (i_bound_part[t] == part_t'(p)));
      end
      counts_ok &= i_held[p] == bound;
    end
  end

  // Trackers still owed to partitions below their minimum
  always_comb begin
    reserve = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      if (i_held[p] < i_part_min[p]) reserve += SUM_W'(i_part_min[p] - i_held[p]);
    end
  end

  assign reserve_ok = SUM_W'(i_free) >= reserve;

  // The registered quota is never looser than the rule on the current counts
  logic flags_ok;

  always_comb begin
    flags_ok = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) begin
      if (i_quota[p]) begin
        flags_ok &= (i_held[p] < i_part_max[p]) && (i_free != '0) &&
            ((i_held[p] < i_part_min[p]) || (SUM_W'(i_free) > reserve));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Age order
  // ---------------------------------------------------------------------------

  // The waiting reads are in a strict order, so an eligible read always has
  // an oldest one to pick.
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      order_ok &= !i_older[e][e];
      for (int f = 0; f < MISS_ENTRIES; f++) begin
        if (i_waiting[e] && i_waiting[f] && (e != f)) begin
          order_ok &= i_older[e][f] != i_older[f][e];
          for (int g = 0; g < MISS_ENTRIES; g++) begin
            if (i_waiting[g] && i_older[e][f] && i_older[f][g]) order_ok &= i_older[e][g];
          end
        end
      end
    end
  end

  // Every row names waiting entries only. A picked entry keeps its row, and
  // without this the induction finds a row that hides every eligible read
  // from the pick.
  logic rows_ok;

  always_comb begin
    rows_ok = 1'b1;
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      rows_ok &= (i_older[e] & ~i_waiting) == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // No wait below the minimum
  // ---------------------------------------------------------------------------

  always_comb begin
    waiting = '0;
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      if (i_ar_req[e]) waiting[i_part[e]] = 1'b1;
    end
    for (int p = 0; p < PARTITIONS; p++) begin
      below[p] = i_held[p] < i_part_min[p];
      above[p] = i_held[p] > i_part_min[p];
    end
    for (int p = 0; p < PARTITIONS; p++) begin
      refused[p] = waiting[p] && below[p] && ((above & ~(PARTITIONS'(1) << p)) != '0) &&
          !i_quota[p];
    end
  end

  // The quota is registered from the counts of the cycle before, so a
  // partition that has just fallen below its minimum can be refused for one
  // cycle. A run of REFUSALS refusals fails the check.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PARTITIONS; p++) begin
      if (!i_rst_n || !refused[p] || !settled) refused_r[p] <= '0;
      else if (refused_r[p] != '1) refused_r[p] <= refused_r[p] + 1'b1;
    end
  end

  always_comb begin
    starve_ok = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) begin
      starve_ok &= !refused[p] || (32'(refused_r[p]) + 1 < REFUSALS);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_quota_counts :
  assert property (@(posedge i_clk) !i_rst_n || counts_ok);

  a_quota_order :
  assert property (@(posedge i_clk) !i_rst_n || order_ok);

  a_quota_rows :
  assert property (@(posedge i_clk) !i_rst_n || rows_ok);

  a_quota_flags :
  assert property (@(posedge i_clk) !(i_rst_n && settled) || flags_ok);

  a_quota_reserve :
  assert property (@(posedge i_clk) !(i_rst_n && settled) || reserve_ok);

  a_quota_no_starve :
  assert property (@(posedge i_clk) !(i_rst_n && settled) || starve_ok);

endmodule

bind dbl_mshr_read dbl_quota_check u_quota_check (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_part_min   (i_part_min),
  .i_part_max   (i_part_max),
  .i_ar_req     (i_ar_req),
  .i_part       (i_part),
  .i_busy       (busy_r),
  .i_bound_part (bound_part_r),
  .i_held       (held_r),
  .i_free       (free_r),
  .i_quota      (quota),
  .i_waiting    (waiting_r),
  .i_older      (older_r)
);
