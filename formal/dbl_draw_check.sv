// =============================================================================
// dbl_draw_check.sv
// Draw unit queue and region count invariants
// =============================================================================

module dbl_draw_check
  import dbl_pkg::*;
#(
  parameter int unsigned GEN_DEPTH = 4
) (
  input logic                     i_clk,
  input logic                     i_rst_n,

  // Generator queue
  input logic [2:0]               i_gen_fill,
  input region_t                  i_gen_rank   [GEN_DEPTH][REGIONS],

  // Registered bitmaps and their counts
  input bitmap_t [PARTITIONS-1:0] i_bitmap,
  input logic    [4:0]            i_count      [PARTITIONS],
  input region_t                  i_below      [PARTITIONS][REGIONS]
);

  localparam int unsigned COUNT_W = $clog2(REGIONS + 1);

  logic fill_ok;
  logic rank_ok;
  logic count_ok;

  // ---------------------------------------------------------------------------
  // Queue fill and ranks
  // ---------------------------------------------------------------------------

  assign fill_ok = 32'(i_gen_fill) <= GEN_DEPTH;

  // Every queued rank is below its region count, for every count, so the
  // drawn rank always names a set bit whatever the bitmap.
  always_comb begin
    rank_ok = 1'b1;
    for (int i = 0; i < GEN_DEPTH; i++) begin
      for (int n = 1; n <= REGIONS; n++) begin
        if ((i < 32'(i_gen_fill)) && (32'(i_gen_rank[i][n%REGIONS]) >= n)) rank_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Region counts
  // ---------------------------------------------------------------------------

  always_comb begin
    count_ok = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) begin
      logic [COUNT_W-1:0] count;
      count = '0;
      for (int i = 0; i < REGIONS; i++) begin
        count_ok &= i_below[p][i] == REGION_W'(count);
        count = count + COUNT_W'(i_bitmap[p][i]);
      end
      count_ok &= i_count[p] == count;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_gen_fill :
  assert property (@(posedge i_clk) !i_rst_n || fill_ok);

  a_rank_range :
  assert property (@(posedge i_clk) !i_rst_n || rank_ok);

  a_region_counts :
  assert property (@(posedge i_clk) !i_rst_n || count_ok);

endmodule

bind dbl_repl_draw dbl_draw_check u_check (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_gen_fill (gen_fill_r),
  .i_gen_rank (gen_rank_r),
  .i_bitmap   (bitmap_r),
  .i_count    (count_r),
  .i_below    (below_r)
);
