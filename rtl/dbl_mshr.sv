// =============================================================================
// dbl_mshr.sv
// Miss trackers, write-back buffer and AXI4 master
// =============================================================================

module dbl_mshr
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Search from the tag stage, result one cycle later
  input  logic                             i_search_valid,
  input  addr_t                            i_search_addr,
  input  logic                             i_search_replay,
  input  trk_t                             i_search_trk,
  input  logic [1:0]                       i_search_gen,
  output search_t                          o_search,

  // Free tracker for the next allocation
  output logic                             o_alloc_ok,
  output trk_t                             o_alloc_trk,

  // Decisions
  input  logic                             i_dec_valid,
  input  dec_t                             i_dec,

  // Entries held by trackers
  output logic [TRACKERS-1:0]              o_lock_valid,
  output fptr_t [TRACKERS-1:0]             o_lock_fptr,

  // Replays to admission
  output logic                             o_replay_valid,
  input  logic                             i_replay_ready,
  output slot_t                            o_replay_slot,
  output trk_t                             o_replay_trk,
  output logic [1:0]                       o_replay_gen,
  output logic                             o_replay_err,

  // Tracker retirement
  output logic                             o_trk_free_valid,
  output part_t                            o_trk_free_part,

  // Install resolution marks from the data store
  input  logic                             i_mark_valid,
  input  seq_t                             i_mark_seq,

  // Entry release
  output logic                             o_rel_valid,
  input  logic                             i_rel_ready,
  output fptr_t                            o_rel_fptr,
  input  logic                             i_rel_done,

  // Write-back buffer allocation for victims
  input  logic                             i_wbb_alloc_valid,
  output logic                             o_wbb_alloc_ready,
  output wbb_t                             o_wbb_alloc_idx,
  input  addr_t                            i_wbb_alloc_addr,
  input  logic                             i_wbb_alloc_owned,
  input  trk_t                             i_wbb_alloc_trk,

  // Write-back buffer data
  input  logic                             i_wbb_wr_valid,
  input  wbb_wr_t                          i_wbb_wr,

  // Data store commands and read beats
  output logic                             o_dcmd_valid,
  input  logic                             i_dcmd_ready,
  output dcmd_t                            o_dcmd,
  output logic                             o_rbeat_valid,
  input  logic                             i_rbeat_ready,
  output rbeat_t                           o_rbeat,

  // AXI4 write address
  output logic                             o_axi_awvalid,
  input  logic                             i_axi_awready,
  output logic [AXI_ID_W-1:0]              o_axi_awid,
  output logic [AXI_ADDR_W-1:0]            o_axi_awaddr,
  output logic [7:0]                       o_axi_awlen,
  output logic [2:0]                       o_axi_awsize,
  output logic [1:0]                       o_axi_awburst,

  // AXI4 write data
  output logic                             o_axi_wvalid,
  input  logic                             i_axi_wready,
  output logic [AXI_DATA_W-1:0]            o_axi_wdata,
  output logic [BE_W-1:0]                  o_axi_wstrb,
  output logic                             o_axi_wlast,

  // AXI4 write response
  input  logic                             i_axi_bvalid,
  output logic                             o_axi_bready,
  input  logic [AXI_ID_W-1:0]              i_axi_bid,
  input  logic [1:0]                       i_axi_bresp,

  // AXI4 read address
  output logic                             o_axi_arvalid,
  input  logic                             i_axi_arready,
  output logic [AXI_ID_W-1:0]              o_axi_arid,
  output logic [AXI_ADDR_W-1:0]            o_axi_araddr,
  output logic [7:0]                       o_axi_arlen,
  output logic [2:0]                       o_axi_arsize,
  output logic [1:0]                       o_axi_arburst,

  // AXI4 read data
  input  logic                             i_axi_rvalid,
  output logic                             o_axi_rready,
  input  logic [AXI_ID_W-1:0]              i_axi_rid,
  input  logic [AXI_DATA_W-1:0]            i_axi_rdata,
  input  logic [1:0]                       i_axi_rresp,
  input  logic                             i_axi_rlast,

  // Errors and events
  output logic                             o_rd_err,
  output logic                             o_wr_err,
  output addr_t                            o_wr_err_addr,
  output events_t                          o_events
);
endmodule
