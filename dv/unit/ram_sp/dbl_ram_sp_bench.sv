// =============================================================================
// dbl_ram_sp_bench.sv
// Random traffic and reference for one single-port RAM
// =============================================================================

`timescale 1ns / 1ps

module dbl_ram_sp_bench #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  parameter int unsigned MIXED = 4000,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic        i_clk,
  output logic        o_done,
  output int unsigned o_errors,
  output int unsigned o_checks
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0]  wdata;
  logic [WIDTH-1:0]  rdata;

  logic [WIDTH-1:0]  ref_mem  [DEPTH];
  bit                written  [DEPTH];
  logic [WIDTH-1:0]  expected;
  bit                expected_known;
  int unsigned       recent   [$];

  dbl_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_en   (en),
    .i_we   (we),
    .i_addr (addr),
    .i_wdata(wdata),
    .o_rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Uniform, the two ends, or an address written lately
  function automatic int unsigned pick_addr();
    int unsigned choice = $urandom_range(99);
    if (choice < 10) return ($urandom_range(1) == 0) ? 0 : DEPTH - 1;
    if (choice < 50 && recent.size() > 0) return recent[$urandom_range(recent.size() - 1)];
    return $urandom_range(DEPTH - 1);
  endfunction

  task automatic drive(input bit enable, input bit write, input int unsigned address);
    @(negedge i_clk);
    en    = enable;
    we    = write;
    addr  = ADDR_W'(address);
    wdata = random_word();
    if (enable && write) begin
      recent.push_back(address);
      if (recent.size() > 16) void'(recent.pop_front());
    end
  endtask

  initial begin
    o_done = 1'b0;
    en     = 1'b0;
    we     = 1'b0;
    addr   = '0;
    wdata  = '0;
    repeat (4) @(negedge i_clk);

    // Every word written, then mixed traffic, then every word read
    for (int unsigned word = 0; word < DEPTH; word++) drive(1'b1, 1'b1, word);
    for (int unsigned op = 0; op < MIXED; op++) begin
      drive($urandom_range(9) < 7, $urandom_range(1) == 1, pick_addr());
    end
    for (int unsigned word = 0; word < DEPTH; word++) drive(1'b1, 1'b0, word);
    for (int unsigned idle = 0; idle < 4; idle++) drive(1'b0, 1'b0, 0);
    o_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  // A read returns the word from the next edge on and holds it until the next
  // read, whatever writes come between.
  always @(posedge i_clk) begin
    if (en && !we) begin
      expected       <= ref_mem[addr];
      expected_known <= written[addr];
    end
    if (en && we) begin
      ref_mem[addr] = wdata;
      written[addr] = 1'b1;
    end
  end

  initial begin
    o_errors       = 0;
    o_checks       = 0;
    expected_known = 1'b0;
    forever begin
      @(negedge i_clk);
      if (expected_known && !o_done) begin
        o_checks++;
        if (rdata !== expected) begin
          o_errors++;
          if (o_errors <= 5) begin
            $display("ERROR size %0dx%0d at %0t: read %h, expected %h", DEPTH, WIDTH, $time,
                     rdata, expected);
          end
        end
      end
    end
  end

endmodule
