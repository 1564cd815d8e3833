// =============================================================================
// dbl_gls_check.sv
// Known control outputs of a netlist after reset
// =============================================================================

module dbl_gls_check (
    input logic     i_clk,
    dbl_tb_if       tb_if
);

  logic [9:0] controls;
  logic       released;
  int         unknown_count;
  int         reset_unknown_count;

  assign controls = {
    tb_if.req_ready,
    tb_if.rsp_valid,
    tb_if.axi_awvalid,
    tb_if.axi_wvalid,
    tb_if.axi_bready,
    tb_if.axi_arvalid,
    tb_if.axi_rready,
    tb_if.apb_pready,
    tb_if.apb_pslverr,
    tb_if.irq
  };

  initial begin
    released            = 1'b0;
    unknown_count       = 0;
    reset_unknown_count = 0;
  end

  // From the first edge at which reset is released, every control output must
  // be 0 or 1
  always @(posedge i_clk) begin
    if (tb_if.rst_n === 1'b1) begin
      released <= 1'b1;
    end
    if (!released && tb_if.rst_n !== 1'b1 && $isunknown(controls)) begin
      reset_unknown_count++;
    end
    if ((released || tb_if.rst_n === 1'b1) && $isunknown(controls)) begin
      unknown_count++;
      if (unknown_count <= 10) begin
        $error("control output unknown at cycle %0d: %b (ready, rsp, aw, w, b, ar, r, pready, %s)",
               tb_if.cycle, controls, "pslverr, irq");
      end
    end
  end

  final begin
    if (!released) begin
      $error("reset was never released");
    end
    $display("GLS unknown control cycles before release %0d", reset_unknown_count);
    $display("GLS released %0d, unknown control cycles %0d", released, unknown_count);
  end

endmodule
