// =============================================================================
// dbl_repl_draw.sv
// Victim generator queue and partition draw
// =============================================================================

module dbl_repl_draw
  import dbl_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,

  // Draw for one partition, queue head and the output behind it
  input  part_t                    i_draw_part,
  input  logic                     i_draw_take,
  output logic                     o_draw_valid,
  output fptr_t                    o_draw_fptr,
  output logic                     o_draw_tie,
  output logic                     o_draw_empty,
  output logic                     o_draw_locked,
  output logic                     o_draw_next_valid,
  output fptr_t                    o_draw_next_fptr,
  output logic                     o_draw_next_tie,
  output logic                     o_draw_next_locked,
  output logic [15:0]              o_draw_scale,

  // Configuration and key
  input  bitmap_t [PARTITIONS-1:0] i_part_bitmap,
  input  key_t                     i_gen_key,
  input  logic                     i_gen_reseed,

  // Entries held by trackers
  input  logic [MISS_ENTRIES-1:0]      i_lock_valid,
  input  fptr_t [MISS_ENTRIES-1:0]     i_lock_fptr
);

  // ---------------------------------------------------------------------------
  // Local parameters
  // ---------------------------------------------------------------------------

  localparam int unsigned GEN_DEPTH = 4;
  localparam int unsigned GEN_FILL_W = $clog2(GEN_DEPTH + 1);
  localparam int unsigned GEN_INDEX_W = $clog2(GEN_DEPTH);
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned OFFSET_LSB = SCALE_W + 1;
  localparam int unsigned DRAW_W = OFFSET_LSB + OFFSET_W;
  localparam int unsigned COUNT_W = $clog2(REGIONS + 1);
  localparam int unsigned PRODUCT_W = SCALE_W + COUNT_W;

  localparam logic [GEN_FILL_W-1:0] GEN_FULL = GEN_FILL_W'(GEN_DEPTH);

  // ---------------------------------------------------------------------------
  // Generator
  // ---------------------------------------------------------------------------

  addr_t                  gen_count_r;
  addr_t                  gen_count_nxt;
  logic                   gen_stage1_valid_r;
  logic                   gen_stage1_valid_nxt;
  logic                   gen_stage2_valid_r;
  logic                   gen_stage2_valid_nxt;
  logic                   gen_advance;
  logic                   gen_push;
  logic                   gen_pop;
  // A draw uses the low DRAW_W bits of each output.
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t                  gen_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [    DRAW_W-1:0] gen_queue_r          [GEN_DEPTH];
  logic  [    DRAW_W-1:0] gen_queue_nxt        [GEN_DEPTH];
  logic  [GEN_FILL_W-1:0] gen_fill_r;
  logic  [GEN_FILL_W-1:0] gen_fill_nxt;
  logic  [GEN_FILL_W-1:0] gen_fill_kept;
  region_t                gen_rank_r           [GEN_DEPTH][REGIONS];
  region_t                gen_rank_nxt         [GEN_DEPTH][REGIONS];
  region_t                push_rank            [REGIONS];

  // Both stages move together while the output stage can drain into the queue.
  assign gen_advance = !gen_stage2_valid_r || (gen_fill_r != GEN_FULL);
  assign gen_push    = gen_advance && gen_stage2_valid_r;
  assign gen_pop     = i_draw_take && o_draw_valid;

  dbl_perm u_gen_perm (
      .i_clk  (i_clk),
      .i_en0  (gen_advance),
      .i_en1  (gen_advance),
      .i_key  (i_gen_key),
      .i_tweak('0),
      .i_data (gen_count_r),
      .o_data (gen_out)
  );

  always_comb begin
    gen_count_nxt        = gen_count_r;
    gen_stage1_valid_nxt = gen_stage1_valid_r;
    gen_stage2_valid_nxt = gen_stage2_valid_r;

    if (gen_advance) begin
      gen_count_nxt        = gen_count_r + 1'b1;
      gen_stage1_valid_nxt = 1'b1;
      gen_stage2_valid_nxt = gen_stage1_valid_r;
    end

    // A new key drops everything computed under the old one.
    if (i_gen_reseed) begin
      gen_count_nxt        = '0;
      gen_stage1_valid_nxt = 1'b0;
      gen_stage2_valid_nxt = 1'b0;
    end
  end

  // Scaled draw of each queue word for every region count, formed as the word
  // is queued so that a draw only selects it. A count of REGIONS is kept at
  // index 0, because an empty bitmap never draws, so the select reads no
  // entry outside the array.
  always_comb begin
    for (int n = 1; n <= REGIONS; n++) begin
      // Only the integer part of the scaled draw is kept.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [PRODUCT_W-1:0] product;
      /* verilator lint_on UNUSEDSIGNAL */
      product      = PRODUCT_W'(gen_out[SCALE_W:1]) * PRODUCT_W'(n);
      push_rank[n%REGIONS] = product[SCALE_W+:REGION_W];
    end
  end

  always_comb begin
    gen_queue_nxt = gen_queue_r;
    gen_rank_nxt  = gen_rank_r;
    gen_fill_kept = gen_fill_r - GEN_FILL_W'(gen_pop);

    if (gen_pop) begin
      for (int i = 0; i < GEN_DEPTH - 1; i++) begin
        gen_queue_nxt[i] = gen_queue_r[i+1];
        gen_rank_nxt[i]  = gen_rank_r[i+1];
      end
    end

    if (gen_push) begin
      gen_queue_nxt[gen_fill_kept[GEN_INDEX_W-1:0]] = gen_out[DRAW_W-1:0];
      gen_rank_nxt[gen_fill_kept[GEN_INDEX_W-1:0]]  = push_rank;
    end

    gen_fill_nxt = gen_fill_kept + GEN_FILL_W'(gen_push);
    if (i_gen_reseed) begin
      gen_fill_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_count_r        <= '0;
      gen_stage1_valid_r <= 1'b0;
      gen_stage2_valid_r <= 1'b0;
      gen_fill_r         <= '0;
    end else begin
      gen_count_r        <= gen_count_nxt;
      gen_stage1_valid_r <= gen_stage1_valid_nxt;
      gen_stage2_valid_r <= gen_stage2_valid_nxt;
      gen_fill_r         <= gen_fill_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    gen_queue_r <= gen_queue_nxt;
    gen_rank_r  <= gen_rank_nxt;
  end

  // ---------------------------------------------------------------------------
  // Victim draw
  // ---------------------------------------------------------------------------

  localparam int unsigned CANDIDATES = 2;

  bitmap_t [PARTITIONS-1:0] bitmap_r;
  logic    [   COUNT_W-1:0] count_r     [PARTITIONS];
  region_t                  below_r     [PARTITIONS][REGIONS];
  logic                     bitmap_changing;
  bitmap_t                  draw_bitmap;
  region_t                 draw_index;
  region_t                  draw_below  [   REGIONS];
  fptr_t                    cand_fptr   [CANDIDATES];
  logic                     cand_tie    [CANDIDATES];
  logic                     cand_locked [CANDIDATES];

  // Region counts of every partition, one cycle behind the bitmaps
  // The draw works on this registered copy to keep the counts off the
  // partition select. In a cycle where a bitmap has just changed the copy is
  // old, so no draw is offered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bitmap_r <= '0;
      for (int p = 0; p < PARTITIONS; p++) begin
        count_r[p] <= '0;
        for (int i = 0; i < REGIONS; i++) below_r[p][i] <= '0;
      end
    end else begin
      bitmap_r <= i_part_bitmap;
      for (int p = 0; p < PARTITIONS; p++) begin
        logic [COUNT_W-1:0] count;
        count = '0;
        for (int i = 0; i < REGIONS; i++) count = count + COUNT_W'(i_part_bitmap[p][i]);
        count_r[p] <= count;
      end
      // Set bits below each region, each formed on its own rather than as a
      // ripple of sixteen adders
      for (int p = 0; p < PARTITIONS; p++) begin
        for (int i = 0; i < REGIONS; i++) begin
          region_t below;
          below = '0;
          for (int j = 0; j < i; j++) below = below + REGION_W'(i_part_bitmap[p][j]);
          below_r[p][i] <= below;
        end
      end
    end
  end

  assign bitmap_changing = bitmap_r != i_part_bitmap;
  assign draw_bitmap     = bitmap_r[i_draw_part];
  assign draw_index      = count_r[i_draw_part][REGION_W-1:0];
  assign draw_below      = below_r[i_draw_part];

  // Candidates from the first two queue words
  for (genvar c = 0; c < CANDIDATES; c++) begin : g_cand
    // The scale bits of the word are used through its queued ranks.
    /* verilator lint_off UNUSEDSIGNAL */
    logic    [   DRAW_W-1:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    region_t                 rank;
    logic    [  REGIONS-1:0] onehot;
    region_t                 region;
    logic    [ MISS_ENTRIES-1:0] lock_hit;
    logic    [ MISS_ENTRIES-1:0] offset_match;

    assign word    = gen_queue_r[c];
    assign rank    = gen_rank_r[c][draw_index];

    always_comb begin
      for (int i = 0; i < REGIONS; i++) begin
        onehot[i] = draw_bitmap[i] && (draw_below[i] == rank);
      end
    end

    always_comb begin
      region = '0;
      for (int i = 0; i < REGIONS; i++) begin
        if (onehot[i]) begin
          region = region | REGION_W'(i);
        end
      end
    end

    // Entry number
    if (OFFSET_W > 0) begin : g_offset
      for (genvar t = 0; t < MISS_ENTRIES; t++) begin : g_lock
        assign offset_match[t] = (i_lock_fptr[t][OFFSET_W-1:0] == word[OFFSET_LSB+:OFFSET_W]);
      end
      assign cand_fptr[c] = {region, word[OFFSET_LSB+:OFFSET_W]};
    end else begin : g_no_offset
      assign offset_match = '1;
      assign cand_fptr[c] = region;
    end

    // Locked entries
    // The region part of each lock is matched against the one-hot select rather
    // than the encoded region, which keeps the compare off the encoder output.
    for (genvar t = 0; t < MISS_ENTRIES; t++) begin : g_lock_hit
      assign lock_hit[t] = i_lock_valid[t] && offset_match[t]
                         && onehot[i_lock_fptr[t][FPTR_W-1-:REGION_W]];
    end

    assign cand_tie[c]    = word[0];
    assign cand_locked[c] = |lock_hit;
  end

  assign o_draw_valid       = (gen_fill_r != '0) && !bitmap_changing;
  assign o_draw_fptr        = cand_fptr[0];
  assign o_draw_tie         = cand_tie[0];
  assign o_draw_locked      = cand_locked[0];
  assign o_draw_next_valid  = (gen_fill_r > GEN_FILL_W'(1)) && !bitmap_changing;
  assign o_draw_next_fptr   = cand_fptr[1];
  assign o_draw_next_tie    = cand_tie[1];
  assign o_draw_next_locked = cand_locked[1];
  assign o_draw_empty       = (i_part_bitmap[i_draw_part] == '0);
  assign o_draw_scale       = gen_queue_r[0][SCALE_W:1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic rank_ok;

  // Every queued rank is below its region count, so the drawn rank always
  // names a set bit of the bitmap.
  always_comb begin
    rank_ok = 1'b1;
    for (int i = 0; i < GEN_DEPTH; i++) begin
      for (int n = 1; n <= REGIONS; n++) begin
        if ((GEN_FILL_W'(i) < gen_fill_r) && (32'(gen_rank_r[i][n%REGIONS]) >= n)) rank_ok = 1'b0;
      end
    end
  end

  a_rank_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rank_ok)
  else $error("dbl_repl_draw: queued rank outside its region count");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_draw_take |-> o_draw_valid)
  else $error("dbl_repl_draw: draw taken from an empty queue");

  a_gen_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_fill_r <= GEN_FULL)
  else $error("dbl_repl_draw: generator queue overflow");
`endif

endmodule
