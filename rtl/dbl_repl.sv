// =============================================================================
// dbl_repl.sv
// Generator, victim draw, metadata and install engine
// =============================================================================

module dbl_repl
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Victim draw service
  input  part_t                            i_draw_part,
  input  logic                             i_draw_take,
  output logic                             o_draw_valid,
  output fptr_t                            o_draw_fptr,
  output logic                             o_draw_tie,
  output logic                             o_draw_empty,
  output logic                             o_draw_locked,

  // Configuration and keys
  input  bitmap_t [PARTITIONS-1:0]         i_part_bitmap,
  input  key_t                             i_gen_key,
  input  logic                             i_gen_reseed,

  // Entries held by trackers
  input  logic [TRACKERS-1:0]              i_lock_valid,
  input  fptr_t [TRACKERS-1:0]             i_lock_fptr,

  // Commands from the decision stage
  input  logic                             i_rcmd_valid,
  output logic                             o_rcmd_ready,
  input  rcmd_t                            i_rcmd,

  // Entry release from the trackers
  input  logic                             i_rel_valid,
  output logic                             o_rel_ready,
  input  fptr_t                            i_rel_fptr,
  output logic                             o_rel_done,

  // Tag maintenance
  output maint_op_t [1:0]                  o_maint,
  input  logic                             i_maint_ready,
  input  tag_t                             i_maint_rdata,
  output logic                             o_maint_retire,

  // Write-back buffer allocation
  output logic                             o_wbb_alloc_valid,
  input  logic                             i_wbb_alloc_ready,
  input  wbb_t                             i_wbb_alloc_idx,
  output addr_t                            o_wbb_alloc_addr,
  output logic                             o_wbb_alloc_owned,
  output trk_t                             o_wbb_alloc_trk,

  // Data store commands
  output logic                             o_dcmd_valid,
  input  logic                             i_dcmd_ready,
  output dcmd_t                            o_dcmd,

  // Status and events
  output logic                             o_clear_done,
  output events_t                          o_events
);
endmodule
