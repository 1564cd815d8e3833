// =============================================================================
// dbl_ingress_arb.sv
// Partition eligibility, weighted round-robin and response room
// =============================================================================

module dbl_ingress_arb
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic [PARTITIONS-1:0][3:0] i_part_weight,

    // Queue heads
    input logic [PARTITIONS-1:0] i_queue_valid,
    input logic [PARTITIONS-1:0] i_head_blocked,
    input logic [PARTITIONS-1:0] i_head_read,

    // Partitions that may take a credit, and partitions held back
    input logic [PARTITIONS-1:0] i_quota_ok,
    input logic [PARTITIONS-1:0] i_part_blocked,

    // Partitions whose head waits only for an entry or response room
    input logic [PARTITIONS-1:0] i_part_waiting,

    // Partitions with a replay, or a replay or internal operation, to admit
    input logic [PARTITIONS-1:0] i_first_replay,
    input logic [PARTITIONS-1:0] i_first_valid,

    // The grant takes an entry reserved by its partition's minimum
    input logic i_charge_reserved,

    // Output stage free
    input logic i_out_ready,

    // Response room returns
    input logic       i_rsp_done_valid,
    input logic [1:0] i_rsp_done_beats,

    // Grant, and what it admits
    output logic                  o_grant_valid,
    output logic [PARTITIONS-1:0] o_grant_onehot,
    output logic                  o_grant_replay,
    output logic                  o_grant_int
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  typedef logic [PARTITIONS-1:0] part_vec_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic      [PARTITIONS-1:0][3:0] tokens_r;
  part_vec_t                       after_mask_r;
  logic      [    ROOM_W-1:0]      room_r;
  logic                            room_two_r;
  logic                            room_one_r;

  logic                            grant_any;
  logic                            grant_new;
  logic                            grant_first;
  logic                            grant_replay;
  part_vec_t                       grant_onehot;
  logic                            grant_read;
  logic                            grant_one;
  logic                            grant_two;

  // ---------------------------------------------------------------------------
  // Response room
  // ---------------------------------------------------------------------------

  logic      [    ROOM_W-1:0]      room_base;
  logic      [    ROOM_W-1:0]      room_nxt;
  logic      [             4:1]    room_least;
  logic                            room_one_pick;
  logic                            room_two_pick;

  // The grant arrives late, so the room and its flags are formed for no
  // grant, a one-beat grant and a two-beat grant, and the grant only selects.
  assign room_base = room_r + (i_rsp_done_valid ? ROOM_W'(i_rsp_done_beats) : '0);

  always_comb begin
    for (int k = 1; k <= 4; k++) room_least[k] = room_base >= ROOM_W'(k);
  end

  // The select is an AND-OR, because a mux of the three differences lets
  // synthesis share one subtractor and put the grant on its carry chain.
  logic [ROOM_W-1:0] room_less_one;
  logic [ROOM_W-1:0] room_less_two;
  logic              grant_none;

  assign room_less_one = room_base - ROOM_W'(1);
  assign room_less_two = room_base - ROOM_W'(2);
  assign grant_none = !grant_one && !grant_two;

  assign room_nxt = ({ROOM_W{grant_none}} & room_base) |
                    ({ROOM_W{grant_one}} & room_less_one) |
                    ({ROOM_W{grant_two}} & room_less_two);

  assign room_one_pick = (grant_none && room_least[1]) || (grant_one && room_least[2]) ||
                         (grant_two && room_least[3]);
  assign room_two_pick = (grant_none && room_least[2]) || (grant_one && room_least[3]) ||
                         (grant_two && room_least[4]);

  // The room flags are registered to keep the compare out of the arbiter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r     <= ROOM_W'(RSP_ROOM);
      room_two_r <= RSP_ROOM >= 2;
      room_one_r <= RSP_ROOM != 0;
    end else begin
      room_r     <= room_nxt;
      room_two_r <= room_two_pick;
      room_one_r <= room_one_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Eligibility
  // ---------------------------------------------------------------------------

  // A replay or internal operation of a partition goes ahead of its new
  // requests and needs neither an entry of the quota nor room.
  part_vec_t eligible_new;
  part_vec_t eligible;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      eligible_new[p] = i_queue_valid[p] && i_quota_ok[p] && !i_head_blocked[p] &&
                        !i_part_blocked[p] && (i_head_read[p] ? room_two_r : room_one_r);
    end
  end

  assign eligible = eligible_new | i_first_valid;

  // ---------------------------------------------------------------------------
  // Weighted round-robin
  // ---------------------------------------------------------------------------

  part_vec_t with_tokens;
  part_vec_t has_tokens;
  logic      any_tokens;
  logic      grant_enable;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      has_tokens[p]  = tokens_r[p] != 4'd0;
      with_tokens[p] = eligible[p] && has_tokens[p];
    end
  end

  assign any_tokens = |with_tokens;

  // The pick order depends on registers only, so it is formed as a matrix
  // of partition pairs ahead of eligibility, and the grant is one masked
  // reduction deep.
  logic      [PARTITIONS-1:0][1:0] pick_class;
  part_vec_t                       pick_before[PARTITIONS];

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      pick_class[p] = {!has_tokens[p], !after_mask_r[p]};
    end

    for (int p = 0; p < PARTITIONS; p++) begin
      for (int q = 0; q < PARTITIONS; q++) begin
        pick_before[p][q] = (pick_class[q] < pick_class[p]) ||
                            ((pick_class[q] == pick_class[p]) && (q < p));
      end
    end

    for (int p = 0; p < PARTITIONS; p++) begin
      grant_onehot[p] = eligible[p] && !(|(eligible & pick_before[p]));
    end
  end

  // A grant from a reserved entry leaves the search start where it is, and so
  // does a replay, which takes no entry. Partitions above their minimum are
  // eligible only in the cycle a shared entry frees, and moving the start on
  // the grants between those cycles would hand every shared entry to the
  // lowest waiting partition.
  logic pointer_move;

  assign grant_enable = i_out_ready;
  assign grant_any    = grant_enable && (|eligible);
  assign grant_first  = |(grant_onehot & i_first_valid);
  assign grant_replay = grant_any && (|(grant_onehot & i_first_replay));
  assign grant_new    = grant_any && !grant_first;
  assign grant_read   = |(grant_onehot & i_head_read);

  // Room taken by the grant, from masks known ahead of it
  assign grant_one    = grant_enable && (|(grant_onehot & ~i_first_valid & ~i_head_read));
  assign grant_two    = grant_enable && (|(grant_onehot & ~i_first_valid & i_head_read));
  assign pointer_move = grant_any && !grant_replay && !i_charge_reserved;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r     <= '0;
      after_mask_r <= '1;
    end else if (grant_any) begin
      if (pointer_move) after_mask_r <= ~((grant_onehot << 1) - part_vec_t'(1));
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
  // Outputs
  // ---------------------------------------------------------------------------

  assign o_grant_valid  = grant_any;
  assign o_grant_onehot = grant_onehot;
  assign o_grant_replay = grant_replay;
  assign o_grant_int    = grant_any && grant_first && !grant_replay;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Shared grants to other partitions while a partition waits with tokens.
  // Each one is made in a cycle in which that partition is eligible too, so
  // the search start passes it within PARTITIONS - 1 of them. A shared grant
  // while its head lacks response room or is held back restarts the count.
  localparam int unsigned BYPASS_W = $clog2(PARTITIONS + 1);

  logic [PARTITIONS-1:0][BYPASS_W-1:0] bypass_r;
  logic                                bypass_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= '0;
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        logic room_short;
        room_short = i_head_read[p] ? !room_two_r : !room_one_r;
        if (!i_part_waiting[p] || (tokens_r[p] == 4'd0) || (grant_any && grant_onehot[p]) ||
            (pointer_move && !i_first_valid[p] && (room_short || i_part_blocked[p]))) begin
          bypass_r[p] <= '0;
        end else if (pointer_move) begin
          bypass_r[p] <= bypass_r[p] + BYPASS_W'(1);
        end
      end
    end
  end

  always_comb begin
    bypass_ok = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) bypass_ok &= bypass_r[p] < BYPASS_W'(PARTITIONS);
  end

  a_bypass_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass_ok);

  a_eligible_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (eligible & ~i_part_waiting) == '0);

  a_room_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_r <= ROOM_W'(RSP_ROOM));

  a_room_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (room_two_r == (room_r >= ROOM_W'(2))) && (room_one_r == (room_r != '0)));

  a_room_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_new |-> room_r >= (grant_read ? ROOM_W'(2) : ROOM_W'(1)));

  a_room_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (grant_one || grant_two) == grant_new && (grant_two == (grant_new && grant_read)));

  // Reference pick, four searches and the first nonempty one
  function automatic part_vec_t lowest_part(part_vec_t vec);
    for (int p = 0; p < PARTITIONS; p++) begin
      lowest_part[p] = vec[p] && !(|(vec & part_vec_t'((1 << p) - 1)));
    end
  endfunction

  part_vec_t tokens_upper;
  part_vec_t eligible_upper;
  part_vec_t pick_reference;

  assign tokens_upper   = with_tokens & after_mask_r;
  assign eligible_upper = eligible & after_mask_r;

  always_comb begin
    if (|tokens_upper) begin
      pick_reference = lowest_part(tokens_upper);
    end else if (any_tokens) begin
      pick_reference = lowest_part(with_tokens);
    end else if (|eligible_upper) begin
      pick_reference = lowest_part(eligible_upper);
    end else begin
      pick_reference = lowest_part(eligible);
    end
  end

  a_pick_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_onehot == pick_reference);

  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_any |-> $onehot(
      grant_onehot
  ) && ((grant_onehot & eligible) == grant_onehot));

  a_first_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_first_replay & ~i_first_valid) == '0);
`endif

endmodule
