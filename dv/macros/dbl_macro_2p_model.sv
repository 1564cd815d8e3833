// =============================================================================
// dbl_macro_2p_model.sv
// Simulation model of a one-read one-write RAM macro
// =============================================================================

`timescale 1ns / 1ps

module dbl_macro_2p_model #(
  parameter int unsigned DEPTH      = 64,
  parameter int unsigned WIDTH      = 64,
  parameter realtime     READ_DELAY = 0.218,
  localparam int unsigned ADDR_W    = $clog2(DEPTH)
) (
  input  logic              i_wr_clk,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  input  logic [WIDTH-1:0]  i_wr_mask,
  input  logic              i_rd_clk,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic             collision;
  int unsigned      collisions;

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------

  always @(posedge i_wr_clk) begin
    if (i_wr_en === 1'b1 && !$isunknown(i_wr_addr)) begin
      mem_r[i_wr_addr] <= (i_wr_data & i_wr_mask) | (mem_r[i_wr_addr] & ~i_wr_mask);
    end else if (i_wr_en !== 1'b0) begin
      // Unknown enable or address: every word the write may reach is lost
      if ($isunknown(i_wr_addr)) begin
        for (int unsigned word = 0; word < DEPTH; word++) begin
          mem_r[word] <= 'x;
        end
      end else begin
        mem_r[i_wr_addr] <= 'x;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  // A write to the read address at the same edge is a collision. The views
  // say nothing of the word read then, so it reads as unknown. The check
  // holds for one clock net on both pins, as the wrapper connects them.
  assign collision = (i_wr_clk === 1'b1) && (i_wr_en !== 1'b0) &&
                     (i_wr_addr === i_rd_addr || $isunknown(i_wr_addr));

  // The views give the read data only as an arc from the rising clock edge,
  // so the output is unknown after any cycle that is not a read.
  initial collisions = 0;

  always @(posedge i_rd_clk) begin
    if (i_rd_en === 1'b1 && collision) begin
      collisions++;
    end
    if (i_rd_en === 1'b1 && !$isunknown(i_rd_addr) && !collision) begin
      o_rd_data <= #(READ_DELAY) mem_r[i_rd_addr];
    end else begin
      o_rd_data <= #(READ_DELAY) 'x;
    end
  end

  final begin
    if (collisions != 0) begin
      $display("%m: %0d reads beside a write of the same word", collisions);
    end
  end

endmodule
