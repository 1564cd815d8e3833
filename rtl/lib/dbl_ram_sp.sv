// =============================================================================
// dbl_ram_sp.sv
// Single-port RAM wrapper
// =============================================================================

module dbl_ram_sp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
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

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit          USE_MACRO     = (DEPTH * WIDTH > FLOP_MAX_BITS);

  // Single-port ASAP7 macros with their LEF footprints in 0.001 um2
  localparam int unsigned MACROS               = 5;
  localparam int unsigned MACRO_DEPTH [MACROS] = '{256, 64, 2048, 128, 256};
  localparam int unsigned MACRO_WIDTH [MACROS] = '{256, 256, 39, 64, 32};
  localparam longint      MACRO_AREA  [MACROS] = '{2793000, 1556100, 3386978, 361152, 351120};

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
    logic [ROW_W+TILE_ADDR_W-1:0] addr_ext;
    logic [TILE_ADDR_W-1:0]       tile_addr;
    logic [ROW_W-1:0]             row;
    logic [ROW_W-1:0]             row_r;
    logic                         read_r;
    logic [PAD_W-1:0]             wdata_pad;
    logic [PAD_W-1:0]             rdata_row   [2**ROW_W];
    logic [WIDTH-1:0]             rdata_macro;
    logic [WIDTH-1:0]             hold_r;

    assign addr_ext  = (ROW_W + TILE_ADDR_W)'(i_addr);
    assign tile_addr = addr_ext[TILE_ADDR_W-1:0];
    assign row       = (ROWS > 1) ? addr_ext[TILE_ADDR_W+:ROW_W] : '0;
    assign wdata_pad = PAD_W'(i_wdata);

    // Tiles by depth and width
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ce;

      assign ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          2: begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          default:
          begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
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
      read_r <= i_en && !i_we;
      if (i_en && !i_we) begin
        row_r <= row;
      end
      if (read_r) begin
        hold_r <= rdata_macro;
      end
    end

    assign rdata_macro = rdata_row[row_r][WIDTH-1:0];
    assign o_rdata     = read_r ? rdata_macro : hold_r;
`endif
  end else begin : g_array
    logic [WIDTH-1:0] mem_r     [DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic [WIDTH-1:0] read_word;

    // Reads of a depth that is not a power of two go through a padded view,
    // so no index passes the array end. Addresses at or past DEPTH are
    // illegal.
    if (DEPTH == 2 ** ADDR_W) begin : g_direct
      assign read_word = mem_r[i_addr];
    end else begin : g_padded
      logic [WIDTH-1:0] words[2**ADDR_W];

      for (genvar i = 0; i < 2 ** ADDR_W; i++) begin : g_word
        if (i < DEPTH) begin : g_used
          assign words[i] = mem_r[i];
        end else begin : g_spare
          assign words[i] = '0;
        end
      end

      assign read_word = words[i_addr];
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= read_word;
        end
      end
    end

    assign o_rdata = rdata_r;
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
