// =============================================================================
// dbl_tag_dec.sv
// Decision outcome and output registers
// =============================================================================

module dbl_tag_dec
  import dbl_pkg::*;
#(
  parameter int unsigned DRAW_TRIES = 4,
  localparam int unsigned TRY_W = $clog2(DRAW_TRIES)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Decision stage
  input  logic                   i_valid,
  input  logic                   i_stale,
  // The search generation is used in the compare stage only.
  /* verilator lint_off UNUSEDSIGNAL */
  input  req_t                   i_req,
  /* verilator lint_on UNUSEDSIGNAL */
  input  search_t                i_search,
  input  logic                   i_fwd_alloc,
  input  logic                   i_fwd_primary,
  input  logic                   i_hit,
  input  fptr_t                  i_hit_fptr,
  input  rptr_t                  i_hit_loc,
  input  rptr_t                  i_claim_loc,
  input  logic                   i_empty,
  input  logic                   i_conflict,

  // Registered draw candidate
  input  logic                   i_known,
  input  logic                   i_cand_valid,
  input  fptr_t                  i_cand_fptr,
  input  logic                   i_cand_locked,
  input  logic [TRY_W-1:0]       i_tries,
  input  logic                   i_draw_valid,
  output logic                   o_draw_take,

  // Conflict engine
  input  logic                   i_conf_busy,
  input  logic                   i_conf_done,
  input  logic                   i_conf_reloc,
  input  logic                   i_conf_choice,
  input  logic                   i_conf_lost,
  input  fptr_t                  i_conf_fptr,
  input  logic                   i_conf_take,
  input  logic                   i_conf_attempt,
  input  logic                   i_conf_success,

  // Pending list and tracker allocation
  input  logic                   i_pend_full,
  input  logic                   i_alloc_ok,
  input  ent_t                   i_alloc_trk,

  // Write-back entries free for reservation
  input  logic [WBB_W:0]         i_wbb_avail,
  output logic                   o_wbb_claim,

  // Outcome to the stages behind
  output logic                   o_fire,
  output logic                   o_install,
  output logic                   o_install_on_fire,
  output logic                   o_take_on_fire,
  output logic                   o_choice,
  output logic                   o_hit_inv,
  output logic                   o_miss_fill,
  output logic                   o_redraw,
  output logic                   o_new_trk,
  output logic                   o_wbb_wait,
  output logic                   o_bump_seq,
  output fptr_t                  o_fptr,

  // Decision outputs
  output logic                   o_dec_valid,
  output dec_t                   o_dec,
  output logic                   o_rcmd_valid,
  input  logic                   i_rcmd_ready,
  output rcmd_t                  o_rcmd,
  output logic                   o_dcmd_valid,
  input  logic                   i_dcmd_ready,
  output dcmd_t                  o_dcmd,
  output logic                   o_credit_valid,
  output part_t                  o_credit_part,
  output events_t                o_events,
  output logic                   o_conflict_valid,
  output dom_t                   o_conflict_dom
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  dom_t                          conflict_dom_r;

  // Outcome selection
  logic                          is_replay;
  logic                          op_ci;
  logic                          op_read;
  logic                          sel_squash;
  logic                          sel_error;
  logic                          sel_merge;
  logic                          sel_bad;
  logic                          sel_early;
  logic                          sel_hit_read;
  logic                          sel_hit_write;
  logic                          sel_hit_inv;
  logic                          sel_miss_inv;
  logic                          sel_miss_fill;
  logic                          conf_wait;
  logic                          choice;
  logic                          fill_draw;
  logic                          draw_known;
  logic                          draw_locked;
  logic                          last_try;
  logic                          need_dcmd;
  logic                          need_rcmd;
  logic                          need_pend;
  logic                          need_alloc;
  logic                          outputs_free;
  logic                          draw_try;
  logic                          take_on_fire;
  logic                          install_on_fire;
  logic                          install;
  logic                          give_up;
  logic                          redraw;
  logic                          uncached;
  logic                          resv_held;
  logic                          resv_room;
  logic                          resv_want;
  logic                          resv_need;
  logic                          resv_claim;
  logic                          wbb_wait;
  logic                          inv_go;
  logic                          fire;
  logic                          new_trk;
  logic                          bump_seq;
  ent_t                          owner_trk;
  fptr_t                         dec_fptr;

  // Output registers
  seq_t                          seq_r;
  seq_t                          seq_nxt;
  logic                          dec_valid_r;
  logic                          dec_valid_nxt;
  dec_t                          dec_r;
  dec_t                          dec_nxt;
  logic                          rcmd_valid_r;
  logic                          rcmd_load;
  rcmd_t                         rcmd_r;
  rcmd_t                         rcmd_nxt;
  logic                          dcmd_valid_r;
  logic                          dcmd_load;
  dcmd_t                         dcmd_r;
  dcmd_t                         dcmd_nxt;
  logic                          credit_valid_r;
  logic                          credit_valid_nxt;
  part_t                         credit_part_r;
  events_t                       events_r;
  events_t                       events_nxt;

  // ---------------------------------------------------------------------------
  // Outcome
  // ---------------------------------------------------------------------------

  assign is_replay = i_req.replay;
  assign op_ci = i_req.op == OP_CLEAN_INV;
  assign op_read = i_req.op == OP_READ;

  // Cases in priority order
  assign sel_squash = is_replay && (i_search.squash || i_fwd_primary);
  assign sel_error = is_replay && !sel_squash && i_req.err;
  assign sel_merge = !is_replay && (i_search.match || i_fwd_alloc);
  assign sel_bad = !sel_squash && !sel_error && !sel_merge && i_req.malformed;
  assign sel_early = sel_squash || sel_error || sel_merge || sel_bad;
  assign sel_hit_read = !sel_early && i_hit && op_read;
  assign sel_hit_write = !sel_early && i_hit && !op_read && !op_ci;
  assign sel_hit_inv = !sel_early && i_hit && op_ci;
  assign sel_miss_inv = !sel_early && !i_hit && op_ci;
  assign sel_miss_fill = !sel_early && !i_hit && !op_ci;

  // Write-back reservation
  // The count lags by the decision presented now, so its own take is taken
  // off here. A started engine or draw no longer waits and claims an entry
  // instead, which keeps the hand-off to a waiter from taking it meanwhile.
  assign resv_held  = is_replay && i_req.wbb_held;
  assign resv_room  = (dec_valid_r && dec_r.wbb_take) ? (i_wbb_avail > (WBB_W + 1)'(1)) :
      (i_wbb_avail != '0);
  assign resv_want  = sel_hit_inv || (sel_miss_fill && (!op_read || !i_empty));
  assign resv_claim = i_conf_busy || i_conf_done || (i_tries != '0);
  assign wbb_wait   = resv_want && !resv_held && !resv_room && !resv_claim;
  assign inv_go     = sel_hit_inv && !wbb_wait;

  // Draw for a miss that can install, after a relocation into the way left
  // A running engine holds the decision whatever its outcome, even when a
  // re-read turned the miss into a hit or its partition lost every region
  // meanwhile, so no later decision takes the engine's result. A choice whose
  // region has gone holds it as well.
  assign conf_wait = i_conf_busy || (sel_miss_fill &&
      (i_conf_lost || (!i_conf_done && i_conflict && !i_empty && !wbb_wait)));
  assign choice = sel_miss_fill && i_conf_choice;
  assign fill_draw = sel_miss_fill && !i_empty && !wbb_wait &&
      (i_conf_reloc || (!i_conf_busy && !i_conf_done && !i_conflict));
  assign draw_known = !sel_miss_fill || i_known;
  assign draw_locked = i_cand_locked;
  assign last_try = i_tries == TRY_W'(DRAW_TRIES - 1);

  // Outputs each case needs
  assign need_dcmd = sel_error || sel_bad || sel_hit_read || sel_hit_write;
  assign need_rcmd = sel_hit_write || inv_go || fill_draw || choice;
  assign need_pend = inv_go || fill_draw || choice;
  assign need_alloc = !is_replay && (sel_hit_inv || sel_miss_inv || sel_miss_fill);

  // Outcomes that do not read the tags may fire on stale compare results
  // A resolved conflict no longer reads the compare results.
  assign outputs_free = i_valid && (!i_stale || sel_early || (sel_miss_fill && i_conf_done)) &&
      (!need_dcmd || !dcmd_valid_r || i_dcmd_ready) &&
      (!need_rcmd || !rcmd_valid_r || i_rcmd_ready) &&
      (!need_pend || !i_pend_full) &&
      (!need_alloc || i_alloc_ok);

  // A draw is taken only when the install could fire, so a blocked output never wastes one.
  // Only a new generator key or bitmap empties the queue under a registered candidate.
  assign take_on_fire = draw_known && fill_draw && i_cand_valid && i_draw_valid;
  assign install_on_fire = (take_on_fire && !draw_locked) || choice;
  assign draw_try = outputs_free && take_on_fire;
  assign install = (draw_try && !draw_locked) || (outputs_free && choice);
  assign give_up = draw_try && draw_locked && last_try;
  assign redraw = draw_try && draw_locked && !last_try;
  assign fire = outputs_free && draw_known && !conf_wait && (!fill_draw || install || give_up);
  assign uncached = sel_miss_fill && !install && !wbb_wait;
  assign o_draw_take = draw_try || i_conf_take;

  assign new_trk = sel_hit_inv || sel_miss_inv || sel_miss_fill;
  assign bump_seq = inv_go || install;

  // Users of an entry
  assign resv_need = inv_go || install || (uncached && !op_read);
  assign owner_trk = is_replay ? i_req.ent : i_alloc_trk;
  assign dec_fptr = install ? (choice ? i_conf_fptr : i_cand_fptr) : i_hit_fptr;


  // ---------------------------------------------------------------------------
  // Output records
  // ---------------------------------------------------------------------------

  assign seq_nxt = seq_r + 1'b1;

  always_comb begin
    dec_valid_nxt    = fire && (is_replay || sel_merge || new_trk);

    dec_nxt          = '0;
    dec_nxt.kind     = DEC_REPLAY_DONE;
    dec_nxt.ent      = i_req.ent;
    dec_nxt.slot     = i_req.slot;
    dec_nxt.op       = i_req.op;
    dec_nxt.addr     = i_req.addr;
    dec_nxt.dom      = i_req.dom;
    dec_nxt.id       = i_req.id;
    dec_nxt.part     = i_req.part;
    dec_nxt.full     = i_req.full;
    dec_nxt.hit      = sel_hit_inv;
    dec_nxt.install  = install;
    dec_nxt.uncached = uncached;
    dec_nxt.fptr     = dec_fptr;
    dec_nxt.seq      = bump_seq ? seq_nxt : seq_r;
    dec_nxt.wbb_take = resv_need && !resv_held;
    dec_nxt.wbb_drop = resv_held && !resv_need && !sel_squash;
    if (sel_squash) begin
      dec_nxt.kind = DEC_REPLAY_SQUASH;
    end else if (sel_merge) begin
      dec_nxt.kind = DEC_MERGE;
      dec_nxt.ent  = i_fwd_alloc ? dec_r.ent : i_search.ent;
    end else if (new_trk) begin
      dec_nxt.kind = is_replay ? DEC_REPLAY_PRIMARY : DEC_ALLOC;
      dec_nxt.ent  = owner_trk;
      if (wbb_wait) begin
        dec_nxt.kind = is_replay ? DEC_REPLAY_WBB_WAIT : DEC_WBB_WAIT;
      end
    end
  end

  always_comb begin
    rcmd_load      = fire && (sel_hit_write || inv_go || install);

    rcmd_nxt       = '0;
    rcmd_nxt.kind  = install ? RC_INSTALL : (inv_go ? RC_INVALIDATE : RC_SET_DIRTY);
    rcmd_nxt.seq   = bump_seq ? seq_nxt : seq_r;
    rcmd_nxt.ent   = owner_trk;
    rcmd_nxt.fptr  = dec_fptr;
    rcmd_nxt.rptr  = install ? i_claim_loc : i_hit_loc;
    rcmd_nxt.addr  = i_req.addr;
    rcmd_nxt.dom   = i_req.dom;
    rcmd_nxt.dirty = sel_hit_write || (install && !op_read && i_req.full);
    rcmd_nxt.write = install && !op_read && i_req.full;
    rcmd_nxt.slot  = i_req.slot;
    rcmd_nxt.id    = i_req.id;
    rcmd_nxt.op    = i_req.op;
  end

  always_comb begin
    dcmd_load        = fire && need_dcmd;

    dcmd_nxt         = '0;
    dcmd_nxt.kind    = sel_hit_read ? DC_READ : (sel_hit_write ? DC_WRITE : DC_RESPOND);
    dcmd_nxt.fptr    = i_hit_fptr;
    dcmd_nxt.slot    = i_req.slot;
    dcmd_nxt.id      = i_req.id;
    dcmd_nxt.op      = i_req.op;
    // A malformed waiter behind a failed read still gets REQ_ERR, because its
    // answer must not depend on memory
    dcmd_nxt.status  = i_req.malformed ? RSP_REQ_ERR : (sel_error ? RSP_MEM_ERR : RSP_OKAY);
    dcmd_nxt.seq     = seq_r;
    dcmd_nxt.respond = sel_hit_write;
  end

  assign credit_valid_nxt = fire && !is_replay && (sel_merge || sel_bad || sel_hit_read ||
      sel_hit_write);

  always_comb begin
    events_nxt          = '0;
    // Hits and misses are counted once, at a request's first decision
    events_nxt.hit      = fire && !is_replay && (sel_hit_read || sel_hit_write || sel_hit_inv);
    events_nxt.miss     = fire && !is_replay && !i_req.malformed
                        && (sel_merge || sel_miss_inv || sel_miss_fill);
    events_nxt.install  = fire && install;
    events_nxt.conflict = fire && sel_miss_fill && i_conf_done && !i_conf_reloc;
    events_nxt.reloc_attempt = i_conf_attempt;
    events_nxt.reloc_success = i_conf_success;
    events_nxt.uncached = fire && uncached;
    events_nxt.stash    = fire && !is_replay && !i_req.malformed && (i_req.op == OP_STASH);
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r          <= '0;
      dec_valid_r    <= 1'b0;
      rcmd_valid_r   <= 1'b0;
      dcmd_valid_r   <= 1'b0;
      credit_valid_r <= 1'b0;
      events_r       <= '0;
    end else begin
      if (fire && bump_seq) seq_r <= seq_nxt;
      dec_valid_r    <= dec_valid_nxt;
      credit_valid_r <= credit_valid_nxt;
      events_r       <= events_nxt;
      if (rcmd_load) rcmd_valid_r <= 1'b1;
      else if (i_rcmd_ready) rcmd_valid_r <= 1'b0;
      if (dcmd_load) dcmd_valid_r <= 1'b1;
      else if (i_dcmd_ready) dcmd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_valid_nxt) dec_r <= dec_nxt;
    if (rcmd_load) rcmd_r <= rcmd_nxt;
    if (dcmd_load) dcmd_r <= dcmd_nxt;
    if (credit_valid_nxt) credit_part_r <= i_req.part;
    if (events_nxt.conflict) conflict_dom_r <= i_req.dom;
  end

  assign o_dec_valid    = dec_valid_r;
  assign o_dec          = dec_r;
  assign o_rcmd_valid   = rcmd_valid_r;
  assign o_rcmd         = rcmd_r;
  assign o_dcmd_valid   = dcmd_valid_r;
  assign o_dcmd         = dcmd_r;
  assign o_credit_valid = credit_valid_r;
  assign o_credit_part  = credit_part_r;
  assign o_events       = events_r;
  assign o_conflict_valid = events_r.conflict;
  assign o_conflict_dom   = conflict_dom_r;

  // ---------------------------------------------------------------------------
  // Outcome to the stages behind
  // ---------------------------------------------------------------------------

  assign o_fire            = fire;
  assign o_install         = install;
  assign o_install_on_fire = install_on_fire;
  assign o_take_on_fire    = take_on_fire;
  assign o_choice          = choice;
  assign o_hit_inv         = inv_go;
  assign o_miss_fill       = sel_miss_fill;
  assign o_redraw          = redraw;
  assign o_new_trk         = new_trk;
  assign o_wbb_wait        = wbb_wait;
  assign o_wbb_claim       = resv_claim;
  assign o_bump_seq        = bump_seq;
  assign o_fptr            = dec_fptr;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic rcmd_stall;
  logic dcmd_stall;

  assign rcmd_stall      = o_rcmd_valid && !i_rcmd_ready;
  assign dcmd_stall      = o_dcmd_valid && !i_dcmd_ready;

  a_rcmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rcmd_stall |=> o_rcmd_valid);

  a_rcmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rcmd_stall |=> $stable(o_rcmd));

  a_dcmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dcmd_stall |=> o_dcmd_valid);

  a_dcmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dcmd_stall |=> $stable(o_dcmd));

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_draw_take |-> i_draw_valid);

  a_take_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) draw_try |-> i_known);

  a_conf_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_conf_busy || i_conf_lost |->
      !fire && !draw_try);

  a_wbb_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire && dec_nxt.wbb_take && !resv_claim |-> resv_room);

  a_wbb_wait_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && wbb_wait |->
      !o_draw_take && !rcmd_load && !dcmd_load && !credit_valid_nxt && !bump_seq && !install);

  a_wbb_take_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(dec_nxt.wbb_take && dec_nxt.wbb_drop));

  a_wbb_held_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && resv_held |-> !sel_squash);

  a_alloc_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_stale && need_alloc |->
      i_alloc_ok);
`endif

endmodule
