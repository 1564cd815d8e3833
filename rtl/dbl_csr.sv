// =============================================================================
// dbl_csr.sv
// APB4 registers, tables and counters
// =============================================================================

module dbl_csr
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // APB4 slave
  input  logic                             i_apb_psel,
  input  logic                             i_apb_penable,
  input  logic                             i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0]            i_apb_paddr,
  input  logic [APB_DATA_W-1:0]            i_apb_pwdata,
  input  logic [APB_DATA_W/8-1:0]          i_apb_pstrb,
  input  logic [2:0]                       i_apb_pprot,
  output logic [APB_DATA_W-1:0]            o_apb_prdata,
  output logic                             o_apb_pready,
  output logic                             o_apb_pslverr,

  // Tables and modes
  output part_t [DOMAINS-1:0]              o_dom_part,
  output bitmap_t [PARTITIONS-1:0]         o_part_bitmap,
  output logic [PARTITIONS-1:0][3:0]       o_part_weight,
  output logic [PARTITIONS-1:0][TRK_W:0]   o_part_min,
  output logic [PARTITIONS-1:0][TRK_W:0]   o_part_max,
  output waycnt_t                          o_usable_ways,
  output logic [1:0]                       o_reloc_attempts,
  output logic                             o_tie_skew1,
  output logic [CNT_W-1:0]                 o_conflict_threshold,

  // Key loading
  output logic                             o_key_wr,
  output logic [2:0]                       o_key_word,
  output logic [31:0]                      o_key_data,
  output logic                             o_key_commit,
  input  logic                             i_keys_valid,
  input  logic                             i_shadow_committed,

  // Status, errors and events
  input  logic                             i_clear_done,
  input  events_t                          i_events,
  input  logic                             i_rd_err,
  input  logic                             i_wr_err,
  input  addr_t                            i_wr_err_addr,
  input  logic                             i_malformed,
  output logic                             o_irq
);
endmodule
