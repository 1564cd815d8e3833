// =============================================================================
// dbl_mshr_retire.sv
// Entry retirement and credit returns
// =============================================================================

module dbl_mshr_retire
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entry state
    input logic  [MISS_ENTRIES-1:0] i_replaying,
    input logic  [MISS_ENTRIES-1:0] i_chain_busy,
    input logic  [MISS_ENTRIES-1:0] i_dec_hit,
    input part_t [MISS_ENTRIES-1:0] i_part,

    // Last read beat of a primary without a release
    input logic i_read_last,
    input logic i_read_take,
    input ent_t i_read_ent,

    // Search matches
    input logic [MISS_ENTRIES-1:0] i_search_match,
    input logic [MISS_ENTRIES-1:0] i_search_pin,

    // Entry retiring at the end of this cycle
    output logic o_retire_valid,
    output ent_t o_retire_ent,

    // Retirement
    output logic  o_ent_free_valid,
    output part_t o_ent_free_part
);

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------

  logic  [MISS_ENTRIES-1:0] match_r;
  logic  [MISS_ENTRIES-1:0] retire_ok;
  logic  [MISS_ENTRIES-1:0] retire_second;
  ent_t                 retire_first_ent;
  ent_t                 retire_second_ent;
  logic                 retire_first_hit;
  logic                 retire_any;
  ent_t                 retire_ent;
  logic                 read_try;
  logic                 read_retire;
  logic                 read_free_r;
  part_t                read_part_r;
  logic                 free_first_r;
  logic                 free_second_r;
  logic                 free_hit_r;
  part_t                free_first_part_r;
  part_t                free_second_part_r;

  // The search of this cycle arrives late, so the two lowest candidates are
  // picked without it. At most one entry matches a search, so dropping the
  // matched one leaves the lowest of the rest among these two.
  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      retire_ok[t] = i_replaying[t] && !i_chain_busy[t] && !i_dec_hit[t] && !match_r[t]
                  && !i_search_pin[t];
    end
    retire_first_ent = first_ent(retire_ok);
    retire_second = retire_ok;
    retire_second[retire_first_ent] = 1'b0;
    retire_second_ent = first_ent(retire_second);

    retire_first_hit = i_search_match[retire_first_ent];
    retire_any = retire_first_hit ? |retire_second : |retire_ok;
    retire_ent = retire_first_hit ? retire_second_ent : retire_first_ent;

    // A read primary without waiters retires as its last beat is taken. It
    // goes first, and the replaying miss entries wait a cycle, because only one
    // credit returns per cycle.
    read_try    = i_read_last && !i_chain_busy[i_read_ent] && !i_dec_hit[i_read_ent]
               && !match_r[i_read_ent] && !i_search_pin[i_read_ent];
    read_retire = read_try && i_read_take && !i_search_match[i_read_ent];
    if (read_try) begin
      retire_any = read_retire;
      retire_ent = i_read_ent;
    end
  end

  assign o_retire_valid = retire_any;
  assign o_retire_ent   = retire_ent;

  // ---------------------------------------------------------------------------
  // Credit return
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r       <= '0;
      read_free_r   <= 1'b0;
      free_first_r  <= 1'b0;
      free_second_r <= 1'b0;
      free_hit_r    <= 1'b0;
    end else begin
      match_r       <= i_search_match;
      read_free_r   <= read_retire;
      free_first_r  <= !read_try && (|retire_ok);
      free_second_r <= !read_try && (|retire_second);
      free_hit_r    <= retire_first_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    read_part_r        <= i_part[i_read_ent];
    free_first_part_r  <= i_part[retire_first_ent];
    free_second_part_r <= i_part[retire_second_ent];
  end

  // The late search hit picks between the two registered candidates after
  // the register, so the pulse and its partition stay in the same cycle.
  always_comb begin
    if (read_free_r) begin
      o_ent_free_valid = 1'b1;
      o_ent_free_part  = read_part_r;
    end else begin
      o_ent_free_valid = free_hit_r ? free_second_r : free_first_r;
      o_ent_free_part  = free_hit_r ? free_second_part_r : free_first_part_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_retire_unmatched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire_any |-> !match_r[retire_ent] && !i_search_match[retire_ent]
                && !i_chain_busy[retire_ent])
  else $error("dbl_mshr_retire: retirement after a recent match");
`endif

endmodule
