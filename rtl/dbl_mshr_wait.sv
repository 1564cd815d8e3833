// =============================================================================
// dbl_mshr_wait.sv
// Install marks and write-back waits of the miss entries
// =============================================================================

module dbl_mshr_wait
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entry state
    input logic  [MISS_ENTRIES-1:0] i_dec_new,
    input addr_t                i_dec_addr,
    input seq_t                 i_dec_seq,
    input addr_t [MISS_ENTRIES-1:0] i_addr,
    input seq_t  [MISS_ENTRIES-1:0] i_seq,
    input logic  [MISS_ENTRIES-1:0] i_reading,

    // Marks and resolved victims
    input logic i_mark_valid,
    input seq_t i_mark_seq,
    input logic i_resolved_valid,
    input seq_t i_resolved_seq,

    // Answer counts of the data store
    input rsp_cnt_t i_rsp_queued,
    input rsp_cnt_t i_rsp_placed,

    // Write-back buffer state
    input logic  [WBB_ENTRIES-1:0] i_wbb_busy,
    input addr_t [WBB_ENTRIES-1:0] i_wbb_addr,
    input logic                    i_wbb_new_valid,
    input wbb_t                    i_wbb_new_idx,
    input addr_t                   i_wbb_new_addr,
    input logic                    i_wbb_done_valid,
    input wbb_t                    i_wbb_done_idx,
    input logic                    i_wbb_done_err,

    // Waits
    output logic [MISS_ENTRIES-1:0] o_marked,
    output logic [MISS_ENTRIES-1:0] o_resolved,
    output logic [MISS_ENTRIES-1:0] o_wbb_clear,
    output logic [MISS_ENTRIES-1:0] o_wbb_err,
    output logic [MISS_ENTRIES-1:0] o_ordered,

    // Write-back buffer entries held behind reads
    output logic [WBB_ENTRIES-1:0] o_wbb_hold
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic [WBB_ENTRIES-1:0] wbb_dep_r    [MISS_ENTRIES];
  logic [WBB_ENTRIES-1:0] wbb_dep_nxt  [MISS_ENTRIES];
  seq_t                   mark_r;
  seq_t                   resolved_r;
  logic [MISS_ENTRIES-1:0]    marked_r;
  logic [MISS_ENTRIES-1:0]    resolved_early_r;
  logic [MISS_ENTRIES-1:0]    resolved_next_r;

  // ---------------------------------------------------------------------------
  // Victim and write-back waits
  // ---------------------------------------------------------------------------

  seq_t                   mark_gap     [MISS_ENTRIES];
  logic [MISS_ENTRIES-1:0]    marked_now;
  seq_t                   resolved_now;
  logic [WBB_ENTRIES-1:0] wbb_done_vec;
  logic [WBB_ENTRIES-1:0] wbb_new_vec;
  logic [WBB_ENTRIES-1:0] dec_dep;

  always_comb begin
    wbb_done_vec = '0;
    wbb_new_vec  = '0;
    if (i_wbb_done_valid) begin
      wbb_done_vec[i_wbb_done_idx] = 1'b1;
    end
    if (i_wbb_new_valid) begin
      wbb_new_vec[i_wbb_new_idx] = 1'b1;
    end

    for (int e = 0; e < WBB_ENTRIES; e++) begin
      dec_dep[e] = (i_wbb_busy[e] && (i_wbb_addr[e] == i_dec_addr))
                || (wbb_new_vec[e] && (i_wbb_new_addr == i_dec_addr));
    end

    // The resolution pulse counts in its own cycle, because the WBB entry of
    // a dirty victim was taken at least a cycle before. The pulse only selects
    // between two flags registered a cycle ahead (below), so a read can issue
    // in the cycle of its resolution without a compare on the pulse.
    resolved_now = i_resolved_valid ? i_resolved_seq : resolved_r;

    // The modular compare holds only while the counts are less than half the
    // range past an entry's seq, and an entry can wait longer than that on
    // its write-back, so both results are kept once seen.
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      mark_gap[t]    = mark_r - i_seq[t];
      marked_now[t]  = !mark_gap[t][SEQ_W-1];
      o_marked[t]    = marked_r[t] || marked_now[t];
      o_resolved[t]  = resolved_early_r[t] || (i_resolved_valid && resolved_next_r[t]);
      o_wbb_clear[t] = (wbb_dep_r[t] == '0);
      o_wbb_err[t]   = i_wbb_done_valid && i_wbb_done_err && wbb_dep_r[t][i_wbb_done_idx];
    end
  end

  // Resolution one pulse ahead
  //
  // Victims resolve in command order, one seq a pulse, so the next pulse
  // carries resolved_now + 1. An entry is resolved without a pulse once seen
  // (or, for a new seq, once resolved_now has passed it), and a pulse adds
  // the entries whose seq that next value reaches.
  seq_t                    resolved_step;
  seq_t                    dec_gap;
  seq_t                    dec_next_gap;
  seq_t                    next_gap    [MISS_ENTRIES];
  logic [MISS_ENTRIES-1:0] resolved_early_nxt;
  logic [MISS_ENTRIES-1:0] resolved_next_nxt;

  always_comb begin
    resolved_step = resolved_now + seq_t'(1);
    dec_gap       = resolved_now - i_dec_seq;
    dec_next_gap  = resolved_step - i_dec_seq;
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      next_gap[t] = resolved_step - i_seq[t];
      if (i_dec_new[t]) begin
        resolved_early_nxt[t] = !dec_gap[SEQ_W-1];
        resolved_next_nxt[t]  = !dec_next_gap[SEQ_W-1];
      end else begin
        resolved_early_nxt[t] = o_resolved[t];
        resolved_next_nxt[t]  = !next_gap[t][SEQ_W-1];
      end
    end
  end

  // Answers of older decisions
  //
  // An entry samples the data store's queued answers at its decision and is
  // ordered once as many have been placed. The compare is registered, so the
  // placed count fans out to the entries through one subtract only. A new
  // entry compares its sample at once, so it is ordered in its first cycle
  // when no answer is pending. The flag is kept, because the placed count
  // runs on past the sample while the entry waits.
  rsp_cnt_t [MISS_ENTRIES-1:0] answer_mark_r;
  logic     [MISS_ENTRIES-1:0] ordered_r;
  logic     [MISS_ENTRIES-1:0] ordered_nxt;
  rsp_cnt_t                    answer_gap    [MISS_ENTRIES];
  rsp_cnt_t                    dec_answer_gap;

  always_comb begin
    dec_answer_gap = i_rsp_placed - i_rsp_queued;
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      answer_gap[t] = i_rsp_placed - answer_mark_r[t];
      if (i_dec_new[t]) begin
        ordered_nxt[t] = !dec_answer_gap[RSP_CNT_W-1];
      end else begin
        ordered_nxt[t] = ordered_r[t] || !answer_gap[t][RSP_CNT_W-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ordered_r     <= '1;
      answer_mark_r <= '0;
    end else begin
      ordered_r <= ordered_nxt;
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        if (i_dec_new[t]) begin
          answer_mark_r[t] <= i_rsp_queued;
        end
      end
    end
  end

  assign o_ordered = ordered_r;

  // Write-back dependencies
  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      if (i_dec_new[t]) begin
        wbb_dep_nxt[t] = dec_dep;
      end else begin
        wbb_dep_nxt[t] = wbb_dep_r[t];
        if (i_wbb_new_valid && (i_wbb_new_addr == i_addr[t])) begin
          wbb_dep_nxt[t][i_wbb_new_idx] = 1'b1;
        end
      end
      wbb_dep_nxt[t] = wbb_dep_nxt[t] & ~wbb_done_vec;
    end
  end

  // An entry leaves P_WAIT only with no dependency, so an entry of its
  // address that appears later is a write-back that must follow its read.
  always_comb begin
    o_wbb_hold = '0;
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      if (i_reading[t]) begin
        o_wbb_hold |= wbb_dep_r[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r           <= '0;
      resolved_r       <= '0;
      marked_r         <= '0;
      resolved_early_r <= '0;
      resolved_next_r  <= '0;
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        wbb_dep_r[t] <= '0;
      end
    end else begin
      if (i_mark_valid) begin
        mark_r <= i_mark_seq;
      end
      if (i_resolved_valid) begin
        resolved_r <= i_resolved_seq;
      end
      marked_r         <= o_marked & ~i_dec_new;
      resolved_early_r <= resolved_early_nxt;
      resolved_next_r  <= resolved_next_nxt;
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        wbb_dep_r[t] <= wbb_dep_nxt[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_resolved_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_resolved_valid |-> (i_resolved_seq == resolved_r + seq_t'(1)))
  else $error("dbl_mshr_wait: resolution pulse skipped a seq");
`endif

endmodule
