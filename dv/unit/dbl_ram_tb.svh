// =============================================================================
// dbl_ram_tb.svh
// Clock, benches and verdict of a RAM wrapper testbench
// =============================================================================

// Included in the module scope of a wrapper testbench, after UNIT, TWO_PORT,
// SIZES, DEPTHS and WIDTHS.

logic             clk;
logic [SIZES-1:0] done;
int unsigned      errors  [SIZES];
int unsigned      checks  [SIZES];

initial begin
  clk = 1'b0;
  forever #1.25 clk = ~clk;
end

for (genvar s = 0; s < SIZES; s++) begin : g_size
  dbl_ram_bench #(
    .TWO_PORT(TWO_PORT),
    .DEPTH   (DEPTHS[s]),
    .WIDTH   (WIDTHS[s])
  ) u_bench (
    .i_clk   (clk),
    .o_done  (done[s]),
    .o_errors(errors[s]),
    .o_checks(checks[s])
  );
end

// -----------------------------------------------------------------------------
// Verdict
// -----------------------------------------------------------------------------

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
    $display("PASS %s: %0d sizes, %0d reads checked", UNIT, SIZES, total_checks);
  end else begin
    $display("FAIL %s: %0d errors in %0d reads", UNIT, total_errors, total_checks);
  end
  $finish;
end
