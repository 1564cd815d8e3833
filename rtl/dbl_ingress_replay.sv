// =============================================================================
// dbl_ingress_replay.sv
// Replay buffers, one per partition
// =============================================================================

module dbl_ingress_replay
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Replays from the miss entries, with the partition of their slot
    input  logic        i_replay_valid,
    output logic        o_replay_ready,
    input  slot_t       i_replay_slot,
    input  ent_t        i_replay_trk,
    input  logic  [1:0] i_replay_gen,
    input  logic        i_replay_err,
    input  logic        i_replay_wbb,
    input  part_t       i_replay_part,

    // Walker slots
    input logic [POOL_SLOTS-1:0] i_slot_internal,

    // Replays that may be admitted, per partition
    output logic  [PARTITIONS-1:0]      o_ready_part,
    output slot_t [PARTITIONS-1:0]      o_slot,
    output ent_t  [PARTITIONS-1:0]      o_trk,
    output logic  [PARTITIONS-1:0][1:0] o_gen,
    output logic  [PARTITIONS-1:0]      o_err,
    output logic  [PARTITIONS-1:0]      o_wbb,

    // Replay admitted
    input logic                  i_take_valid,
    input logic [PARTITIONS-1:0] i_take_onehot,

    // Nothing held
    output logic o_empty
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  typedef logic [PARTITIONS-1:0] part_vec_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  // Input register
  logic                       in_valid_r;
  slot_t                      in_slot_r;
  ent_t                       in_trk_r;
  logic      [           1:0] in_gen_r;
  logic                       in_err_r;
  logic                       in_wbb_r;
  part_t                      in_part_r;

  // Partition buffers
  part_vec_t                  buf_valid_r;
  slot_t     [PARTITIONS-1:0] buf_slot_r;
  ent_t      [PARTITIONS-1:0] buf_trk_r;
  logic      [PARTITIONS-1:0][1:0] buf_gen_r;
  part_vec_t                  buf_err_r;
  part_vec_t                  buf_wbb_r;
  part_vec_t                  buf_dep_r  [PARTITIONS];
  part_vec_t                  ready_r;

  // ---------------------------------------------------------------------------
  // Input register to partition buffer
  // ---------------------------------------------------------------------------

  logic      move;
  part_vec_t move_onehot;
  part_vec_t taken;
  part_vec_t same_entry;

  // The input register waits only while its own partition's buffer is full,
  // so a partition waiting for its turn holds back the replays behind it for
  // at most that turn.
  assign move        = in_valid_r && !buf_valid_r[in_part_r];
  assign move_onehot = move ? part_vec_t'(1) << in_part_r : '0;
  assign taken       = i_take_valid ? i_take_onehot : '0;

  assign o_replay_ready = !in_valid_r || move;

  // Replays of one miss entry must reach the decision in the order offered.
  // A buffered replay waits for every older buffered replay of its entry.
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      same_entry[p] = buf_valid_r[p] && !taken[p] && (buf_trk_r[p] == in_trk_r);
    end
  end

  // The replays that may be admitted are registered, so the dependency check
  // stays out of the arbitration path.
  part_vec_t buf_valid_nxt;
  part_vec_t buf_dep_nxt [PARTITIONS];
  part_vec_t ready_nxt;

  always_comb begin
    buf_valid_nxt = (buf_valid_r & ~taken) | move_onehot;
    for (int p = 0; p < PARTITIONS; p++) begin
      buf_dep_nxt[p] = move_onehot[p] ? same_entry : (buf_dep_r[p] & ~taken);
      ready_nxt[p]   = buf_valid_nxt[p] && !(|(buf_dep_nxt[p] & buf_valid_nxt));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r  <= 1'b0;
      buf_valid_r <= '0;
      ready_r     <= '0;
      for (int p = 0; p < PARTITIONS; p++) buf_dep_r[p] <= '0;
    end else begin
      if (o_replay_ready) in_valid_r <= i_replay_valid;
      buf_valid_r <= buf_valid_nxt;
      ready_r     <= ready_nxt;
      for (int p = 0; p < PARTITIONS; p++) buf_dep_r[p] <= buf_dep_nxt[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_replay_ready && i_replay_valid) begin
      in_slot_r <= i_replay_slot;
      in_trk_r  <= i_replay_trk;
      in_gen_r  <= i_replay_gen;
      in_err_r  <= i_replay_err;
      in_wbb_r  <= i_replay_wbb;
      in_part_r <= i_replay_part;
    end
    for (int p = 0; p < PARTITIONS; p++) begin
      if (move_onehot[p]) begin
        buf_slot_r[p] <= in_slot_r;
        buf_trk_r[p]  <= in_trk_r;
        buf_gen_r[p]  <= in_gen_r;
        buf_err_r[p]  <= in_err_r && !i_slot_internal[in_slot_r];
        buf_wbb_r[p]  <= in_wbb_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign o_ready_part = ready_r;
  assign o_slot  = buf_slot_r;
  assign o_trk   = buf_trk_r;
  assign o_gen   = buf_gen_r;
  assign o_err   = buf_err_r;
  assign o_wbb   = buf_wbb_r;
  assign o_empty = !in_valid_r && (buf_valid_r == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_replay_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_replay_valid && !o_replay_ready |=> i_replay_valid && $stable(
      {i_replay_slot, i_replay_trk, i_replay_gen, i_replay_err, i_replay_wbb}
  ));

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_valid |-> $onehot(i_take_onehot) && ((i_take_onehot & o_ready_part) == i_take_onehot));

  logic ready_ok;

  always_comb begin
    ready_ok = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) begin
      if (ready_r[p] != (buf_valid_r[p] && !(|(buf_dep_r[p] & buf_valid_r)))) ready_ok = 1'b0;
    end
  end

  a_ready_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_ok);

  a_dep_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    move |-> (same_entry & ~buf_valid_r) == '0);

  // The oldest buffered replay of an entry is never held back
  logic dep_cycle_free;

  always_comb begin
    dep_cycle_free = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) begin
      for (int q = 0; q < PARTITIONS; q++) begin
        if (buf_valid_r[p] && buf_valid_r[q] && buf_dep_r[p][q] && buf_dep_r[q][p]) begin
          dep_cycle_free = 1'b0;
        end
      end
    end
  end

  a_dep_acyclic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dep_cycle_free);

  logic walker_err_free;

  always_comb begin
    walker_err_free = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) begin
      if (buf_valid_r[p] && buf_err_r[p] && i_slot_internal[buf_slot_r[p]]) walker_err_free = 1'b0;
    end
  end

  a_walker_no_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walker_err_free);

`endif

endmodule
