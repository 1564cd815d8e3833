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

    // Admission holds
    input  logic [PARTITIONS-1:0] i_part_hold,
    input  logic                  i_adm_stop,
    output logic                  o_ingress_idle,

    // Internal Clean-Invalidate from the region walker
    input  logic                  i_walk_op_valid,
    output logic                  o_walk_op_ready,
    input  addr_t                 i_walk_op_addr,
    input  dom_t                  i_walk_op_dom,
    output logic                  o_walk_op_done,
    output logic [POOL_SLOTS-1:0] o_slot_internal,

    // Replays from the trackers
    input  logic        i_replay_valid,
    output logic        o_replay_ready,
    input  slot_t       i_replay_slot,
    input  ent_t        i_replay_trk,
    input  logic  [1:0] i_replay_gen,
    input  logic        i_replay_err,
    input  logic        i_replay_wbb,

    // Admitted request to the index stages
    output logic o_adm_valid,
    input  logic i_adm_ready,
    output req_t o_adm_req,

    // Miss-entry returns
    input logic  i_credit_valid,
    input part_t i_credit_part,
    input logic  i_ent_free_valid,
    input part_t i_ent_free_part,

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
  // Types
  // ---------------------------------------------------------------------------

  typedef logic [POOL_SLOTS-1:0] slot_vec_t;
  typedef logic [PARTITIONS-1:0] part_vec_t;

  // ---------------------------------------------------------------------------
  // Request port and slot pool
  // ---------------------------------------------------------------------------

  logic      first;
  logic      last;
  slot_t     alloc_slot;
  slot_t     beat_slot;
  part_t     req_part;
  logic      req_read;
  slot_vec_t addr_match;
  slot_vec_t slot_read;
  slot_vec_t read_onehot;
  req_t      read_req;
  slot_vec_t free;
  logic      int_valid;
  slot_t     int_slot;
  part_t     int_part;
  part_vec_t int_onehot;
  logic      int_take;
  part_t     replay_part;

  // Grant and entry quota
  logic      grant_valid;
  logic      grant_replay;
  part_vec_t grant_onehot;
  logic      int_ok;

  dbl_ingress_pool u_pool (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (o_req_ready),
      .i_req_op        (i_req_op),
      .i_req_addr      (i_req_addr),
      .i_req_domain    (i_req_domain),
      .i_req_id        (i_req_id),
      .i_req_data      (i_req_data),
      .i_req_be        (i_req_be),
      .i_req_last      (i_req_last),
      .i_enable        (i_enable),
      .i_walk_op_valid (i_walk_op_valid),
      .o_walk_op_ready (o_walk_op_ready),
      .i_walk_op_addr  (i_walk_op_addr),
      .i_walk_op_dom   (i_walk_op_dom),
      .o_walk_op_done  (o_walk_op_done),
      .o_int_valid     (int_valid),
      .o_int_slot      (int_slot),
      .o_int_part      (int_part),
      .o_int_onehot    (int_onehot),
      .i_int_take      (int_take),
      .o_slot_internal (o_slot_internal),
      .i_dom_part      (i_dom_part),
      .o_first         (first),
      .o_last          (last),
      .o_alloc_slot    (alloc_slot),
      .o_beat_slot     (beat_slot),
      .o_req_part      (req_part),
      .o_req_read      (req_read),
      .o_addr_match    (addr_match),
      .o_slot_read     (slot_read),
      .i_read_onehot   (read_onehot),
      .o_read_req      (read_req),
      .i_rsp_done_valid(i_rsp_done_valid),
      .i_rsp_done_slot (i_rsp_done.slot),
      .i_pool_rd_en    (i_pool_rd_en),
      .i_pool_rd_slot  (i_pool_rd_slot),
      .o_pool_rd_data  (o_pool_rd_data),
      .o_pool_rd_be    (o_pool_rd_be),
      .o_free          (free),
      .i_replay_slot   (i_replay_slot),
      .o_replay_part   (replay_part),
      .o_malformed     (o_malformed)
  );

  // ---------------------------------------------------------------------------
  // Replays
  // ---------------------------------------------------------------------------

  part_vec_t                       replay_ready_part;
  slot_t     [PARTITIONS-1:0]      replay_slot;
  ent_t      [PARTITIONS-1:0]      replay_trk;
  logic      [PARTITIONS-1:0][1:0] replay_gen;
  part_vec_t                       replay_err;
  part_vec_t                       replay_wbb;
  logic                            replay_empty;

  dbl_ingress_replay u_replay (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_replay_valid (i_replay_valid),
      .o_replay_ready (o_replay_ready),
      .i_replay_slot  (i_replay_slot),
      .i_replay_trk   (i_replay_trk),
      .i_replay_gen   (i_replay_gen),
      .i_replay_err   (i_replay_err),
      .i_replay_wbb   (i_replay_wbb),
      .i_replay_part  (replay_part),
      .i_slot_internal(o_slot_internal),
      .o_ready_part   (replay_ready_part),
      .o_slot         (replay_slot),
      .o_trk          (replay_trk),
      .o_gen          (replay_gen),
      .o_err          (replay_err),
      .o_wbb          (replay_wbb),
      .i_take_valid   (grant_replay),
      .i_take_onehot  (grant_onehot),
      .o_empty        (replay_empty)
  );

  // ---------------------------------------------------------------------------
  // Partition queues
  // ---------------------------------------------------------------------------

  part_vec_t queue_valid;
  part_vec_t head_blocked;
  part_vec_t head_read;
  slot_t     grant_slot;
  slot_vec_t grant_slot_onehot;
  slot_vec_t pending;
  part_vec_t first_valid;
  slot_t     [PARTITIONS-1:0] first_slot;
  part_vec_t int_ready;

  // A partition's replay goes first, then an internal operation charged to it
  assign int_ready = (int_valid && int_ok) ? int_onehot : '0;
  assign first_valid = replay_ready_part | int_ready;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      first_slot[p] = replay_ready_part[p] ? replay_slot[p] : int_slot;
    end
  end

  dbl_ingress_queue u_queue (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_first            (first),
      .i_last             (last),
      .i_alloc_slot       (alloc_slot),
      .i_beat_slot        (beat_slot),
      .i_req_part         (req_part),
      .i_req_read         (req_read),
      .i_addr_match       (addr_match),
      .i_slot_read        (slot_read),
      .o_queue_valid      (queue_valid),
      .o_head_blocked     (head_blocked),
      .o_head_read        (head_read),
      .i_first_valid      (first_valid),
      .i_first_slot       (first_slot),
      .i_grant_valid      (grant_valid),
      .i_grant_onehot     (grant_onehot),
      .o_grant_slot       (grant_slot),
      .o_grant_slot_onehot(grant_slot_onehot),
      .o_pending          (pending)
  );

  // ---------------------------------------------------------------------------
  // Miss-entry counts
  // ---------------------------------------------------------------------------

  part_vec_t quota_ok;
  part_vec_t below_max;
  logic      charge_reserved;
  part_vec_t below_min;
  logic      all_free;
  logic      charge_valid;
  part_vec_t charge_onehot;

  // A new request or an internal operation takes an entry at its grant, and
  // a replay keeps its own. The internal operation is granted in the turn of
  // the partition its domain had when the walker handed it over.
  assign charge_valid  = grant_valid && !grant_replay;
  assign charge_onehot = grant_onehot;

  dbl_ingress_credit u_credit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_part_min      (i_part_min),
      .i_part_max      (i_part_max),
      .i_charge_valid  (charge_valid),
      .i_charge_onehot (charge_onehot),
      .i_credit_valid  (i_credit_valid),
      .i_credit_part   (i_credit_part),
      .i_ent_free_valid(i_ent_free_valid),
      .i_ent_free_part (i_ent_free_part),
      .o_quota_ok      (quota_ok),
      .o_below_max     (below_max),
      .o_charge_reserved(charge_reserved),
      .o_int_ok        (int_ok),
      .o_below_min     (below_min),
      .o_all_free      (all_free)
  );

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  part_vec_t part_blocked;
  part_vec_t part_waiting;
  logic      out_ready;
  logic      int_waiting;

  // While an internal operation waits for a shared entry, only partitions
  // below their minimum are granted new requests, so the next shared entry
  // goes to it. Holds and the refresh stop apply to new requests only.
  assign int_waiting  = int_valid && !int_ok;
  assign part_blocked = i_part_hold | {PARTITIONS{i_adm_stop}} | (int_waiting ? ~below_min : '0);

  // A head that waits only for an entry or response room keeps its
  // partition in the round, including while an internal operation waits.
  assign part_waiting = (queue_valid & ~head_blocked & below_max & ~i_part_hold &
                         ~{PARTITIONS{i_adm_stop}}) | first_valid;

  dbl_ingress_arb u_arb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_part_weight   (i_part_weight),
      .i_queue_valid   (queue_valid),
      .i_head_blocked  (head_blocked),
      .i_head_read     (head_read),
      .i_quota_ok      (quota_ok),
      .i_part_blocked  (part_blocked),
      .i_part_waiting  (part_waiting),
      .i_first_replay  (replay_ready_part),
      .i_first_valid   (first_valid),
      .i_charge_reserved(charge_reserved),
      .i_out_ready     (out_ready),
      .i_rsp_done_valid(i_rsp_done_valid),
      .i_rsp_done_beats(i_rsp_done.beats),
      .o_grant_valid   (grant_valid),
      .o_grant_onehot  (grant_onehot),
      .o_grant_replay  (grant_replay),
      .o_grant_int     (int_take)
  );

  // ---------------------------------------------------------------------------
  // Admission output
  // ---------------------------------------------------------------------------

  dbl_ingress_out u_out (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_grant_valid      (grant_valid),
      .i_grant_onehot     (grant_onehot),
      .i_grant_replay     (grant_replay),
      .i_grant_slot       (grant_slot),
      .i_grant_slot_onehot(grant_slot_onehot),
      .o_ready            (out_ready),
      .i_replay_trk       (replay_trk),
      .i_replay_gen       (replay_gen),
      .i_replay_err       (replay_err),
      .i_replay_wbb       (replay_wbb),
      .o_read_onehot      (read_onehot),
      .i_read_req         (read_req),
      .o_adm_valid        (o_adm_valid),
      .i_adm_ready        (i_adm_ready),
      .o_adm_req          (o_adm_req)
  );

  // ---------------------------------------------------------------------------
  // Idle report
  // ---------------------------------------------------------------------------

  logic idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= all_free && !o_adm_valid && !i_replay_valid && replay_empty;
    end
  end

  assign o_ingress_idle = idle_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_release_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_done_valid |-> !free[i_rsp_done.slot] && !pending[i_rsp_done.slot]);

  a_pending_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending & free) == '0);

  a_replay_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_replay_valid |-> !free[i_replay_slot] && !pending[i_replay_slot]);

  a_internal_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_slot_internal & (pending | free)) == '0);

  a_int_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int_take |-> grant_valid && (grant_onehot == (part_vec_t'(1) << int_part)));

  a_walker_replay_no_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid && o_adm_req.replay && o_slot_internal[o_adm_req.slot] |-> !o_adm_req.err);
`endif

endmodule
