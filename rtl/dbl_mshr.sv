// =============================================================================
// dbl_mshr.sv
// Miss entries, trackers, write-back buffer and AXI4 master
// =============================================================================

module dbl_mshr
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Search from the tag stage, result one cycle later
  input  logic                             i_search_valid,
  input  addr_t                            i_search_addr,
  input  logic                             i_search_replay,
  input  ent_t                             i_search_ent,
  input  logic [1:0]                       i_search_gen,
  output search_t                          o_search,
  input  logic [MISS_ENTRIES-1:0]          i_search_pin,

  // Free miss entry for the next allocation
  output logic                             o_alloc_ok,
  output ent_t                             o_alloc_ent,

  // Decisions
  input  logic                             i_dec_valid,
  input  dec_t                             i_dec,

  // Data entries held by miss entries
  output logic [MISS_ENTRIES-1:0]          o_lock_valid,
  output fptr_t [MISS_ENTRIES-1:0]         o_lock_fptr,
  output logic [MISS_ENTRIES-1:0]          o_fill_valid,

  // Replays to admission
  output logic                             o_replay_valid,
  input  logic                             i_replay_ready,
  output slot_t                            o_replay_slot,
  output ent_t                             o_replay_ent,
  output logic [1:0]                       o_replay_gen,
  output logic                             o_replay_err,
  output logic                             o_replay_wbb,

  // Miss entry retirement
  output logic                             o_ent_free_valid,
  output part_t                            o_ent_free_part,

  // Tracker quota
  input  logic [PARTITIONS-1:0][TRK_W:0]   i_part_min,
  input  logic [PARTITIONS-1:0][TRK_W:0]   i_part_max,

  // Install resolution marks from the data store
  input  logic                             i_mark_valid,
  input  seq_t                             i_mark_seq,

  // Victims resolved by the install engine
  input  logic                             i_resolved_valid,
  input  seq_t                             i_resolved_seq,

  // Answer counts of the data store
  input  rsp_cnt_t                         i_rsp_queued,
  input  rsp_cnt_t                         i_rsp_placed,

  // Entry release
  output logic                             o_rel_valid,
  input  logic                             i_rel_ready,
  output fptr_t                            o_rel_fptr,
  input  logic                             i_rel_done,

  // Write-back buffer allocation for victims
  input  logic                             i_wbb_alloc_valid,
  output wbb_t                             o_wbb_alloc_idx,
  input  addr_t                            i_wbb_alloc_addr,
  input  logic                             i_wbb_alloc_owned,
  input  ent_t                             i_wbb_alloc_ent,

  // Write-back buffer reservations
  output logic [WBB_W:0]                   o_wbb_avail,
  input  logic                             i_wbb_claim,
  input  logic                             i_wbb_giveback,
  input  logic [POOL_SLOTS-1:0]            i_slot_internal,

  // Write-back buffer data
  input  logic                             i_wbb_wr_valid,
  input  wbb_wr_t                          i_wbb_wr,

  // Data store commands and read beats
  output logic                             o_dcmd_valid,
  input  logic                             i_dcmd_ready,
  output dcmd_t                            o_dcmd,
  output logic                             o_rbeat_valid,
  input  logic                             i_rbeat_ready,
  output rbeat_t                           o_rbeat,

  // AXI4 write address
  output logic                             o_axi_awvalid,
  input  logic                             i_axi_awready,
  output logic [AXI_ID_W-1:0]              o_axi_awid,
  output logic [AXI_ADDR_W-1:0]            o_axi_awaddr,
  output logic [7:0]                       o_axi_awlen,
  output logic [2:0]                       o_axi_awsize,
  output logic [1:0]                       o_axi_awburst,

  // AXI4 write data
  output logic                             o_axi_wvalid,
  input  logic                             i_axi_wready,
  output logic [AXI_DATA_W-1:0]            o_axi_wdata,
  output logic [BE_W-1:0]                  o_axi_wstrb,
  output logic                             o_axi_wlast,

  // AXI4 write response
  input  logic                             i_axi_bvalid,
  output logic                             o_axi_bready,
  input  logic [AXI_ID_W-1:0]              i_axi_bid,
  input  logic [1:0]                       i_axi_bresp,

  // AXI4 read address
  output logic                             o_axi_arvalid,
  input  logic                             i_axi_arready,
  output logic [AXI_ID_W-1:0]              o_axi_arid,
  output logic [AXI_ADDR_W-1:0]            o_axi_araddr,
  output logic [7:0]                       o_axi_arlen,
  output logic [2:0]                       o_axi_arsize,
  output logic [1:0]                       o_axi_arburst,

  // AXI4 read data
  input  logic                             i_axi_rvalid,
  output logic                             o_axi_rready,
  input  logic [AXI_ID_W-1:0]              i_axi_rid,
  input  logic [AXI_DATA_W-1:0]            i_axi_rdata,
  input  logic [1:0]                       i_axi_rresp,
  input  logic                             i_axi_rlast,

  // Errors and events
  output logic                             o_rd_err,
  output logic                             o_wr_err,
  output addr_t                            o_wr_err_addr,
  output logic                             o_wbb_empty,
  output events_t                          o_events
);
  // ---------------------------------------------------------------------------
  // Write-back buffer
  // ---------------------------------------------------------------------------

  logic [WBB_ENTRIES-1:0]  wbb_busy;
  logic [WBB_ENTRIES-1:0]  wbb_filled;
  addr_t [WBB_ENTRIES-1:0] wbb_addr;
  logic                    wbb_new_valid;
  wbb_t                    wbb_new_idx;
  logic                    wbb_new_owned;
  ent_t                    wbb_new_ent;
  logic                    wbb_done_valid;
  wbb_t                    wbb_done_idx;
  logic                    wbb_done_err;
  logic                    wbb_done_owned;
  ent_t                    wbb_done_ent;
  logic                    wbb_req_valid;
  ent_t                    wbb_req_ent;
  addr_t                   wbb_req_addr;
  logic                    wbb_req_grant;
  wbb_t                    wbb_req_idx;
  logic [WBB_ENTRIES-1:0]  wbb_hold;
  logic                    handoff_valid;
  ent_t                    handoff_ent;
  logic                    handoff_ok;
  logic [MISS_ENTRIES-1:0] resv_drop;

  dbl_mshr_wbb u_wbb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc_valid (i_wbb_alloc_valid),
      .o_alloc_idx   (o_wbb_alloc_idx),
      .i_alloc_addr  (i_wbb_alloc_addr),
      .i_alloc_owned (i_wbb_alloc_owned),
      .i_alloc_ent   (i_wbb_alloc_ent),
      .i_req_valid   (wbb_req_valid),
      .i_req_addr    (wbb_req_addr),
      .i_req_ent     (wbb_req_ent),
      .o_req_grant   (wbb_req_grant),
      .o_req_idx     (wbb_req_idx),
      .i_wr_valid    (i_wbb_wr_valid),
      .i_wr          (i_wbb_wr),
      .i_hold        (wbb_hold),
      .o_busy        (wbb_busy),
      .o_filled      (wbb_filled),
      .o_addr        (wbb_addr),
      .o_new_valid   (wbb_new_valid),
      .o_new_idx     (wbb_new_idx),
      .o_new_owned   (wbb_new_owned),
      .o_new_ent     (wbb_new_ent),
      .o_done_valid  (wbb_done_valid),
      .o_done_idx    (wbb_done_idx),
      .o_done_err    (wbb_done_err),
      .o_done_owned  (wbb_done_owned),
      .o_done_ent    (wbb_done_ent),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .o_wr_err      (o_wr_err),
      .o_wr_err_addr (o_wr_err_addr)
  );

  // ---------------------------------------------------------------------------
  // Write-back reservations
  // ---------------------------------------------------------------------------

  dbl_mshr_resv u_resv (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_valid     (i_dec_valid),
      .i_dec_kind      (i_dec.kind),
      .i_dec_ent       (i_dec.ent),
      .i_dec_slot      (i_dec.slot),
      .i_dec_take      (i_dec.wbb_take),
      .i_dec_drop      (i_dec.wbb_drop),
      .i_slot_internal (i_slot_internal),
      .i_claim         (i_wbb_claim),
      .i_giveback      (i_wbb_giveback),
      .i_ent_drop      (resv_drop),
      .i_alloc         (wbb_new_valid),
      .i_free          (wbb_done_valid),
      .i_busy          (wbb_busy),
      .o_avail         (o_wbb_avail),
      .i_handoff_ok    (handoff_ok),
      .o_handoff_valid (handoff_valid),
      .o_handoff_ent   (handoff_ent)
  );

  // ---------------------------------------------------------------------------
  // Read data register
  // ---------------------------------------------------------------------------

  // Read beats are registered at the port with the miss entry bound to their
  // tracker, so the entry lookup and the fill address start from a register.
  // A fill reaches the data store one cycle after its beat is accepted.
  logic                    ar_valid;
  trk_t                    ar_trk;
  addr_t                   ar_addr;
  logic                    r_valid_r;
  trk_t                    r_trk_r;
  ent_t                    r_ent_r;
  ent_t                    rid_ent;
  logic [AXI_DATA_W-1:0]   r_data_r;
  logic                    r_err_r;
  logic                    r_last_r;
  logic                    r_load;
  logic                    r_free;
  logic [TRACKERS-1:0]     trk_busy;

  assign o_axi_rready = (!r_valid_r || i_rbeat_ready) && i_rst_n;
  assign r_load       = i_axi_rvalid && o_axi_rready;
  assign r_free       = r_load && i_axi_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else if (o_axi_rready) begin
      r_valid_r <= i_axi_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_load) begin
      r_trk_r  <= trk_t'(i_axi_rid);
      r_ent_r  <= rid_ent;
      r_data_r <= i_axi_rdata;
      r_err_r  <= (i_axi_rresp != AXI_RESP_OKAY);
      r_last_r <= i_axi_rlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Miss entries
  // ---------------------------------------------------------------------------

  // The entries take address dependencies only on victim entries, which the
  // install engine alone allocates, so they compare the engine's address. An
  // owned WBB entry has the address of its owner, the only miss entry of it.
  dbl_mshr_ent u_ent (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_search_valid   (i_search_valid),
      .i_search_addr    (i_search_addr),
      .i_search_replay  (i_search_replay),
      .i_search_ent     (i_search_ent),
      .i_search_gen     (i_search_gen),
      .o_search         (o_search),
      .i_search_pin     (i_search_pin),
      .o_alloc_ok       (o_alloc_ok),
      .o_alloc_ent      (o_alloc_ent),
      .i_dec_valid      (i_dec_valid),
      .i_dec            (i_dec),
      .i_slot_internal  (i_slot_internal),
      .o_lock_valid     (o_lock_valid),
      .o_lock_fptr      (o_lock_fptr),
      .o_fill_valid     (o_fill_valid),
      .o_replay_valid   (o_replay_valid),
      .i_replay_ready   (i_replay_ready),
      .o_replay_slot    (o_replay_slot),
      .o_replay_ent     (o_replay_ent),
      .o_replay_gen     (o_replay_gen),
      .o_replay_err     (o_replay_err),
      .o_ent_free_valid (o_ent_free_valid),
      .o_ent_free_part  (o_ent_free_part),
      .i_mark_valid     (i_mark_valid),
      .i_mark_seq       (i_mark_seq),
      .i_resolved_valid (i_resolved_valid),
      .i_resolved_seq   (i_resolved_seq),
      .i_rsp_queued     (i_rsp_queued),
      .i_rsp_placed     (i_rsp_placed),
      .o_rel_valid      (o_rel_valid),
      .i_rel_ready      (i_rel_ready),
      .o_rel_fptr       (o_rel_fptr),
      .i_rel_done       (i_rel_done),
      .i_wbb_busy       (wbb_busy),
      .i_wbb_filled     (wbb_filled),
      .i_wbb_addr       (wbb_addr),
      .i_wbb_new_valid  (wbb_new_valid),
      .i_wbb_new_idx    (wbb_new_idx),
      .i_wbb_new_addr   (i_wbb_alloc_addr),
      .i_wbb_new_owned  (wbb_new_owned),
      .i_wbb_new_ent    (wbb_new_ent),
      .i_wbb_done_valid (wbb_done_valid),
      .i_wbb_done_idx   (wbb_done_idx),
      .i_wbb_done_err   (wbb_done_err),
      .i_wbb_done_owned (wbb_done_owned),
      .i_wbb_done_ent   (wbb_done_ent),
      .o_wbb_req_valid  (wbb_req_valid),
      .o_wbb_req_ent    (wbb_req_ent),
      .o_wbb_req_addr   (wbb_req_addr),
      .i_wbb_req_grant  (wbb_req_grant),
      .i_wbb_req_idx    (wbb_req_idx),
      .o_wbb_hold       (wbb_hold),
      .i_handoff_valid  (handoff_valid),
      .i_handoff_ent    (handoff_ent),
      .o_handoff_ok     (handoff_ok),
      .o_resv_drop      (resv_drop),
      .o_replay_wbb     (o_replay_wbb),
      .o_dcmd_valid     (o_dcmd_valid),
      .i_dcmd_ready     (i_dcmd_ready),
      .o_dcmd           (o_dcmd),
      .i_part_min       (i_part_min),
      .i_part_max       (i_part_max),
      .o_ar_valid       (ar_valid),
      .i_ar_ready       (i_axi_arready),
      .o_ar_trk         (ar_trk),
      .o_ar_addr        (ar_addr),
      .i_rid            (trk_t'(i_axi_rid)),
      .o_rid_ent        (rid_ent),
      .i_free_valid     (r_free),
      .i_free_trk       (trk_t'(i_axi_rid)),
      .i_r_valid        (r_valid_r),
      .i_r_trk          (r_trk_r),
      .i_r_ent          (r_ent_r),
      .i_r_err          (r_err_r),
      .i_r_data         (r_data_r),
      .o_rbeat_valid    (o_rbeat_valid),
      .i_rbeat_ready    (i_rbeat_ready),
      .o_rbeat          (o_rbeat),
      .o_rd_err         (o_rd_err),
      .o_trk_busy       (trk_busy)
  );

  // ---------------------------------------------------------------------------
  // AXI4 read address and data
  // ---------------------------------------------------------------------------

  assign o_axi_arvalid = ar_valid;
  assign o_axi_arid    = AXI_ID_W'(ar_trk);
  assign o_axi_araddr  = {ar_addr, 6'b0};
  assign o_axi_arlen   = AXI_LEN_LINE;
  assign o_axi_arsize  = AXI_SIZE_BEAT;
  assign o_axi_arburst = AXI_BURST_INCR;


  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  // Read and write errors in one cycle give two counts, so the second is
  // held back a cycle.
  logic [1:0] err_owed_r;
  logic [1:0] err_owed_nxt;
  logic [2:0] err_sum;

  // Write-back buffer drained
  assign o_wbb_empty = (wbb_busy == '0);

  always_comb begin
    err_sum      = 3'(err_owed_r) + 3'(o_rd_err) + 3'(o_wr_err);
    err_owed_nxt = (err_sum == '0) ? 2'd0 : 2'(err_sum - 3'd1);
    o_events           = '0;
    o_events.mem_error = (err_sum != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_owed_r <= '0;
    end else begin
      err_owed_r <= err_owed_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid |-> (AXI_ID_W'(trk_t'(i_axi_rid)) == i_axi_rid))
  else $error("dbl_mshr: read data ID out of range");

  a_rid_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid |-> trk_busy[trk_t'(i_axi_rid)])
  else $error("dbl_mshr: read data for a tracker without a read");

  a_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r && i_rbeat_ready |-> (r_last_r == o_rbeat.beat))
  else $error("dbl_mshr: read burst length differs from a line");

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r && !i_rbeat_ready |=> r_valid_r && $stable(
      r_trk_r
  ) && $stable(
      r_data_r
  ))
  else $error("dbl_mshr: held read beat changed");

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready
    |=> o_axi_arvalid && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_araddr
  ))
  else $error("dbl_mshr: read address changed while stalled");

  a_err_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_owed_r != 2'd3)
  else $error("dbl_mshr: error event backlog");

  // Entry numbers that reach the entry arrays from outside
  a_ent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_dec_valid |-> (int'(i_dec.ent) < MISS_ENTRIES))
    and (i_search_valid && i_search_replay |-> (int'(i_search_ent) < MISS_ENTRIES))
    and (i_wbb_alloc_valid |-> (int'(i_wbb_alloc_ent) < MISS_ENTRIES)))
  else $error("dbl_mshr: entry number out of range");
`endif

endmodule
