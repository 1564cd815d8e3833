// =============================================================================
// dbl_mshr_step.sv
// Miss-entry registers and phase steps
// =============================================================================

module dbl_mshr_step
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decisions
    input logic                    i_dec_valid,
    input dec_t                    i_dec,
    input logic [MISS_ENTRIES-1:0] i_dec_alloc,
    input logic [MISS_ENTRIES-1:0] i_dec_primary,
    input logic [MISS_ENTRIES-1:0] i_dec_wait,

    // Write-back entry handed to a waiting entry
    input  logic                    i_handoff_valid,
    input  ent_t                    i_handoff_ent,
    output logic [MISS_ENTRIES-1:0] o_resv_drop,

    // Waits
    input logic [MISS_ENTRIES-1:0] i_marked,
    input logic [MISS_ENTRIES-1:0] i_resolved,
    input logic [MISS_ENTRIES-1:0] i_wbb_clear,
    input logic [MISS_ENTRIES-1:0] i_wbb_err,

    // Write-back buffer state
    input logic [WBB_ENTRIES-1:0] i_wbb_busy,
    input logic [WBB_ENTRIES-1:0] i_wbb_filled,
    input logic                   i_wbb_new_valid,
    input wbb_t                   i_wbb_new_idx,
    input logic                   i_wbb_new_owned,
    input ent_t                   i_wbb_new_ent,
    input logic                   i_wbb_done_valid,
    input logic                   i_wbb_done_err,
    input logic                   i_wbb_done_owned,
    input ent_t                   i_wbb_done_ent,
    input logic                   i_wbb_req_grant,
    input wbb_t                   i_wbb_req_idx,
    input ent_t                   i_wbb_pick,

    // Reads
    input logic [MISS_ENTRIES-1:0] i_read_go,
    input logic                    i_ar_load,
    input logic [MISS_ENTRIES-1:0] i_ar_pick_vec,
    input logic                    i_r_take,
    input ent_t                    i_r_ent,
    input logic                    i_r_err,

    // Data store commands and releases
    input logic i_cmd_load,
    input ent_t i_cmd_pick,
    input logic i_cmd_take,
    input ent_t i_cmd_ent,
    input logic i_cmd_to_wb,
    input logic i_rel_load,
    input ent_t i_rel_pick,
    input ent_t i_rel_ent,
    input logic i_rel_done,

    // Retirement
    input logic i_retire_valid,
    input ent_t i_retire_ent,

    // Replay starts
    output logic  [MISS_ENTRIES-1:0] o_replay_start,
    output logic  [MISS_ENTRIES-1:0] o_push_front,

    // Entry state
    output logic       [MISS_ENTRIES-1:0]      o_active,
    output ent_phase_e                         o_phase      [MISS_ENTRIES],
    output ent_kind_e                          o_kind       [MISS_ENTRIES],
    output slot_t      [MISS_ENTRIES-1:0]      o_slot,
    output id_t        [MISS_ENTRIES-1:0]      o_id,
    output op_e                                o_op         [MISS_ENTRIES],
    output addr_t      [MISS_ENTRIES-1:0]      o_addr,
    output part_t      [MISS_ENTRIES-1:0]      o_part,
    output fptr_t      [MISS_ENTRIES-1:0]      o_fptr,
    output seq_t       [MISS_ENTRIES-1:0]      o_seq,
    output logic       [MISS_ENTRIES-1:0]      o_hold,
    output logic       [MISS_ENTRIES-1:0][1:0] o_gen,
    output logic       [MISS_ENTRIES-1:0]      o_replay_err,
    output logic       [MISS_ENTRIES-1:0]      o_rsp_err,
    output logic       [MISS_ENTRIES-1:0]      o_wait_err,
    output wbb_t                               o_own_idx    [MISS_ENTRIES],
    output logic       [MISS_ENTRIES-1:0]      o_read_err,
    output logic       [MISS_ENTRIES-1:0]      o_beat,
    output logic       [MISS_ENTRIES-1:0]      o_victim_wait
);

  // ---------------------------------------------------------------------------
  // Decision decode
  // ---------------------------------------------------------------------------

  function automatic ent_kind_e kind_of(input op_e op, input logic hit, input logic install,
                                        input logic full);
    ent_kind_e kind;
    if (op == OP_CLEAN_INV) begin
      kind = hit ? K_CI_HIT : K_CI_MISS;
    end else if (op == OP_READ) begin
      kind = install ? K_READ_FILL : K_READ_UNC;
    end else if (install) begin
      kind = full ? K_WR_FULL : K_WR_PART;
    end else begin
      kind = K_WR_UNC;
    end
    return kind;
  endfunction

  ent_kind_e dec_kind;
  logic      dec_hold;

  assign dec_kind = kind_of(i_dec.op, i_dec.hit, i_dec.install, i_dec.full);
  assign dec_hold = !(i_dec.kind inside {DEC_WBB_WAIT, DEC_REPLAY_WBB_WAIT})
                 && (i_dec.install || ((i_dec.op == OP_CLEAN_INV) && i_dec.hit));

  // The decode of kind and entry arrives as vectors. Entries match on the
  // address alone and a miss that does not install is uncached, so the domain
  // and uncached fields are not kept. Reservations are counted elsewhere.
  /* verilator lint_off UNUSEDSIGNAL */
  logic dec_unused;
  assign dec_unused = ^{
    i_dec_valid, i_dec.ent, i_dec.dom, i_dec.uncached, i_dec.wbb_take, i_dec.wbb_drop
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic       [MISS_ENTRIES-1:0]      active_r;
  logic       [MISS_ENTRIES-1:0]      active_nxt;
  ent_phase_e                         phase_r         [MISS_ENTRIES];
  ent_phase_e                         phase_nxt       [MISS_ENTRIES];
  ent_kind_e                          kind_r          [MISS_ENTRIES];
  ent_kind_e                          kind_nxt        [MISS_ENTRIES];
  slot_t      [MISS_ENTRIES-1:0]      slot_r;
  slot_t                              slot_nxt        [MISS_ENTRIES];
  id_t        [MISS_ENTRIES-1:0]      id_r;
  id_t                                id_nxt          [MISS_ENTRIES];
  op_e                                op_r            [MISS_ENTRIES];
  op_e                                op_nxt          [MISS_ENTRIES];
  addr_t      [MISS_ENTRIES-1:0]      addr_r;
  addr_t                              addr_nxt        [MISS_ENTRIES];
  part_t      [MISS_ENTRIES-1:0]      part_r;
  part_t                              part_nxt        [MISS_ENTRIES];
  fptr_t      [MISS_ENTRIES-1:0]      fptr_r;
  fptr_t                              fptr_nxt        [MISS_ENTRIES];
  seq_t       [MISS_ENTRIES-1:0]      seq_r;
  seq_t                               seq_nxt         [MISS_ENTRIES];
  logic       [MISS_ENTRIES-1:0]      hold_r;
  logic       [MISS_ENTRIES-1:0]      hold_nxt;
  logic       [MISS_ENTRIES-1:0][1:0] gen_r;
  logic       [MISS_ENTRIES-1:0][1:0] gen_nxt;
  logic       [MISS_ENTRIES-1:0]      replay_err_r;
  logic       [MISS_ENTRIES-1:0]      replay_err_nxt;
  logic       [MISS_ENTRIES-1:0]      rsp_err_r;
  logic       [MISS_ENTRIES-1:0]      rsp_err_nxt;
  logic       [MISS_ENTRIES-1:0]      wait_err_r;
  logic       [MISS_ENTRIES-1:0]      wait_err_nxt;
  logic       [MISS_ENTRIES-1:0]      own_busy_r;
  logic       [MISS_ENTRIES-1:0]      own_busy_nxt;
  logic       [MISS_ENTRIES-1:0]      own_err_r;
  logic       [MISS_ENTRIES-1:0]      own_err_nxt;
  wbb_t                               own_idx_r       [MISS_ENTRIES];
  wbb_t                               own_idx_nxt     [MISS_ENTRIES];
  logic       [MISS_ENTRIES-1:0]      read_err_r;
  logic       [MISS_ENTRIES-1:0]      read_err_nxt;
  logic       [MISS_ENTRIES-1:0]      beat_r;
  logic       [MISS_ENTRIES-1:0]      beat_nxt;
  logic       [MISS_ENTRIES-1:0]      victim_wait_r;
  logic       [MISS_ENTRIES-1:0]      victim_wait_nxt;
  wbb_t                               victim_idx_r    [MISS_ENTRIES];
  wbb_t                               victim_idx_nxt  [MISS_ENTRIES];

  logic       [MISS_ENTRIES-1:0]      replay_start;
  logic       [MISS_ENTRIES-1:0]      push_front;
  logic       [MISS_ENTRIES-1:0]      handoff;
  logic       [MISS_ENTRIES-1:0]      resv_drop;

  // ---------------------------------------------------------------------------
  // Phase steps
  // ---------------------------------------------------------------------------

  always_comb begin
    logic last_beat;
    logic entry_err;

    last_beat = 1'b0;
    entry_err = 1'b0;

    for (int t = 0; t < MISS_ENTRIES; t++) begin
      active_nxt[t]      = active_r[t];
      phase_nxt[t]       = phase_r[t];
      kind_nxt[t]        = kind_r[t];
      slot_nxt[t]        = slot_r[t];
      id_nxt[t]          = id_r[t];
      op_nxt[t]          = op_r[t];
      addr_nxt[t]        = addr_r[t];
      part_nxt[t]        = part_r[t];
      fptr_nxt[t]        = fptr_r[t];
      seq_nxt[t]         = seq_r[t];
      hold_nxt[t]        = hold_r[t];
      gen_nxt[t]         = gen_r[t];
      replay_err_nxt[t]  = replay_err_r[t];
      rsp_err_nxt[t]     = rsp_err_r[t];
      wait_err_nxt[t]    = wait_err_r[t];
      own_busy_nxt[t]    = own_busy_r[t];
      own_err_nxt[t]     = own_err_r[t];
      own_idx_nxt[t]     = own_idx_r[t];
      read_err_nxt[t]    = read_err_r[t];
      beat_nxt[t]        = beat_r[t];
      victim_wait_nxt[t] = victim_wait_r[t];
      victim_idx_nxt[t]  = victim_idx_r[t];
      replay_start[t]    = 1'b0;
      push_front[t]      = 1'b0;
      handoff[t]         = i_handoff_valid && (i_handoff_ent == ent_t'(t));
      resv_drop[t]       = 1'b0;
      entry_err          = 1'b0;

      // Write-back waits
      if (i_wbb_err[t] && (phase_r[t] == P_WAIT)) begin
        wait_err_nxt[t] = 1'b1;
      end

      if (i_wbb_done_valid && i_wbb_done_owned && (i_wbb_done_ent == ent_t'(t))) begin
        own_busy_nxt[t] = 1'b0;
        own_err_nxt[t]  = own_err_r[t] || i_wbb_done_err;
      end

      // New primary
      if (i_dec_alloc[t] || i_dec_primary[t]) begin
        active_nxt[t]      = 1'b1;
        phase_nxt[t]       = P_WAIT;
        kind_nxt[t]        = dec_kind;
        slot_nxt[t]        = i_dec.slot;
        id_nxt[t]          = i_dec.id;
        op_nxt[t]          = i_dec.op;
        addr_nxt[t]        = i_dec.addr;
        fptr_nxt[t]        = i_dec.fptr;
        seq_nxt[t]         = i_dec.seq;
        hold_nxt[t]        = dec_hold;
        rsp_err_nxt[t]     = 1'b0;
        wait_err_nxt[t]    = 1'b0;
        own_busy_nxt[t]    = 1'b0;
        own_err_nxt[t]     = 1'b0;
        read_err_nxt[t]    = 1'b0;
        beat_nxt[t]        = 1'b0;
        victim_wait_nxt[t] = 1'b0;
      end

      // A fill must not overtake the DC_VICTIM of its own entry, so a read
      // waits until the victim's WBB entry holds its data.
      if (victim_wait_r[t] && (i_wbb_filled[victim_idx_r[t]] || !i_wbb_busy[victim_idx_r[t]])) begin
        victim_wait_nxt[t] = 1'b0;
      end
      if (i_wbb_new_valid && !i_wbb_new_owned && (i_wbb_new_ent == ent_t'(t))) begin
        victim_wait_nxt[t] = 1'b1;
        victim_idx_nxt[t]  = i_wbb_new_idx;
      end

      // Only a fresh allocation clears the chain's error. A replay primary keeps
      // it for the waiters behind it, and while it is set only a walker's
      // replay can become the primary.
      if (i_dec_alloc[t]) begin
        part_nxt[t]       = i_dec.part;
        gen_nxt[t]        = '0;
        replay_err_nxt[t] = 1'b0;
      end

      if (i_dec_primary[t]) begin
        gen_nxt[t] = gen_r[t] + 2'd1;
      end

      // The install engine takes an owned entry after the decision, so the
      // set wins over the clear above.
      if (i_wbb_new_valid && i_wbb_new_owned && (i_wbb_new_ent == ent_t'(t))) begin
        own_busy_nxt[t] = 1'b1;
        own_idx_nxt[t]  = i_wbb_new_idx;
      end

      // Phase steps
      case (phase_r[t])
        P_WAIT: begin
          if (!i_dec_primary[t]) begin
            case (kind_r[t])
              K_WR_FULL: begin
                if (i_marked[t]) begin
                  replay_start[t] = 1'b1;
                end
              end
              K_CI_HIT: begin
                if (i_marked[t] && !own_busy_r[t]) begin
                  phase_nxt[t]   = P_RSP;
                  rsp_err_nxt[t] = own_err_r[t];
                end
              end
              K_CI_MISS: begin
                if (i_resolved[t] && i_wbb_clear[t]) begin
                  phase_nxt[t]   = P_RSP;
                  rsp_err_nxt[t] = wait_err_r[t];
                end
              end
              K_WR_UNC: begin
                if (i_resolved[t] && i_wbb_clear[t]) begin
                  phase_nxt[t]   = wait_err_r[t] ? P_RSP : P_WBALLOC;
                  rsp_err_nxt[t] = wait_err_r[t];
                  resv_drop[t]   = wait_err_r[t];
                end
              end
              default: begin
                if (i_read_go[t] && i_ar_load && i_ar_pick_vec[t]) begin
                  phase_nxt[t] = P_RDATA;
                  beat_nxt[t]  = 1'b0;
                end else if (i_resolved[t] && i_wbb_clear[t] && !victim_wait_r[t]) begin
                  phase_nxt[t]   = wait_err_r[t] ? P_RSP : P_AR;
                  rsp_err_nxt[t] = wait_err_r[t];
                end
              end
            endcase
          end
        end

        P_AR: begin
          if (i_ar_load && i_ar_pick_vec[t]) begin
            phase_nxt[t] = P_RDATA;
            beat_nxt[t]  = 1'b0;
          end
        end

        P_RDATA: begin
          if (i_r_take && (i_r_ent == ent_t'(t))) begin
            last_beat       = beat_r[t];
            beat_nxt[t]     = !beat_r[t];
            read_err_nxt[t] = i_r_err;
            if (last_beat) begin
              entry_err = i_r_err;
              if (i_r_err && hold_r[t]) begin
                phase_nxt[t] = P_REL;
              end else begin
                replay_start[t] = 1'b1;
              end
              replay_err_nxt[t] = i_r_err;
              push_front[t]     = (kind_r[t] == K_WR_PART);
            end
          end
        end

        P_WBALLOC: begin
          if (i_wbb_req_grant && (i_wbb_pick == ent_t'(t))) begin
            phase_nxt[t]    = P_TOWB;
            own_busy_nxt[t] = 1'b1;
            own_idx_nxt[t]  = i_wbb_req_idx;
          end
        end

        P_BWAIT: begin
          if (!own_busy_r[t]) begin
            phase_nxt[t]   = P_RSP;
            rsp_err_nxt[t] = own_err_r[t];
          end
        end

        P_TOWB, P_RSP: begin
          if (i_cmd_load && (i_cmd_pick == ent_t'(t))) begin
            phase_nxt[t] = P_CMD;
          end
        end

        P_CMD: begin
          if (i_cmd_take && (i_cmd_ent == ent_t'(t))) begin
            if (i_cmd_to_wb) begin
              phase_nxt[t] = P_BWAIT;
            end else if (rsp_err_r[t] && hold_r[t] && (kind_r[t] != K_CI_HIT)) begin
              phase_nxt[t]      = P_REL;
              replay_err_nxt[t] = 1'b1;
            end else begin
              replay_start[t]   = 1'b1;
              replay_err_nxt[t] = replay_err_r[t] || rsp_err_r[t];
            end
          end
        end

        P_REL: begin
          if (i_rel_load && (i_rel_pick == ent_t'(t))) begin
            phase_nxt[t] = P_RELWAIT;
          end
        end

        P_RELWAIT: begin
          if (i_rel_done && (i_rel_ent == ent_t'(t))) begin
            hold_nxt[t]     = 1'b0;
            replay_start[t] = 1'b1;
          end
        end

        // The primary replays first, holding the entry handed to it
        P_RESV: begin
          if (handoff[t]) begin
            push_front[t]   = 1'b1;
            replay_start[t] = 1'b1;
          end
        end

        default: begin
        end
      endcase

      if (replay_start[t]) begin
        phase_nxt[t] = P_REPLAY;
      end

      if (i_dec_primary[t]) begin
        phase_nxt[t] = P_WAIT;
      end

      if (i_dec_wait[t]) begin
        phase_nxt[t] = P_RESV;
      end

      if (entry_err) begin
        replay_err_nxt[t] = 1'b1;
      end

      // Retirement
      if (i_retire_valid && (i_retire_ent == ent_t'(t))) begin
        active_nxt[t] = 1'b0;
        phase_nxt[t]  = P_IDLE;
        hold_nxt[t]   = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= '0;
      hold_r        <= '0;
      replay_err_r  <= '0;
      rsp_err_r     <= '0;
      wait_err_r    <= '0;
      own_busy_r    <= '0;
      own_err_r     <= '0;
      read_err_r    <= '0;
      beat_r        <= '0;
      victim_wait_r <= '0;
      gen_r         <= '0;
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        phase_r[t] <= P_IDLE;
        kind_r[t]  <= K_READ_FILL;
      end
    end else begin
      active_r      <= active_nxt;
      hold_r        <= hold_nxt;
      replay_err_r  <= replay_err_nxt;
      rsp_err_r     <= rsp_err_nxt;
      wait_err_r    <= wait_err_nxt;
      own_busy_r    <= own_busy_nxt;
      own_err_r     <= own_err_nxt;
      read_err_r    <= read_err_nxt;
      beat_r        <= beat_nxt;
      victim_wait_r <= victim_wait_nxt;
      gen_r         <= gen_nxt;
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        phase_r[t] <= phase_nxt[t];
        kind_r[t]  <= kind_nxt[t];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      slot_r[t]       <= slot_nxt[t];
      id_r[t]         <= id_nxt[t];
      op_r[t]         <= op_nxt[t];
      addr_r[t]       <= addr_nxt[t];
      part_r[t]       <= part_nxt[t];
      fptr_r[t]       <= fptr_nxt[t];
      seq_r[t]        <= seq_nxt[t];
      own_idx_r[t]    <= own_idx_nxt[t];
      victim_idx_r[t] <= victim_idx_nxt[t];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign o_replay_start = replay_start;
  assign o_push_front   = push_front;
  assign o_resv_drop    = resv_drop;
  assign o_active       = active_r;
  assign o_phase        = phase_r;
  assign o_kind         = kind_r;
  assign o_slot         = slot_r;
  assign o_id           = id_r;
  assign o_op           = op_r;
  assign o_addr         = addr_r;
  assign o_part         = part_r;
  assign o_fptr         = fptr_r;
  assign o_seq          = seq_r;
  assign o_hold         = hold_r;
  assign o_gen          = gen_r;
  assign o_replay_err   = replay_err_r;
  assign o_rsp_err      = rsp_err_r;
  assign o_wait_err     = wait_err_r;
  assign o_own_idx      = own_idx_r;
  assign o_read_err     = read_err_r;
  assign o_beat         = beat_r;
  assign o_victim_wait  = victim_wait_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A primary answered with an error never retires holding the entry it
  // installed, whether the fill or a write-back it waited on failed.
  a_err_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retire_valid |-> !(hold_r[i_retire_ent] && (kind_r[i_retire_ent] != K_CI_HIT)
                         && (rsp_err_r[i_retire_ent] || read_err_r[i_retire_ent])))
  else $error("dbl_mshr_step: entry retired holding a failed install");

  a_handoff_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_handoff_valid |-> active_r[i_handoff_ent] && (phase_r[i_handoff_ent] == P_RESV)
                        && !i_dec_primary[i_handoff_ent])
  else $error("dbl_mshr_step: write-back entry handed to an entry that does not wait");

  a_wait_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_dec_wait != '0) |-> (i_dec_wait & ~(i_dec_alloc | i_dec_primary)) == '0)
  else $error("dbl_mshr_step: wait decision without its miss entry");

  a_alloc_err_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_dec_alloc & replay_err_nxt) == '0)
  else $error("dbl_mshr_step: entry allocated with the chain error set");

  // The waiters of a failed install replay only once its release is done, so
  // a walker replay never looks up the released tag
  logic [MISS_ENTRIES-1:0] early_replay;

  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      early_replay[t] = replay_start[t] && hold_r[t] && (kind_r[t] != K_CI_HIT)
                     && (rsp_err_r[t] || read_err_r[t]) && (phase_r[t] != P_RELWAIT);
    end
  end

  a_release_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) early_replay == '0)
  else $error("dbl_mshr_step: waiters of a failed install replay before its release");

  a_replay_start_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(push_front))
  else $error("dbl_mshr_step: two entries pushed a slot in one cycle");
`endif

endmodule
