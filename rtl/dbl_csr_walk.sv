// =============================================================================
// dbl_csr_walk.sv
// Region walker, clean and invalidate by region
// =============================================================================

module dbl_csr_walk
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // RAM clear ended
    input logic i_clear_done,

    // Regions removed by a register write, and refresh walk
    input logic    i_remove_valid,
    input bitmap_t i_remove_regions,
    input part_t   i_remove_part,
    input logic    i_walk_all,

    // Entries whose install is still in flight
    input logic  [MISS_ENTRIES-1:0] i_fill_valid,
    input fptr_t [MISS_ENTRIES-1:0] i_fill_fptr,

    // Entry lookup in the replacement unit
    output logic  o_walk_rd_valid,
    input  logic  i_walk_rd_ready,
    output fptr_t o_walk_rd_fptr,
    input  logic  i_walk_rsp_valid,
    input  logic  i_walk_rsp_line,
    input  addr_t i_walk_rsp_addr,
    input  dom_t  i_walk_rsp_dom,

    // Internal Clean-Invalidate to admission
    output logic  o_walk_op_valid,
    input  logic  i_walk_op_ready,
    output addr_t o_walk_op_addr,
    output dom_t  o_walk_op_dom,
    input  logic  i_walk_op_done,

    // Admission hold, busy regions and status
    output logic    [PARTITIONS-1:0] o_part_hold,
    output bitmap_t                  o_walk_regions,
    output logic                     o_walk_busy
);

  // ---------------------------------------------------------------------------
  // Widths and types
  // ---------------------------------------------------------------------------

  localparam int unsigned WALK_DEPTH = 4;
  localparam int unsigned DEPTH_W = $clog2(WALK_DEPTH + 1);
  localparam int unsigned REGION_ENTRIES = 1 << OFFSET_W;
  localparam int unsigned SCAN_W = OFFSET_W + 1;
  localparam int unsigned OPS_W = SLOT_W + 1;
  localparam int unsigned OP_W = ADDR_W + DOM_W;

  typedef enum logic [1:0] {
    WALK_IDLE   = 2'd0,
    WALK_DRAIN  = 2'd1,
    WALK_SCAN   = 2'd2,
    WALK_FINISH = 2'd3
  } walk_state_e;

  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [SCAN_W-1:0] scan_t;
  typedef logic [OPS_W-1:0] ops_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic region_t lowest_region(bitmap_t vec);
    lowest_region = '0;
    for (int r = REGIONS - 1; r >= 0; r--) begin
      if (vec[r]) lowest_region = region_t'(r);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  walk_state_e        state_r;
  walk_state_e        state_nxt;
  bitmap_t            wait_r;
  bitmap_t            wait_hold_r;
  part_t              wait_owner_r [REGIONS];
  region_t            region_r;
  logic               region_hold_r;
  part_t              region_owner_r;
  logic               fill_clear_r;
  logic               fill_fresh_r;
  logic               drain_seen_r;
  scan_t              scan_r;
  depth_t             rd_out_r;
  ops_t               ops_out_r;

  // ---------------------------------------------------------------------------
  // Region queue
  // ---------------------------------------------------------------------------

  logic               start;
  region_t            next_region;
  bitmap_t            start_onehot;

  assign next_region  = lowest_region(wait_r);
  assign start        = (state_r == WALK_IDLE) && i_clear_done && (|wait_r);
  assign start_onehot = start ? (bitmap_t'(1) << next_region) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r      <= '0;
      wait_hold_r <= '0;
    end else begin
      wait_r      <= (wait_r & ~start_onehot) | (i_walk_all ? '1 : '0) |
                     (i_remove_valid ? i_remove_regions : '0);
      wait_hold_r <= (wait_hold_r & ~start_onehot) | (i_remove_valid ? i_remove_regions : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < REGIONS; r++) begin
      if (i_remove_valid && i_remove_regions[r]) wait_owner_r[r] <= i_remove_part;
    end
  end

  // ---------------------------------------------------------------------------
  // Installs in flight
  // ---------------------------------------------------------------------------

  // The fill flags of an install decided in a cycle are registered in the
  // next, so the check counts only from the second drain cycle. It is
  // registered as well, and the drain step moves on only when the flag was
  // formed in such a cycle for the current region.
  logic fill_clear;

  always_comb begin
    fill_clear = 1'b1;
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      if (i_fill_valid[t] && (i_fill_fptr[t][FPTR_W-1-:REGION_W] == region_r)) fill_clear = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_clear_r <= 1'b0;
      fill_fresh_r <= 1'b0;
      drain_seen_r <= 1'b0;
    end else begin
      fill_clear_r <= fill_clear;
      fill_fresh_r <= (state_r == WALK_DRAIN) && drain_seen_r;
      drain_seen_r <= state_r == WALK_DRAIN;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry lookups
  // ---------------------------------------------------------------------------

  logic   rd_fire;
  logic   scan_end;
  logic   op_push;
  logic   op_pop;
  logic   op_full;
  logic   op_empty;
  depth_t op_count;

  // Lookups in flight and lines waiting for admission share WALK_DEPTH places,
  // so a response always finds room in the FIFO.
  assign scan_end = scan_r == scan_t'(REGION_ENTRIES);
  assign o_walk_rd_valid = (state_r == WALK_SCAN) && !scan_end &&
                           ((rd_out_r + op_count) < depth_t'(WALK_DEPTH));
  assign o_walk_rd_fptr = (fptr_t'(region_r) << OFFSET_W) | fptr_t'(scan_r);
  assign rd_fire = o_walk_rd_valid && i_walk_rd_ready;

  assign op_push = i_walk_rsp_valid && i_walk_rsp_line;
  assign op_pop = o_walk_op_valid && i_walk_op_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r    <= '0;
      rd_out_r  <= '0;
      ops_out_r <= '0;
    end else begin
      if (start) scan_r <= '0;
      else if (rd_fire) scan_r <= scan_r + scan_t'(1);
      rd_out_r  <= rd_out_r + depth_t'(rd_fire) - depth_t'(i_walk_rsp_valid);
      ops_out_r <= ops_out_r + ops_t'(op_pop) - ops_t'(i_walk_op_done);
    end
  end

  logic [OP_W-1:0] op_head;

  dbl_fifo #(
      .WIDTH(OP_W),
      .DEPTH(WALK_DEPTH)
  ) u_ops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (op_push),
      .i_data ({i_walk_rsp_addr, i_walk_rsp_dom}),
      .o_full (op_full),
      .i_pop  (op_pop),
      .o_data (op_head),
      .o_empty(op_empty),
      .o_count(op_count)
  );

  assign o_walk_op_valid = !op_empty;
  assign o_walk_op_addr  = op_head[OP_W-1:DOM_W];
  assign o_walk_op_dom   = op_head[DOM_W-1:0];

  // ---------------------------------------------------------------------------
  // Walk sequence
  // ---------------------------------------------------------------------------

  logic finish_ok;

  assign finish_ok = (rd_out_r == '0) && op_empty && (ops_out_r == '0) && !i_walk_rsp_valid;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      WALK_IDLE:   if (start) state_nxt = WALK_DRAIN;
      WALK_DRAIN:  if (fill_fresh_r && fill_clear_r) state_nxt = WALK_SCAN;
      WALK_SCAN:   if (scan_end) state_nxt = WALK_FINISH;
      WALK_FINISH: if (finish_ok) state_nxt = WALK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= WALK_IDLE;
      region_r       <= '0;
      region_hold_r  <= 1'b0;
      region_owner_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (start) begin
        region_r       <= next_region;
        region_hold_r  <= wait_hold_r[next_region];
        region_owner_r <= wait_owner_r[next_region];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  logic walk_active;

  assign walk_active = state_r != WALK_IDLE;

  // The hold is registered from the next state, because the ingress grant
  // follows it in the same cycle
  logic                  hold_nxt;
  part_t                 owner_nxt;
  logic [PARTITIONS-1:0] part_hold_nxt;
  logic [PARTITIONS-1:0] part_hold_r;

  assign hold_nxt  = start ? wait_hold_r[next_region] : region_hold_r;
  assign owner_nxt = start ? wait_owner_r[next_region] : region_owner_r;

  always_comb begin
    part_hold_nxt = '0;
    if ((state_nxt == WALK_DRAIN) && hold_nxt) part_hold_nxt[owner_nxt] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) part_hold_r <= '0;
    else part_hold_r <= part_hold_nxt;
  end

  assign o_part_hold = part_hold_r;

  assign o_walk_regions = wait_r | (walk_active ? (bitmap_t'(1) << region_r) : '0);
  assign o_walk_busy    = (|wait_r) || walk_active;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_op_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(op_push && op_full && !op_pop));

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_rsp_valid |-> rd_out_r != '0);

  a_lookup_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rd_out_r + op_count) <= depth_t'(WALK_DEPTH));

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_op_done |-> ops_out_r != '0);

  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_rd_valid && !i_walk_rd_ready |=> o_walk_rd_valid && $stable(
      o_walk_rd_fptr
  ));

  a_op_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_op_valid && !i_walk_op_ready |=> o_walk_op_valid && $stable(
      {o_walk_op_addr, o_walk_op_dom}
  ));

  a_part_hold_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_part_hold == (((state_r == WALK_DRAIN) && region_hold_r) ?
                    (PARTITIONS'(1) << region_owner_r) : '0));

  a_clear_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_active |-> i_clear_done);
`endif

endmodule
