// =============================================================================
// dbl_ram_2p_tb.sv
// One-read one-write RAM wrapper at every size the builds use
// =============================================================================

`timescale 1ns / 1ps

module dbl_ram_2p_tb;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  // Metadata banks, domain counts, hold, write-back and response buffers and
  // the request pool of the full, 128 KB and formal builds
  localparam int unsigned SIZES = 12;
  localparam int unsigned DEPTHS[SIZES] = '{2048, 256, 32, 32, 64, 96, 128, 1, 4, 4, 28, 8};
  localparam int unsigned WIDTHS[SIZES] = '{72, 32, 257, 288, 288, 529, 56, 28, 257, 288, 526, 288};

  logic             clk;
  logic [SIZES-1:0] done;
  int unsigned      errors  [SIZES];
  int unsigned      checks  [SIZES];

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  for (genvar s = 0; s < SIZES; s++) begin : g_size
    dbl_ram_2p_bench #(
      .DEPTH(DEPTHS[s]),
      .WIDTH(WIDTHS[s])
    ) u_bench (
      .i_clk   (clk),
      .o_done  (done[s]),
      .o_errors(errors[s]),
      .o_checks(checks[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned total_errors;
    int unsigned total_checks;

    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int s = 0; s < SIZES; s++) begin
      $display("size %0dx%0d: %0d reads checked, %0d errors", DEPTHS[s], WIDTHS[s], checks[s],
               errors[s]);
      total_errors += errors[s];
      total_checks += checks[s];
    end
    if (total_errors == 0 && total_checks > 0) begin
      $display("PASS ram_2p: %0d sizes, %0d reads checked", SIZES, total_checks);
    end else begin
      $display("FAIL ram_2p: %0d errors in %0d reads", total_errors, total_checks);
    end
    $finish;
  end

endmodule
