// =============================================================================
// dbl_macro_sp_model.sv
// Simulation model of a single-port RAM macro
// =============================================================================

`timescale 1ns / 1ps

module dbl_macro_sp_model #(
  parameter int unsigned DEPTH      = 256,
  parameter int unsigned WIDTH      = 32,
  parameter realtime     READ_DELAY = 0.218,
  localparam int unsigned ADDR_W    = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // ---------------------------------------------------------------------------
  // Access
  // ---------------------------------------------------------------------------

  // The views give the read data only as an arc from the rising clock edge,
  // so the output is unknown after any cycle that is not a read.
  always @(posedge i_clk) begin
    if (i_ce === 1'b0) begin
      o_rdata <= #(READ_DELAY) 'x;
    end else if (i_ce === 1'b1 && i_we === 1'b0 && !$isunknown(i_addr)) begin
      o_rdata <= #(READ_DELAY) mem_r[i_addr];
    end else if (i_ce === 1'b1 && i_we === 1'b1 && !$isunknown(i_addr)) begin
      mem_r[i_addr] <= i_wdata;
      o_rdata       <= #(READ_DELAY) 'x;
    end else begin
      // Unknown enable or address: every word the write may reach is lost
      if (i_we !== 1'b0) begin
        if ($isunknown(i_addr)) begin
          for (int unsigned word = 0; word < DEPTH; word++) begin
            mem_r[word] <= 'x;
          end
        end else begin
          mem_r[i_addr] <= 'x;
        end
      end
      o_rdata <= #(READ_DELAY) 'x;
    end
  end

endmodule
