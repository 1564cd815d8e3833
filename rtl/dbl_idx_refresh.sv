// =============================================================================
// dbl_idx_refresh.sv
// Key refresh sequencer
// =============================================================================

module dbl_idx_refresh
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requests
    input logic             i_clear_done,
    input logic             i_refresh_cmd,
    input logic [CNT_W-1:0] i_conflict_threshold,
    input logic [CNT_W-1:0] i_conflict_count,

    // Key store
    input  logic i_shadow_committed,
    output logic o_swap,

    // Quiesce
    output logic o_adm_stop,
    input  logic i_ingress_idle,
    output logic o_walk_all,
    input  logic i_walk_busy,
    input  logic i_wbb_empty,

    // Status
    output logic o_refresh_busy,
    output logic o_key_request,
    output logic o_conflict_clear,
    output logic o_refresh_done
);

  // The walker must raise walk_busy within this many cycles of walk_all.
  localparam int unsigned WALK_RISE_MAX = 4;

  typedef enum logic [3:0] {
    S_IDLE,
    S_CLEAR,
    S_KEY,
    S_STOP,
    S_DRAIN,
    S_WALK_START,
    S_WALK_RISE,
    S_WALK,
    S_WBB,
    S_SWAP,
    S_DONE
  } state_e;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic trip_r;
  logic trip_nxt;
  logic trip_seen_r;
  logic request;

  // Threshold compare registered, start on its rising edge
  assign trip_nxt = (i_conflict_threshold != '0) && (i_conflict_count >= i_conflict_threshold);

  // The count is cleared a cycle or more after conflict_clear, so a level
  // would start a second refresh. Only the rising edge counts.
  assign request  = i_refresh_cmd || (trip_r && !trip_seen_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trip_r      <= 1'b0;
      trip_seen_r <= 1'b0;
    end else begin
      trip_r      <= trip_nxt;
      trip_seen_r <= trip_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  state_e state_r;
  state_e state_nxt;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: begin
        if (request) begin
          state_nxt = S_CLEAR;
        end
      end
      S_CLEAR: begin
        if (i_clear_done) begin
          state_nxt = S_KEY;
        end
      end
      S_KEY: begin
        if (i_shadow_committed) begin
          state_nxt = S_STOP;
        end
      end
      S_STOP: begin
        state_nxt = S_DRAIN;
      end
      S_DRAIN: begin
        if (i_ingress_idle) begin
          state_nxt = S_WALK_START;
        end
      end
      S_WALK_START: begin
        if (!i_walk_busy) begin
          state_nxt = S_WALK_RISE;
        end
      end
      S_WALK_RISE: begin
        if (i_walk_busy) begin
          state_nxt = S_WALK;
        end
      end
      S_WALK: begin
        if (!i_walk_busy) begin
          state_nxt = S_WBB;
        end
      end
      S_WBB: begin
        if (i_wbb_empty) begin
          state_nxt = S_SWAP;
        end
      end
      S_SWAP: begin
        if (i_shadow_committed) begin
          state_nxt = S_DONE;
        end
      end
      S_DONE: begin
        state_nxt = S_IDLE;
      end
      default: begin
        state_nxt = S_IDLE;
      end
    endcase
  end

  // The admission stop is registered from the next state, so it keeps its
  // cycles and no state decode sits in front of the ingress grant.
  logic adm_stop_r;
  logic adm_stop_nxt;

  assign adm_stop_nxt = (state_nxt != S_IDLE) && (state_nxt != S_CLEAR) && (state_nxt != S_KEY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= S_IDLE;
      adm_stop_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      adm_stop_r <= adm_stop_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign o_refresh_busy   = (state_r != S_IDLE);
  assign o_key_request    = ((state_r == S_KEY) || (state_r == S_SWAP)) && !i_shadow_committed;
  assign o_adm_stop       = adm_stop_r;
  assign o_walk_all       = (state_r == S_WALK_START) && !i_walk_busy;
  assign o_swap           = (state_r == S_SWAP) && i_shadow_committed;
  assign o_conflict_clear = o_swap;
  assign o_refresh_done   = (state_r == S_DONE);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_clear_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_CLEAR) && (state_nxt != S_CLEAR) |-> i_clear_done)
  else $error("dbl_idx_refresh: left the clear wait before the RAM clear ended");

  a_key_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_KEY) && (state_nxt != S_KEY) |-> i_shadow_committed)
  else $error("dbl_idx_refresh: left the key wait without a committed set");

  a_drain_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DRAIN) && (state_nxt != S_DRAIN) |-> i_ingress_idle && $past(
      o_adm_stop
  ))
  else $error("dbl_idx_refresh: left the drain wait with admission busy");

  a_walk_start_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_WALK_START) && (state_nxt != S_WALK_START) |-> o_walk_all && !i_walk_busy)
  else $error("dbl_idx_refresh: walk started while the walker was busy");

  a_walk_rise_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_WALK_RISE) && (state_nxt != S_WALK_RISE) |-> i_walk_busy)
  else $error("dbl_idx_refresh: walk counted without walk_busy seen high");

  a_walk_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_WALK) && (state_nxt != S_WALK) |-> !i_walk_busy)
  else $error("dbl_idx_refresh: left the walk wait while the walker was busy");

  a_wbb_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_WBB) && (state_nxt != S_WBB) |-> i_wbb_empty)
  else $error("dbl_idx_refresh: left the write-back wait with the buffer in use");

  a_swap_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_swap |-> i_shadow_committed && (state_r == S_SWAP) && o_adm_stop)
  else $error("dbl_idx_refresh: key swap outside the swap state");

  a_walk_rise_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_all |-> ##[1:WALK_RISE_MAX] i_walk_busy)
  else $error("dbl_idx_refresh: walk_busy did not rise after walk_all");

  a_walk_all_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_all |=> !o_walk_all)
  else $error("dbl_idx_refresh: walk_all longer than one cycle");

  a_swap_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap |=> !o_swap && o_refresh_done)
  else $error("dbl_idx_refresh: swap not followed by the refresh event");

  a_stop_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_adm_stop |-> o_refresh_busy)
  else $error("dbl_idx_refresh: admission stopped without a refresh");

  a_done_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_refresh_done |=> !o_refresh_busy && !o_adm_stop)
  else $error("dbl_idx_refresh: busy or stop held after the refresh event");

  a_adm_stop_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_stop == ((state_r != S_IDLE) && (state_r != S_CLEAR) && (state_r != S_KEY)))
  else $error("dbl_idx_refresh: admission stop out of step with the state");

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r <= S_DONE)
  else $error("dbl_idx_refresh: illegal state");
`endif

endmodule
