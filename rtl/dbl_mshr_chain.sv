// =============================================================================
// dbl_mshr_chain.sv
// Waiter chains and replay issue of the miss entries
// =============================================================================

module dbl_mshr_chain
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Decisions
  input  logic                             i_dec_valid,
  input  dec_kind_e                        i_dec_kind,
  input  ent_t                             i_dec_ent,
  input  slot_t                            i_dec_slot,

  // Entry state
  input  logic [MISS_ENTRIES-1:0]              i_replaying,
  input  logic [MISS_ENTRIES-1:0]              i_replay_start,
  input  logic [MISS_ENTRIES-1:0]              i_push_front,
  input  slot_t                            i_push_front_slot,
  input  logic                             i_prepend_valid,
  input  logic                             i_prepend_read,
  input  ent_t                             i_read_ent,
  input  logic                             i_handoff_valid,
  input  ent_t                             i_handoff_ent,
  input  logic [MISS_ENTRIES-1:0][1:0]         i_gen,
  input  logic [MISS_ENTRIES-1:0]              i_err,
  output logic [MISS_ENTRIES-1:0]              o_busy,

  // Replays
  output logic                             o_replay_valid,
  input  logic                             i_replay_ready,
  output slot_t                            o_replay_slot,
  output ent_t                             o_replay_ent,
  output logic [1:0]                       o_replay_gen,
  output logic                             o_replay_err,
  output logic                             o_replay_wbb
);

  // ---------------------------------------------------------------------------
  // Types and functions
  // ---------------------------------------------------------------------------

  localparam int unsigned COUNT_W = SLOT_W + 1;

  typedef logic [COUNT_W-1:0] cnt_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  slot_t                   head_r         [MISS_ENTRIES];
  slot_t                   head_nxt       [MISS_ENTRIES];
  slot_t                   tail_r         [MISS_ENTRIES];
  slot_t                   tail_nxt       [MISS_ENTRIES];
  logic  [MISS_ENTRIES-1:0]    chain_r;
  logic  [MISS_ENTRIES-1:0]    chain_nxt;
  slot_t                   link_r         [POOL_SLOTS];
  slot_t                   cursor_r       [MISS_ENTRIES];
  slot_t                   cursor_nxt     [MISS_ENTRIES];
  logic  [MISS_ENTRIES-1:0]    cursor_valid_r;
  logic  [MISS_ENTRIES-1:0]    cursor_valid_nxt;
  cnt_t                    inflight_r     [MISS_ENTRIES];
  cnt_t                    inflight_nxt   [MISS_ENTRIES];
  logic  [MISS_ENTRIES-1:0]    stale_r;
  logic  [MISS_ENTRIES-1:0]    stale_nxt;
  logic  [MISS_ENTRIES-1:0]    held_r;
  logic  [MISS_ENTRIES-1:0]    held_nxt;

  // ---------------------------------------------------------------------------
  // Decision decode
  // ---------------------------------------------------------------------------

  logic  [MISS_ENTRIES-1:0]    dec_merge;
  logic  [MISS_ENTRIES-1:0]    dec_done;
  logic  [MISS_ENTRIES-1:0]    dec_primary;
  logic  [MISS_ENTRIES-1:0]    dec_replay;

  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      dec_merge[t]   = i_dec_valid && (i_dec_ent == ent_t'(t)) && (i_dec_kind == DEC_MERGE);
      dec_done[t]    = i_dec_valid && (i_dec_ent == ent_t'(t)) && (i_dec_kind == DEC_REPLAY_DONE);
      dec_primary[t] = i_dec_valid && (i_dec_ent == ent_t'(t))
                    && ((i_dec_kind == DEC_REPLAY_PRIMARY) || (i_dec_kind == DEC_REPLAY_WBB_WAIT));
      dec_replay[t]  = i_dec_valid && (i_dec_ent == ent_t'(t))
                    && ((i_dec_kind == DEC_REPLAY_DONE)
                     || (i_dec_kind == DEC_REPLAY_PRIMARY)
                     || (i_dec_kind == DEC_REPLAY_SQUASH)
                     || (i_dec_kind == DEC_REPLAY_WBB_WAIT));
    end
  end

  // ---------------------------------------------------------------------------
  // Replay arbitration
  // ---------------------------------------------------------------------------

  logic  [MISS_ENTRIES-1:0]    replay_req;
  ent_t                    replay_pick;
  ent_t                    replay_last_r;
  logic                    replay_load;
  logic                    replay_valid_r;
  slot_t                   replay_slot_r;
  ent_t                    replay_ent_r;
  logic  [1:0]             replay_gen_r;
  logic                    replay_err_r;
  logic                    replay_wbb_r;

  // The pick is made from registers alone. A decision that makes the picked
  // entry's replay the primary in this cycle only cancels the load, which
  // keeps the decision record off the arbiter.
  logic replay_cancel;

  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      replay_req[t] = i_replaying[t] && cursor_valid_r[t] && !stale_r[t];
    end

    replay_pick   = rr_ent(replay_req, replay_last_r);
    replay_cancel = i_dec_valid && (i_dec_ent == replay_pick)
                 && ((i_dec_kind == DEC_REPLAY_PRIMARY) || (i_dec_kind == DEC_REPLAY_WBB_WAIT));
    replay_load   = (|replay_req) && !replay_cancel && (!replay_valid_r || i_replay_ready);
  end

  // ---------------------------------------------------------------------------
  // Chain next state
  // ---------------------------------------------------------------------------

  logic                    link_append;
  slot_t                   link_append_idx;
  slot_t                   link_read_val;
  slot_t                   link_handoff_val;
  slot_t                   link_prepend_val;

  // The own slot's link is written whenever a partial write's read beat is
  // presented, to keep the late beat handshake off the link array. The slot is
  // in no chain until it is pushed, so only the write of the push cycle is read.
  // The value is formed for the beat's entry and the hand-off's entry apart,
  // and the beat's kind only selects, because a hand-off waits on that kind.
  assign link_read_val    = (dec_merge[i_read_ent] && !chain_r[i_read_ent]) ?
                            i_dec_slot : head_r[i_read_ent];
  assign link_handoff_val = (dec_merge[i_handoff_ent] && !chain_r[i_handoff_ent]) ?
                            i_dec_slot : head_r[i_handoff_ent];
  assign link_prepend_val = i_prepend_read ? link_read_val : link_handoff_val;

  always_comb begin
    slot_t head_mid;
    logic  chain_mid;

    head_mid        = '0;
    chain_mid       = 1'b0;
    link_append     = 1'b0;
    link_append_idx = '0;

    for (int t = 0; t < MISS_ENTRIES; t++) begin
      tail_nxt[t]         = tail_r[t];
      cursor_nxt[t]       = cursor_r[t];
      cursor_valid_nxt[t] = cursor_valid_r[t];

      // Append, push front and pop
      head_mid  = head_r[t];
      chain_mid = chain_r[t];
      // A decision merges into one entry at most, so its tail is OR-selected
      // rather than through a priority chain over every entry
      if (dec_merge[t]) begin
        if (chain_r[t]) begin
          link_append     = 1'b1;
          link_append_idx |= tail_r[t];
        end else begin
          head_mid = i_dec_slot;
        end
        chain_mid   = 1'b1;
        tail_nxt[t] = i_dec_slot;
      end
      head_nxt[t]  = head_mid;
      chain_nxt[t] = chain_mid;

      // A partial write replays its own slot ahead of the waiters
      if (i_push_front[t]) begin
        head_nxt[t]  = i_push_front_slot;
        chain_nxt[t] = 1'b1;
        if (!chain_mid) begin
          tail_nxt[t] = i_push_front_slot;
        end
      end

      if (dec_done[t] || dec_primary[t]) begin
        head_nxt[t]  = link_r[head_r[t]];
        chain_nxt[t] = (head_r[t] != tail_r[t]);
      end

      // Replay cursor
      if (i_replay_start[t]) begin
        cursor_nxt[t]       = head_nxt[t];
        cursor_valid_nxt[t] = chain_nxt[t];
      end else if (replay_load && (replay_pick == ent_t'(t))) begin
        if (cursor_r[t] == tail_r[t]) begin
          cursor_valid_nxt[t] = dec_merge[t];
          cursor_nxt[t]       = i_dec_slot;
        end else begin
          cursor_nxt[t] = link_r[cursor_r[t]];
        end
      end else if (dec_merge[t] && !cursor_valid_r[t]) begin
        cursor_valid_nxt[t] = 1'b1;
        cursor_nxt[t]       = i_dec_slot;
      end

      // Replays in flight
      inflight_nxt[t] = inflight_r[t]
                      + cnt_t'(replay_load && (replay_pick == ent_t'(t)))
                      - cnt_t'(dec_replay[t]);
      stale_nxt[t]    = (stale_r[t] || dec_primary[t]) && (inflight_nxt[t] != '0);

      // The first replay after a hand-off is the primary and carries the entry
      held_nxt[t] = held_r[t];
      if (replay_load && (replay_pick == ent_t'(t))) begin
        held_nxt[t] = 1'b0;
      end
      if (i_handoff_valid && (i_handoff_ent == ent_t'(t))) begin
        held_nxt[t] = 1'b1;
      end

      o_busy[t] = chain_r[t] || (inflight_r[t] != '0) || stale_r[t];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r        <= '0;
      cursor_valid_r <= '0;
      stale_r        <= '0;
      held_r         <= '0;
      replay_valid_r <= 1'b0;
      replay_last_r  <= '0;
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        inflight_r[t] <= '0;
      end
    end else begin
      chain_r        <= chain_nxt;
      cursor_valid_r <= cursor_valid_nxt;
      stale_r        <= stale_nxt;
      held_r         <= held_nxt;
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        inflight_r[t] <= inflight_nxt[t];
      end

      if (replay_load) begin
        replay_valid_r <= 1'b1;
        replay_last_r  <= replay_pick;
      end else if (i_replay_ready) begin
        replay_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      head_r[t]   <= head_nxt[t];
      tail_r[t]   <= tail_nxt[t];
      cursor_r[t] <= cursor_nxt[t];
    end
    if (link_append) begin
      link_r[link_append_idx] <= i_dec_slot;
    end
    if (i_prepend_valid) begin
      link_r[i_push_front_slot] <= link_prepend_val;
    end

    if (replay_load) begin
      replay_slot_r <= cursor_r[replay_pick];
      replay_ent_r  <= replay_pick;
      replay_gen_r  <= i_gen[replay_pick];
      replay_err_r  <= i_err[replay_pick];
      replay_wbb_r  <= held_r[replay_pick];
    end
  end

  assign o_replay_valid = replay_valid_r;
  assign o_replay_slot  = replay_slot_r;
  assign o_replay_ent   = replay_ent_r;
  assign o_replay_gen   = replay_gen_r;
  assign o_replay_err   = replay_err_r;
  assign o_replay_wbb   = replay_wbb_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_replay_dec_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && (i_dec_kind inside {DEC_REPLAY_DONE, DEC_REPLAY_PRIMARY, DEC_REPLAY_SQUASH,
                                       DEC_REPLAY_WBB_WAIT})
    |-> (inflight_r[i_dec_ent] != '0))
  else $error("dbl_mshr_chain: replay decision without a replay in flight");

  a_chain_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && (i_dec_kind inside {DEC_REPLAY_DONE, DEC_REPLAY_PRIMARY, DEC_REPLAY_WBB_WAIT})
    |-> chain_r[i_dec_ent] && (head_r[i_dec_ent] == i_dec_slot) && i_replaying[i_dec_ent])
  else $error("dbl_mshr_chain: replay decision not at the chain head");

  a_push_front_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push_front != '0) |-> $onehot(
      i_push_front
  ) && i_prepend_valid && i_push_front[i_prepend_read ? i_read_ent : i_handoff_ent])
  else $error("dbl_mshr_chain: push to the front without its link write");

  a_replay_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_replay_valid && !i_replay_ready
    |=> o_replay_valid && $stable(
      {o_replay_slot, o_replay_ent, o_replay_gen, o_replay_err, o_replay_wbb}
  ))
  else $error("dbl_mshr_chain: replay changed while stalled");

  a_handoff_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_handoff_valid |-> !held_r[i_handoff_ent] && !i_replaying[i_handoff_ent])
  else $error("dbl_mshr_chain: second write-back entry handed to one miss entry");

  a_held_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replay_load && held_r[replay_pick] |-> (cursor_r[replay_pick] == head_r[replay_pick]))
  else $error("dbl_mshr_chain: reserved replay other than the primary");
`endif

endmodule
