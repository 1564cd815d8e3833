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

  typedef logic [WAYS-1:0] wayvec_t;

  // ---------------------------------------------------------------------------
  // Maintenance write forwarding
  // ---------------------------------------------------------------------------

  // A write in this cycle lands after the RAM output was read, so it replaces
  // that output here. Its pending entry is already masked by the caller.
  tag_t [SKEWS-1:0][WAYS-1:0] tag;

  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        tag[s][w] = i_tag[s][w];
        for (int m = 0; m < MAINT_OPS; m++) begin
          if (i_maint[m].valid && i_maint[m].write && (i_maint[m].loc.skew == 1'(s)) &&
              (i_maint[m].loc.way == way_t'(w)) && (i_maint[m].loc.set == i_set[s])) begin
            tag[s][w] = i_maint[m].wdata;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-way compare
  // ---------------------------------------------------------------------------

  logic    [PEND_DEPTH-1:0] claim_set  [SKEWS];
  wayvec_t                  way_match  [SKEWS];
  wayvec_t                  way_busy   [SKEWS];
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

  always_comb begin
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        logic [PEND_DEPTH-1:0] busy_eq;
        logic [PEND_DEPTH-1:0] claim_eq;
        for (int e = 0; e < PEND_DEPTH; e++) begin
          busy_eq[e]  = i_pend_valid[e] && (i_pend_busy[e] == tag[s][w].fptr);
          claim_eq[e] = claim_set[s][e] && (i_pend_loc[e].way == way_t'(w));
        end
        way_match[s][w] = tag[s][w].valid && (tag[s][w].dom == i_dom) && (tag[s][w].addr == i_addr);
        way_busy[s][w] = tag[s][w].valid && (|busy_eq);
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

  logic  hit_any;
  logic  hit_taken;
  fptr_t hit_fptr;
  rptr_t hit_loc;

  always_comb begin
    hit_any  = 1'b0;
    hit_fptr = '0;
    hit_loc  = '0;
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        hit_any  = hit_any | way_hit[s][w];
        hit_fptr = hit_fptr | (tag[s][w].fptr & {FPTR_W{way_hit[s][w]}});
        hit_loc  = hit_loc | ({1'(s), i_set[s], way_t'(w)} & {RPTR_W{way_hit[s][w]}});
      end
    end
  end

  // At most one way hits, so an entry made busy in this cycle removes the hit
  // exactly when it is the hit entry. The late valids stay at the end.
  always_comb begin
    hit_taken = 1'b0;
    for (int n = 0; n < 2; n++) begin
      hit_taken = hit_taken | (i_new_busy_valid[n] && (i_new_busy_fptr[n] == hit_fptr));
    end
  end

  assign o_hit      = hit_any && !hit_taken;
  assign o_hit_fptr = hit_fptr;
  assign o_hit_loc  = hit_loc;

  // ---------------------------------------------------------------------------
  // Invalid counts and lowest invalid way
  // ---------------------------------------------------------------------------

  // Both versions are formed, with and without the way claimed in this cycle,
  // and the late claim only selects between them.
  waycnt_t invalid_cnt[2] [SKEWS];
  way_t    first_way  [2] [SKEWS];
  logic    skew1_more [2];
  logic    count_tie  [2];
  logic    conflict   [2];

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      for (int s = 0; s < SKEWS; s++) begin
        wayvec_t ways;
        ways              = (v == 0) ? way_invalid[s] : way_left[s];
        invalid_cnt[v][s] = '0;
        first_way[v][s]   = '0;
        for (int w = 0; w < WAYS; w++) begin
          invalid_cnt[v][s] = invalid_cnt[v][s] + waycnt_t'(ways[w]);
        end
        for (int w = WAYS - 1; w >= 0; w--) begin
          if (ways[w]) first_way[v][s] = way_t'(w);
        end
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

  a_usable_ways :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_usable_ways != '0);

  if (2 ** WAYCNT_W - 1 > WAYS) begin : g_usable_check
    a_usable_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_usable_ways) <= WAYS);
  end
`endif

endmodule
