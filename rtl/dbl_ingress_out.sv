// =============================================================================
// dbl_ingress_out.sv
// Admission record, output register and skid register
// =============================================================================

module dbl_ingress_out
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Grant
    input logic                   i_grant_valid,
    input slot_t                  i_grant_slot,
    input logic  [POOL_SLOTS-1:0] i_grant_slot_onehot,

    // Replays from the trackers
    input  logic        i_replay_valid,
    output logic        o_replay_ready,
    input  slot_t       i_replay_slot,
    input  ent_t        i_replay_trk,
    input  logic  [1:0] i_replay_gen,
    input  logic        i_replay_err,

    // Internal operation taken
    input logic  i_int_take,
    input slot_t i_int_slot,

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
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic slot_vec_t decode_slot(slot_t slot);
    decode_slot = slot_vec_t'(1) << slot;
  endfunction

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

  logic replay_take;
  logic take;
  logic leave;
  req_t record;

  assign replay_take   = i_replay_valid && o_replay_ready;
  assign take          = replay_take || i_grant_valid || i_int_take;
  assign leave         = out_valid_r && i_adm_ready;
  // The grant is empty while a replay or an internal operation is taken, and
  // an internal operation waits while a replay is offered, so the three
  // selects are merged.
  assign o_read_onehot = i_grant_slot_onehot | (i_replay_valid ? decode_slot(i_replay_slot) : '0) |
                         (i_int_take ? decode_slot(i_int_slot) : '0);

  always_comb begin
    record        = i_read_req;
    record.slot   = i_grant_slot | (i_replay_valid ? i_replay_slot : '0) |
                    (i_int_take ? i_int_slot : '0);
    record.replay = i_replay_valid;
    record.ent    = i_replay_valid ? i_replay_trk : '0;
    record.gen    = i_replay_valid ? i_replay_gen : '0;
    record.err    = i_replay_valid && i_replay_err;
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

  assign o_replay_ready = run_r && !skid_valid_r;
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

  a_replay_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_replay_valid && !o_replay_ready |=> i_replay_valid && $stable(
      i_replay_slot
  ));

  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant_valid |-> o_replay_ready && !i_replay_valid && !i_int_take);

  a_int_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_int_take |-> o_replay_ready && !i_replay_valid);
`endif

endmodule
