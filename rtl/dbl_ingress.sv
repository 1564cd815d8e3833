// =============================================================================
// dbl_ingress.sv
// Request pool, partition queues and admission
// =============================================================================

module dbl_ingress
  import dbl_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,

  // Upstream request channel
  input  logic                              i_req_valid,
  output logic                              o_req_ready,
  input  op_e                               i_req_op,
  input  addr_t                             i_req_addr,
  input  dom_t                              i_req_domain,
  input  id_t                               i_req_id,
  input  beat_t                             i_req_data,
  input  be_t                               i_req_be,
  input  logic                              i_req_last,

  // Slice ready to accept (RAM clear done, keys active)
  input  logic                              i_enable,

  // Configuration
  input  part_t [DOMAINS-1:0]               i_dom_part,
  input  logic [PARTITIONS-1:0][3:0]        i_part_weight,
  input  logic [PARTITIONS-1:0][TRK_W:0]    i_part_min,
  input  logic [PARTITIONS-1:0][TRK_W:0]    i_part_max,

  // Replays from the trackers
  input  logic                              i_replay_valid,
  output logic                              o_replay_ready,
  input  slot_t                             i_replay_slot,
  input  trk_t                              i_replay_trk,
  input  logic [1:0]                        i_replay_gen,
  input  logic                              i_replay_err,

  // Admitted request to the index stages
  output logic                              o_adm_valid,
  input  logic                              i_adm_ready,
  output req_t                              o_adm_req,

  // Credit returns
  input  logic                              i_credit_valid,
  input  part_t                             i_credit_part,
  input  logic                              i_trk_free_valid,
  input  part_t                             i_trk_free_part,

  // Response completion
  input  logic                              i_rsp_done_valid,
  input  rsp_done_t                         i_rsp_done,

  // Pool data read port
  input  logic                              i_pool_rd_en,
  input  slot_t                             i_pool_rd_slot,
  output beat_t [LINE_BEATS-1:0]            o_pool_rd_data,
  output be_t [LINE_BEATS-1:0]              o_pool_rd_be,

  // Malformed request seen
  output logic                              o_malformed
);
endmodule
