// =============================================================================
// dbl_tag_ram.sv
// Tag RAM array with clear and maintenance port
// =============================================================================

module dbl_tag_ram
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookup read
    input  logic                       i_lookup_en,
    input  set_t [SKEWS-1:0]           i_lookup_set,
    output tag_t [SKEWS-1:0][WAYS-1:0] o_rd_tag,

    // Maintenance port
    input  maint_op_t [MAINT_OPS-1:0] i_maint,
    output tag_t                      o_maint_rdata,

    // Clear after reset
    output logic o_clear_done
);

  localparam int unsigned TAG_BITS = $bits(tag_t);

  // ---------------------------------------------------------------------------
  // RAM clear after reset
  // ---------------------------------------------------------------------------

  set_t clear_set_r;
  logic clear_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_set_r  <= '0;
      clear_done_r <= 1'b0;
    end else if (!clear_done_r) begin
      clear_set_r <= clear_set_r + 1'b1;
      if (clear_set_r == set_t'(SETS - 1)) clear_done_r <= 1'b1;
    end
  end

  assign o_clear_done = clear_done_r;

  // ---------------------------------------------------------------------------
  // Tag RAMs, one per skew and way
  // ---------------------------------------------------------------------------

  for (genvar s = 0; s < SKEWS; s++) begin : g_skew
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      logic                ram_en;
      logic                ram_we;
      set_t                ram_addr;
      logic [TAG_BITS-1:0] ram_wdata;
      logic [TAG_BITS-1:0] ram_rdata;
      logic [MAINT_OPS-1:0] maint_sel;

      for (genvar m = 0; m < MAINT_OPS; m++) begin : g_sel
        assign maint_sel[m] = i_maint[m].valid && (i_maint[m].loc.skew == 1'(s)) &&
            (i_maint[m].loc.way == way_t'(w));
      end

      always_comb begin
        ram_en    = i_lookup_en;
        ram_we    = 1'b0;
        ram_addr  = i_lookup_set[s];
        ram_wdata = '0;
        if (!clear_done_r) begin
          ram_en   = 1'b1;
          ram_we   = 1'b1;
          ram_addr = clear_set_r;
        end else if (maint_sel[0]) begin
          ram_en    = 1'b1;
          ram_we    = i_maint[0].write;
          ram_addr  = i_maint[0].loc.set;
          ram_wdata = i_maint[0].wdata;
        end else if (maint_sel[1]) begin
          ram_en    = 1'b1;
          ram_we    = i_maint[1].write;
          ram_addr  = i_maint[1].loc.set;
          ram_wdata = i_maint[1].wdata;
        end else if (maint_sel[2]) begin
          ram_en    = 1'b1;
          ram_we    = i_maint[2].write;
          ram_addr  = i_maint[2].loc.set;
          ram_wdata = i_maint[2].wdata;
        end else if (maint_sel[3]) begin
          ram_en    = 1'b1;
          ram_we    = i_maint[3].write;
          ram_addr  = i_maint[3].loc.set;
          ram_wdata = i_maint[3].wdata;
        end
      end

      dbl_ram_sp #(
          .DEPTH(SETS),
          .WIDTH(TAG_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (ram_en),
          .i_we   (ram_we),
          .i_addr (ram_addr),
          .i_wdata(ram_wdata),
          .o_rdata(ram_rdata)
      );

      assign o_rd_tag[s][w] = tag_t'(ram_rdata);
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance read data
  // ---------------------------------------------------------------------------

  logic maint_skew_r;
  way_t maint_way_r;

  always_ff @(posedge i_clk) begin
    maint_skew_r <= i_maint[0].loc.skew;
    maint_way_r  <= i_maint[0].loc.way;
  end

  always_comb begin
    o_maint_rdata = '0;
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (maint_skew_r == 1'(s) && maint_way_r == way_t'(w)) o_maint_rdata = o_rd_tag[s][w];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic maint_cycle;
  logic maint_distinct;

  always_comb begin
    maint_cycle    = 1'b0;
    maint_distinct = 1'b1;
    for (int m = 0; m < MAINT_OPS; m++) begin
      maint_cycle |= i_maint[m].valid;
      for (int n = m + 1; n < MAINT_OPS; n++) begin
        maint_distinct &= !(i_maint[m].valid && i_maint[n].valid &&
            (i_maint[m].loc.skew == i_maint[n].loc.skew) && (i_maint[m].loc.way == i_maint[n].loc.way));
      end
    end
  end

  a_maint_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_distinct);

  a_maint_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_cycle |-> clear_done_r);

  a_maint_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint[0].valid |->
      32'(i_maint[0].loc.way) < WAYS);

  a_lookup_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_en |-> clear_done_r);
`endif

endmodule
