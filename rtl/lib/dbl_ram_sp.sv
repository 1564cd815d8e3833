// =============================================================================
// dbl_ram_sp.sv
// Single-port RAM wrapper
// =============================================================================

module dbl_ram_sp
  import dbl_macro_pkg::*;
#(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

`ifdef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------

  localparam bit          USE_MACRO   = (DEPTH * WIDTH > FLOP_MAX_BITS);
  localparam macro_e      MACRO       = pick_macro(1'b0, DEPTH, WIDTH);
  localparam int unsigned TILE_DEPTH  = MACRO_DEPTH[MACRO];
  localparam int unsigned TILE_WIDTH  = MACRO_WIDTH[MACRO];
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS        = ceil_div(DEPTH, TILE_DEPTH);
  localparam int unsigned COLS        = ceil_div(WIDTH, TILE_WIDTH);
  localparam int unsigned ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W       = COLS * TILE_WIDTH;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  if (USE_MACRO) begin : g_macro
`ifdef SYNTHESIS
    logic [ROW_W+TILE_ADDR_W-1:0] addr_ext;
    logic [TILE_ADDR_W-1:0]       tile_addr;
    logic [ROW_W-1:0]             row;
    logic [PAD_W-1:0]             wdata_pad;
    logic [ROWS-1:0][PAD_W-1:0]   rdata_row;

    assign addr_ext  = (ROW_W + TILE_ADDR_W)'(i_addr);
    assign tile_addr = addr_ext[TILE_ADDR_W-1:0];
    assign row       = (ROWS > 1) ? addr_ext[TILE_ADDR_W+:ROW_W] : '0;
    assign wdata_pad = PAD_W'(i_wdata);

    // One tile of the chosen macro
`define DBL_RAM_SP_TILE(NAME) \
    NAME u_macro ( \
      .clk    (i_clk), \
      .ce_in  (ce), \
      .we_in  (i_we), \
      .addr_in(tile_addr), \
      .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]), \
      .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH]) \
    );

    // Tiles by depth and width
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ce;

      assign ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          RAM_256X256: begin : g_256x256
            `DBL_RAM_SP_TILE(fakeram7_256x256)
          end
          RAM_64X256: begin : g_64x256
            `DBL_RAM_SP_TILE(fakeram7_64x256)
          end
          RAM_2048X39: begin : g_2048x39
            `DBL_RAM_SP_TILE(fakeram7_2048x39)
          end
          RAM_128X64: begin : g_128x64
            `DBL_RAM_SP_TILE(fakeram7_128x64)
          end
          default: begin : g_256x32
            `DBL_RAM_SP_TILE(fakeram7_256x32)
          end
        endcase
      end
    end

`undef DBL_RAM_SP_TILE

    // Row select and read hold
    dbl_ram_hold #(
      .ROWS (ROWS),
      .ROW_W(ROW_W),
      .PAD_W(PAD_W),
      .WIDTH(WIDTH)
    ) u_hold (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_read    (i_en && !i_we),
      .i_row     (row),
      .i_row_data(rdata_row),
      .o_data    (o_rdata)
    );
`endif
  end else begin : g_array
    // The flop array holds no control state
    /* verilator lint_off UNUSEDSIGNAL */
    logic rst_unused;
    assign rst_unused = i_rst_n;
    /* verilator lint_on UNUSEDSIGNAL */

    dbl_ram_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_array (
      .i_clk    (i_clk),
      .i_wr_en  (i_en && i_we),
      .i_wr_addr(i_addr),
      .i_wr_data(i_wdata),
      .i_rd_en  (i_en && !i_we),
      .i_rd_addr(i_addr),
      .o_rd_data(o_rdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if (DEPTH < 2 ** ADDR_W) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> (i_addr < ADDR_W'(DEPTH)))
    else $error("dbl_ram_sp: address out of range");
  end
`endif

endmodule
