// =============================================================================
// dbl_fifo_tb.sv
// Random push and pop test of the FIFO
// =============================================================================

module dbl_fifo_tb;

  localparam string       NAME     = "dbl_fifo_tb";
  localparam int unsigned WIDTH    = 16;
  localparam int unsigned CASES    = 4;
  localparam int unsigned CYCLES   = 20000;
  localparam int unsigned RESET_AT = CYCLES / 2;

  // Depths under test, including one and a depth that is not a power of two
  localparam int unsigned DEPTHS[CASES] = '{1, 2, 5, 8};

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   pushes   [CASES];
  int   pops     [CASES];
  int   full_hits[CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Push and pop rates drift so every FIFO spends time full and empty.
  int unsigned push_rate;
  int unsigned pop_rate;

  always @(negedge clk) begin
    if (cycle % 500 == 0) begin
      push_rate = $urandom_range(90, 10);
      pop_rate  = $urandom_range(90, 10);
    end
  end

  // ---------------------------------------------------------------------------
  // FIFOs and models
  // ---------------------------------------------------------------------------

  for (genvar f = 0; f < CASES; f++) begin : g_case
    localparam int unsigned DEPTH = DEPTHS[f];
    localparam int unsigned CNT_W = $clog2(DEPTH + 1);

    logic             push;
    logic [WIDTH-1:0] data_in;
    logic             full;
    logic             pop;
    logic [WIDTH-1:0] data_out;
    logic             empty;
    logic [CNT_W-1:0] count;
    logic [WIDTH-1:0] model    [$];

    dbl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_fifo (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (data_in),
      .o_full (full),
      .i_pop  (pop),
      .o_data (data_out),
      .o_empty(empty),
      .o_count(count)
    );

    // Legal traffic only, the FIFO asserts on the rest
    always @(negedge clk) begin
      push    <= rst_n && !full && ($urandom_range(99) < push_rate);
      pop     <= rst_n && !empty && ($urandom_range(99) < pop_rate);
      data_in <= WIDTH'($urandom);
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
      end else begin
        if (count !== CNT_W'(model.size())) begin
          $display("ERROR %s: depth %0d count %0d, expected %0d (cycle %0d)", NAME, DEPTH, count,
                   model.size(), cycle);
          errors++;
        end
        if (empty !== (model.size() == 0) || full !== (model.size() == DEPTH)) begin
          $display("ERROR %s: depth %0d flags empty %b full %b with %0d entries (cycle %0d)", NAME,
                   DEPTH, empty, full, model.size(), cycle);
          errors++;
        end
        if (model.size() != 0 && data_out !== model[0]) begin
          $display("ERROR %s: depth %0d head %h, expected %h (cycle %0d)", NAME, DEPTH, data_out,
                   model[0], cycle);
          errors++;
        end
        if (full) begin
          full_hits[f]++;
        end
        if (pop) begin
          void'(model.pop_front());
          pops[f]++;
        end
        if (push) begin
          model.push_back(data_in);
          pushes[f]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    cycle     = 0;
    errors    = 0;
    push_rate = 50;
    pop_rate  = 50;
    rst_n     = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset once in mid-traffic
    wait (cycle == RESET_AT);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    wait (cycle == CYCLES);
    for (int f = 0; f < CASES; f++) begin
      $display("%s: depth %0d, %0d pushes, %0d pops, %0d cycles full", NAME, DEPTHS[f], pushes[f],
               pops[f], full_hits[f]);
      if (pushes[f] < 1000 || full_hits[f] < 100) begin
        $display("ERROR %s: depth %0d saw too little traffic", NAME, DEPTHS[f]);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS %s", NAME);
      $finish;
    end else begin
      $display("FAIL %s", NAME);
      $fatal(1, "%s failed with %0d errors", NAME, errors);
    end
  end

endmodule
