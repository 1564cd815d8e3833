// =============================================================================
// dbl_formal_bound.sv
// Response bound checker of the slice harness
// =============================================================================

module dbl_formal_bound
  import dbl_pkg::*;
  import dbl_formal_pkg::*;
#(
  parameter bit          ENABLE = 1'b0,
  parameter int unsigned BOUND  = 40
) (
  input logic i_clk,
  input logic i_rst_n,

  // Watched request, a constant of the trace
  input id_t i_watch_id,

  // Upstream port
  input logic i_req_done,
  input id_t  i_req_id,
  input logic i_rsp_done,
  input id_t  i_rsp_id,

  // Slice state for the covers
  input logic [MISS_ENTRIES-1:0] i_ent_active,
  input logic                i_dec_valid,
  input dec_t                i_dec,
  input logic                i_give_up,
  input id_t                 i_give_up_id
);

  // ---------------------------------------------------------------------------
  // Load
  // ---------------------------------------------------------------------------

  localparam int unsigned OPEN_W = $clog2(POOL_SLOTS + 1) + 1;

  logic [OPEN_W-1:0] open_r;
  logic [OPEN_W-1:0] others;
  logic [   ENT_W:0] entries;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= '0;
    else open_r <= open_r + OPEN_W'(i_req_done) - OPEN_W'(i_rsp_done);
  end

  // Requests open beside the one taken now
  assign others = open_r - OPEN_W'(i_rsp_done);

  always_comb begin
    entries = '0;
    for (int e = 0; e < MISS_ENTRIES; e++) entries += (ENT_W + 1)'(i_ent_active[e]);
  end

  // ---------------------------------------------------------------------------
  // Watched request
  // ---------------------------------------------------------------------------

  logic             watch_start;
  logic             watch_end;
  logic             watch_r;
  logic [AGE_W-1:0] watch_age_r;
  logic             watch_primary;
  logic             watch_give_up;

  assign watch_start = i_req_done && (i_req_id == i_watch_id);
  assign watch_end = i_rsp_done && (i_rsp_id == i_watch_id);
  assign watch_primary = i_dec_valid && (i_dec.kind == DEC_REPLAY_PRIMARY) && (i_dec.id == i_watch_id);
  assign watch_give_up = i_give_up && (i_give_up_id == i_watch_id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r     <= 1'b0;
      watch_age_r <= '0;
    end else if (watch_start) begin
      watch_r     <= 1'b1;
      watch_age_r <= '0;
    end else if (watch_end) begin
      watch_r <= 1'b0;
    end else if (watch_r && (watch_age_r != '1)) begin
      watch_age_r <= watch_age_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  if (ENABLE) begin : g_bound
    a_answer_bound :
    assert property (@(posedge i_clk) !(i_rst_n && watch_r) || (32'(watch_age_r) < BOUND));
  end

  c_watch_answer :
  cover property (@(posedge i_clk) i_rst_n && watch_r && watch_end);

  c_watch_loaded :
  cover property (@(posedge i_clk) i_rst_n && watch_start && (others >= OPEN_W'(2)));

  c_watch_entries_full :
  cover property (@(posedge i_clk) i_rst_n && watch_start && (entries == (ENT_W + 1)'(MISS_ENTRIES)));

  c_watch_replay_primary :
  cover property (@(posedge i_clk) i_rst_n && watch_r && watch_primary);

  c_watch_give_up :
  cover property (@(posedge i_clk) i_rst_n && watch_r && watch_give_up);

endmodule
