// =============================================================================
// dbl_mshr_ent.sv
// Miss entry state, memory actions and read requests
// =============================================================================

module dbl_mshr_ent
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Search from the tag stage
  input  logic                             i_search_valid,
  input  addr_t                            i_search_addr,
  input  logic                             i_search_replay,
  input  ent_t                             i_search_ent,
  input  logic [1:0]                       i_search_gen,
  output search_t                          o_search,
  input  logic [MISS_ENTRIES-1:0]              i_search_pin,

  // Allocation and decisions
  output logic                             o_alloc_ok,
  output ent_t                             o_alloc_ent,
  input  logic                             i_dec_valid,
  input  dec_t                             i_dec,

  // Walker slots, read by the checks only
  input  logic [POOL_SLOTS-1:0]            i_slot_internal,

  // Held entries, and those whose line is not yet in place
  output logic [MISS_ENTRIES-1:0]              o_lock_valid,
  output fptr_t [MISS_ENTRIES-1:0]             o_lock_fptr,
  output logic [MISS_ENTRIES-1:0]              o_fill_valid,

  // Replays
  output logic                             o_replay_valid,
  input  logic                             i_replay_ready,
  output slot_t                            o_replay_slot,
  output ent_t                             o_replay_ent,
  output logic [1:0]                       o_replay_gen,
  output logic                             o_replay_err,

  // Retirement
  output logic                             o_ent_free_valid,
  output part_t                            o_ent_free_part,

  // Marks and resolved victims
  input  logic                             i_mark_valid,
  input  seq_t                             i_mark_seq,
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

  // Write-back buffer state
  input  logic [WBB_ENTRIES-1:0]           i_wbb_busy,
  input  logic [WBB_ENTRIES-1:0]           i_wbb_filled,
  input  addr_t [WBB_ENTRIES-1:0]          i_wbb_addr,
  input  logic                             i_wbb_new_valid,
  input  wbb_t                             i_wbb_new_idx,
  input  addr_t                            i_wbb_new_addr,
  input  logic                             i_wbb_new_owned,
  input  ent_t                             i_wbb_new_ent,
  input  logic                             i_wbb_done_valid,
  input  wbb_t                             i_wbb_done_idx,
  input  logic                             i_wbb_done_err,
  input  logic                             i_wbb_done_owned,
  input  ent_t                             i_wbb_done_ent,

  // Own write-back buffer entry for uncached writes
  output logic                             o_wbb_req_valid,
  output ent_t                             o_wbb_req_ent,
  output addr_t                            o_wbb_req_addr,
  input  logic                             i_wbb_req_grant,
  input  wbb_t                             i_wbb_req_idx,

  // Write-back buffer entries held behind reads
  output logic [WBB_ENTRIES-1:0]           o_wbb_hold,

  // Write-back reservations
  input  logic                             i_handoff_valid,
  input  ent_t                             i_handoff_ent,
  output logic                             o_handoff_ok,
  output logic [MISS_ENTRIES-1:0]          o_resv_drop,
  output logic                             o_replay_wbb,

  // Data store commands
  output logic                             o_dcmd_valid,
  input  logic                             i_dcmd_ready,
  output dcmd_t                            o_dcmd,

  // Tracker quota
  input  logic [PARTITIONS-1:0][TRK_W:0]   i_part_min,
  input  logic [PARTITIONS-1:0][TRK_W:0]   i_part_max,

  // Read requests
  output logic                             o_ar_valid,
  input  logic                             i_ar_ready,
  output trk_t                             o_ar_trk,
  output addr_t                            o_ar_addr,

  // Read beats
  input  trk_t                             i_rid,
  output ent_t                             o_rid_ent,
  input  logic                             i_free_valid,
  input  trk_t                             i_free_trk,
  input  logic                             i_r_valid,
  input  trk_t                             i_r_trk,
  input  ent_t                             i_r_ent,
  input  logic                             i_r_err,
  input  beat_t                            i_r_data,
  output logic                             o_rbeat_valid,
  input  logic                             i_rbeat_ready,
  output rbeat_t                           o_rbeat,
  output logic                             o_rd_err,
  output logic [TRACKERS-1:0]              o_trk_busy
);

  // ---------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------


  // At least two bits set, as a tree of (any, two) pairs over a padded vector
  localparam int unsigned TREE = 1 << ENT_W;

  function automatic logic two_free(input logic [MISS_ENTRIES-1:0] req);
    logic [TREE-1:0] any;
    logic [TREE-1:0] two;
    any = TREE'(req);
    two = '0;
    for (int level = 1; level <= ENT_W; level++) begin
      for (int i = 0; i < (TREE >> level); i++) begin
        two[i] = two[2*i] || two[2*i+1] || (any[2*i] && any[2*i+1]);
        any[i] = any[2*i] || any[2*i+1];
      end
    end
    return two[0];
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic  [MISS_ENTRIES-1:0]    active_r;
  ent_phase_e                  phase_r        [MISS_ENTRIES];
  ent_kind_e                   kind_r         [MISS_ENTRIES];
  slot_t [MISS_ENTRIES-1:0]    slot_r;
  id_t   [MISS_ENTRIES-1:0]    id_r;
  op_e                     op_r           [MISS_ENTRIES];
  addr_t [MISS_ENTRIES-1:0]    addr_r;
  part_t [MISS_ENTRIES-1:0]    part_r;
  fptr_t [MISS_ENTRIES-1:0]    fptr_r;
  seq_t  [MISS_ENTRIES-1:0]    seq_r;
  logic  [MISS_ENTRIES-1:0]    hold_r;
  logic  [MISS_ENTRIES-1:0][1:0] gen_r;
  logic  [MISS_ENTRIES-1:0]    replay_err_r;
  logic  [MISS_ENTRIES-1:0]    rsp_err_r;
  logic  [MISS_ENTRIES-1:0]    wait_err_r;
  wbb_t                    own_idx_r      [MISS_ENTRIES];
  logic  [MISS_ENTRIES-1:0]    read_err_r;
  logic  [MISS_ENTRIES-1:0]    beat_r;
  logic  [MISS_ENTRIES-1:0]    victim_wait_r;

  // Shared
  search_t                 search_r;
  search_t                 search_nxt;

  // ---------------------------------------------------------------------------
  // Decision decode
  // ---------------------------------------------------------------------------

  logic  [MISS_ENTRIES-1:0]    dec_hit;
  logic  [MISS_ENTRIES-1:0]    dec_alloc;
  logic  [MISS_ENTRIES-1:0]    dec_primary;
  logic  [MISS_ENTRIES-1:0]    dec_wait;
  logic                    dec_new;
  logic                    dec_hold;

  // A wait for a write-back entry takes its miss entry as the primary would
  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      dec_hit[t]     = i_dec_valid && (i_dec.ent == ent_t'(t));
      dec_alloc[t]   = dec_hit[t] && (i_dec.kind inside {DEC_ALLOC, DEC_WBB_WAIT});
      dec_primary[t] = dec_hit[t] && (i_dec.kind inside {DEC_REPLAY_PRIMARY, DEC_REPLAY_WBB_WAIT});
      dec_wait[t]    = dec_hit[t] && (i_dec.kind inside {DEC_WBB_WAIT, DEC_REPLAY_WBB_WAIT});
    end
    dec_new  = i_dec_valid && (i_dec.kind inside {DEC_ALLOC, DEC_WBB_WAIT});
    dec_hold = !(i_dec.kind inside {DEC_WBB_WAIT, DEC_REPLAY_WBB_WAIT})
            && (i_dec.install || ((i_dec.op == OP_CLEAN_INV) && i_dec.hit));
  end

  // Miss entries match on the address alone and a miss that does not install is
  // uncached, so the domain and uncached fields are not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic dec_unused;
  assign dec_unused = ^{i_dec.dom, i_dec.uncached};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Search
  // ---------------------------------------------------------------------------

  logic  [MISS_ENTRIES-1:0]    search_match;
  ent_t                    search_ent;
  logic  [1:0]             squash_gen;
  logic                    squash_replaying;

  always_comb begin
    search_ent = '0;
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      search_match[t] = i_search_valid
                     && (dec_alloc[t] || active_r[t])
                     && ((dec_alloc[t] ? i_dec.addr : addr_r[t]) == i_search_addr)
                     && !(i_search_replay && (i_search_ent == ent_t'(t)));
      search_ent |= search_match[t] ? ent_t'(t) : '0;
    end

    squash_gen       = gen_r[i_search_ent] + {1'b0, dec_primary[i_search_ent]};
    squash_replaying = active_r[i_search_ent]
                    && (phase_r[i_search_ent] == P_REPLAY)
                    && !dec_primary[i_search_ent];

    search_nxt.match  = |search_match;
    search_nxt.ent    = search_ent;
    search_nxt.squash = i_search_valid && i_search_replay
                     && ((squash_gen != i_search_gen) || !squash_replaying);
  end

  assign o_search = search_r;

  // ---------------------------------------------------------------------------
  // Free entry and held entries
  // ---------------------------------------------------------------------------

  logic  [MISS_ENTRIES-1:0]    free;
  logic  [MISS_ENTRIES-1:0]    free_second;
  ent_t                    free_first_ent;
  ent_t                    free_second_ent;

  // The two lowest free miss entries are found in parallel, so the decision in
  // this cycle only selects between them.
  always_comb begin
    free           = ~active_r;
    free_first_ent = first_ent(free);
    free_second    = free;
    free_second[free_first_ent] = 1'b0;
    free_second_ent = first_ent(free_second);

    if (dec_alloc[free_first_ent]) begin
      o_alloc_ent = free_second_ent;
    end else begin
      o_alloc_ent = free_first_ent;
    end

    // An allocation always takes one of the two miss entries offered, so the
    // flag needs only the allocation and not its entry, which is late.
    o_alloc_ok = two_free(free) || ((|free) && !dec_new);
  end

  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      if (dec_alloc[t] || dec_primary[t]) begin
        o_lock_valid[t] = dec_hold;
        o_lock_fptr[t]  = i_dec.fptr;
      end else begin
        o_lock_valid[t] = active_r[t] && hold_r[t];
        o_lock_fptr[t]  = fptr_r[t];
      end
    end
  end

  // An install leaves the fill set once its line is in place and its waiters
  // replay, and a Clean-Invalidate hit never enters it. The set is taken from
  // registers only, to keep load off the decision's entry decode, so the
  // region walker samples it a cycle late.
  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      o_fill_valid[t] = active_r[t] && hold_r[t] && (phase_r[t] != P_REPLAY)
                     && (kind_r[t] != K_CI_HIT);
    end
  end

  // ---------------------------------------------------------------------------
  // Victim and write-back waits
  // ---------------------------------------------------------------------------

  logic  [MISS_ENTRIES-1:0]    marked;
  logic  [MISS_ENTRIES-1:0]    resolved;
  logic  [MISS_ENTRIES-1:0]    wbb_clear;
  logic  [MISS_ENTRIES-1:0]    wbb_err;
  logic  [MISS_ENTRIES-1:0]    reading;
  logic  [MISS_ENTRIES-1:0]    ordered;
  logic  [MISS_ENTRIES-1:0]    read_resolved;

  // A Read answered from memory bypasses the data store's command order, so
  // its read also waits until the answers of older decisions are placed
  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      reading[t]       = active_r[t] && ((phase_r[t] == P_AR) || (phase_r[t] == P_RDATA));
      read_resolved[t] = resolved[t]
                      && (ordered[t] || !((kind_r[t] == K_READ_FILL) || (kind_r[t] == K_READ_UNC)));
    end
  end

  dbl_mshr_wait u_wait (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dec_new        (dec_alloc | dec_primary),
      .i_dec_addr       (i_dec.addr),
      .i_dec_seq        (i_dec.seq),
      .i_addr           (addr_r),
      .i_seq            (seq_r),
      .i_reading        (reading),
      .i_mark_valid     (i_mark_valid),
      .i_mark_seq       (i_mark_seq),
      .i_resolved_valid (i_resolved_valid),
      .i_resolved_seq   (i_resolved_seq),
      .i_rsp_queued     (i_rsp_queued),
      .i_rsp_placed     (i_rsp_placed),
      .i_wbb_busy       (i_wbb_busy),
      .i_wbb_addr       (i_wbb_addr),
      .i_wbb_new_valid  (i_wbb_new_valid && !i_wbb_new_owned),
      .i_wbb_new_idx    (i_wbb_new_idx),
      .i_wbb_new_addr   (i_wbb_new_addr),
      .i_wbb_done_valid (i_wbb_done_valid),
      .i_wbb_done_idx   (i_wbb_done_idx),
      .i_wbb_done_err   (i_wbb_done_err),
      .o_marked         (marked),
      .o_resolved       (resolved),
      .o_wbb_clear      (wbb_clear),
      .o_wbb_err        (wbb_err),
      .o_ordered        (ordered),
      .o_wbb_hold       (o_wbb_hold)
  );

  // ---------------------------------------------------------------------------
  // Memory actions
  // ---------------------------------------------------------------------------

  logic  [MISS_ENTRIES-1:0]    read_go;
  logic  [MISS_ENTRIES-1:0]    rdata;
  logic  [MISS_ENTRIES-1:0]    ar_req;
  logic  [MISS_ENTRIES-1:0]    cmd_req;
  logic  [MISS_ENTRIES-1:0]    rel_req;
  logic  [MISS_ENTRIES-1:0]    wbb_req;
  dcmd_t [MISS_ENTRIES-1:0]    cmd_word;
  logic  [MISS_ENTRIES-1:0]    ar_pick_vec;
  ent_t                    cmd_pick;
  ent_t                    rel_pick;
  ent_t                    wbb_pick;
  logic                    ar_load;
  logic                    cmd_load;
  logic                    rel_load;
  logic                    cmd_take;
  ent_t                    cmd_ent_r;
  logic                    cmd_to_wb;
  ent_t                    rel_ent_r;

  // A replay primary arrives only in P_REPLAY, so the read request takes no
  // term of the decision, which would reach every phase through the AR pick
  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      read_go[t]    = active_r[t] && (phase_r[t] == P_WAIT)
                   && ((kind_r[t] == K_READ_FILL) || (kind_r[t] == K_READ_UNC)
                    || (kind_r[t] == K_WR_PART))
                   && read_resolved[t] && wbb_clear[t] && !victim_wait_r[t] && !wait_err_r[t];
      ar_req[t]     = (active_r[t] && (phase_r[t] == P_AR)) || read_go[t];
      rdata[t]      = active_r[t] && (phase_r[t] == P_RDATA);
      cmd_req[t]    = active_r[t] && ((phase_r[t] == P_RSP) || (phase_r[t] == P_TOWB));
      rel_req[t]    = active_r[t] && (phase_r[t] == P_REL);
      wbb_req[t]    = active_r[t] && (phase_r[t] == P_WBALLOC);

      cmd_word[t]        = '0;
      cmd_word[t].slot   = slot_r[t];
      cmd_word[t].id     = id_r[t];
      cmd_word[t].op     = op_r[t];
      cmd_word[t].wbb    = own_idx_r[t];
      cmd_word[t].seq    = seq_r[t];
      cmd_word[t].fptr   = fptr_r[t];
      cmd_word[t].status = rsp_err_r[t] ? RSP_MEM_ERR : RSP_OKAY;
      cmd_word[t].kind   = (phase_r[t] == P_TOWB) ? DC_POOL_TO_WB : DC_RESPOND;
    end
  end

  dbl_mshr_cmd u_cmd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_req       (cmd_req),
      .i_cmd_word      (cmd_word),
      .o_cmd_load      (cmd_load),
      .o_cmd_pick      (cmd_pick),
      .o_cmd_take      (cmd_take),
      .o_cmd_ent       (cmd_ent_r),
      .o_cmd_to_wb     (cmd_to_wb),
      .o_dcmd_valid    (o_dcmd_valid),
      .i_dcmd_ready    (i_dcmd_ready),
      .o_dcmd          (o_dcmd),
      .i_rel_req       (rel_req),
      .i_fptr          (fptr_r),
      .o_rel_load      (rel_load),
      .o_rel_pick      (rel_pick),
      .o_rel_ent       (rel_ent_r),
      .o_rel_valid     (o_rel_valid),
      .i_rel_ready     (i_rel_ready),
      .o_rel_fptr      (o_rel_fptr),
      .i_rel_done      (i_rel_done),
      .i_wbb_req       (wbb_req),
      .i_addr          (addr_r),
      .o_wbb_pick      (wbb_pick),
      .o_wbb_req_valid (o_wbb_req_valid),
      .o_wbb_req_ent   (o_wbb_req_ent),
      .o_wbb_req_addr  (o_wbb_req_addr)
  );

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  logic  [MISS_ENTRIES-1:0]    fill_kind;
  logic  [MISS_ENTRIES-1:0]    forward_kind;
  logic                    r_take;
  logic                    r_err_any;
  logic                    read_last;

  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      fill_kind[t]    = (kind_r[t] == K_READ_FILL) || (kind_r[t] == K_WR_PART);
      forward_kind[t] = (kind_r[t] == K_READ_FILL) || (kind_r[t] == K_READ_UNC);
    end
  end

  // A read that failed keeps its entry to release the entry it installed
  assign read_last = i_r_valid && beat_r[i_r_ent] && forward_kind[i_r_ent]
                  && !(r_err_any && hold_r[i_r_ent]);

  dbl_mshr_read u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_part_min    (i_part_min),
      .i_part_max    (i_part_max),
      .i_ar_req      (ar_req),
      .i_rdata       (rdata),
      .i_addr        (addr_r),
      .i_part        (part_r),
      .o_ar_load     (ar_load),
      .o_ar_pick_vec (ar_pick_vec),
      .o_ar_valid    (o_ar_valid),
      .i_ar_ready    (i_ar_ready),
      .o_ar_trk      (o_ar_trk),
      .o_ar_addr     (o_ar_addr),
      .i_rid         (i_rid),
      .o_rid_ent     (o_rid_ent),
      .i_free_valid  (i_free_valid),
      .i_free_trk    (i_free_trk),
      .i_beat        (beat_r),
      .i_read_err    (read_err_r),
      .i_fill        (fill_kind),
      .i_forward     (forward_kind),
      .i_fptr        (fptr_r),
      .i_slot        (slot_r),
      .i_id          (id_r),
      .o_r_take      (r_take),
      .o_r_err       (r_err_any),
      .i_r_valid     (i_r_valid),
      .i_r_trk       (i_r_trk),
      .i_r_ent       (i_r_ent),
      .i_r_err       (i_r_err),
      .i_r_data      (i_r_data),
      .o_rbeat_valid (o_rbeat_valid),
      .i_rbeat_ready (i_rbeat_ready),
      .o_rbeat       (o_rbeat),
      .o_rd_err      (o_rd_err),
      .o_trk_busy    (o_trk_busy)
  );

  // ---------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------

  logic                    retire_any;
  ent_t                    retire_ent;
  logic  [MISS_ENTRIES-1:0]    replaying;
  logic  [MISS_ENTRIES-1:0]    replay_start;
  logic  [MISS_ENTRIES-1:0]    push_front;
  slot_t                   push_front_slot;
  logic  [MISS_ENTRIES-1:0]    chain_busy;

  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      replaying[t] = active_r[t] && (phase_r[t] == P_REPLAY);
    end
  end

  dbl_mshr_retire u_retire (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_replaying      (replaying),
      .i_chain_busy     (chain_busy),
      .i_dec_hit        (dec_hit),
      .i_part           (part_r),
      .i_read_last      (read_last),
      .i_read_take      (r_take),
      .i_read_ent       (i_r_ent),
      .i_search_match   (search_match),
      .i_search_pin     (i_search_pin),
      .o_retire_valid   (retire_any),
      .o_retire_ent     (retire_ent),
      .o_ent_free_valid (o_ent_free_valid),
      .o_ent_free_part  (o_ent_free_part)
  );

  dbl_mshr_step u_step (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_dec_valid       (i_dec_valid),
      .i_dec             (i_dec),
      .i_dec_alloc       (dec_alloc),
      .i_dec_primary     (dec_primary),
      .i_dec_wait        (dec_wait),
      .i_handoff_valid   (i_handoff_valid),
      .i_handoff_ent     (i_handoff_ent),
      .o_resv_drop       (o_resv_drop),
      .i_marked          (marked),
      .i_resolved        (read_resolved),
      .i_wbb_clear       (wbb_clear),
      .i_wbb_err         (wbb_err),
      .i_wbb_busy        (i_wbb_busy),
      .i_wbb_filled      (i_wbb_filled),
      .i_wbb_new_valid   (i_wbb_new_valid),
      .i_wbb_new_idx     (i_wbb_new_idx),
      .i_wbb_new_owned   (i_wbb_new_owned),
      .i_wbb_new_ent     (i_wbb_new_ent),
      .i_wbb_done_valid  (i_wbb_done_valid),
      .i_wbb_done_err    (i_wbb_done_err),
      .i_wbb_done_owned  (i_wbb_done_owned),
      .i_wbb_done_ent    (i_wbb_done_ent),
      .i_wbb_req_grant   (i_wbb_req_grant),
      .i_wbb_req_idx     (i_wbb_req_idx),
      .i_wbb_pick        (wbb_pick),
      .i_read_go         (read_go),
      .i_ar_load         (ar_load),
      .i_ar_pick_vec     (ar_pick_vec),
      .i_r_take          (r_take),
      .i_r_ent           (i_r_ent),
      .i_r_err           (r_err_any),
      .i_cmd_load        (cmd_load),
      .i_cmd_pick        (cmd_pick),
      .i_cmd_take        (cmd_take),
      .i_cmd_ent         (cmd_ent_r),
      .i_cmd_to_wb       (cmd_to_wb),
      .i_rel_load        (rel_load),
      .i_rel_pick        (rel_pick),
      .i_rel_ent         (rel_ent_r),
      .i_rel_done        (i_rel_done),
      .i_retire_valid    (retire_any),
      .i_retire_ent      (retire_ent),
      .o_replay_start    (replay_start),
      .o_push_front      (push_front),
      .o_active          (active_r),
      .o_phase           (phase_r),
      .o_kind            (kind_r),
      .o_slot            (slot_r),
      .o_id              (id_r),
      .o_op              (op_r),
      .o_addr            (addr_r),
      .o_part            (part_r),
      .o_fptr            (fptr_r),
      .o_seq             (seq_r),
      .o_hold            (hold_r),
      .o_gen             (gen_r),
      .o_replay_err      (replay_err_r),
      .o_rsp_err         (rsp_err_r),
      .o_wait_err        (wait_err_r),
      .o_own_idx         (own_idx_r),
      .o_read_err        (read_err_r),
      .o_beat            (beat_r),
      .o_victim_wait     (victim_wait_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_r <= '0;
    end else begin
      search_r <= search_nxt;
    end
  end



  // ---------------------------------------------------------------------------
  // Chains and replays
  // ---------------------------------------------------------------------------

  logic                    prepend_read;
  logic                    prepend_valid;

  // A handed-off entry puts its own slot at the front of its chain, in a
  // cycle in which no partial write's read beat uses the link port. The beat's
  // kind selects the entry, not the hand-off, which is formed from that kind.
  assign prepend_read    = i_r_valid && (kind_r[i_r_ent] == K_WR_PART);
  assign o_handoff_ok    = !prepend_read;
  assign prepend_valid   = prepend_read || i_handoff_valid;
  assign push_front_slot = prepend_read ? slot_r[i_r_ent] : slot_r[i_handoff_ent];

  dbl_mshr_chain u_chain (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_dec_valid       (i_dec_valid),
      .i_dec_kind        (i_dec.kind),
      .i_dec_ent         (i_dec.ent),
      .i_dec_slot        (i_dec.slot),
      .i_replaying       (replaying),
      .i_replay_start    (replay_start),
      .i_push_front      (push_front),
      .i_push_front_slot (push_front_slot),
      .i_prepend_valid   (prepend_valid),
      .i_prepend_read    (prepend_read),
      .i_read_ent        (i_r_ent),
      .i_handoff_valid   (i_handoff_valid),
      .i_handoff_ent     (i_handoff_ent),
      .i_gen             (gen_r),
      .i_err             (replay_err_r),
      .o_busy            (chain_busy),
      .o_replay_valid    (o_replay_valid),
      .i_replay_ready    (i_replay_ready),
      .o_replay_slot     (o_replay_slot),
      .o_replay_ent      (o_replay_ent),
      .o_replay_gen      (o_replay_gen),
      .o_replay_err      (o_replay_err),
      .o_replay_wbb      (o_replay_wbb)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [MISS_ENTRIES-1:0] same_addr;

  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      same_addr[t] = active_r[t] && (addr_r[t] == i_dec.addr);
    end
  end

  a_one_ent_per_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_new |-> (same_addr == '0))
  else $error("dbl_mshr_ent: second entry for one address");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_new |-> !active_r[i_dec.ent])
  else $error("dbl_mshr_ent: allocation of an active miss entry");

  a_search_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(search_match))
  else $error("dbl_mshr_ent: search matched two miss entries");

  a_merge_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && (i_dec.kind == DEC_MERGE) |-> active_r[i_dec.ent])
  else $error("dbl_mshr_ent: merge into an inactive entry");

  a_replay_dec_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && (i_dec.kind inside {DEC_REPLAY_DONE, DEC_REPLAY_PRIMARY, DEC_REPLAY_SQUASH,
                                       DEC_REPLAY_WBB_WAIT})
    |-> active_r[i_dec.ent])
  else $error("dbl_mshr_ent: replay decision for an inactive entry");

  // An entry keeps its mark and resolution while it waits, however far the
  // counts move on behind its seq
  logic [MISS_ENTRIES-1:0] waiting;

  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      waiting[t] = active_r[t] && (phase_r[t] == P_WAIT) && !dec_alloc[t] && !dec_primary[t];
    end
  end

  a_wait_mark_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> ($past(waiting & marked) & ~marked) == '0)
  else $error("dbl_mshr_ent: a waiting entry lost its mark");

  a_wait_resolved_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> ($past(waiting & resolved) & ~resolved) == '0)
  else $error("dbl_mshr_ent: a waiting entry lost its resolution");

  a_wait_ordered_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> ($past(waiting & ordered) & ~ordered) == '0)
  else $error("dbl_mshr_ent: a waiting entry lost its answer order");

  // Older answers are placed by the 41st cycle after the decision, leaving
  // out cycles with an R beat, each of which can hold a bank
  localparam int unsigned ORDER_WAIT_MAX = 39;

  int unsigned             order_wait_r [MISS_ENTRIES];
  logic [MISS_ENTRIES-1:0] order_late;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      if (!i_rst_n || dec_alloc[t] || dec_primary[t] || ordered[t]) begin
        order_wait_r[t] <= 0;
      end else if (!r_take) begin
        order_wait_r[t] <= order_wait_r[t] + 1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      order_late[t] = order_wait_r[t] > ORDER_WAIT_MAX;
    end
  end

  a_order_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_late == '0)
  else $error("dbl_mshr_ent: a read waited over %0d cycles for older answers", ORDER_WAIT_MAX);

  // Owned entries are left out of the address dependencies, which holds only
  // while an owned entry has its owner's address
  a_owned_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wbb_new_valid && i_wbb_new_owned
    |=> active_r[$past(i_wbb_new_ent)]
        && (i_wbb_addr[$past(i_wbb_new_idx)] == addr_r[$past(i_wbb_new_ent)]))
  else $error("dbl_mshr_ent: owned write-back entry of another address");

  // The read request and the link write rely on these two
  a_primary_replaying :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (dec_primary != '0) |-> (dec_primary & ~replaying) == '0)
  else $error("dbl_mshr_ent: replay primary for an entry that does not replay");

  // A request replaying with the chain's error is answered MEM_ERR, so only a
  // walker operation becomes the primary of an entry whose flag is set
  a_err_primary_walker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && (i_dec.kind inside {DEC_REPLAY_PRIMARY, DEC_REPLAY_WBB_WAIT})
    && replay_err_r[i_dec.ent] |-> i_slot_internal[i_dec.slot])
  else $error("dbl_mshr_ent: request replay with the chain error made the primary");

  a_handoff_no_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_handoff_valid |-> !prepend_read)
  else $error("dbl_mshr_ent: hand-off in the cycle of a partial write's beat");

  a_rbeat_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> active_r[i_r_ent] && (phase_r[i_r_ent] == P_RDATA))
  else $error("dbl_mshr_ent: read beat for an entry not reading");

`endif

endmodule
