// =============================================================================
// dbl_ram_array.sv
// Flop array with one write and one read port
// =============================================================================

module dbl_ram_array #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data
);

  logic [WIDTH-1:0] mem_r     [DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic [WIDTH-1:0] read_word;

  // Reads of a depth that is not a power of two go through a padded view,
  // so no index passes the array end. Addresses at or past DEPTH are
  // illegal.
  if (DEPTH == 2 ** ADDR_W) begin : g_direct
    assign read_word = mem_r[i_rd_addr];
  end else begin : g_padded
    logic [WIDTH-1:0] words[2**ADDR_W];

    for (genvar i = 0; i < 2 ** ADDR_W; i++) begin : g_word
      if (i < DEPTH) begin : g_used
        assign words[i] = mem_r[i];
      end else begin : g_spare
        assign words[i] = '0;
      end
    end

    assign read_word = words[i_rd_addr];
  end

  // A read of the address written in the same cycle returns old data,
  // which only arrays kept in flops may rely on
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
    if (i_rd_en) begin
      rdata_r <= read_word;
    end
  end

  assign o_rd_data = rdata_r;

endmodule
