// =============================================================================
// dbl_ingress.sv
// Request pool, partition queues and admission
// =============================================================================

module dbl_ingress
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

    // Slice ready to accept (RAM clear done, keys active)
    input logic i_enable,

    // Configuration
    input part_t [   DOMAINS-1:0]          i_dom_part,
    input logic  [PARTITIONS-1:0][    3:0] i_part_weight,
    input logic  [PARTITIONS-1:0][TRK_W:0] i_part_min,
    input logic  [PARTITIONS-1:0][TRK_W:0] i_part_max,

    // Replays from the trackers
    input  logic        i_replay_valid,
    output logic        o_replay_ready,
    input  slot_t       i_replay_slot,
    input  trk_t        i_replay_trk,
    input  logic  [1:0] i_replay_gen,
    input  logic        i_replay_err,

    // Admitted request to the index stages
    output logic o_adm_valid,
    input  logic i_adm_ready,
    output req_t o_adm_req,

    // Credit returns
    input logic  i_credit_valid,
    input part_t i_credit_part,
    input logic  i_trk_free_valid,
    input part_t i_trk_free_part,

    // Response completion
    input logic      i_rsp_done_valid,
    input rsp_done_t i_rsp_done,

    // Pool data read port
    input  logic                   i_pool_rd_en,
    input  slot_t                  i_pool_rd_slot,
    output beat_t [LINE_BEATS-1:0] o_pool_rd_data,
    output be_t   [LINE_BEATS-1:0] o_pool_rd_be,

    // Malformed request seen
    output logic o_malformed
);

  // ---------------------------------------------------------------------------
  // Widths and types
  // ---------------------------------------------------------------------------

  localparam int unsigned POOL_W = BEAT_W + BE_W;
  localparam int unsigned OP_W = $bits(op_e);
  localparam int unsigned HELD_W = TRK_W + 1;
  localparam int unsigned RESERVE_W = HELD_W + PART_W + 1;

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [RESERVE_W-1:0] reserve_t;
  typedef logic [POOL_SLOTS-1:0] slot_vec_t;
  typedef logic [PARTITIONS-1:0] part_vec_t;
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

  function automatic slot_t encode_slot(slot_vec_t onehot);
    encode_slot = '0;
    for (int s = 0; s < POOL_SLOTS; s++) begin
      if (onehot[s]) encode_slot |= slot_t'(s);
    end
  endfunction

  function automatic slot_vec_t decode_slot(slot_t slot);
    decode_slot = slot_vec_t'(1) << slot;
  endfunction

  function automatic part_vec_t lowest_part(part_vec_t vec);
    for (int p = 0; p < PARTITIONS; p++) begin
      lowest_part[p] = vec[p] && !(|(vec & part_vec_t'((1 << p) - 1)));
    end
  endfunction

  function automatic part_t encode_part(part_vec_t onehot);
    encode_part = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      if (onehot[p]) encode_part |= part_t'(p);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  // Port and burst
  logic                            req_ready_r;
  logic                            req_ready_nxt;
  logic                            in_burst_r;
  logic                            in_burst_nxt;
  slot_t                           burst_slot_r;
  part_t                           burst_part_r;
  op_e                             burst_op_r;
  beat_cnt_t                       beat_count_r;
  logic                            burst_be_all_r;
  logic                            malformed_r;

  // Free list
  slot_vec_t                       free_r;
  slot_vec_t                       free_nxt;
  slot_t                           alloc_slot_r;
  logic                            alloc_avail_r;

  // Slot table
  op_e                             slot_op_r       [POOL_SLOTS];
  addr_t                           slot_addr_r     [POOL_SLOTS];
  dom_t                            slot_dom_r      [POOL_SLOTS];
  id_t                             slot_id_r       [POOL_SLOTS];
  part_t                           slot_part_r     [POOL_SLOTS];
  logic                            slot_full_r     [POOL_SLOTS];
  logic                            slot_malformed_r[POOL_SLOTS];
  slot_t                           slot_next_r     [POOL_SLOTS];
  slot_t                           slot_succ_r     [POOL_SLOTS];
  slot_vec_t                       pending_r;
  slot_vec_t                       youngest_r;
  slot_vec_t                       blocked_r;
  slot_vec_t                       succ_valid_r;

  // Partition queues
  part_vec_t                       queue_valid_r;
  slot_t                           queue_head_r    [PARTITIONS];
  slot_vec_t                       head_onehot_r   [PARTITIONS];
  part_vec_t                       head_read_r;
  slot_t                           queue_tail_r    [PARTITIONS];

  // Arbitration
  logic      [PARTITIONS-1:0][3:0] tokens_r;
  part_vec_t                       after_mask_r;

  // Credits and room
  held_t     [PARTITIONS-1:0]      held_r;
  held_t                           free_trk_r;
  part_vec_t                       quota_none_r;
  part_vec_t                       quota_self_r;
  part_vec_t                       quota_below_r;
  part_vec_t                       quota_above_r;
  part_vec_t                       use_none_r;
  part_vec_t                       use_self_r;
  part_vec_t                       use_below_r;
  part_vec_t                       use_above_r;
  logic      [    ROOM_W-1:0]      room_r;
  logic                            room_two_r;
  logic                            room_one_r;

  // Admission output
  logic                            run_r;
  logic                            out_valid_r;
  req_t                            out_req_r;
  logic                            skid_valid_r;
  req_t                            skid_req_r;

  // ---------------------------------------------------------------------------
  // Beat acceptance
  // ---------------------------------------------------------------------------

  logic                            accept;
  logic                            first;
  logic                            last;
  slot_t                           beat_slot;
  beat_cnt_t                       beat_index;
  beat_cnt_t                       beat_total;
  part_t                           port_part;
  op_e                             req_op;
  part_t                           req_part;
  logic                            one_beat_op;
  logic                            req_malformed;
  logic                            req_full;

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

  always_comb begin
    alloc_onehot   = '0;
    release_onehot = '0;
    if (first) alloc_onehot[alloc_slot_r] = 1'b1;
    if (i_rsp_done_valid) release_onehot[i_rsp_done.slot] = 1'b1;
  end

  // A slot freed in this cycle is offered from the next one, which keeps the
  // response path out of the ready register.
  assign avail         = free_r & ~alloc_onehot;
  assign free_nxt      = avail | release_onehot;
  assign req_ready_nxt = i_enable && (in_burst_nxt || (|avail));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r        <= '1;
      req_ready_r   <= 1'b0;
      alloc_slot_r  <= '0;
      alloc_avail_r <= 1'b0;
    end else begin
      free_r        <= free_nxt;
      req_ready_r   <= req_ready_nxt;
      alloc_slot_r  <= lowest_slot(avail);
      alloc_avail_r <= |avail;
    end
  end

  // ---------------------------------------------------------------------------
  // Same-address order
  // ---------------------------------------------------------------------------

  slot_vec_t match;
  logic      match_any;
  slot_t     match_slot;
  logic      link;

  // Grant signals from the arbiter below
  logic      grant_new;
  part_vec_t grant_onehot;
  slot_t     grant_slot;
  slot_vec_t grant_slot_onehot;
  slot_vec_t granted;
  part_vec_t head_match;
  logic      succ_valid;
  slot_t     succ_slot;
  slot_vec_t unblock;

  always_comb begin
    for (int s = 0; s < POOL_SLOTS; s++) begin
      match[s] = pending_r[s] && youngest_r[s] && (slot_addr_r[s] == i_req_addr);
    end
  end

  assign match_any  = |match;
  assign match_slot = encode_slot(match);
  assign granted    = grant_new ? grant_slot_onehot : '0;

  // A match that is admitted in this cycle no longer blocks the new request.
  // The match is looked up per head ahead of the grant to keep the link short.
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      head_match[p] = |(head_onehot_r[p] & match);
    end
  end

  assign link = first && match_any && !(grant_new && (|(grant_onehot & head_match)));

  always_comb begin
    succ_valid = |(granted & succ_valid_r);
    succ_slot  = '0;
    for (int s = 0; s < POOL_SLOTS; s++) begin
      succ_slot |= slot_succ_r[s] & {SLOT_W{grant_slot_onehot[s]}};
    end
  end

  assign unblock = succ_valid ? decode_slot(succ_slot) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      youngest_r   <= '0;
      blocked_r    <= '0;
      succ_valid_r <= '0;
    end else begin
      pending_r    <= pending_r & ~granted;
      succ_valid_r <= succ_valid_r & ~granted;
      blocked_r    <= blocked_r & ~unblock;
      if (first && match_any) youngest_r[match_slot] <= 1'b0;
      if (link) succ_valid_r[match_slot] <= 1'b1;
      if (first) begin
        pending_r[alloc_slot_r]    <= 1'b1;
        youngest_r[alloc_slot_r]   <= 1'b1;
        blocked_r[alloc_slot_r]    <= link;
        succ_valid_r[alloc_slot_r] <= 1'b0;
      end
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
    if (last) begin
      slot_full_r[beat_slot]      <= req_full;
      slot_malformed_r[beat_slot] <= req_malformed;
    end
    if (link) slot_succ_r[match_slot] <= alloc_slot_r;
  end

  // ---------------------------------------------------------------------------
  // Partition queues
  // ---------------------------------------------------------------------------

  part_t     grant_part;
  part_vec_t enq_onehot;
  part_vec_t link_ok;
  part_vec_t grant_last;
  part_vec_t head_is_tail;
  part_vec_t next_read;
  slot_vec_t slot_read;
  slot_vec_t link_at;

  always_comb begin
    for (int s = 0; s < POOL_SLOTS; s++) begin
      slot_read[s] = slot_op_r[s] == OP_READ;
    end

    for (int p = 0; p < PARTITIONS; p++) begin
      head_is_tail[p] = queue_head_r[p] == queue_tail_r[p];
      next_read[p]    = slot_read[slot_next_r[queue_head_r[p]]];
    end
  end

  // The partition of a new request arrives late, so the last beat is linked
  // behind the tail of every queue that stays live. Only the tail of the
  // request's own queue keeps the link, because a tail's link is never read
  // before the next enqueue on that queue writes it again.
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      enq_onehot[p] = last && (req_part == part_t'(p));
      grant_last[p] = grant_new && grant_onehot[p] && head_is_tail[p];
      link_ok[p]    = queue_valid_r[p] && !grant_last[p];
    end

    for (int s = 0; s < POOL_SLOTS; s++) begin
      link_at[s] = 1'b0;
      for (int p = 0; p < PARTITIONS; p++) begin
        if (queue_tail_r[p] == slot_t'(s)) link_at[s] |= last && link_ok[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < POOL_SLOTS; s++) begin
      if (link_at[s]) slot_next_r[s] <= beat_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      head_read_r   <= '0;
      for (int p = 0; p < PARTITIONS; p++) begin
        queue_head_r[p]  <= '0;
        head_onehot_r[p] <= decode_slot('0);
        queue_tail_r[p]  <= '0;
      end
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        if (grant_new && grant_onehot[p]) begin
          if (head_is_tail[p]) begin
            queue_valid_r[p] <= 1'b0;
          end else begin
            queue_head_r[p] <= slot_next_r[queue_head_r[p]];
            head_read_r[p]  <= next_read[p];
          end
        end
        // The one-hot head loads the new slot whenever it may become the head.
        // This keeps the late request partition out of its wide load enable.
        if (!queue_valid_r[p] || (grant_new && grant_onehot[p] && head_is_tail[p])) begin
          head_onehot_r[p] <= decode_slot(beat_slot);
        end else if (grant_new && grant_onehot[p]) begin
          head_onehot_r[p] <= decode_slot(slot_next_r[queue_head_r[p]]);
        end
        if (enq_onehot[p]) begin
          queue_tail_r[p] <= beat_slot;
          if (!link_ok[p]) begin
            queue_head_r[p]  <= beat_slot;
            head_read_r[p]   <= req_op == OP_READ;
            queue_valid_r[p] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker quota
  // ---------------------------------------------------------------------------

  // The quota flags are registered one cycle ahead in four versions, one for
  // each kind of grant the current cycle may make. The grant also registers
  // which version each partition uses, copied per partition to avoid fanout.
  // Credit returns of the current cycle are seen one cycle later, which only
  // delays a grant.
  reserve_t  reserve;
  part_vec_t below_min;
  part_vec_t quota_none_nxt;
  part_vec_t quota_self_nxt;
  part_vec_t quota_below_nxt;
  part_vec_t quota_above_nxt;
  part_vec_t quota_ok;
  logic      grant_below;
  reserve_t  free_wide;

  assign free_wide = reserve_t'(free_trk_r);

  always_comb begin
    reserve = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      below_min[p] = held_r[p] < i_part_min[p];
      if (below_min[p]) reserve += reserve_t'(i_part_min[p]) - reserve_t'(held_r[p]);
    end
  end

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      logic under_max;
      logic under_max_next;
      logic below_min_next;
      logic shared_ok;
      logic shared_ok_self;
      logic shared_ok_above;

      under_max = held_r[p] < i_part_max[p];
      under_max_next = (held_r[p] + held_t'(1)) < i_part_max[p];
      below_min_next = (held_r[p] + held_t'(1)) < i_part_min[p];
      shared_ok = free_wide > reserve;
      shared_ok_self = free_wide + reserve_t'(below_min[p]) > reserve + reserve_t'(1);
      shared_ok_above = free_wide > reserve + reserve_t'(1);

      quota_none_nxt[p] = under_max && (free_trk_r >= held_t'(1)) && (below_min[p] || shared_ok);
      quota_self_nxt[p]  = under_max_next && (free_trk_r >= held_t'(2)) &&
                           (below_min_next || shared_ok_self);
      quota_below_nxt[p] = under_max && (free_trk_r >= held_t'(2)) && (below_min[p] || shared_ok);
      quota_above_nxt[p] = under_max && (free_trk_r >= held_t'(2)) &&
                           (below_min[p] || shared_ok_above);
    end
  end

  assign grant_below = |(grant_onehot & below_min);

  assign quota_ok = (use_none_r & quota_none_r) | (use_self_r & quota_self_r) |
                    (use_below_r & quota_below_r) | (use_above_r & quota_above_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r        <= '0;
      free_trk_r    <= held_t'(TRACKERS);
      quota_none_r  <= '0;
      quota_self_r  <= '0;
      quota_below_r <= '0;
      quota_above_r <= '0;
      use_none_r    <= '1;
      use_self_r    <= '0;
      use_below_r   <= '0;
      use_above_r   <= '0;
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        held_r[p] <= held_r[p]
                   + held_t'(grant_new && (grant_part == part_t'(p)))
                   - held_t'(i_credit_valid && (i_credit_part == part_t'(p)))
                   - held_t'(i_trk_free_valid && (i_trk_free_part == part_t'(p)));
      end
      free_trk_r    <= free_trk_r - held_t'(grant_new) + held_t'(i_credit_valid)
                     + held_t'(i_trk_free_valid);
      quota_none_r <= quota_none_nxt;
      quota_self_r <= quota_self_nxt;
      quota_below_r <= quota_below_nxt;
      quota_above_r <= quota_above_nxt;
      use_none_r <= grant_new ? '0 : '1;
      use_self_r <= grant_new ? grant_onehot : '0;
      use_below_r <= (grant_new && grant_below) ? ~grant_onehot : '0;
      use_above_r <= (grant_new && !grant_below) ? ~grant_onehot : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Response room
  // ---------------------------------------------------------------------------

  logic [ROOM_W-1:0] room_nxt;
  logic              grant_read;

  assign room_nxt = room_r - (grant_new ? (grant_read ? ROOM_W'(2) : ROOM_W'(1)) : '0)
                  + (i_rsp_done_valid ? ROOM_W'(i_rsp_done.beats) : '0);

  // The room flags are registered to keep the compare out of the arbiter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r     <= ROOM_W'(RSP_ROOM);
      room_two_r <= RSP_ROOM >= 2;
      room_one_r <= RSP_ROOM != 0;
    end else begin
      room_r     <= room_nxt;
      room_two_r <= room_nxt >= ROOM_W'(2);
      room_one_r <= room_nxt != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted round-robin
  // ---------------------------------------------------------------------------

  part_vec_t head_blocked;
  part_vec_t eligible;
  part_vec_t with_tokens;
  part_vec_t tokens_upper;
  part_vec_t eligible_upper;
  logic      any_tokens;
  logic      grant_enable;

  // Head state through the one-hot heads
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      head_blocked[p] = |(head_onehot_r[p] & blocked_r);
      eligible[p]     = queue_valid_r[p] && quota_ok[p] && !head_blocked[p] &&
                        (head_read_r[p] ? room_two_r : room_one_r);
      with_tokens[p] = eligible[p] && (tokens_r[p] != 4'd0);
    end
  end

  assign tokens_upper   = with_tokens & after_mask_r;
  assign eligible_upper = eligible & after_mask_r;
  assign any_tokens     = |with_tokens;

  // Four picks in parallel, then the first nonempty one
  always_comb begin
    if (|tokens_upper) begin
      grant_onehot = lowest_part(tokens_upper);
    end else if (any_tokens) begin
      grant_onehot = lowest_part(with_tokens);
    end else if (|eligible_upper) begin
      grant_onehot = lowest_part(eligible_upper);
    end else begin
      grant_onehot = lowest_part(eligible);
    end
    if (i_replay_valid) grant_onehot = '0;
  end

  // Replays take the admission port ahead of new requests
  assign grant_enable = run_r && !skid_valid_r && !i_replay_valid;
  assign grant_new    = grant_enable && (|eligible);
  assign grant_part   = encode_part(grant_onehot);
  assign grant_read   = |(grant_onehot & head_read_r);

  always_comb begin
    grant_slot        = '0;
    grant_slot_onehot = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      grant_slot |= queue_head_r[p] & {SLOT_W{grant_onehot[p]}};
      grant_slot_onehot |= head_onehot_r[p] & {POOL_SLOTS{grant_onehot[p]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r     <= '0;
      after_mask_r <= '1;
    end else if (grant_new) begin
      after_mask_r <= ~((grant_onehot << 1) - part_vec_t'(1));
      for (int p = 0; p < PARTITIONS; p++) begin
        if (!any_tokens) tokens_r[p] <= i_part_weight[p];
        if (grant_onehot[p]) begin
          if (!any_tokens) begin
            tokens_r[p] <= (i_part_weight[p] == 4'd0) ? 4'd0 : i_part_weight[p] - 4'd1;
          end else begin
            tokens_r[p] <= tokens_r[p] - 4'd1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admission output
  // ---------------------------------------------------------------------------

  logic      replay_take;
  logic      take;
  logic      leave;
  slot_vec_t record_onehot;
  op_bits_t  record_op;
  req_t      record;

  assign replay_take   = i_replay_valid && o_replay_ready;
  assign take          = replay_take || grant_new;
  assign leave         = out_valid_r && i_adm_ready;
  // The grant is empty while a replay is offered, so the two selects are merged
  assign record_onehot = grant_slot_onehot | (i_replay_valid ? decode_slot(i_replay_slot) : '0);

  // Slot table read as an AND-OR over the one-hot slot
  always_comb begin
    record      = '0;
    record_op   = '0;
    record.slot = grant_slot | (i_replay_valid ? i_replay_slot : '0);
    for (int s = 0; s < POOL_SLOTS; s++) begin
      record_op |= slot_op_r[s] & {OP_W{record_onehot[s]}};
      record.addr |= slot_addr_r[s] & {ADDR_W{record_onehot[s]}};
      record.dom |= slot_dom_r[s] & {DOM_W{record_onehot[s]}};
      record.id |= slot_id_r[s] & {ID_W{record_onehot[s]}};
      record.part |= slot_part_r[s] & {PART_W{record_onehot[s]}};
      record.full |= slot_full_r[s] && record_onehot[s];
      record.malformed |= slot_malformed_r[s] && record_onehot[s];
    end
    record.op     = op_e'(record_op);
    record.replay = i_replay_valid;
    record.trk    = i_replay_valid ? i_replay_trk : '0;
    record.gen    = i_replay_valid ? i_replay_gen : '0;
    record.err    = i_replay_valid && i_replay_err;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
      if (skid_valid_r) begin
        if (leave) begin
          out_valid_r  <= 1'b1;
          skid_valid_r <= 1'b0;
        end
      end else if (take) begin
        if (out_valid_r && !leave) skid_valid_r <= 1'b1;
        else out_valid_r <= 1'b1;
      end else if (leave) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_valid_r) begin
      if (leave) out_req_r <= skid_req_r;
    end else if (take) begin
      if (out_valid_r && !leave) skid_req_r <= record;
      else out_req_r <= record;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // The ready register holds its start value until the first reset edge, so
  // the port is also gated with the reset input.
  assign o_req_ready    = req_ready_r && i_rst_n;
  assign o_replay_ready = run_r && !skid_valid_r;
  assign o_adm_valid    = out_valid_r;
  assign o_adm_req      = out_req_r;
  assign o_malformed    = malformed_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  held_t     held_sum;
  logic      heads_match;
  part_vec_t valid_read;

  always_comb begin
    held_sum = free_trk_r;
    for (int p = 0; p < PARTITIONS; p++) held_sum += held_r[p];
  end

  always_comb begin
    heads_match = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) begin
      if (queue_valid_r[p] && (head_onehot_r[p] != decode_slot(queue_head_r[p]))) begin
        heads_match = 1'b0;
      end
      valid_read[p] = queue_valid_r[p] && slot_read[queue_head_r[p]];
    end
  end

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid);

  a_adm_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid && !i_adm_ready |=> o_adm_valid && $stable(
      o_adm_req
  ));

  a_replay_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_replay_valid && !o_replay_ready |=> i_replay_valid && $stable(
      i_replay_slot
  ));

  a_ready_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_ready && !in_burst_r |-> alloc_avail_r && free_r[alloc_slot_r]);

  a_release_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_done_valid |-> !free_r[i_rsp_done.slot] && !pending_r[i_rsp_done.slot]);

  a_pending_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_r & free_r) == '0);

  a_credit_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_trk_r <= held_t'(TRACKERS)) && (held_sum == held_t'(TRACKERS)));

  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_credit_valid |-> held_r[i_credit_part] != '0);

  a_trk_free_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trk_free_valid |-> held_r[i_trk_free_part] != '0);

  a_credit_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_new |-> free_trk_r != '0);

  a_room_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_r <= ROOM_W'(RSP_ROOM));

  a_room_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (room_two_r == (room_r >= ROOM_W'(2))) && (room_one_r == (room_r != '0)));

  a_room_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_new |-> room_r >= (grant_read ? ROOM_W'(2) : ROOM_W'(1)));

  a_grant_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_new |-> pending_r[grant_slot] && !blocked_r[grant_slot]);

  a_head_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) heads_match);

  a_head_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_read_r & queue_valid_r) == valid_read);

  a_replay_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_replay_valid |-> !free_r[i_replay_slot] && !pending_r[i_replay_slot]);
`endif

endmodule
