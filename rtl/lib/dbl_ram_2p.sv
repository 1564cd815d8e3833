// =============================================================================
// dbl_ram_2p.sv
// One-read one-write RAM wrapper
// =============================================================================

module dbl_ram_2p
  import dbl_macro_pkg::*;
#(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data
);

`ifdef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------

  localparam bit          USE_MACRO   = (DEPTH * WIDTH > FLOP_MAX_BITS);
  localparam macro_e      MACRO       = pick_macro(1'b1, DEPTH, WIDTH);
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
    logic [ROW_W+TILE_ADDR_W-1:0] wr_addr_ext;
    logic [ROW_W+TILE_ADDR_W-1:0] rd_addr_ext;
    logic [ROW_W-1:0]             wr_row;
    logic [ROW_W-1:0]             rd_row;
    logic [PAD_W-1:0]             wdata_pad;
    logic [ROWS-1:0][PAD_W-1:0]   rdata_row;

    assign wr_addr_ext = (ROW_W + TILE_ADDR_W)'(i_wr_addr);
    assign rd_addr_ext = (ROW_W + TILE_ADDR_W)'(i_rd_addr);
    assign wr_row      = (ROWS > 1) ? wr_addr_ext[TILE_ADDR_W+:ROW_W] : '0;
    assign rd_row      = (ROWS > 1) ? rd_addr_ext[TILE_ADDR_W+:ROW_W] : '0;
    assign wdata_pad   = PAD_W'(i_wr_data);

    // One tile of the chosen macro, write mask held high
`define DBL_RAM_2P_TILE(NAME) \
    NAME u_macro ( \
      .wclk     (i_clk), \
      .wen_in   (wen), \
      .waddr_in (wr_addr_ext[TILE_ADDR_W-1:0]), \
      .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]), \
      .wmask_in ({TILE_WIDTH{1'b1}}), \
      .rclk     (i_clk), \
      .ren_in   (ren), \
      .raddr_in (rd_addr_ext[TILE_ADDR_W-1:0]), \
      .rdata_out(rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH]) \
    );

    // Tiles by depth and width
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = i_wr_en && (wr_row == ROW_W'(r));
      assign ren = i_rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          RF_64X64: begin : g_64x64
            `DBL_RAM_2P_TILE(fakeregfile_64x64)
          end
          RF_128X64: begin : g_128x64
            `DBL_RAM_2P_TILE(fakeregfile_128x64)
          end
          default: begin : g_32x46
            `DBL_RAM_2P_TILE(fakeregfile_32x46)
          end
        endcase
      end
    end

`undef DBL_RAM_2P_TILE

    // Row select and read hold
    dbl_ram_hold #(
      .ROWS (ROWS),
      .ROW_W(ROW_W),
      .PAD_W(PAD_W),
      .WIDTH(WIDTH)
    ) u_hold (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_read    (i_rd_en),
      .i_row     (rd_row),
      .i_row_data(rdata_row),
      .o_data    (o_rd_data)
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
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(i_wr_data),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(o_rd_data)
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if (DEPTH < 2 ** ADDR_W) begin : g_addr_check
    a_wr_addr_range :
    assert property (@(posedge i_clk) i_wr_en |-> (i_wr_addr < ADDR_W'(DEPTH)))
    else $error("dbl_ram_2p: write address out of range");

    a_rd_addr_range :
    assert property (@(posedge i_clk) i_rd_en |-> (i_rd_addr < ADDR_W'(DEPTH)))
    else $error("dbl_ram_2p: read address out of range");
  end

  // The macro views leave the word undefined when one edge reads and writes
  // the same address, so arrays that synthesis maps to macros must never do
  // it, although the flops of simulation return the old word.
  if (DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_collision_check
    a_no_collision :
    assert property (@(posedge i_clk) (i_wr_en && i_rd_en) |-> (i_wr_addr != i_rd_addr))
    else $error("dbl_ram_2p: read and write of one address in one cycle");
  end
`endif

endmodule
