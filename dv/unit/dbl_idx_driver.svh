// =============================================================================
// dbl_idx_driver.svh
// Vectors, key loading and lookup stream of dbl_idx
// =============================================================================

// Included in the module scope of a unit testbench, after NAME, TIMEOUT, clk,
// rst_n, cycle, LATENCY, REQ_W and the dbl_idx lookup and key signals (idx_*,
// key_*).

// -----------------------------------------------------------------------------
// Errors and verdict
// -----------------------------------------------------------------------------

int errors;

task automatic fail(input string message);
  $display("ERROR %s: %s (cycle %0d)", NAME, message, cycle);
  errors++;
endtask

task automatic finish_test(input bit passed);
  if (passed) begin
    $display("PASS %s", NAME);
    $finish;
  end else begin
    $display("FAIL %s", NAME);
    $fatal(1, "%s failed", NAME);
  end
endtask

initial begin
  #(10 * TIMEOUT);
  $display("FAIL %s", NAME);
  $fatal(1, "%s timed out", NAME);
end

// -----------------------------------------------------------------------------
// Vectors
// -----------------------------------------------------------------------------

localparam string VECTOR_PATH = "dv/tests/cases/perm_vectors.txt";
localparam int unsigned DRAIN_LIMIT = 2000;

key_t  perm_keys       [$];
dom_t  perm_tweaks     [$];
addr_t perm_inputs     [$];
addr_t perm_outputs    [$];
key_t  index_keys      [3];
bit    index_keys_seen;
dom_t  index_doms      [$];
addr_t index_addrs     [$];
addr_t index_out0      [$];
addr_t index_out1      [$];

task automatic load_vectors(input int unsigned min_perm, input int unsigned min_index);
  string        path;
  string        header;
  int           fd;
  int           fields;
  logic  [63:0] kind;
  logic  [63:0] a;
  logic  [63:0] b;
  logic  [63:0] c;
  logic  [63:0] d;

  if (!$value$plusargs("vectors=%s", path)) begin
    path = VECTOR_PATH;
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end

  // Title line
  void'($fgets(header, fd));
  if (header.len() == 0 || header[0] != "#") begin
    fail("vector file has no title line");
  end

  forever begin
    fields = $fscanf(fd, "%h %h %h %h %h\n", kind, a, b, c, d);
    if (fields != 5) begin
      break;
    end
    case (kind)
      0: begin
        perm_keys.push_back(a);
        perm_tweaks.push_back(b[DOM_W-1:0]);
        perm_inputs.push_back(c[ADDR_W-1:0]);
        perm_outputs.push_back(d[ADDR_W-1:0]);
      end
      1: begin
        index_keys[0]   = a;
        index_keys[1]   = b;
        index_keys[2]   = c;
        index_keys_seen = 1'b1;
      end
      2: begin
        index_doms.push_back(a[DOM_W-1:0]);
        index_addrs.push_back(b[ADDR_W-1:0]);
        index_out0.push_back(c[ADDR_W-1:0]);
        index_out1.push_back(d[ADDR_W-1:0]);
      end
      default: fail($sformatf("unknown record kind %0h", kind));
    endcase
  end
  if (!$feof(fd)) begin
    fail("malformed vector line");
  end
  $fclose(fd);

  if (perm_keys.size() < min_perm || index_doms.size() < min_index || !index_keys_seen) begin
    fail($sformatf(
         "too few vectors: %0d permutation, %0d index", perm_keys.size(), index_doms.size()));
  end
endtask

function automatic set_t expected_set(input int unsigned vector, input logic skew);
  return skew ? index_out1[vector][SET_W-1:0] : index_out0[vector][SET_W-1:0];
endfunction

function automatic spread_t expected_spread(input int unsigned vector, input logic skew);
  return skew ? index_out1[vector][SET_W+:SPREAD_W] : index_out0[vector][SET_W+:SPREAD_W];
endfunction

// -----------------------------------------------------------------------------
// Keys
// -----------------------------------------------------------------------------

task automatic write_key_word(input int unsigned word, input logic [31:0] data);
  @(negedge clk);
  key_wr   = 1'b1;
  key_word = 3'(word);
  key_data = data;
  @(negedge clk);
  key_wr = 1'b0;
endtask

task automatic write_key_set(input key_t keys[3]);
  for (int unsigned w = 0; w < 6; w++) begin
    write_key_word(w, keys[w/2][32*(w%2)+:32]);
  end
endtask

task automatic commit_keys();
  @(negedge clk);
  key_commit = 1'b1;
  @(negedge clk);
  key_commit = 1'b0;
endtask

// -----------------------------------------------------------------------------
// Lookup stream
// -----------------------------------------------------------------------------

req_t sent_req      [$];
int   sent_vector   [$];
int   sent_cycle    [$];
bit   stall_enable;
bit   hold_output;
bit   check_latency;
int   index_checks;

function automatic req_t random_req();
  return req_t'(REQ_W'({$urandom, $urandom, $urandom, $urandom}));
endfunction

function automatic req_t make_req(input int unsigned vector);
  req_t req;
  req      = random_req();
  req.addr = index_addrs[vector];
  req.dom  = index_doms[vector];
  return req;
endfunction

// Every vector once, with random input gaps when asked
task automatic drive_index(input bit gaps);
  int unsigned vector;
  req_t        req;

  vector = 0;
  req    = make_req(0);
  while (vector < index_doms.size()) begin
    @(negedge clk);
    idx_in_valid = !gaps || ($urandom_range(99) < 70);
    idx_in_req   = idx_in_valid ? req : random_req();
    @(posedge clk);
    if (idx_in_valid && idx_in_ready) begin
      sent_req.push_back(req);
      sent_vector.push_back(vector);
      sent_cycle.push_back(cycle);
      vector++;
      if (vector < index_doms.size()) begin
        req = make_req(vector);
      end
    end
  end
  @(negedge clk);
  idx_in_valid = 1'b0;
endtask

always @(negedge clk) begin
  idx_out_ready <= !hold_output && (!stall_enable || ($urandom_range(99) < 50));
end

always @(posedge clk) begin
  if (rst_n && idx_out_valid && idx_out_ready) begin
    if (sent_req.size() == 0) begin
      fail("index output without input");
    end else begin
      int   vector;
      int   start;
      req_t req;
      req    = sent_req.pop_front();
      vector = sent_vector.pop_front();
      start  = sent_cycle.pop_front();
      if (idx_out_req !== req) begin
        fail($sformatf("request record %h, expected %h", idx_out_req, req));
      end
      if (idx_out_set[0] !== expected_set(
              vector, 1'b0
          ) || idx_out_set[1] !== expected_set(
              vector, 1'b1
          )) begin
        fail($sformatf(
             "sets %h %h for vector %0d, expected %h %h",
             idx_out_set[0],
             idx_out_set[1],
             vector,
             expected_set(
                 vector, 1'b0
             ),
             expected_set(
                 vector, 1'b1
             )
             ));
      end
      if (idx_out_spread[0] !== expected_spread(vector, 1'b0) ||
          idx_out_spread[1] !== expected_spread(vector, 1'b1)) begin
        fail($sformatf("start bits %h %h for vector %0d, expected %h %h", idx_out_spread[0],
                       idx_out_spread[1], vector, expected_spread(vector, 1'b0),
                       expected_spread(vector, 1'b1)));
      end
      if (check_latency && (cycle - start != LATENCY)) begin
        fail($sformatf("lookup latency %0d cycles", cycle - start));
      end
      index_checks++;
    end
  end
end

task automatic drain_index();
  int unsigned waited;
  waited = 0;
  while (sent_req.size() != 0 && waited < DRAIN_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (sent_req.size() != 0) begin
    fail("lookups did not drain");
  end
endtask

// Back to back with the latency checked, then with random input gaps and
// output stalls
task automatic run_lookups();
  drive_index(1'b0);
  drain_index();

  check_latency = 1'b0;
  stall_enable  = 1'b1;
  repeat (3) begin
    drive_index(1'b1);
  end
  drain_index();
endtask
