// =============================================================================
// dbl_ram_2p.sv
// One-read one-write RAM wrapper
// =============================================================================

module dbl_ram_2p #(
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

  localparam int unsigned FLOP_MAX_BITS = 4096;

`ifdef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------

  localparam bit          USE_MACRO     = (DEPTH * WIDTH > FLOP_MAX_BITS);

  // One-read one-write ASAP7 macros with their LEF footprints in 0.001 um2
  localparam int unsigned MACROS               = 3;
  localparam int unsigned MACRO_DEPTH [MACROS] = '{64, 128, 32};
  localparam int unsigned MACRO_WIDTH [MACROS] = '{64, 64, 46};
  localparam longint      MACRO_AREA  [MACROS] = '{234080, 280896, 102144};

  function automatic int unsigned ceil_div(input int unsigned size, input int unsigned unit);
    return (size + unit - 1) / unit;
  endfunction

  // Least total macro area wins, and the earlier entry wins a tie.
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    longint      best_area = 0;
    for (int unsigned m = 0; m < MACROS; m++) begin
      longint tiles = longint'(ceil_div(DEPTH, MACRO_DEPTH[m]) * ceil_div(WIDTH, MACRO_WIDTH[m]));
      longint area = MACRO_AREA[m] * tiles;
      if (m == 0 || area < best_area) begin
        best      = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO       = pick_macro();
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
    logic [ROW_W-1:0]             rd_row_r;
    logic                         read_r;
    logic [PAD_W-1:0]             wdata_pad;
    logic [PAD_W-1:0]             rdata_row   [2**ROW_W];
    logic [WIDTH-1:0]             rdata_macro;
    logic [WIDTH-1:0]             hold_r;

    assign wr_addr_ext = (ROW_W + TILE_ADDR_W)'(i_wr_addr);
    assign rd_addr_ext = (ROW_W + TILE_ADDR_W)'(i_rd_addr);
    assign wr_row      = (ROWS > 1) ? wr_addr_ext[TILE_ADDR_W+:ROW_W] : '0;
    assign rd_row      = (ROWS > 1) ? rd_addr_ext[TILE_ADDR_W+:ROW_W] : '0;
    assign wdata_pad   = PAD_W'(i_wr_data);

    // Tiles by depth and width
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = i_wr_en && (wr_row == ROW_W'(r));
      assign ren = i_rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          0: begin : g_64x64
            fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (wen),
              .waddr_in (wr_addr_ext[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (rd_addr_ext[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          1: begin : g_128x64
            fakeregfile_128x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (wen),
              .waddr_in (wr_addr_ext[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (rd_addr_ext[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
              .wclk     (i_clk),
              .wen_in   (wen),
              .waddr_in (wr_addr_ext[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (rd_addr_ext[TILE_ADDR_W-1:0]),
              .rdata_out(rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        endcase
      end
    end

    // Unused rows of the select read as zero
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_spare
      assign rdata_row[r] = '0;
    end

    // Row select and read hold
    // The macro output is only defined in the cycle after a read, so the
    // wrapper keeps the last read word itself.
    always_ff @(posedge i_clk) begin
      read_r <= i_rd_en;
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
      if (read_r) begin
        hold_r <= rdata_macro;
      end
    end

    assign rdata_macro = rdata_row[rd_row_r][WIDTH-1:0];
    assign o_rd_data   = read_r ? rdata_macro : hold_r;
`endif
  end else begin : g_array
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
