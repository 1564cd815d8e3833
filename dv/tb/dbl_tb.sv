// =============================================================================
// dbl_tb.sv
// Top-level testbench of the slice
// =============================================================================

`timescale 1ns / 1ps

module dbl_tb;
  import dbl_pkg::*;
  import dbl_ref_pkg::*;
  import dbl_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and signals
  // ---------------------------------------------------------------------------

  logic     clk;
  dbl_env   env;
  mem_state mem;

  initial begin
    clk = 0;
    forever #1.25 clk = ~clk;
  end

  dbl_tb_if tb_if (.clk(clk));

  always @(posedge clk) tb_if.cycle <= tb_if.cycle + 1;

  // ---------------------------------------------------------------------------
  // Slice and memory
  // ---------------------------------------------------------------------------

  dbl_top u_dut (
    .i_clk         (clk),
    .i_rst_n       (tb_if.rst_n),
    .i_req_valid   (tb_if.req_valid),
    .o_req_ready   (tb_if.req_ready),
    .i_req_op      (tb_if.req_op),
    .i_req_addr    (tb_if.req_addr),
    .i_req_domain  (tb_if.req_domain),
    .i_req_id      (tb_if.req_id),
    .i_req_data    (tb_if.req_data),
    .i_req_be      (tb_if.req_be),
    .i_req_last    (tb_if.req_last),
    .o_rsp_valid   (tb_if.rsp_valid),
    .i_rsp_ready   (tb_if.rsp_ready),
    .o_rsp_id      (tb_if.rsp_id),
    .o_rsp_status  (tb_if.rsp_status),
    .o_rsp_data    (tb_if.rsp_data),
    .o_rsp_last    (tb_if.rsp_last),
    .o_axi_awvalid (tb_if.axi_awvalid),
    .i_axi_awready (tb_if.axi_awready),
    .o_axi_awid    (tb_if.axi_awid),
    .o_axi_awaddr  (tb_if.axi_awaddr),
    .o_axi_awlen   (tb_if.axi_awlen),
    .o_axi_awsize  (tb_if.axi_awsize),
    .o_axi_awburst (tb_if.axi_awburst),
    .o_axi_wvalid  (tb_if.axi_wvalid),
    .i_axi_wready  (tb_if.axi_wready),
    .o_axi_wdata   (tb_if.axi_wdata),
    .o_axi_wstrb   (tb_if.axi_wstrb),
    .o_axi_wlast   (tb_if.axi_wlast),
    .i_axi_bvalid  (tb_if.axi_bvalid),
    .o_axi_bready  (tb_if.axi_bready),
    .i_axi_bid     (tb_if.axi_bid),
    .i_axi_bresp   (tb_if.axi_bresp),
    .o_axi_arvalid (tb_if.axi_arvalid),
    .i_axi_arready (tb_if.axi_arready),
    .o_axi_arid    (tb_if.axi_arid),
    .o_axi_araddr  (tb_if.axi_araddr),
    .o_axi_arlen   (tb_if.axi_arlen),
    .o_axi_arsize  (tb_if.axi_arsize),
    .o_axi_arburst (tb_if.axi_arburst),
    .i_axi_rvalid  (tb_if.axi_rvalid),
    .o_axi_rready  (tb_if.axi_rready),
    .i_axi_rid     (tb_if.axi_rid),
    .i_axi_rdata   (tb_if.axi_rdata),
    .i_axi_rresp   (tb_if.axi_rresp),
    .i_axi_rlast   (tb_if.axi_rlast),
    .i_apb_psel    (tb_if.apb_psel),
    .i_apb_penable (tb_if.apb_penable),
    .i_apb_pwrite  (tb_if.apb_pwrite),
    .i_apb_paddr   (tb_if.apb_paddr),
    .i_apb_pwdata  (tb_if.apb_pwdata),
    .i_apb_pstrb   (tb_if.apb_pstrb),
    .i_apb_pprot   (tb_if.apb_pprot),
    .o_apb_prdata  (tb_if.apb_prdata),
    .o_apb_pready  (tb_if.apb_pready),
    .o_apb_pslverr (tb_if.apb_pslverr),
    .o_irq         (tb_if.irq)
  );

  dbl_axi_mem u_mem (
    .i_clk     (clk),
    .i_rst_n   (tb_if.rst_n),
    .i_awvalid (tb_if.axi_awvalid),
    .o_awready (tb_if.axi_awready),
    .i_awid    (tb_if.axi_awid),
    .i_awaddr  (tb_if.axi_awaddr),
    .i_awlen   (tb_if.axi_awlen),
    .i_awsize  (tb_if.axi_awsize),
    .i_awburst (tb_if.axi_awburst),
    .i_wvalid  (tb_if.axi_wvalid),
    .o_wready  (tb_if.axi_wready),
    .i_wdata   (tb_if.axi_wdata),
    .i_wstrb   (tb_if.axi_wstrb),
    .i_wlast   (tb_if.axi_wlast),
    .o_bvalid  (tb_if.axi_bvalid),
    .i_bready  (tb_if.axi_bready),
    .o_bid     (tb_if.axi_bid),
    .o_bresp   (tb_if.axi_bresp),
    .i_arvalid (tb_if.axi_arvalid),
    .o_arready (tb_if.axi_arready),
    .i_arid    (tb_if.axi_arid),
    .i_araddr  (tb_if.axi_araddr),
    .i_arlen   (tb_if.axi_arlen),
    .i_arsize  (tb_if.axi_arsize),
    .i_arburst (tb_if.axi_arburst),
    .o_rvalid  (tb_if.axi_rvalid),
    .i_rready  (tb_if.axi_rready),
    .o_rid     (tb_if.axi_rid),
    .o_rdata   (tb_if.axi_rdata),
    .o_rresp   (tb_if.axi_rresp),
    .o_rlast   (tb_if.axi_rlast)
  );

  // ---------------------------------------------------------------------------
  // Internal probes
  // ---------------------------------------------------------------------------

`ifndef DBL_NETLIST

  dbl_data_probe u_data_probe (
    .i_clk  (clk),
    .i_rst_n(tb_if.rst_n)
  );

  assign tb_if.adm_fire   = u_dut.adm_valid && u_dut.adm_ready;
  assign tb_if.adm_replay = u_dut.adm_req.replay;
  assign tb_if.adm_id     = u_dut.adm_req.id;
  assign tb_if.adm_part   = u_dut.adm_req.part;

  assign tb_if.credit_valid   = u_dut.credit_valid;
  assign tb_if.credit_part    = u_dut.credit_part;
  assign tb_if.trk_free_valid = u_dut.ent_free_valid;
  assign tb_if.trk_free_part  = u_dut.ent_free_part;

  dbl_trk_mon u_trk_mon (
    .i_clk             (clk),
    .i_rst_n           (tb_if.rst_n),
    .i_window          (tb_if.mon_window),
    .i_report          (tb_if.mon_report),
    .i_adm_valid       (u_dut.adm_valid),
    .i_adm_ready       (u_dut.adm_ready),
    .i_adm_req         (u_dut.adm_req),
    .i_idx_valid       (u_dut.idx_valid),
    .i_idx_ready       (u_dut.idx_ready),
    .i_search_valid    (u_dut.search_valid),
    .i_maint           (u_dut.maint),
    .i_dec_valid       (u_dut.dec_valid),
    .i_dec             (u_dut.dec),
    .i_credit_valid    (u_dut.credit_valid),
    .i_trk_free_valid  (u_dut.ent_free_valid),
    .i_trk_free_part   (u_dut.ent_free_part),
    .i_wbb_alloc_valid (u_dut.wbb_alloc_valid),
    .i_wbb_alloc_idx   (u_dut.wbb_alloc_idx),
    .i_axi_arvalid     (tb_if.axi_arvalid),
    .i_axi_arready     (tb_if.axi_arready),
    .i_axi_arid        (tb_if.axi_arid),
    .i_axi_araddr      (tb_if.axi_araddr),
    .i_axi_rvalid      (tb_if.axi_rvalid),
    .i_axi_rready      (tb_if.axi_rready),
    .i_axi_rid         (tb_if.axi_rid),
    .i_axi_rlast       (tb_if.axi_rlast),
    .i_axi_awvalid     (tb_if.axi_awvalid),
    .i_axi_awready     (tb_if.axi_awready),
    .i_axi_awid        (tb_if.axi_awid),
    .i_axi_bvalid      (tb_if.axi_bvalid),
    .i_axi_bready      (tb_if.axi_bready),
    .i_axi_bid         (tb_if.axi_bid)
  );

  dbl_stats_mon u_stats_mon (
    .i_clk        (clk),
    .i_rst_n      (tb_if.rst_n),
    .i_idx_valid  (u_dut.idx_valid),
    .i_idx_ready  (u_dut.idx_ready),
    .i_idx_req    (u_dut.idx_req),
    .i_idx_set    (u_dut.idx_set),
    .i_rcmd_valid (u_dut.rcmd_valid),
    .i_rcmd_ready (u_dut.rcmd_ready),
    .i_rcmd       (u_dut.rcmd)
  );


  assign tb_if.dec_fire  = u_dut.dec_valid;
  assign tb_if.dec_id    = u_dut.dec.id;
  assign tb_if.dcmd_fire = u_dut.dec_dcmd_valid;
  assign tb_if.dcmd_id   = u_dut.dec_dcmd.id;
`else
  // A netlist has no internal nets by name, so the admission and decision
  // probes stay idle and the monitors that read them are left out
  assign tb_if.adm_fire       = 1'b0;
  assign tb_if.adm_replay     = 1'b0;
  assign tb_if.adm_id         = '0;
  assign tb_if.adm_part       = '0;
  assign tb_if.credit_valid   = 1'b0;
  assign tb_if.credit_part    = '0;
  assign tb_if.trk_free_valid = 1'b0;
  assign tb_if.trk_free_part  = '0;
  assign tb_if.dec_fire       = 1'b0;
  assign tb_if.dec_id         = '0;
  assign tb_if.dcmd_fire      = 1'b0;
  assign tb_if.dcmd_id        = '0;

  dbl_gls_check u_gls_check (
    .i_clk (clk),
    .tb_if (tb_if)
  );
`endif

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Inputs are set before the first edge so random start state never reaches them
  initial begin
    tb_if.cycle = 0;
    tb_if.mon_window = 0;
    tb_if.mon_report = 0;
    tb_if.rst_n = 0;
    tb_if.req_valid = 0;
    tb_if.req_op = op_e'(0);
    tb_if.req_addr = '0;
    tb_if.req_domain = '0;
    tb_if.req_id = '0;
    tb_if.req_data = '0;
    tb_if.req_be = '0;
    tb_if.req_last = 0;
    tb_if.rsp_ready = 0;
    tb_if.apb_psel = 0;
    tb_if.apb_penable = 0;
    tb_if.apb_pwrite = 0;
    tb_if.apb_paddr = '0;
    tb_if.apb_pwdata = '0;
    tb_if.apb_pstrb = '0;
    tb_if.apb_pprot = '0;
    mem = new(64'd0);
    u_mem.st = mem;
    env = new(tb_if, mem);
    env.run();
  end

endmodule
