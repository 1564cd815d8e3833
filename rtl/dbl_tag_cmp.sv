// =============================================================================
// dbl_tag_cmp.sv
// Tag compare stage with pending and write forwarding
// =============================================================================

module dbl_tag_cmp
  import dbl_pkg::*;
#(
    parameter int unsigned PEND_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,

    // RAM outputs and the operation compared
    input tag_t    [SKEWS-1:0][WAYS-1:0] i_tag,
    input set_t    [SKEWS-1:0]           i_set,
    input spread_t [SKEWS-1:0]           i_spread,
    input addr_t                         i_addr,
    input dom_t                          i_dom,
    input waycnt_t                       i_usable_ways,

    // Maintenance writes of this cycle
    input maint_op_t [MAINT_OPS-1:0] i_maint,

    // Pending list after this cycle's retirement
    input logic  [PEND_DEPTH-1:0] i_pend_valid,
    input fptr_t [PEND_DEPTH-1:0] i_pend_busy,
    input logic  [PEND_DEPTH-1:0] i_pend_claim,
    input rptr_t [PEND_DEPTH-1:0] i_pend_loc,

    // Decision firing in this cycle
    input logic  [1:0] i_new_busy_valid,
    input fptr_t [1:0] i_new_busy_fptr,
    input logic        i_new_claim_valid,
    input rptr_t       i_new_claim_loc,

    // Results
    output logic              o_hit,
    output fptr_t             o_hit_fptr,
    output rptr_t             o_hit_loc,
    output rptr_t [SKEWS-1:0] o_first_loc,
    output logic              o_skew1_more,
    output logic              o_count_tie,
    output logic              o_conflict,

    // Conflict candidates and the ways with room
    output logic  [SKEWS-1:0][WAYS-1:0] o_cand,
    output fptr_t [SKEWS-1:0][WAYS-1:0] o_fptr,
    output tag_t  [SKEWS-1:0][WAYS-1:0] o_tag,
    output logic  [SKEWS-1:0]           o_has_invalid
);

  localparam int unsigned NEW_BUSY = 2;
  localparam int unsigned TAG_W = $bits(tag_t);

  typedef logic [WAYS-1:0] wayvec_t;
  typedef logic [MAINT_OPS-1:0] opvec_t;

  // ---------------------------------------------------------------------------
  // Maintenance write forwarding
  // ---------------------------------------------------------------------------

  // A write in this cycle lands after the RAM output was read, so it replaces
  // that output here. Its pending entry is already masked by the caller.
  opvec_t                       op_set [SKEWS];
  opvec_t [ WAYS-1:0]           op_last[SKEWS];
  logic   [SKEWS-1:0][WAYS-1:0] fwd;
  tag_t   [SKEWS-1:0][WAYS-1:0] tag;

  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      for (int m = 0; m < MAINT_OPS; m++) begin
        op_set[s][m] = i_maint[m].valid && i_maint[m].write && (i_maint[m].loc.skew == 1'(s)) &&
            (i_maint[m].loc.set == i_set[s]);
      end
    end
  end

  // The last write to a way wins. Each priority is formed from the later
  // writes in parallel rather than as a chain, because the forward select lies
  // on the path into the invalid counts.
  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        opvec_t writes;
        tag_t   word;
        for (int m = 0; m < MAINT_OPS; m++) begin
          writes[m] = op_set[s][m] && (i_maint[m].loc.way == way_t'(w));
        end
        word = '0;
        for (int m = 0; m < MAINT_OPS; m++) begin
          op_last[s][w][m] = writes[m] && ((writes >> (m + 1)) == '0);
          word             = word | (i_maint[m].wdata & {TAG_W{op_last[s][w][m]}});
        end
        fwd[s][w] = |writes;
        tag[s][w] = fwd[s][w] ? word : i_tag[s][w];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write word compare
  // ---------------------------------------------------------------------------

  // Each write word is compared once, and a forwarded way selects its 1-bit
  // results instead of comparing the selected word. This keeps the set compare
  // of the forwarding off the address compare and the hit.
  opvec_t op_match;
  opvec_t op_busy;
  opvec_t [NEW_BUSY-1:0] op_taken;

  always_comb begin
    for (int m = 0; m < MAINT_OPS; m++) begin
      tag_t                  word;
      logic [PEND_DEPTH-1:0] busy_eq;
      word = i_maint[m].wdata;
      for (int e = 0; e < PEND_DEPTH; e++) begin
        busy_eq[e] = i_pend_valid[e] && (i_pend_busy[e] == word.fptr);
      end
      op_match[m] = word.valid && (word.dom == i_dom) && (word.addr == i_addr);
      op_busy[m]  = word.valid && (|busy_eq);
      for (int n = 0; n < NEW_BUSY; n++) begin
        op_taken[n][m] = i_new_busy_fptr[n] == word.fptr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-way compare
  // ---------------------------------------------------------------------------

  logic    [PEND_DEPTH-1:0] claim_set  [SKEWS];
  wayvec_t                  way_match  [SKEWS];
  wayvec_t                  way_busy   [SKEWS];
  wayvec_t [  NEW_BUSY-1:0] way_taken  [SKEWS];
  wayvec_t                  way_claimed[SKEWS];
  wayvec_t                  way_hit    [SKEWS];
  wayvec_t                  way_invalid[SKEWS];
  wayvec_t                  way_new    [SKEWS];
  wayvec_t                  way_left   [SKEWS];

  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      for (int e = 0; e < PEND_DEPTH; e++) begin
        claim_set[s][e] = i_pend_valid[e] && i_pend_claim[e] && (i_pend_loc[e].skew == 1'(s)) &&
            (i_pend_loc[e].set == i_set[s]);
      end
    end
  end

  // RAM word compare
  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        tag_t                  word;
        logic [PEND_DEPTH-1:0] busy_eq;
        logic                  ram_match;
        logic                  ram_busy;
        logic [  NEW_BUSY-1:0] ram_taken;
        word = i_tag[s][w];
        for (int e = 0; e < PEND_DEPTH; e++) begin
          busy_eq[e] = i_pend_valid[e] && (i_pend_busy[e] == word.fptr);
        end
        ram_match = word.valid && (word.dom == i_dom) && (word.addr == i_addr);
        ram_busy  = word.valid && (|busy_eq);
        for (int n = 0; n < NEW_BUSY; n++) begin
          ram_taken[n] = i_new_busy_fptr[n] == word.fptr;
        end

        way_match[s][w] = fwd[s][w] ? |(op_last[s][w] & op_match) : ram_match;
        way_busy[s][w]  = fwd[s][w] ? |(op_last[s][w] & op_busy) : ram_busy;
        for (int n = 0; n < NEW_BUSY; n++) begin
          way_taken[s][n][w] = fwd[s][w] ? |(op_last[s][w] & op_taken[n]) : ram_taken[n];
        end
      end
    end
  end

  // Claims, room and hit
  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        logic [PEND_DEPTH-1:0] claim_eq;
        for (int e = 0; e < PEND_DEPTH; e++) begin
          claim_eq[e] = claim_set[s][e] && (i_pend_loc[e].way == way_t'(w));
        end
        way_claimed[s][w] = |claim_eq;
        way_hit[s][w] = way_match[s][w] && !way_busy[s][w];
        way_invalid[s][w] = (waycnt_t'(w) < i_usable_ways) && !tag[s][w].valid &&
            !way_claimed[s][w];
        way_new[s][w] = (i_new_claim_loc.skew == 1'(s)) && (i_new_claim_loc.set == i_set[s]) &&
            (i_new_claim_loc.way == way_t'(w));
        way_left[s][w] = way_invalid[s][w] && !way_new[s][w];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hit entry and location
  // ---------------------------------------------------------------------------

  logic                 hit_any;
  logic  [NEW_BUSY-1:0] hit_taken;
  fptr_t                hit_fptr;
  rptr_t                hit_loc;

  always_comb begin
    hit_any   = 1'b0;
    hit_taken = '0;
    hit_fptr  = '0;
    hit_loc   = '0;
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        hit_any  = hit_any | way_hit[s][w];
        hit_fptr = hit_fptr | (tag[s][w].fptr & {FPTR_W{way_hit[s][w]}});
        hit_loc  = hit_loc | ({1'(s), i_set[s], way_t'(w)} & {RPTR_W{way_hit[s][w]}});
        for (int n = 0; n < NEW_BUSY; n++) begin
          hit_taken[n] = hit_taken[n] | (way_hit[s][w] && way_taken[s][n][w]);
        end
      end
    end
  end

  // At most one way hits, so an entry made busy in this cycle removes the hit
  // exactly when it is the entry of the hit way. Each way compares its own
  // entry, which keeps the hit entry select off this path, and the late
  // valids stay at the end.
  assign o_hit = hit_any && !(i_new_busy_valid[0] && hit_taken[0]) &&
      !(i_new_busy_valid[1] && hit_taken[1]);
  assign o_hit_fptr = hit_fptr;
  assign o_hit_loc = hit_loc;

  // ---------------------------------------------------------------------------
  // Start way
  // ---------------------------------------------------------------------------

  // Formed from registers only, ahead of the RAM outputs
  localparam int unsigned PRODUCT_W = SPREAD_W + WAYCNT_W;

  typedef logic [PRODUCT_W-1:0] product_t;

  waycnt_t start_way [SKEWS];
  wayvec_t from_start[SKEWS];

  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      product_t product;
      product      = product_t'(i_spread[s]) * product_t'(i_usable_ways);
      start_way[s] = waycnt_t'(product >> SPREAD_W);
      for (int w = 0; w < WAYS; w++) begin
        from_start[s][w] = waycnt_t'(w) >= start_way[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invalid counts and install way
  // ---------------------------------------------------------------------------

  // Both versions are formed, with and without the way claimed in this cycle,
  // and the late claim only selects between them. The way at or above the
  // start and the lowest way are encoded in parallel.
  waycnt_t invalid_cnt[2] [SKEWS];
  way_t    first_way  [2] [SKEWS];
  logic    skew1_more [2];
  logic    count_tie  [2];
  logic    conflict   [2];

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      for (int s = 0; s < SKEWS; s++) begin
        wayvec_t ways;
        wayvec_t upper;
        way_t    upper_way;
        way_t    lowest_way;
        ways              = (v == 0) ? way_invalid[s] : way_left[s];
        upper             = ways & from_start[s];
        invalid_cnt[v][s] = '0;
        upper_way         = '0;
        lowest_way        = '0;
        for (int w = 0; w < WAYS; w++) begin
          invalid_cnt[v][s] = invalid_cnt[v][s] + waycnt_t'(ways[w]);
        end
        for (int w = WAYS - 1; w >= 0; w--) begin
          if (upper[w]) upper_way = way_t'(w);
          if (ways[w]) lowest_way = way_t'(w);
        end
        first_way[v][s] = (upper != '0) ? upper_way : lowest_way;
      end
      skew1_more[v] = invalid_cnt[v][1] > invalid_cnt[v][0];
      count_tie[v]  = invalid_cnt[v][1] == invalid_cnt[v][0];
      conflict[v]   = (invalid_cnt[v][0] == '0) && (invalid_cnt[v][1] == '0);
    end
  end

  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      o_first_loc[s] = {1'(s), i_set[s], i_new_claim_valid ? first_way[1][s] : first_way[0][s]};
    end
  end

  // Valid, not busy and usable. The decision holds while these are used, so
  // nothing fires in the cycle they are formed.
  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        o_cand[s][w] = tag[s][w].valid && !way_busy[s][w] && (waycnt_t'(w) < i_usable_ways);
        o_fptr[s][w] = tag[s][w].fptr;
      end
      o_has_invalid[s] = invalid_cnt[0][s] != '0;
    end
  end

  assign o_tag        = tag;
  assign o_skew1_more = i_new_claim_valid ? skew1_more[1] : skew1_more[0];
  assign o_count_tie  = i_new_claim_valid ? count_tie[1] : count_tie[0];
  assign o_conflict   = i_new_claim_valid ? conflict[1] : conflict[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [SKEWS*WAYS-1:0] hit_flat;

  always_comb begin
    for (int s = 0; s < SKEWS; s++) hit_flat[s*WAYS+:WAYS] = way_hit[s];
  end

  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active |-> $onehot0(hit_flat));

  // Compare of the selected word, as the selects above must give it
  logic [SKEWS*WAYS-1:0] match_flat;
  logic [SKEWS*WAYS-1:0] busy_flat;
  logic [SKEWS*WAYS-1:0] match_reference;
  logic [SKEWS*WAYS-1:0] busy_reference;
  logic                  hit_reference;

  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        logic [PEND_DEPTH-1:0] busy_eq;
        for (int e = 0; e < PEND_DEPTH; e++) begin
          busy_eq[e] = i_pend_valid[e] && (i_pend_busy[e] == tag[s][w].fptr);
        end
        match_flat[s*WAYS+w] = way_match[s][w];
        busy_flat[s*WAYS+w] = way_busy[s][w];
        match_reference[s*WAYS+w] = tag[s][w].valid && (tag[s][w].dom == i_dom) &&
            (tag[s][w].addr == i_addr);
        busy_reference[s*WAYS+w] = tag[s][w].valid && (|busy_eq);
      end
    end
    hit_reference = hit_any;
    for (int n = 0; n < NEW_BUSY; n++) begin
      if (i_new_busy_valid[n] && (i_new_busy_fptr[n] == hit_fptr)) hit_reference = 1'b0;
    end
  end

  a_match_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active |->
      (match_flat == match_reference) && (busy_flat == busy_reference));

  a_hit_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active |-> o_hit == hit_reference);

  a_usable_ways :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_usable_ways != '0);

  // Install way by the rule, searched in order from the start way
  logic [SKEWS-1:0] first_ok;

  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      wayvec_t ways;
      way_t    pick;
      ways = i_new_claim_valid ? way_left[s] : way_invalid[s];
      pick = '0;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (ways[w]) pick = way_t'(w);
      end
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (ways[w] && (w >= int'(start_way[s]))) pick = way_t'(w);
      end
      first_ok[s] = (ways == '0) || (o_first_loc[s].way == pick);
    end
  end

  a_start_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active |->
      (start_way[0] < i_usable_ways) && (start_way[1] < i_usable_ways));

  a_install_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active |-> &first_ok);

  if (2 ** WAYCNT_W - 1 > WAYS) begin : g_usable_check
    a_usable_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_usable_ways) <= WAYS);
  end
`endif

endmodule
