// =============================================================================
// dbl_cov.sv
// Test plan cover points, bound to dbl_top
// =============================================================================

module dbl_cov
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decisions and tag stage
    input logic    i_dec_valid,
    input dec_t    i_dec,
    input logic    i_fire,
    input logic    i_give_up,
    input logic    i_choice,
    input events_t i_tag_events,
    input logic    i_dcmd_valid,
    input logic    i_dcmd_ready,
    input dcmd_t   i_dcmd,

    // Data pipeline
    input logic  i_s2_valid,
    input dcmd_t i_s2_cmd,

    // Trackers and write-back buffer
    input logic  [MISS_ENTRIES-1:0] i_trk_active,
    input addr_t [MISS_ENTRIES-1:0] i_trk_addr,
    input logic  [MISS_ENTRIES-1:0] i_lock_valid,
    input fptr_t [MISS_ENTRIES-1:0] i_lock_fptr,
    input logic  [WBB_ENTRIES-1:0] i_wbb_busy,
    input logic  [WBB_ENTRIES-1:0] i_wbb_owned,
    input addr_t                   i_wbb_addr       [WBB_ENTRIES],
    input logic                    i_wbb_alloc_valid,

    // Relocation move
    input logic  i_move_valid,
    input logic  i_move_ready,
    input addr_t i_move_addr,

    // Refresh, partitions and walker
    input logic                     i_adm_stop,
    input bitmap_t [PARTITIONS-1:0] i_part_bitmap,
    input logic    [PARTITIONS-1:0] i_part_hold,
    input logic    [PARTITIONS-1:0] i_queue_valid,

    // Memory and register ports
    input logic       i_axi_rvalid,
    input logic       i_axi_rready,
    input logic [1:0] i_axi_rresp,
    input logic       i_axi_bvalid,
    input logic       i_axi_bready,
    input logic [1:0] i_axi_bresp,
    input logic       i_apb_psel,
    input logic       i_apb_penable,
    input logic       i_apb_pready,
    input logic       i_apb_pslverr
);

  // ---------------------------------------------------------------------------
  // Reads in the data pipeline
  // ---------------------------------------------------------------------------

  // Data commands leave stage 2 in the order the data store took them, and
  // only the decision sends DC_READ, so a queue of entries follows them.
  fptr_t read_fptr[$];
  logic victim_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_fptr.delete();
    end else begin
      if (i_s2_valid && i_s2_cmd.kind == DC_READ && read_fptr.size() != 0) begin
        void'(read_fptr.pop_front());
      end
      if (i_dcmd_valid && i_dcmd_ready && i_dcmd.kind == DC_READ) begin
        read_fptr.push_back(i_dcmd.fptr);
      end
    end
  end

  always_comb begin
    victim_read = 1'b0;
    if (i_dec_valid && i_dec.install) begin
      if (i_dcmd_valid && i_dcmd.kind == DC_READ && i_dcmd.fptr == i_dec.fptr) begin
        victim_read = 1'b1;
      end
      foreach (read_fptr[k]) begin
        if (read_fptr[k] == i_dec.fptr) victim_read = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address matches
  // ---------------------------------------------------------------------------

  logic dirty_reread;
  logic move_in_flight;

  // A victim's entry is not owned by a tracker, so an active tracker of the
  // same address asked for the line again before its write response.
  always_comb begin
    dirty_reread = 1'b0;
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        if (i_trk_active[t] && i_wbb_busy[e] && !i_wbb_owned[e] && i_trk_addr[t] == i_wbb_addr[e])
        begin
          dirty_reread = 1'b1;
        end
      end
    end
  end

  always_comb begin
    move_in_flight = 1'b0;
    if (i_move_valid && i_move_ready) begin
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        if (i_trk_active[t] && i_trk_addr[t] == i_move_addr) move_in_flight = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Region removed under a held entry
  // ---------------------------------------------------------------------------

  bitmap_t [PARTITIONS-1:0] bitmap_r;
  bitmap_t                  removed;
  bitmap_t                  locked;
  logic                     region_busy;

  always_ff @(posedge i_clk) begin
    bitmap_r <= i_part_bitmap;
  end

  always_comb begin
    removed = '0;
    locked  = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      removed |= bitmap_r[p] & ~i_part_bitmap[p];
    end
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      if (i_lock_valid[t]) locked[i_lock_fptr[t][FPTR_W-1-:REGION_W]] = 1'b1;
    end
    region_busy = (removed & locked) != '0;
  end

  // ---------------------------------------------------------------------------
  // Reset under traffic
  // ---------------------------------------------------------------------------

  // Registers start from random values, so only a reset after the first one
  // counts.
  bit rst_r = 1'b0;
  bit live_r = 1'b0;
  bit busy_r = 1'b0;
  bit stop_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_r  <= i_rst_n;
    live_r <= live_r || (rst_r && i_rst_n);
    busy_r <= i_rst_n && (|i_trk_active);
    stop_r <= i_rst_n && i_adm_stop;
  end

  // ---------------------------------------------------------------------------
  // Requirement corner cases
  // ---------------------------------------------------------------------------

  c_victim_in_read_pipe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) victim_read);

  c_dirty_victim_reread :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dirty_reread);

  c_reloc_miss_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move_in_flight);

  c_refresh_trackers_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_stop && !stop_r && (&i_trk_active));

  c_region_remove_locked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) region_busy);

  // ---------------------------------------------------------------------------
  // Miss path and replacement
  // ---------------------------------------------------------------------------

  c_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid && i_dec.kind == DEC_MERGE);

  c_replay_miss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid && i_dec.kind == DEC_REPLAY_PRIMARY);

  c_give_up_uncached :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fire && i_give_up);

  c_conflict_evict :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fire && i_choice);

  c_relocation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_events.reloc_success);

  c_wbb_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid && i_dec.kind == DEC_WBB_WAIT);

  c_walker_pause :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_part_hold & i_queue_valid) != '0);

  // ---------------------------------------------------------------------------
  // Reset and error responses
  // ---------------------------------------------------------------------------

  c_reset_mid_traffic :
  cover property (@(posedge i_clk) live_r && rst_r && !i_rst_n && busy_r);

  c_axi_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid && i_axi_rready && i_axi_rresp != AXI_RESP_OKAY);

  c_axi_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid && i_axi_bready && i_axi_bresp != AXI_RESP_OKAY);

  c_apb_pslverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable && i_apb_pready && i_apb_pslverr);

endmodule

bind dbl_top dbl_cov u_cov (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_dec_valid      (dec_valid),
    .i_dec            (dec),
    .i_fire           (u_tag.fire),
    .i_give_up        (u_tag.u_dec.give_up),
    .i_choice         (u_tag.choice),
    .i_tag_events     (tag_events),
    .i_dcmd_valid     (dec_dcmd_valid),
    .i_dcmd_ready     (dec_dcmd_ready),
    .i_dcmd           (dec_dcmd),
    .i_s2_valid       (u_data.s2_valid_r),
    .i_s2_cmd         (u_data.s2_cmd_r),
    .i_trk_active     (u_mshr.u_ent.active_r),
    .i_trk_addr       (u_mshr.u_ent.addr_r),
    .i_lock_valid     (lock_valid),
    .i_lock_fptr      (lock_fptr),
    .i_wbb_busy       (u_mshr.u_wbb.busy_r),
    .i_wbb_owned      (u_mshr.u_wbb.owned_r),
    .i_wbb_addr       (u_mshr.u_wbb.addr_r),
    .i_wbb_alloc_valid(wbb_alloc_valid),
    .i_move_valid     (move_valid),
    .i_move_ready     (move_ready),
    .i_move_addr      (move_addr),
    .i_adm_stop       (adm_stop),
    .i_part_bitmap    (part_bitmap),
    .i_part_hold      (part_hold),
    .i_queue_valid    (u_ingress.queue_valid),
    .i_axi_rvalid     (i_axi_rvalid),
    .i_axi_rready     (o_axi_rready),
    .i_axi_rresp      (i_axi_rresp),
    .i_axi_bvalid     (i_axi_bvalid),
    .i_axi_bready     (o_axi_bready),
    .i_axi_bresp      (i_axi_bresp),
    .i_apb_psel       (i_apb_psel),
    .i_apb_penable    (i_apb_penable),
    .i_apb_pready     (o_apb_pready),
    .i_apb_pslverr    (o_apb_pslverr)
);
