// =============================================================================
// dbl_ingress_pool.sv
// Request port, slot pool and pool data RAM
// =============================================================================

module dbl_ingress_pool
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Upstream request channel
    input  logic  i_req_valid,
    output logic  o_req_ready,
    input  op_e   i_req_op,
    input  addr_t i_req_addr,
    input  dom_t  i_req_domain,
    input  id_t   i_req_id,
    input  beat_t i_req_data,
    input  be_t   i_req_be,
    input  logic  i_req_last,

    // Slice ready to accept
    input logic i_enable,

    // Internal Clean-Invalidate from the region walker
    input  logic  i_walk_op_valid,
    output logic  o_walk_op_ready,
    input  addr_t i_walk_op_addr,
    input  dom_t  i_walk_op_dom,
    output logic  o_walk_op_done,

    // Internal operations waiting for admission
    output logic                  o_int_valid,
    output slot_t                 o_int_slot,
    output part_t                 o_int_part,
    output logic [PARTITIONS-1:0] o_int_onehot,
    input  logic                  i_int_take,
    output logic [POOL_SLOTS-1:0] o_slot_internal,

    // Domain table
    input part_t [DOMAINS-1:0] i_dom_part,

    // Accepted beat
    output logic                   o_first,
    output logic                   o_last,
    output slot_t                  o_alloc_slot,
    output slot_t                  o_beat_slot,
    output part_t                  o_req_part,
    output logic                   o_req_read,
    output logic  [POOL_SLOTS-1:0] o_addr_match,

    // Partition of a replayed slot
    input  slot_t i_replay_slot,
    output part_t o_replay_part,

    // Slot table read
    output logic [POOL_SLOTS-1:0] o_slot_read,
    input  logic [POOL_SLOTS-1:0] i_read_onehot,
    output req_t                  o_read_req,

    // Slot release
    input logic  i_rsp_done_valid,
    input slot_t i_rsp_done_slot,

    // Pool data read port
    input  logic                   i_pool_rd_en,
    input  slot_t                  i_pool_rd_slot,
    output beat_t [LINE_BEATS-1:0] o_pool_rd_data,
    output be_t   [LINE_BEATS-1:0] o_pool_rd_be,

    // Free slots and malformed request seen
    output logic [POOL_SLOTS-1:0] o_free,
    output logic                  o_malformed
);

  // ---------------------------------------------------------------------------
  // Widths and types
  // ---------------------------------------------------------------------------

  localparam int unsigned POOL_W = BEAT_W + BE_W;
  localparam int unsigned OP_W = $bits(op_e);
  localparam int unsigned COUNT_W = SLOT_W + 1;

  // Slots the request port leaves to the walker
  localparam int unsigned WALK_SLOTS = (POOL_SLOTS >= 32) ? 4 : 1;
  localparam int unsigned WALK_W = $clog2(WALK_SLOTS + 1);
  localparam int unsigned INT_W = SLOT_W + PART_W;

  typedef logic [POOL_SLOTS-1:0] slot_vec_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WALK_W-1:0] walk_cnt_t;
  typedef logic [1:0] beat_cnt_t;
  typedef logic [OP_W-1:0] op_bits_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic slot_t lowest_slot(slot_vec_t vec);
    lowest_slot = '0;
    for (int s = POOL_SLOTS - 1; s >= 0; s--) begin
      if (vec[s]) lowest_slot = slot_t'(s);
    end
  endfunction

  function automatic slot_t highest_slot(slot_vec_t vec);
    highest_slot = '0;
    for (int s = 0; s < POOL_SLOTS; s++) begin
      if (vec[s]) highest_slot = slot_t'(s);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  // Port and burst
  logic      req_ready_r;
  logic      req_ready_nxt;
  logic      in_burst_r;
  logic      in_burst_nxt;
  slot_t     burst_slot_r;
  part_t     burst_part_r;
  op_e       burst_op_r;
  beat_cnt_t beat_count_r;
  logic      burst_be_all_r;
  logic      malformed_r;

  // Free list
  slot_vec_t free_r;
  slot_vec_t free_nxt;
  slot_t     alloc_slot_r;
  logic      alloc_avail_r;
  count_t    free_count_r;

  // Walker slots
  slot_t     walk_slot_r;
  logic      walk_ready_r;
  walk_cnt_t walk_held_r;
  slot_vec_t internal_r;
  logic      walk_done_r;

  // Slot table
  op_e       slot_op_r       [POOL_SLOTS];
  addr_t     slot_addr_r     [POOL_SLOTS];
  dom_t      slot_dom_r      [POOL_SLOTS];
  id_t       slot_id_r       [POOL_SLOTS];
  part_t     slot_part_r     [POOL_SLOTS];
  logic      slot_full_r     [POOL_SLOTS];
  logic      slot_malformed_r[POOL_SLOTS];

  // ---------------------------------------------------------------------------
  // Beat acceptance
  // ---------------------------------------------------------------------------

  logic      accept;
  logic      first;
  logic      last;
  slot_t     beat_slot;
  beat_cnt_t beat_index;
  beat_cnt_t beat_total;
  part_t     port_part;
  op_e       req_op;
  part_t     req_part;
  logic      one_beat_op;
  logic      req_malformed;
  logic      req_full;

  assign accept        = i_req_valid && req_ready_r;
  assign first         = accept && !in_burst_r;
  assign last          = accept && i_req_last;
  assign beat_slot     = in_burst_r ? burst_slot_r : alloc_slot_r;
  assign beat_index    = in_burst_r ? beat_count_r : 2'd0;
  assign beat_total    = (beat_index == 2'd2) ? 2'd3 : beat_index + 2'd1;
  assign port_part     = i_dom_part[i_req_domain];
  assign req_op        = in_burst_r ? burst_op_r : i_req_op;
  assign req_part      = in_burst_r ? burst_part_r : port_part;

  assign one_beat_op   = (req_op == OP_READ) || (req_op == OP_CLEAN_INV);
  assign req_malformed = one_beat_op ? (beat_total != 2'd1) : (beat_total != 2'd2);
  assign req_full      = !one_beat_op && !req_malformed && burst_be_all_r && (&i_req_be);

  assign in_burst_nxt  = accept ? !i_req_last : in_burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_burst_r   <= 1'b0;
      beat_count_r <= '0;
      malformed_r  <= 1'b0;
    end else begin
      in_burst_r  <= in_burst_nxt;
      malformed_r <= last && req_malformed;
      if (accept) beat_count_r <= (beat_index == 2'd2) ? 2'd2 : beat_index + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first) begin
      burst_slot_r   <= alloc_slot_r;
      burst_part_r   <= port_part;
      burst_op_r     <= i_req_op;
      burst_be_all_r <= &i_req_be;
    end
  end

  // ---------------------------------------------------------------------------
  // Pool data
  // ---------------------------------------------------------------------------

  logic [POOL_W-1:0] pool_rd_data[LINE_BEATS];

  for (genvar b = 0; b < LINE_BEATS; b++) begin : g_pool
    dbl_ram_2p #(
        .DEPTH(POOL_SLOTS),
        .WIDTH(POOL_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (accept && (beat_index == beat_cnt_t'(b))),
        .i_wr_addr(beat_slot),
        .i_wr_data({i_req_be, i_req_data}),
        .i_rd_en  (i_pool_rd_en),
        .i_rd_addr(i_pool_rd_slot),
        .o_rd_data(pool_rd_data[b])
    );

    assign o_pool_rd_data[b] = pool_rd_data[b][BEAT_W-1:0];
    assign o_pool_rd_be[b]   = pool_rd_data[b][POOL_W-1:BEAT_W];
  end

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------

  slot_vec_t alloc_onehot;
  slot_vec_t release_onehot;
  slot_vec_t avail;
  logic      walk_take;
  logic      internal_free;
  count_t    avail_count;
  walk_cnt_t walk_held_nxt;
  count_t    walk_reserve;

  assign walk_take     = i_walk_op_valid && walk_ready_r;
  assign internal_free = i_rsp_done_valid && internal_r[i_rsp_done_slot];

  always_comb begin
    alloc_onehot   = '0;
    release_onehot = '0;
    if (first) alloc_onehot[alloc_slot_r] = 1'b1;
    if (walk_take) alloc_onehot[walk_slot_r] = 1'b1;
    if (i_rsp_done_valid) release_onehot[i_rsp_done_slot] = 1'b1;
  end

  // A slot freed in this cycle is offered from the next one, which keeps the
  // response path out of the ready register.
  assign avail         = free_r & ~alloc_onehot;
  assign free_nxt      = avail | release_onehot;
  assign avail_count   = free_count_r - count_t'(first) - count_t'(walk_take);

  // The port leaves WALK_SLOTS slots to the walker, because requests that
  // wait in their queues during a refresh would otherwise fill the pool and
  // stop the walk. The port takes the lowest free slot and the walker the
  // highest, and they differ whenever both are ready.
  assign walk_held_nxt = walk_held_r + walk_cnt_t'(walk_take) - walk_cnt_t'(internal_free);
  assign walk_reserve  = count_t'(WALK_SLOTS) - count_t'(walk_held_nxt);
  assign req_ready_nxt = i_enable && (in_burst_nxt || (avail_count > walk_reserve));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r        <= '1;
      free_count_r  <= count_t'(POOL_SLOTS);
      req_ready_r   <= 1'b0;
      alloc_slot_r  <= '0;
      alloc_avail_r <= 1'b0;
      walk_slot_r   <= '0;
      walk_ready_r  <= 1'b0;
      walk_held_r   <= '0;
      internal_r    <= '0;
      walk_done_r   <= 1'b0;
    end else begin
      free_r        <= free_nxt;
      free_count_r  <= avail_count + count_t'(i_rsp_done_valid);
      req_ready_r   <= req_ready_nxt;
      alloc_slot_r  <= lowest_slot(avail);
      alloc_avail_r <= |avail;
      walk_slot_r   <= highest_slot(avail);
      walk_ready_r  <= (avail_count != '0) && (walk_held_nxt < walk_cnt_t'(WALK_SLOTS));
      walk_held_r   <= walk_held_nxt;
      internal_r    <= (internal_r & ~release_onehot) | (walk_take ? slot_vec_t'(1) << walk_slot_r : '0);
      walk_done_r   <= internal_free;
    end
  end

  // ---------------------------------------------------------------------------
  // Internal operations waiting for admission
  // ---------------------------------------------------------------------------

  logic              int_full;
  logic              int_empty;
  logic              int_load;
  logic [INT_W-1:0]  int_head;
  logic [WALK_W-1:0] int_count;
  part_t             walk_part;

  assign walk_part = i_dom_part[i_walk_op_dom];

  dbl_fifo #(
      .WIDTH(INT_W),
      .DEPTH(WALK_SLOTS)
  ) u_internal (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (walk_take),
      .i_data ({walk_slot_r, walk_part}),
      .o_full (int_full),
      .i_pop  (int_load),
      .o_data (int_head),
      .o_empty(int_empty),
      .o_count(int_count)
  );

  // The operation offered to arbitration sits in a register behind the queue,
  // because the queue's read select is too slow for the grant path.
  logic                  head_valid_r;
  slot_t                 head_slot_r;
  part_t                 head_part_r;
  logic [PARTITIONS-1:0] head_onehot_r;

  assign int_load = !int_empty && (!head_valid_r || i_int_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (int_load) begin
      head_valid_r <= 1'b1;
    end else if (i_int_take) begin
      head_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (int_load) begin
      head_slot_r   <= int_head[INT_W-1:PART_W];
      head_part_r   <= int_head[PART_W-1:0];
      head_onehot_r <= PARTITIONS'(1) << int_head[PART_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (first) begin
      slot_op_r[alloc_slot_r]   <= i_req_op;
      slot_addr_r[alloc_slot_r] <= i_req_addr;
      slot_dom_r[alloc_slot_r]  <= i_req_domain;
      slot_id_r[alloc_slot_r]   <= i_req_id;
      slot_part_r[alloc_slot_r] <= port_part;
    end
    if (walk_take) begin
      slot_op_r[walk_slot_r]        <= OP_CLEAN_INV;
      slot_addr_r[walk_slot_r]      <= i_walk_op_addr;
      slot_dom_r[walk_slot_r]       <= i_walk_op_dom;
      slot_id_r[walk_slot_r]        <= '0;
      slot_part_r[walk_slot_r]      <= walk_part;
      slot_full_r[walk_slot_r]      <= 1'b0;
      slot_malformed_r[walk_slot_r] <= 1'b0;
    end
    if (last) begin
      slot_full_r[beat_slot]      <= req_full;
      slot_malformed_r[beat_slot] <= req_malformed;
    end
  end

  // Address compare per slot
  always_comb begin
    for (int s = 0; s < POOL_SLOTS; s++) begin
      o_addr_match[s] = slot_addr_r[s] == i_req_addr;
      o_slot_read[s]  = slot_op_r[s] == OP_READ;
    end
  end

  // Slot table read as an AND-OR over the one-hot slot
  op_bits_t read_op;

  always_comb begin
    o_read_req = '0;
    read_op    = '0;
    for (int s = 0; s < POOL_SLOTS; s++) begin
      read_op |= slot_op_r[s] & {OP_W{i_read_onehot[s]}};
      o_read_req.addr |= slot_addr_r[s] & {ADDR_W{i_read_onehot[s]}};
      o_read_req.dom |= slot_dom_r[s] & {DOM_W{i_read_onehot[s]}};
      o_read_req.id |= slot_id_r[s] & {ID_W{i_read_onehot[s]}};
      o_read_req.part |= slot_part_r[s] & {PART_W{i_read_onehot[s]}};
      o_read_req.full |= slot_full_r[s] && i_read_onehot[s];
      o_read_req.malformed |= slot_malformed_r[s] && i_read_onehot[s];
    end
    o_read_req.op = op_e'(read_op);
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // The ready register holds its start value until the first reset edge, so
  // the port is also gated with the reset input.
  assign o_req_ready  = req_ready_r && i_rst_n;
  assign o_first      = first;
  assign o_last       = last;
  assign o_alloc_slot = alloc_slot_r;
  assign o_beat_slot  = beat_slot;
  assign o_req_part   = req_part;
  assign o_req_read   = req_op == OP_READ;
  assign o_free       = free_r;
  assign o_malformed  = malformed_r;
  assign o_replay_part = slot_part_r[i_replay_slot];

  assign o_walk_op_ready = walk_ready_r;
  assign o_walk_op_done  = walk_done_r;
  assign o_int_valid     = head_valid_r;
  assign o_int_slot      = head_slot_r;
  assign o_int_part      = head_part_r;
  assign o_int_onehot    = head_onehot_r;
  assign o_slot_internal = internal_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid);

  a_ready_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_ready && !in_burst_r |-> alloc_avail_r && free_r[alloc_slot_r]);

  a_walk_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_take |-> free_r[walk_slot_r] && !(first && (walk_slot_r == alloc_slot_r)));

  a_walk_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(internal_r) == int'(walk_held_r));

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(free_r) == int'(free_count_r));

  a_internal_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(walk_take && int_full));

  a_internal_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int_count <= walk_held_r);

  a_walk_op_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_op_valid && !o_walk_op_ready |=> i_walk_op_valid);
`endif

endmodule
