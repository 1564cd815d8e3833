// =============================================================================
// dbl_mshr_cmd.sv
// Data store commands, releases and buffer requests of miss entries
// =============================================================================

module dbl_mshr_cmd
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Miss entries with a data store command
    input  logic  [MISS_ENTRIES-1:0] i_cmd_req,
    input  dcmd_t [MISS_ENTRIES-1:0] i_cmd_word,
    output logic                 o_cmd_load,
    output ent_t                 o_cmd_pick,
    output logic                 o_cmd_take,
    output ent_t                 o_cmd_ent,
    output logic                 o_cmd_to_wb,

    // Data store commands
    output logic  o_dcmd_valid,
    input  logic  i_dcmd_ready,
    output dcmd_t o_dcmd,

    // Miss entries releasing their entry
    input  logic  [MISS_ENTRIES-1:0] i_rel_req,
    input  fptr_t [MISS_ENTRIES-1:0] i_fptr,
    output logic                 o_rel_load,
    output ent_t                 o_rel_pick,
    output ent_t                 o_rel_ent,

    // Entry release
    output logic  o_rel_valid,
    input  logic  i_rel_ready,
    output fptr_t o_rel_fptr,
    input  logic  i_rel_done,

    // Miss entries asking for a write-back buffer entry
    input  logic  [MISS_ENTRIES-1:0] i_wbb_req,
    input  addr_t [MISS_ENTRIES-1:0] i_addr,
    output ent_t                 o_wbb_pick,

    // Own write-back buffer entry for uncached writes
    output logic  o_wbb_req_valid,
    output ent_t  o_wbb_req_ent,
    output addr_t o_wbb_req_addr
);

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  ent_t  cmd_pick;
  ent_t  rel_pick;
  ent_t  wbb_pick;
  ent_t  cmd_last_r;
  logic  cmd_load;
  logic  rel_load;
  logic  cmd_valid_r;
  ent_t  cmd_ent_r;
  dcmd_t cmd_r;
  logic  rel_valid_r;
  logic  rel_busy_r;
  ent_t  rel_ent_r;
  fptr_t rel_fptr_r;
  logic  cmd_take;
  dcmd_t cmd_word;
  fptr_t rel_fptr;
  addr_t wbb_addr;

  logic [MISS_ENTRIES-1:0] wbb_pick_vec;

  always_comb begin
    cmd_pick = rr_ent(i_cmd_req, cmd_last_r);
    rel_pick = first_ent(i_rel_req);

    // The write-back request feeds the buffer's address compares in the same
    // cycle, so it is picked one-hot with a log-depth lowest-bit search
    wbb_pick_vec = first_ent_vec(i_wbb_req);

    // Picked fields selected one-hot, because MISS_ENTRIES is not a power of
    // two and an indexed read could pass the end of the arrays
    cmd_word = '0;
    rel_fptr = '0;
    wbb_addr = '0;
    wbb_pick = '0;
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      if (cmd_pick == ent_t'(e)) begin
        cmd_word |= i_cmd_word[e];
      end
      if (rel_pick == ent_t'(e)) begin
        rel_fptr |= i_fptr[e];
      end
      if (wbb_pick_vec[e]) begin
        wbb_addr |= i_addr[e];
        wbb_pick |= ent_t'(e);
      end
    end

    cmd_take = cmd_valid_r && i_dcmd_ready;
    cmd_load = (|i_cmd_req) && (!cmd_valid_r || i_dcmd_ready);
    rel_load = (|i_rel_req) && !rel_busy_r;
  end

  assign o_wbb_req_valid = |i_wbb_req;
  assign o_wbb_req_ent   = wbb_pick;
  assign o_wbb_req_addr  = wbb_addr;

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
      cmd_last_r  <= '0;
      rel_valid_r <= 1'b0;
      rel_busy_r  <= 1'b0;
    end else begin
      if (cmd_load) begin
        cmd_valid_r <= 1'b1;
        cmd_last_r  <= cmd_pick;
      end else if (i_dcmd_ready) begin
        cmd_valid_r <= 1'b0;
      end

      if (rel_load) begin
        rel_valid_r <= 1'b1;
        rel_busy_r  <= 1'b1;
      end else begin
        if (i_rel_ready) begin
          rel_valid_r <= 1'b0;
        end
        if (i_rel_done) begin
          rel_busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_load) begin
      cmd_ent_r <= cmd_pick;
      cmd_r     <= cmd_word;
    end
    if (rel_load) begin
      rel_ent_r  <= rel_pick;
      rel_fptr_r <= rel_fptr;
    end
  end

  assign o_cmd_load   = cmd_load;
  assign o_cmd_pick   = cmd_pick;
  assign o_cmd_take   = cmd_take;
  assign o_cmd_ent    = cmd_ent_r;
  assign o_cmd_to_wb  = (cmd_r.kind == DC_POOL_TO_WB);
  assign o_rel_load   = rel_load;
  assign o_rel_pick   = rel_pick;
  assign o_rel_ent    = rel_ent_r;
  assign o_wbb_pick   = wbb_pick;

  assign o_dcmd_valid = cmd_valid_r;
  assign o_dcmd       = cmd_r;
  assign o_rel_valid  = rel_valid_r;
  assign o_rel_fptr   = rel_fptr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rel_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rel_done |-> rel_busy_r && !rel_valid_r)
  else $error("dbl_mshr_cmd: release done without a release");

  a_dcmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dcmd_valid && !i_dcmd_ready |=> o_dcmd_valid && $stable(
      o_dcmd
  ))
  else $error("dbl_mshr_cmd: command changed while stalled");

  a_rel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel_fptr
  ))
  else $error("dbl_mshr_cmd: release changed while stalled");
`endif

endmodule
