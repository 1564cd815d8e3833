// =============================================================================
// dbl_ram_hold.sv
// Row select and read hold of tiled macros
// =============================================================================

module dbl_ram_hold #(
  parameter int unsigned ROWS  = 1,
  parameter int unsigned ROW_W = 1,
  parameter int unsigned PAD_W = 64,
  parameter int unsigned WIDTH = 64
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_read,
  input  logic [ROW_W-1:0]           i_row,
  input  logic [ROWS-1:0][PAD_W-1:0] i_row_data,
  output logic [WIDTH-1:0]           o_data
);

  logic [PAD_W-1:0] row_data   [2**ROW_W];
  logic [ROW_W-1:0] row_r;
  logic             read_r;
  logic [WIDTH-1:0] read_word;
  logic [WIDTH-1:0] hold_r;

  // Unused rows of the select read as zero
  for (genvar r = 0; r < 2 ** ROW_W; r++) begin : g_row
    if (r < ROWS) begin : g_used
      assign row_data[r] = i_row_data[r];
    end else begin : g_spare
      assign row_data[r] = '0;
    end
  end

  // The macro output is only defined in the cycle after a read, so the
  // wrapper keeps the last read word itself.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      row_r <= i_row;
    end
    if (read_r) begin
      hold_r <= read_word;
    end
  end

  assign read_word = row_data[row_r][WIDTH-1:0];
  assign o_data    = read_r ? read_word : hold_r;

endmodule
