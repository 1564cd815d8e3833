// =============================================================================
// dbl_ingress_queue.sv
// Partition queues and same-address order
// =============================================================================

module dbl_ingress_queue
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Accepted beat
    input logic                   i_first,
    input logic                   i_last,
    input slot_t                  i_alloc_slot,
    input slot_t                  i_beat_slot,
    input part_t                  i_req_part,
    input logic                   i_req_read,
    input logic  [POOL_SLOTS-1:0] i_addr_match,

    // Slots holding a Read
    input logic [POOL_SLOTS-1:0] i_slot_read,

    // Queue heads
    output logic [PARTITIONS-1:0] o_queue_valid,
    output logic [PARTITIONS-1:0] o_head_blocked,
    output logic [PARTITIONS-1:0] o_head_read,

    // Replay or internal operation admitted ahead of a partition's head
    input logic  [PARTITIONS-1:0] i_first_valid,
    input slot_t [PARTITIONS-1:0] i_first_slot,

    // Grant, a new request where the partition offers no replay or internal
    // operation, and the slot of any grant
    input  logic                   i_grant_valid,
    input  logic  [PARTITIONS-1:0] i_grant_onehot,
    output slot_t                  o_grant_slot,
    output logic  [POOL_SLOTS-1:0] o_grant_slot_onehot,

    // Slots not yet admitted
    output logic [POOL_SLOTS-1:0] o_pending
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  typedef logic [POOL_SLOTS-1:0] slot_vec_t;
  typedef logic [PARTITIONS-1:0] part_vec_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic slot_t encode_slot(slot_vec_t onehot);
    encode_slot = '0;
    for (int s = 0; s < POOL_SLOTS; s++) begin
      if (onehot[s]) encode_slot |= slot_t'(s);
    end
  endfunction

  function automatic slot_vec_t decode_slot(slot_t slot);
    decode_slot = slot_vec_t'(1) << slot;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  // Slot order
  slot_t     slot_next_r       [POOL_SLOTS];
  slot_t     slot_succ_r       [POOL_SLOTS];
  slot_vec_t pending_r;
  slot_vec_t youngest_r;
  slot_vec_t blocked_r;
  slot_vec_t succ_valid_r;

  // Partition queues
  part_vec_t queue_valid_r;
  slot_t     queue_head_r      [PARTITIONS];
  slot_vec_t head_onehot_r     [PARTITIONS];
  part_vec_t head_read_r;
  slot_t     queue_tail_r      [PARTITIONS];

  // ---------------------------------------------------------------------------
  // Grant select
  // ---------------------------------------------------------------------------

  // Each partition offers its replay or internal operation in place of its
  // head, selected from registers ahead of the late grant.
  slot_t     grant_slot;
  slot_vec_t grant_slot_onehot;
  slot_t     head_slot;
  slot_vec_t head_slot_onehot;
  slot_t     offer_slot        [PARTITIONS];
  slot_vec_t offer_onehot      [PARTITIONS];
  part_vec_t grant_new;

  // The early offer mask keeps the kind of grant off the late grant path
  assign grant_new = i_grant_valid ? (i_grant_onehot & ~i_first_valid) : '0;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      offer_slot[p]   = i_first_valid[p] ? i_first_slot[p] : queue_head_r[p];
      offer_onehot[p] = i_first_valid[p] ? decode_slot(i_first_slot[p]) : head_onehot_r[p];
    end
  end

  always_comb begin
    grant_slot        = '0;
    grant_slot_onehot = '0;
    head_slot         = '0;
    head_slot_onehot  = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      grant_slot |= offer_slot[p] & {SLOT_W{i_grant_onehot[p]}};
      grant_slot_onehot |= offer_onehot[p] & {POOL_SLOTS{i_grant_onehot[p]}};
      head_slot |= queue_head_r[p] & {SLOT_W{grant_new[p]}};
      head_slot_onehot |= head_onehot_r[p] & {POOL_SLOTS{grant_new[p]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Same-address order
  // ---------------------------------------------------------------------------

  slot_vec_t match;
  logic      match_any;
  slot_t     match_slot;
  logic      link;
  slot_vec_t granted;
  part_vec_t head_match;
  slot_vec_t unblock;

  assign match      = pending_r & youngest_r & i_addr_match;
  assign match_any  = |match;
  assign match_slot = encode_slot(match);
  assign granted    = head_slot_onehot;

  // A match that is admitted in this cycle no longer blocks the new request.
  // The match is looked up per head ahead of the grant to keep the link short.
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      head_match[p] = |(head_onehot_r[p] & match);
    end
  end

  assign link = i_first && match_any && !(|(grant_new & head_match));

  // The successor of each head is decoded from registers, so the late grant
  // only selects the slot it releases.
  part_vec_t head_succ_valid;
  slot_t     head_succ_slot  [PARTITIONS];
  slot_vec_t head_succ_onehot[PARTITIONS];

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      head_succ_valid[p] = |(head_onehot_r[p] & succ_valid_r);
      head_succ_slot[p]  = '0;
      for (int s = 0; s < POOL_SLOTS; s++) begin
        head_succ_slot[p] |= slot_succ_r[s] & {SLOT_W{head_onehot_r[p][s]}};
      end
      head_succ_onehot[p] = head_succ_valid[p] ? decode_slot(head_succ_slot[p]) : '0;
    end
  end

  always_comb begin
    unblock = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      unblock |= head_succ_onehot[p] & {POOL_SLOTS{grant_new[p]}};
    end
  end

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
      if (i_first && match_any) youngest_r[match_slot] <= 1'b0;
      if (link) succ_valid_r[match_slot] <= 1'b1;
      if (i_first) begin
        pending_r[i_alloc_slot]    <= 1'b1;
        youngest_r[i_alloc_slot]   <= 1'b1;
        blocked_r[i_alloc_slot]    <= link;
        succ_valid_r[i_alloc_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (link) slot_succ_r[match_slot] <= i_alloc_slot;
  end

  // ---------------------------------------------------------------------------
  // Partition queues
  // ---------------------------------------------------------------------------

  part_vec_t enq_onehot;
  part_vec_t link_ok;
  part_vec_t grant_last;
  part_vec_t head_is_tail;
  part_vec_t next_read;
  slot_vec_t link_at;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      head_is_tail[p] = queue_head_r[p] == queue_tail_r[p];
      next_read[p]    = i_slot_read[slot_next_r[queue_head_r[p]]];
    end
  end

  // The partition of a new request arrives late, so the last beat is linked
  // behind the tail of every live queue. Only the tail of the request's own
  // queue keeps the link, because a tail's link is never read before the next
  // enqueue on that queue writes it again.
  //
  // The link is also written behind a tail that is granted in this cycle and
  // empties its queue. That slot has left the queue and its link is written
  // again before it is read, so the late grant stays off the link enables.
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      enq_onehot[p] = i_last && (i_req_part == part_t'(p));
      grant_last[p] = grant_new[p] && head_is_tail[p];
      link_ok[p]    = queue_valid_r[p] && !grant_last[p];
    end

    for (int s = 0; s < POOL_SLOTS; s++) begin
      link_at[s] = 1'b0;
      for (int p = 0; p < PARTITIONS; p++) begin
        if (queue_tail_r[p] == slot_t'(s)) link_at[s] |= i_last && queue_valid_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < POOL_SLOTS; s++) begin
      if (link_at[s]) slot_next_r[s] <= i_beat_slot;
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
        if (grant_new[p]) begin
          if (head_is_tail[p]) begin
            queue_valid_r[p] <= 1'b0;
          end else begin
            queue_head_r[p] <= slot_next_r[queue_head_r[p]];
            head_read_r[p]  <= next_read[p];
          end
        end
        // The one-hot head loads the new slot whenever it may become the head.
        // This keeps the late request partition out of its wide load enable.
        if (!queue_valid_r[p] || (grant_new[p] && head_is_tail[p])) begin
          head_onehot_r[p] <= decode_slot(i_beat_slot);
        end else if (grant_new[p]) begin
          head_onehot_r[p] <= decode_slot(slot_next_r[queue_head_r[p]]);
        end
        if (enq_onehot[p]) begin
          queue_tail_r[p] <= i_beat_slot;
          if (!link_ok[p]) begin
            queue_head_r[p]  <= i_beat_slot;
            head_read_r[p]   <= i_req_read;
            queue_valid_r[p] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head blocked flags
  // ---------------------------------------------------------------------------

  // Each head's blocked bit is registered from the head it will have next,
  // because the reduction over the slots would otherwise sit in front of the
  // arbiter. The three candidates (the head, its next slot and the accepted
  // beat) are looked up from registers, and the late grant only removes the
  // bit of a successor it releases and selects the candidate.
  part_vec_t head_blocked_r;
  part_vec_t head_blocked_nxt;
  slot_t     next_slot         [PARTITIONS];
  part_vec_t head_unblock;
  part_vec_t next_unblock;
  logic      beat_unblock;
  part_vec_t head_hold_blocked;
  part_vec_t next_blocked;
  logic      beat_blocked;
  part_vec_t load_beat;

  always_comb begin
    beat_unblock = 1'b0;
    for (int q = 0; q < PARTITIONS; q++) begin
      beat_unblock |= grant_new[q] && head_succ_valid[q] && (head_succ_slot[q] == i_beat_slot);
    end

    for (int p = 0; p < PARTITIONS; p++) begin
      next_slot[p]    = slot_next_r[queue_head_r[p]];
      head_unblock[p] = 1'b0;
      next_unblock[p] = 1'b0;
      for (int q = 0; q < PARTITIONS; q++) begin
        head_unblock[p] |= grant_new[q] && head_succ_valid[q] &&
                           (head_succ_slot[q] == queue_head_r[p]);
        next_unblock[p] |= grant_new[q] && head_succ_valid[q] &&
                           (head_succ_slot[q] == next_slot[p]);
      end
    end
  end

  // A slot allocated in this cycle takes the link bit, as in blocked_r
  always_comb begin
    if (i_first && (i_alloc_slot == i_beat_slot)) begin
      beat_blocked = link;
    end else begin
      beat_blocked = blocked_r[i_beat_slot] && !beat_unblock;
    end

    for (int p = 0; p < PARTITIONS; p++) begin
      if (i_first && (i_alloc_slot == queue_head_r[p])) begin
        head_hold_blocked[p] = link;
      end else begin
        head_hold_blocked[p] = head_blocked_r[p] && !head_unblock[p];
      end

      if (i_first && (i_alloc_slot == next_slot[p])) begin
        next_blocked[p] = link;
      end else begin
        next_blocked[p] = blocked_r[next_slot[p]] && !next_unblock[p];
      end

      load_beat[p] = !queue_valid_r[p] || (grant_new[p] && head_is_tail[p]);

      if (load_beat[p]) begin
        head_blocked_nxt[p] = beat_blocked;
      end else if (grant_new[p]) begin
        head_blocked_nxt[p] = next_blocked[p];
      end else begin
        head_blocked_nxt[p] = head_hold_blocked[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_blocked_r <= '0;
    end else begin
      head_blocked_r <= head_blocked_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign o_head_blocked      = head_blocked_r;

  assign o_queue_valid       = queue_valid_r;
  assign o_head_read         = head_read_r;
  assign o_grant_slot        = grant_slot;
  assign o_grant_slot_onehot = grant_slot_onehot;
  assign o_pending           = pending_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic      heads_match;
  part_vec_t valid_read;
  part_vec_t head_blocked_slots;

  always_comb begin
    heads_match = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) begin
      head_blocked_slots[p] = |(head_onehot_r[p] & blocked_r);
      if (queue_valid_r[p] && (head_onehot_r[p] != decode_slot(queue_head_r[p]))) begin
        heads_match = 1'b0;
      end
      valid_read[p] = queue_valid_r[p] && i_slot_read[queue_head_r[p]];
    end
  end

  a_grant_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (grant_new != '0) |-> pending_r[head_slot] && !blocked_r[head_slot]);

  a_grant_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (grant_new & ~queue_valid_r) == '0);

  a_head_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) heads_match);

  a_head_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_blocked_r == head_blocked_slots);

  a_head_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_read_r & queue_valid_r) == valid_read);
`endif

endmodule
