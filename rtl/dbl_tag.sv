// =============================================================================
// dbl_tag.sv
// Two-skew tag store, lookup and decision
// =============================================================================

module dbl_tag
  import dbl_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Lookup from the index stages
  input  logic                   i_valid,
  output logic                   o_ready,
  input  req_t                   i_req,
  input  set_t [SKEWS-1:0]       i_set,

  // Modes
  input  waycnt_t                i_usable_ways,
  input  logic                   i_tie_skew1,

  // Tracker search, result one cycle later
  output logic                   o_search_valid,
  output addr_t                  o_search_addr,
  output logic                   o_search_replay,
  output trk_t                   o_search_trk,
  output logic [1:0]             o_search_gen,
  input  search_t                i_search,

  // Victim draw
  output part_t                  o_draw_part,
  output logic                   o_draw_take,
  input  logic                   i_draw_valid,
  input  fptr_t                  i_draw_fptr,
  input  logic                   i_draw_tie,
  input  logic                   i_draw_empty,
  input  logic                   i_draw_locked,

  // Tracker allocation
  input  logic                   i_alloc_ok,
  input  trk_t                   i_alloc_trk,

  // Decision outputs
  output logic                   o_dec_valid,
  output dec_t                   o_dec,
  output logic                   o_rcmd_valid,
  input  logic                   i_rcmd_ready,
  output rcmd_t                  o_rcmd,
  output logic                   o_dcmd_valid,
  input  logic                   i_dcmd_ready,
  output dcmd_t                  o_dcmd,
  output logic                   o_credit_valid,
  output part_t                  o_credit_part,

  // Maintenance port
  input  maint_op_t [1:0]        i_maint,
  output logic                   o_maint_ready,
  output tag_t                   o_maint_rdata,
  input  logic                   i_maint_retire,

  // Status and events
  output logic                   o_clear_done,
  output events_t                o_events
);
endmodule
