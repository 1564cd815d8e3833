// =============================================================================
// dbl_ram_bench.sv
// Random traffic and reference for one RAM wrapper
// =============================================================================

`timescale 1ns / 1ps

module dbl_ram_bench #(
  parameter bit          TWO_PORT = 1'b1,
  parameter int unsigned DEPTH    = 64,
  parameter int unsigned WIDTH    = 64,
  parameter int unsigned MIXED    = 4000,
  localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic        i_clk,
  output logic        o_done,
  output int unsigned o_errors,
  output int unsigned o_checks
);

  logic              rst_n;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0]  wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0]  rd_data;

  logic [WIDTH-1:0]  ref_mem  [DEPTH];
  bit                written  [DEPTH];
  logic [WIDTH-1:0]  expected;
  bit                expected_known;
  int unsigned       recent   [$];
  int unsigned       collisions;

  // ---------------------------------------------------------------------------
  // Wrapper
  // ---------------------------------------------------------------------------

  // The single-port wrapper sees one access a cycle, so the stimulus never
  // reads and writes it together.
  if (TWO_PORT) begin : g_2p
    dbl_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
    );
  end else begin : g_sp
    dbl_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_en   (wr_en || rd_en),
      .i_we   (wr_en),
      .i_addr (wr_en ? wr_addr : rd_addr),
      .i_wdata(wr_data),
      .o_rdata(rd_data)
    );
  end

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

  task automatic drive(input bit write, input int unsigned write_address, input bit read,
                       input int unsigned read_address);
    @(negedge i_clk);
    wr_en   = write;
    wr_addr = ADDR_W'(write_address);
    wr_data = random_word();
    rd_en   = read;
    rd_addr = ADDR_W'(read_address);
    if (write) begin
      recent.push_back(write_address);
      if (recent.size() > 16) void'(recent.pop_front());
    end
  endtask

  // Arrays that synthesis maps to macros must not read and write one
  // address in a cycle, so only flop arrays see that case.
  localparam bit COLLIDE = (DEPTH * WIDTH <= 4096);

  initial begin
    int unsigned write_address;
    int unsigned read_address;
    bit          enable;
    bit          write;
    bit          read;

    o_done  = 1'b0;
    rst_n   = 1'b0;
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    rd_en   = 1'b0;
    rd_addr = '0;
    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;
    repeat (2) @(negedge i_clk);

    // Every word written, then mixed traffic, then every word read
    for (int unsigned word = 0; word < DEPTH; word++) drive(1'b1, word, 1'b0, 0);
    for (int unsigned op = 0; op < MIXED; op++) begin
      if (TWO_PORT) begin
        write_address = pick_addr();
        read_address  = pick_addr();
        write         = $urandom_range(9) < 6;
        read          = $urandom_range(9) < 6;
        if (!COLLIDE && write && read && read_address == write_address) begin
          read_address = (read_address + 1) % DEPTH;
        end
      end else begin
        enable        = $urandom_range(9) < 7;
        write         = $urandom_range(1) == 1;
        write_address = pick_addr();
        read_address  = write_address;
        read          = enable && !write;
        write         = enable && write;
      end
      drive(write, write_address, read, read_address);
    end
    for (int unsigned word = 0; word < DEPTH; word++) drive(1'b0, 0, 1'b1, word);
    for (int unsigned idle = 0; idle < 4; idle++) drive(1'b0, 0, 1'b0, 0);
    o_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  // A read returns the word from the next edge on and holds it until the next
  // read. A read of the address written at the same edge returns the old word.
  always @(posedge i_clk) begin
    if (rd_en) begin
      expected       <= ref_mem[rd_addr];
      expected_known <= written[rd_addr];
      if (wr_en && wr_addr == rd_addr) collisions++;
    end
    if (wr_en) begin
      ref_mem[wr_addr] = wr_data;
      written[wr_addr] = 1'b1;
    end
  end

  initial begin
    o_errors       = 0;
    o_checks       = 0;
    collisions     = 0;
    expected_known = 1'b0;
    forever begin
      @(negedge i_clk);
      if (expected_known && !o_done) begin
        o_checks++;
        if (rd_data !== expected) begin
          o_errors++;
          if (o_errors <= 5) begin
            $display("ERROR size %0dx%0d at %0t: read %h, expected %h", DEPTH, WIDTH, $time,
                     rd_data, expected);
          end
        end
      end
    end
  end

endmodule
