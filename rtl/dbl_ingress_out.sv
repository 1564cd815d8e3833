// =============================================================================
// dbl_ingress_out.sv
// Admission record, output register and skid register
// =============================================================================

module dbl_ingress_out
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Grant and its slot
    input  logic                        i_grant_valid,
    input  logic  [PARTITIONS-1:0]      i_grant_onehot,
    input  logic                        i_grant_replay,
    input  slot_t                       i_grant_slot,
    input  logic  [  POOL_SLOTS-1:0]    i_grant_slot_onehot,
    output logic                        o_ready,

    // Replay fields per partition
    input  ent_t  [PARTITIONS-1:0]      i_replay_trk,
    input  logic  [PARTITIONS-1:0][1:0] i_replay_gen,
    input  logic  [PARTITIONS-1:0]      i_replay_err,
    input  logic  [PARTITIONS-1:0]      i_replay_wbb,

    // Slot table read
    output logic [POOL_SLOTS-1:0] o_read_onehot,
    input  req_t                  i_read_req,

    // Admitted request to the index stages
    output logic o_adm_valid,
    input  logic i_adm_ready,
    output req_t o_adm_req
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  typedef logic [POOL_SLOTS-1:0] slot_vec_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic run_r;
  logic out_valid_r;
  req_t out_req_r;
  logic skid_valid_r;
  req_t skid_req_r;

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------

  logic       take;
  logic       leave;
  req_t       record;
  ent_t       replay_trk;
  logic [1:0] replay_gen;
  logic       replay_err;
  logic       replay_wbb;

  assign take          = i_grant_valid;
  assign leave         = out_valid_r && i_adm_ready;
  assign o_read_onehot = i_grant_slot_onehot;

  always_comb begin
    replay_trk = '0;
    replay_gen = '0;
    replay_err = 1'b0;
    replay_wbb = 1'b0;
    for (int p = 0; p < PARTITIONS; p++) begin
      replay_trk |= i_replay_trk[p] & {ENT_W{i_grant_onehot[p]}};
      replay_gen |= i_replay_gen[p] & {2{i_grant_onehot[p]}};
      replay_err |= i_replay_err[p] && i_grant_onehot[p];
      replay_wbb |= i_replay_wbb[p] && i_grant_onehot[p];
    end
  end

  always_comb begin
    record          = i_read_req;
    record.slot     = i_grant_slot;
    record.replay   = i_grant_replay;
    record.ent      = i_grant_replay ? replay_trk : '0;
    record.gen      = i_grant_replay ? replay_gen : '0;
    record.err      = i_grant_replay && replay_err;
    record.wbb_held = i_grant_replay && replay_wbb;
  end

  // ---------------------------------------------------------------------------
  // Output and skid registers
  // ---------------------------------------------------------------------------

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

  assign o_ready        = run_r && !skid_valid_r;
  assign o_adm_valid    = out_valid_r;
  assign o_adm_req      = out_req_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_adm_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid && !i_adm_ready |=> o_adm_valid && $stable(
      o_adm_req
  ));

  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_valid |-> o_ready);

  a_grant_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant_valid |-> $onehot(i_grant_slot_onehot) && i_grant_slot_onehot[i_grant_slot]);
`endif

endmodule
