// =============================================================================
// dbl_data.sv
// Banked data store and response path
// =============================================================================

module dbl_data
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Commands from the decision stage
  input  logic                             i_dec_valid,
  output logic                             o_dec_ready,
  input  dcmd_t                            i_dec_cmd,

  // Commands from the install engine
  input  logic                             i_rep_valid,
  output logic                             o_rep_ready,
  input  dcmd_t                            i_rep_cmd,

  // Commands from the trackers
  input  logic                             i_trk_valid,
  output logic                             o_trk_ready,
  input  dcmd_t                            i_trk_cmd,

  // Memory read beats
  input  logic                             i_rbeat_valid,
  output logic                             o_rbeat_ready,
  input  rbeat_t                           i_rbeat,

  // Pool data
  output logic                             o_pool_rd_en,
  output slot_t                            o_pool_rd_slot,
  input  beat_t [LINE_BEATS-1:0]           i_pool_rd_data,
  input  be_t [LINE_BEATS-1:0]             i_pool_rd_be,

  // Write-back buffer data
  output logic                             o_wbb_wr_valid,
  output wbb_wr_t                          o_wbb_wr,

  // Install resolution marks
  output logic                             o_mark_valid,
  output seq_t                             o_mark_seq,

  // Upstream response channel
  output logic                             o_rsp_valid,
  input  logic                             i_rsp_ready,
  output id_t                              o_rsp_id,
  output status_e                          o_rsp_status,
  output beat_t                            o_rsp_data,
  output logic                             o_rsp_last,

  // Response completion to admission
  output logic                             o_rsp_done_valid,
  output rsp_done_t                        o_rsp_done
);
endmodule
