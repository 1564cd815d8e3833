// =============================================================================
// dbl_trk_mon.sv
// Miss entries, trackers, tag pipeline and write-back use
// =============================================================================

module dbl_trk_mon
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_window,
    input logic i_report,

    // Admission and index
    input logic i_adm_valid,
    input logic i_adm_ready,
    input req_t i_adm_req,
    input logic i_idx_valid,
    input logic i_idx_ready,

    // Tag stage
    input logic            i_search_valid,
    input maint_op_t [MAINT_OPS-1:0] i_maint,
    input logic            i_dec_valid,
    input dec_t            i_dec,
    input logic            i_credit_valid,

    // Trackers
    input logic  i_trk_free_valid,
    input part_t i_trk_free_part,
    input logic  i_wbb_alloc_valid,
    input wbb_t  i_wbb_alloc_idx,

    // Memory port
    input logic                i_axi_arvalid,
    input logic                i_axi_arready,
    input logic [AXI_ID_W-1:0] i_axi_arid,
    input logic [AXI_ADDR_W-1:0] i_axi_araddr,
    input logic                i_axi_rvalid,
    input logic                i_axi_rready,
    input logic [AXI_ID_W-1:0] i_axi_rid,
    input logic                i_axi_rlast,
    input logic                i_axi_awvalid,
    input logic                i_axi_awready,
    input logic [AXI_ID_W-1:0] i_axi_awid,
    input logic                i_axi_bvalid,
    input logic                i_axi_bready,
    input logic [AXI_ID_W-1:0] i_axi_bid
);

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  typedef struct {
    int     entry;
    longint life;
    longint adm;
    longint dec;
    longint ar;
    longint rlast;
    bit     read;
    bit     counted;
    bit     queued;
    int     part;
  } life_t;

  typedef struct {
    longint count;
    longint total;
    longint low;
    longint high;
  } stat_t;

  localparam int PHASES = 6;
  localparam string PHASE_NAME[PHASES] = '{
      "adm_to_dec",
      "dec_to_ar",
      "ar_to_last_r",
      "last_r_to_free",
      "free_to_alloc",
      "adm_to_free"
  };

  longint cycle;
  longint adm_at       [ POOL_SLOTS];
  stat_t  phase        [     PHASES];
  longint unmatched;
  longint early_alloc;

  // Miss entries, keyed by the index the decision names
  life_t  cur          [int];
  longint life_count   [int];
  longint free_at      [int];
  int     entry_of     [addr_t];
  life_t  ready_q      [PARTITIONS] [$];

  // Trackers, keyed by ARID as the read port shows them
  int     trk_entry    [int];
  longint trk_ar_at    [int];
  longint trk_rlast_at [int];
  stat_t  trk_phase    [2];
  int     trk_busy;
  int     trk_peak;
  longint trk_busy_sum;
  longint trk_full_cycles;

  // Write-back entries filled by the install engine
  longint wbb_alloc_at [WBB_ENTRIES];
  longint wbb_aw_at    [WBB_ENTRIES];
  stat_t  wbb_phase    [          3];
  int     wbb_busy;

  // Per-cycle use, counted inside the window
  longint win_cycles;
  longint tag_maint;
  longint tag_lookup;
  longint idx_moves;
  longint idx_stalls;
  longint dec_count;
  longint active_sum;
  longint held_sum;
  longint wbb_busy_sum;
  int     active;
  int     held;
  logic   report_q;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic void add(ref stat_t s, input longint value);
    if (s.count == 0 || value < s.low) s.low = value;
    if (s.count == 0 || value > s.high) s.high = value;
    s.count++;
    s.total += value;
  endfunction

  function automatic void clear_stat(ref stat_t s);
    s.count = 0;
    s.total = 0;
    s.low   = 0;
    s.high  = 0;
  endfunction

  function automatic void show(string name, stat_t s);
    if (s.count == 0) $display("METRIC %s none", name);
    else
      $display(
          "METRIC %s mean %0.2f min %0d max %0d count %0d",
          name,
          real'(s.total) / real'(s.count),
          s.low,
          s.high,
          s.count
      );
  endfunction

  function automatic real frac(longint value);
    return (win_cycles == 0) ? 0.0 : real'(value) / real'(win_cycles);
  endfunction

  // Free pulses name only the partition, so each is matched to the oldest
  // life of that partition that could have retired. A read can retire only
  // after its last R beat, other operations at any time after the decision.
  function automatic void retire(int part);
    life_t l;
    if (ready_q[part].size() == 0) begin
      unmatched++;
      return;
    end
    l = ready_q[part].pop_front();
    if (l.counted && l.read && l.ar >= 0 && l.rlast >= 0) begin
      add(phase[0], l.dec - l.adm);
      add(phase[1], l.ar - l.dec);
      add(phase[2], l.rlast - l.ar);
      add(phase[3], cycle - l.rlast);
      add(phase[5], cycle - l.adm);
    end
    if (life_count.exists(l.entry) && life_count[l.entry] == l.life) free_at[l.entry] = cycle;
    else early_alloc++;
  endfunction

  task automatic reset_stats();
    for (int p = 0; p < PHASES; p++) clear_stat(phase[p]);
    for (int p = 0; p < 2; p++) clear_stat(trk_phase[p]);
    for (int p = 0; p < 3; p++) clear_stat(wbb_phase[p]);
    unmatched       = 0;
    early_alloc     = 0;
    win_cycles      = 0;
    tag_maint       = 0;
    tag_lookup      = 0;
    idx_moves       = 0;
    idx_stalls      = 0;
    dec_count       = 0;
    active_sum      = 0;
    held_sum        = 0;
    wbb_busy_sum    = 0;
    trk_busy_sum    = 0;
    trk_full_cycles = 0;
    trk_peak        = trk_busy;
  endtask

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle    = 0;
      active   = 0;
      held     = 0;
      wbb_busy = 0;
      trk_busy = 0;
      report_q <= 1'b0;
      cur.delete();
      life_count.delete();
      free_at.delete();
      entry_of.delete();
      trk_entry.delete();
      trk_ar_at.delete();
      trk_rlast_at.delete();
      for (int s = 0; s < POOL_SLOTS; s++) adm_at[s] = -1;
      for (int w = 0; w < WBB_ENTRIES; w++) begin
        wbb_alloc_at[w] = -1;
        wbb_aw_at[w]    = -1;
      end
      for (int p = 0; p < PARTITIONS; p++) ready_q[p].delete();
      reset_stats();
    end else begin
      cycle++;

      // Window use
      if (i_window) begin
        win_cycles++;
        if (i_maint[0].valid || i_maint[1].valid || i_maint[2].valid || i_maint[3].valid) tag_maint++;
        else if (i_search_valid) tag_lookup++;
        if (i_idx_valid && i_idx_ready) idx_moves++;
        if (i_idx_valid && !i_idx_ready) idx_stalls++;
        if (i_dec_valid) dec_count++;
        active_sum += active;
        held_sum += held;
        wbb_busy_sum += wbb_busy;
        trk_busy_sum += trk_busy;
        if (trk_busy == TRACKERS) trk_full_cycles++;
      end

      // Admission
      if (i_adm_valid && i_adm_ready && !i_adm_req.replay) begin
        adm_at[i_adm_req.slot] = cycle;
        held++;
      end
      if (i_credit_valid) held--;

      // Decision
      if (i_dec_valid && (i_dec.kind inside {DEC_ALLOC, DEC_WBB_WAIT})) begin
        int e;
        life_t l;
        e = int'(i_dec.ent);
        life_count[e] = life_count.exists(e) ? life_count[e] + 1 : 1;
        if (free_at.exists(e) && free_at[e] >= 0) begin
          if (i_window) add(phase[4], cycle - free_at[e]);
          free_at[e] = -1;
        end
        l.entry   = e;
        l.life    = life_count[e];
        l.adm     = adm_at[i_dec.slot];
        l.dec     = cycle;
        l.ar      = -1;
        l.rlast   = -1;
        l.read    = (i_dec.op == OP_READ);
        l.counted = i_window && (adm_at[i_dec.slot] >= 0);
        l.queued  = 1'b0;
        l.part    = int'(i_dec.part);
        cur[e]    = l;
        active++;
        if (l.read) entry_of[i_dec.addr] = e;
        else begin
          cur[e].queued = 1'b1;
          ready_q[l.part].push_back(cur[e]);
        end
      end

      // Trackers are bound at AR issue, so a read is matched to its miss
      // entry by its line address
      if (i_axi_rvalid && i_axi_rready && i_axi_rlast) begin
        int t;
        t = int'(i_axi_rid);
        if (trk_ar_at.exists(t)) begin
          add(trk_phase[0], cycle - trk_ar_at[t]);
          trk_ar_at.delete(t);
          trk_rlast_at[t] = cycle;
          trk_busy--;
        end
        if (trk_entry.exists(t) && cur.exists(trk_entry[t]) && !cur[trk_entry[t]].queued) begin
          cur[trk_entry[t]].rlast  = cycle;
          cur[trk_entry[t]].queued = 1'b1;
          ready_q[cur[trk_entry[t]].part].push_back(cur[trk_entry[t]]);
        end
        trk_entry.delete(t);
      end
      if (i_axi_arvalid && i_axi_arready) begin
        int t;
        addr_t a;
        t = int'(i_axi_arid);
        a = addr_t'(i_axi_araddr[AXI_ADDR_W-1:6]);
        if (t >= TRACKERS) $error("dbl_trk_mon: ARID %0d is not a tracker index", t);
        if (trk_ar_at.exists(t)) $error("dbl_trk_mon: tracker %0d bound twice", t);
        else trk_busy++;
        if (trk_rlast_at.exists(t) && trk_rlast_at[t] == cycle)
          $error("dbl_trk_mon: tracker %0d bound in the cycle of its last R beat", t);
        if (trk_busy > TRACKERS)
          $error("dbl_trk_mon: %0d reads outstanding, %0d trackers", trk_busy, TRACKERS);
        if (trk_busy > trk_peak) trk_peak = trk_busy;
        if (trk_rlast_at.exists(t) && i_window) add(trk_phase[1], cycle - trk_rlast_at[t]);
        trk_ar_at[t] = cycle;
        if (entry_of.exists(a)) begin
          trk_entry[t] = entry_of[a];
          if (cur.exists(entry_of[a]) && cur[entry_of[a]].ar < 0) cur[entry_of[a]].ar = cycle;
        end
      end

      // Retirement
      if (i_trk_free_valid) begin
        retire(int'(i_trk_free_part));
        active--;
        held--;
      end

      // Write-back entries
      if (i_wbb_alloc_valid) begin
        wbb_alloc_at[i_wbb_alloc_idx] = cycle;
        wbb_busy++;
      end
      if (i_axi_awvalid && i_axi_awready && int'(i_axi_awid) < WBB_ENTRIES)
        wbb_aw_at[i_axi_awid] = cycle;
      if (i_axi_bvalid && i_axi_bready && int'(i_axi_bid) < WBB_ENTRIES) begin
        if (wbb_alloc_at[i_axi_bid] >= 0) begin
          if (i_window) begin
            add(wbb_phase[0], wbb_aw_at[i_axi_bid] - wbb_alloc_at[i_axi_bid]);
            add(wbb_phase[1], cycle - wbb_aw_at[i_axi_bid]);
            add(wbb_phase[2], cycle - wbb_alloc_at[i_axi_bid]);
          end
          wbb_alloc_at[i_axi_bid] = -1;
          wbb_busy--;
        end
      end

      report_q <= i_report;
      if (i_report && !report_q) print_report();
      if (!i_report && report_q) reset_stats();
    end
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------

  task automatic print_report();
    for (int p = 0; p < PHASES; p++) show({"entry_", PHASE_NAME[p]}, phase[p]);
    show("trk_ar_to_last_r", trk_phase[0]);
    show("trk_last_r_to_next_ar", trk_phase[1]);
    show("wbb_alloc_to_aw", wbb_phase[0]);
    show("wbb_aw_to_b", wbb_phase[1]);
    show("wbb_alloc_to_b", wbb_phase[2]);
    $display("METRIC tag_lookup_frac %0.3f", frac(tag_lookup));
    $display("METRIC tag_maint_frac %0.3f", frac(tag_maint));
    $display("METRIC tag_idle_frac %0.3f", frac(win_cycles - tag_lookup - tag_maint));
    $display("METRIC idx_move_frac %0.3f", frac(idx_moves));
    $display("METRIC idx_stall_frac %0.3f", frac(idx_stalls));
    $display("METRIC dec_frac %0.3f", frac(dec_count));
    $display("METRIC entry_active_mean %0.2f", frac(active_sum));
    $display("METRIC entry_held_mean %0.2f", frac(held_sum));
    $display("METRIC trk_busy_mean %0.2f peak %0d all_busy_frac %0.3f", frac(trk_busy_sum),
             trk_peak, frac(trk_full_cycles));
    $display("METRIC wbb_busy_mean %0.2f", frac(wbb_busy_sum));
    $display("METRIC entry_window_cycles %0d unmatched_free %0d free_after_realloc %0d",
             win_cycles, unmatched, early_alloc);
  endtask

endmodule
