// =============================================================================
// dbl_tb_if.sv
// Testbench signals of the slice ports
// =============================================================================

interface dbl_tb_if
  import dbl_pkg::*;
(
  input logic clk
);

  logic                    rst_n;
  logic                    req_valid;
  logic                    req_ready;
  op_e                     req_op;
  addr_t                   req_addr;
  dom_t                    req_domain;
  id_t                     req_id;
  beat_t                   req_data;
  be_t                     req_be;
  logic                    req_last;
  logic                    rsp_valid;
  logic                    rsp_ready;
  id_t                     rsp_id;
  status_e                 rsp_status;
  beat_t                   rsp_data;
  logic                    rsp_last;
  logic                    axi_awvalid;
  logic                    axi_awready;
  logic [AXI_ID_W-1:0]     axi_awid;
  logic [AXI_ADDR_W-1:0]   axi_awaddr;
  logic [7:0]              axi_awlen;
  logic [2:0]              axi_awsize;
  logic [1:0]              axi_awburst;
  logic                    axi_wvalid;
  logic                    axi_wready;
  logic [AXI_DATA_W-1:0]   axi_wdata;
  logic [BE_W-1:0]         axi_wstrb;
  logic                    axi_wlast;
  logic                    axi_bvalid;
  logic                    axi_bready;
  logic [AXI_ID_W-1:0]     axi_bid;
  logic [1:0]              axi_bresp;
  logic                    axi_arvalid;
  logic                    axi_arready;
  logic [AXI_ID_W-1:0]     axi_arid;
  logic [AXI_ADDR_W-1:0]   axi_araddr;
  logic [7:0]              axi_arlen;
  logic [2:0]              axi_arsize;
  logic [1:0]              axi_arburst;
  logic                    axi_rvalid;
  logic                    axi_rready;
  logic [AXI_ID_W-1:0]     axi_rid;
  logic [AXI_DATA_W-1:0]   axi_rdata;
  logic [1:0]              axi_rresp;
  logic                    axi_rlast;
  logic                    apb_psel;
  logic                    apb_penable;
  logic                    apb_pwrite;
  logic [APB_ADDR_W-1:0]   apb_paddr;
  logic [APB_DATA_W-1:0]   apb_pwdata;
  logic [APB_DATA_W/8-1:0] apb_pstrb;
  logic [2:0]              apb_pprot;
  logic [APB_DATA_W-1:0]   apb_prdata;
  logic                    apb_pready;
  logic                    apb_pslverr;
  logic                    irq;

  longint                  cycle;

  // Monitor window and admission grants
  logic                    mon_window;
  logic                    mon_report;
  logic                    adm_fire;
  logic                    adm_replay;
  id_t                     adm_id;
  part_t                   adm_part;
  logic                    credit_valid;
  part_t                   credit_part;
  logic                    trk_free_valid;
  part_t                   trk_free_part;

  // Decisions, by requester tag: records to the trackers, and data commands
  // of hits
  logic                    dec_fire;
  id_t                     dec_id;
  logic                    dcmd_fire;
  id_t                     dcmd_id;

endinterface
