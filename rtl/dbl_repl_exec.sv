// =============================================================================
// dbl_repl_exec.sv
// Install engine execute stage and data commands
// =============================================================================

module dbl_repl_exec
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Command leaving the read stage with its metadata
  input  logic                             i_load,
  input  rcmd_t                            i_cmd,
  input  meta_t                            i_meta,
  input  meta_word_t                       i_word,
  input  logic                             i_walk,
  input  logic                             i_move,
  input  rptr_t                            i_from,
  input  logic                             i_resolved,

  // Stage state
  output logic                             o_valid,
  output logic                             o_done,
  output logic                             o_busy,
  output logic                             o_resolve,
  output logic                             o_resolve_clean,
  output logic                             o_resolved,
  output seq_t                             o_seq,

  // Metadata write
  output logic                             o_meta_write,
  output fptr_t                            o_meta_write_fptr,
  output meta_word_t                       o_meta_write_word,

  // Tag maintenance
  output maint_op_t [MAINT_OPS-1:0]        o_maint,
  input  logic                             i_maint_ready,
  input  tag_t                             i_maint_rdata,
  output retire_t                          o_maint_retire,

  // Write-back buffer allocation
  output logic                             o_wbb_alloc_valid,
  input  wbb_t                             i_wbb_alloc_idx,
  output addr_t                            o_wbb_alloc_addr,
  output logic                             o_wbb_alloc_owned,
  output ent_t                             o_wbb_alloc_trk,

  // Data store commands
  output logic                             o_dcmd_valid,
  input  logic                             i_dcmd_ready,
  output dcmd_t                            o_dcmd,

  // Walker answer, release and move done
  output logic                             o_walk_rsp_valid,
  output logic                             o_walk_rsp_line,
  output addr_t                            o_walk_rsp_addr,
  output dom_t                             o_walk_rsp_dom,
  output logic                             o_rel_done,
  output logic                             o_move_done,

  // Events
  output events_t                          o_events
);

  // ---------------------------------------------------------------------------
  // Local parameters and types
  // ---------------------------------------------------------------------------

  localparam int unsigned DCMD_DEPTH = 4;
  localparam int unsigned DCMD_W = $bits(dcmd_t);
  localparam int unsigned DCMD_COUNT_W = $clog2(DCMD_DEPTH + 1);

  // Work left for the command in the execute stage
  typedef struct packed {
    logic tag_read;
    logic alloc;
    logic tag_victim;
    logic tag_new;
    logic data_write;
    logic mark;
    logic meta_clear;
    logic meta_move;
    logic release_done;
    logic walk_rsp;
  } jobs_t;

  // ---------------------------------------------------------------------------
  // Execute stage
  // ---------------------------------------------------------------------------

  logic                         exec_valid_r;
  logic                         exec_done;
  logic                         meta_write;
  fptr_t                        meta_write_fptr;
  meta_t                        meta_write_data;
  meta_word_t                   meta_write_word;
  logic                         exec_resolved_r;
  logic                         exec_resolved_nxt;
  logic                         exec_resolve;
  logic                         exec_valid_nxt;
  logic                         exec_first_r;
  logic                         exec_first_nxt;
  // The write flag and the victim state are consumed when the jobs are loaded.
  /* verilator lint_off UNUSEDSIGNAL */
  rcmd_t                        exec_cmd_r;
  meta_t                        exec_meta_r;
  /* verilator lint_on UNUSEDSIGNAL */
  meta_word_t                   exec_word_r;
  logic                         meta_clear_now;
  logic                         meta_move_now;
  jobs_t                        exec_jobs_r;
  jobs_t                        exec_jobs_nxt;
  jobs_t                        exec_jobs_left;
  jobs_t                        exec_work_left;
  jobs_t                        load_jobs;
  logic                         exec_retire;
  logic                         exec_retired_r;
  logic                         exec_retired_nxt;
  addr_t                        exec_addr_r;
  addr_t                        exec_addr_nxt;
  logic                         exec_addr_ok_r;
  logic                         exec_addr_ok_nxt;
  logic                         exec_evict;
  logic                         rdata_due_r;
  // Only the address of a read tag is used, the rest is checked below.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                         victim_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  maint_op_t [             1:0] maint_r;
  maint_op_t [             1:0] maint_nxt;
  maint_op_t [             1:0] maint_step;
  logic                         maint_retire_r;
  logic                         maint_retire_nxt;
  logic                         maint_busy;
  logic                         maint_free;
  logic                         maint_load;
  logic                         read_early;
  tag_t                         new_tag;

  logic                         pair_kind;
  logic                         pair_victim;
  logic                         pair_fits;
  logic                         pair_now;
  tag_t                         pair_tag;
  maint_op_t [             1:0] pair_ops;
  maint_op_t [             1:0] pair_r;
  maint_op_t [             1:0] pair_nxt;
  logic                         pair_retire_r;
  logic                         pair_retire_nxt;
  jobs_t                        enter_jobs;

  logic                         dcmd_push;
  dcmd_t                        dcmd_push_data;
  logic                         dq_full;
  logic                         dq_empty;
  logic                         dq_push;
  logic                         dq_pop;
  logic      [      DCMD_W-1:0] dq_head_bits;
  logic      [DCMD_COUNT_W-1:0] dq_count;
  logic                         out_valid_r;
  logic                         out_valid_nxt;
  dcmd_t                        out_r;
  dcmd_t                        out_nxt;
  logic                         out_load;
  logic                         mark_pend_r;
  logic                         mark_pend_nxt;
  seq_t                         mark_seq_r;
  logic                         mark_defer;
  jobs_t                        exec_jobs_kept;
  jobs_t                        exec_jobs_rest;

  logic                         wbb_fire;
  logic                         rel_done_r;
  logic                         rel_done_nxt;
  logic                         move_done_r;
  logic                         move_done_nxt;
  logic                         move_match;
  logic                         exec_walk_r;
  logic                         exec_move_r;
  logic                         walk_answer;
  logic                         walk_rsp_valid_r;
  logic                         walk_rsp_line_r;
  addr_t                        walk_rsp_addr_r;
  dom_t                         walk_rsp_dom_r;
  events_t                      events_r;
  events_t                      events_nxt;

  // Jobs of the command entering the stage, from its metadata
  always_comb begin
    load_jobs = '0;
    case (i_cmd.kind)
      RC_INSTALL: begin
        load_jobs.tag_read   = i_meta.valid && i_meta.dirty;
        load_jobs.alloc      = i_meta.valid && i_meta.dirty;
        load_jobs.tag_victim = i_meta.valid;
        load_jobs.tag_new    = 1'b1;
        load_jobs.data_write = i_cmd.write;
        load_jobs.mark       = 1'b1;
      end
      RC_INVALIDATE: begin
        load_jobs.alloc   = i_meta.valid && i_meta.dirty;
        load_jobs.tag_new = 1'b1;
        load_jobs.mark    = 1'b1;
      end
      RC_RELEASE: begin
        load_jobs.tag_victim   = i_meta.valid;
        load_jobs.meta_clear   = i_meta.valid;
        load_jobs.release_done = 1'b1;
      end
      default: begin
      end
    endcase

    // A move is dropped when a release took the entry after the pick
    if (i_walk) begin
      load_jobs          = '0;
      load_jobs.tag_read = i_meta.valid;
      load_jobs.walk_rsp = 1'b1;
    end else if (i_move) begin
      load_jobs            = '0;
      load_jobs.tag_victim = move_match;
      load_jobs.tag_new    = move_match;
      load_jobs.meta_move  = move_match;
    end
  end

  assign move_match = i_meta.valid && (i_meta.rptr == i_from);

  // Metadata write in the first cycle of every command
  // A release of a valid entry clears it only in the cycle its tag write is
  // taken by the port. A lookup would otherwise hit a tag that is neither busy
  // nor pointed back at by its entry.
  assign meta_clear_now  = exec_valid_r && exec_jobs_r.meta_clear && !exec_jobs_r.tag_victim
                         && maint_r[0].valid && i_maint_ready;
  // A move rewrites the reverse pointer in the cycle the port takes both of
  // its tag writes. The old tag would otherwise stay valid for a cycle under
  // an entry that already points at the new way.
  assign meta_move_now   = exec_valid_r && exec_jobs_r.meta_move && !exec_jobs_r.tag_victim
                         && !exec_jobs_r.tag_new && maint_r[0].valid && maint_r[1].valid
                         && i_maint_ready;
  assign meta_write      = (exec_valid_r && exec_first_r && !exec_jobs_r.meta_clear
                            && !exec_jobs_r.meta_move && !exec_walk_r)
                         || meta_clear_now || meta_move_now;
  assign meta_write_fptr = exec_cmd_r.fptr;

  always_comb begin
    meta_write_data = '0;
    if (exec_move_r) begin
      meta_write_data = exec_meta_r;
      if (exec_jobs_r.meta_move) meta_write_data.rptr = exec_cmd_r.rptr;
    end else case (exec_cmd_r.kind)
      RC_INSTALL: begin
        meta_write_data.valid = 1'b1;
        meta_write_data.dirty = exec_cmd_r.dirty;
        meta_write_data.rptr  = exec_cmd_r.rptr;
      end
      RC_SET_DIRTY: begin
        meta_write_data.valid = 1'b1;
        meta_write_data.dirty = 1'b1;
        meta_write_data.rptr  = exec_cmd_r.rptr;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    meta_write_word                           = exec_word_r;
    meta_write_word[meta_lane(meta_write_fptr)] = meta_write_data;
  end

  // Tag maintenance
  assign maint_busy  = maint_r[0].valid || maint_r[1].valid || pair_r[0].valid || pair_r[1].valid;
  assign maint_free  = !maint_busy || i_maint_ready;
  assign exec_retire = (exec_cmd_r.kind == RC_INSTALL) || (exec_cmd_r.kind == RC_INVALIDATE);

  always_comb begin
    new_tag = '0;
    if ((exec_cmd_r.kind == RC_INSTALL) || exec_move_r) begin
      new_tag.valid = 1'b1;
      new_tag.dom   = exec_cmd_r.dom;
      new_tag.addr  = exec_cmd_r.addr;
      new_tag.fptr  = exec_cmd_r.fptr;
    end
  end

  // A dirty victim's tag is read first, and its tag writes are loaded in the
  // cycle its WBB entry is taken. The entry holds the address a cycle before
  // the tag write lands, so a later miss on the victim's address finds it.
  always_comb begin
    maint_step       = maint_r;
    maint_retire_nxt = maint_retire_r;
    exec_jobs_left   = exec_jobs_r;
    maint_load       = 1'b0;

    if (maint_free) begin
      maint_step       = '0;
      maint_retire_nxt = 1'b0;
    end

    if (exec_valid_r && maint_free) begin
      if (exec_jobs_r.tag_read) begin
        maint_load              = 1'b1;
        maint_step[0].valid     = 1'b1;
        maint_step[0].loc       = exec_meta_r.rptr;
        exec_jobs_left.tag_read = 1'b0;
      end else if (!exec_jobs_r.alloc || wbb_fire) begin
        if (exec_jobs_r.tag_victim) begin
          maint_load                = 1'b1;
          maint_step[0].valid       = 1'b1;
          maint_step[0].write       = 1'b1;
          maint_step[0].loc         = exec_meta_r.rptr;
          exec_jobs_left.tag_victim = 1'b0;
          if (exec_jobs_r.tag_new &&
              ({exec_meta_r.rptr.skew, exec_meta_r.rptr.way}
               != {exec_cmd_r.rptr.skew, exec_cmd_r.rptr.way})) begin
            maint_step[1].valid    = 1'b1;
            maint_step[1].write    = 1'b1;
            maint_step[1].loc      = exec_cmd_r.rptr;
            maint_step[1].wdata    = new_tag;
            exec_jobs_left.tag_new = 1'b0;
          end
        end else if (exec_jobs_r.tag_new) begin
          maint_load             = 1'b1;
          maint_step[0].valid    = 1'b1;
          maint_step[0].write    = 1'b1;
          maint_step[0].loc      = exec_cmd_r.rptr;
          maint_step[0].wdata    = new_tag;
          exec_jobs_left.tag_new = 1'b0;
        end
        maint_retire_nxt = maint_load && exec_retire && !exec_jobs_left.tag_victim
                         && !exec_jobs_left.tag_new;
      end
    end
  end

  // A command that needs a tag read issues it as it leaves the read stage,
  // when the port is free and the command ahead loads nothing this cycle.
  assign read_early = i_load && load_jobs.tag_read && maint_free && !maint_load;

  always_comb begin
    maint_nxt = maint_step;
    if (read_early) begin
      maint_nxt[0].valid = 1'b1;
      maint_nxt[0].loc   = i_meta.rptr;
    end
  end

  // ---------------------------------------------------------------------------
  // Paired install
  // ---------------------------------------------------------------------------

  // The command leaving the read stage in the cycle this stage loads its last
  // tag writes joins that maintenance cycle when its victim is clean and all
  // four RAMs differ. It writes its metadata in its first cycle here, at the
  // same edge as its tags, so a valid tag never points at stale metadata.
  assign pair_kind   = ((i_cmd.kind == RC_INSTALL) || (i_cmd.kind == RC_INVALIDATE)) && !i_walk &&
                       !i_move && !(i_meta.valid && i_meta.dirty);
  assign pair_victim = (i_cmd.kind == RC_INSTALL) && i_meta.valid;

  always_comb begin
    pair_tag = '0;
    if (i_cmd.kind == RC_INSTALL) begin
      pair_tag.valid = 1'b1;
      pair_tag.dom   = i_cmd.dom;
      pair_tag.addr  = i_cmd.addr;
      pair_tag.fptr  = i_cmd.fptr;
    end

    pair_ops = '0;
    pair_ops[0].valid = 1'b1;
    pair_ops[0].write = 1'b1;
    if (pair_victim) begin
      pair_ops[0].loc   = i_meta.rptr;
      pair_ops[1].valid = 1'b1;
      pair_ops[1].write = 1'b1;
      pair_ops[1].loc   = i_cmd.rptr;
      pair_ops[1].wdata = pair_tag;
    end else begin
      pair_ops[0].loc   = i_cmd.rptr;
      pair_ops[0].wdata = pair_tag;
    end
  end

  // Every valid pair of the four operations names two RAMs
  always_comb begin
    maint_op_t [MAINT_OPS-1:0] all_ops;
    all_ops   = {pair_ops, maint_nxt};
    pair_fits = 1'b1;
    for (int m = 0; m < MAINT_OPS; m++) begin
      for (int n = m + 1; n < MAINT_OPS; n++) begin
        if (all_ops[m].valid && all_ops[n].valid &&
            ({all_ops[m].loc.skew, all_ops[m].loc.way} == {all_ops[n].loc.skew, all_ops[n].loc.way}))
        begin
          pair_fits = 1'b0;
        end
      end
    end
  end

  assign pair_now = i_load && exec_valid_r && maint_load && maint_retire_nxt && pair_kind && pair_fits;

  always_comb begin
    pair_nxt        = pair_r;
    pair_retire_nxt = pair_retire_r;
    if (maint_free) begin
      pair_nxt        = '0;
      pair_retire_nxt = 1'b0;
    end
    if (pair_now) begin
      pair_nxt        = pair_ops;
      pair_retire_nxt = 1'b1;
    end
  end

  // A paired command enters with its tag writes done and its entry retired
  always_comb begin
    enter_jobs = load_jobs;
    if (read_early) begin
      enter_jobs.tag_read = 1'b0;
    end
    if (pair_now) begin
      enter_jobs.tag_victim = 1'b0;
      enter_jobs.tag_new    = 1'b0;
    end
  end

  // Data commands in the order VICTIM, WRITE, MARK, one per cycle
  // The decision reserved the entry, so the buffer always takes the request.
  assign o_wbb_alloc_valid = exec_valid_r && exec_jobs_r.alloc && exec_addr_ok_r && !dq_full
                           && !mark_pend_r;
  assign o_wbb_alloc_addr  = exec_addr_r;
  assign o_wbb_alloc_owned = (exec_cmd_r.kind == RC_INVALIDATE);
  assign o_wbb_alloc_trk   = exec_cmd_r.ent;
  assign wbb_fire          = o_wbb_alloc_valid;

  always_comb begin
    dcmd_push           = 1'b0;
    dcmd_push_data      = '0;
    dcmd_push_data.fptr = exec_cmd_r.fptr;

    if (mark_pend_r) begin
      if (!dq_full) begin
        dcmd_push           = 1'b1;
        dcmd_push_data.kind = DC_MARK;
        dcmd_push_data.seq  = mark_seq_r;
      end
    end else if (exec_valid_r && !dq_full) begin
      if (exec_jobs_r.alloc) begin
        if (wbb_fire) begin
          dcmd_push           = 1'b1;
          dcmd_push_data.kind = DC_VICTIM;
          dcmd_push_data.wbb  = i_wbb_alloc_idx;
        end
      end else if (exec_jobs_r.data_write) begin
        dcmd_push              = 1'b1;
        dcmd_push_data.kind    = DC_WRITE;
        dcmd_push_data.slot    = exec_cmd_r.slot;
        dcmd_push_data.id      = exec_cmd_r.id;
        dcmd_push_data.op      = exec_cmd_r.op;
        dcmd_push_data.respond = 1'b1;
      end else if (exec_jobs_r.mark && !exec_jobs_left.tag_victim && !exec_jobs_left.tag_new) begin
        dcmd_push           = 1'b1;
        dcmd_push_data.kind = DC_MARK;
        dcmd_push_data.seq  = exec_cmd_r.seq;
      end
    end
  end

  assign victim_tag = i_maint_rdata;

  // Walker answer, from the tag read when the entry holds a line
  assign walk_answer = exec_valid_r && exec_jobs_r.walk_rsp && !exec_jobs_r.tag_read
                     && (!exec_meta_r.valid || rdata_due_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_rsp_valid_r <= 1'b0;
    end else begin
      walk_rsp_valid_r <= walk_answer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_answer) begin
      walk_rsp_line_r <= exec_meta_r.valid;
      walk_rsp_addr_r <= exec_meta_r.valid ? victim_tag.addr : '0;
      walk_rsp_dom_r  <= exec_meta_r.valid ? victim_tag.dom : '0;
    end
  end

  assign o_walk_rsp_valid = walk_rsp_valid_r;
  assign o_walk_rsp_line  = walk_rsp_line_r;
  assign o_walk_rsp_addr  = walk_rsp_addr_r;
  assign o_walk_rsp_dom   = walk_rsp_dom_r;

  // Stage state
  always_comb begin
    exec_jobs_kept   = exec_jobs_left;
    exec_retired_nxt = exec_retired_r || (maint_load && maint_retire_nxt);
    exec_addr_nxt    = exec_addr_r;
    exec_addr_ok_nxt = exec_addr_ok_r || rdata_due_r;

    if (rdata_due_r) begin
      exec_addr_nxt = victim_tag.addr;
    end
    if (wbb_fire) begin
      exec_jobs_kept.alloc = 1'b0;
    end
    if (dcmd_push && !mark_pend_r && (dcmd_push_data.kind == DC_WRITE)) begin
      exec_jobs_kept.data_write = 1'b0;
    end
    if (dcmd_push && !mark_pend_r && (dcmd_push_data.kind == DC_MARK)) begin
      exec_jobs_kept.mark = 1'b0;
    end
    if (meta_clear_now) begin
      exec_jobs_kept.meta_clear = 1'b0;
    end
    if (meta_move_now) begin
      exec_jobs_kept.meta_move = 1'b0;
    end
    if (walk_answer) begin
      exec_jobs_kept.walk_rsp = 1'b0;
    end
  end

  // Trailing mark
  // A command whose only work left is its mark hands the mark to a register
  // and leaves, so the next command starts a cycle earlier. The register
  // pushes ahead of every later data command, which keeps them in order.
  always_comb begin
    exec_jobs_rest              = exec_jobs_kept;
    exec_jobs_rest.mark         = 1'b0;
    exec_jobs_rest.release_done = 1'b0;
  end

  assign mark_defer = exec_valid_r && exec_jobs_kept.mark && !mark_pend_r
                    && (exec_jobs_rest == '0);

  always_comb begin
    exec_jobs_nxt = exec_jobs_kept;
    if (mark_defer) begin
      exec_jobs_nxt.mark = 1'b0;
    end
    mark_pend_nxt = (mark_pend_r && !dcmd_push) || mark_defer;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_pend_r <= 1'b0;
    end else begin
      mark_pend_r <= mark_pend_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark_defer) begin
      mark_seq_r <= exec_cmd_r.seq;
    end
  end

  // The release flag only marks the command for its done pulse.
  always_comb begin
    exec_work_left              = exec_jobs_nxt;
    exec_work_left.release_done = 1'b0;
  end

  assign exec_done = exec_valid_r && (exec_work_left == '0);

  always_comb begin
    exec_valid_nxt = exec_valid_r && !exec_done;
    exec_first_nxt = 1'b0;
    if (i_load) begin
      exec_valid_nxt = 1'b1;
      exec_first_nxt = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Victim resolution
  // ---------------------------------------------------------------------------

  // A dirty victim is resolved when its WBB entry is taken. The read stage
  // resolves the others and loads the flag.
  assign exec_resolve = exec_valid_r && !exec_resolved_r && (!exec_jobs_r.alloc || wbb_fire);

  always_comb begin
    exec_resolved_nxt = exec_resolved_r || exec_resolve;
    if (i_load) begin
      exec_resolved_nxt = i_resolved;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_resolved_r <= 1'b1;
    end else begin
      exec_resolved_r <= exec_resolved_nxt;
    end
  end

  assign o_valid         = exec_valid_r;
  assign o_done          = exec_done;
  assign o_busy          = exec_valid_r || maint_busy || mark_pend_r;
  assign o_resolve       = exec_resolve;
  assign o_resolve_clean = !exec_jobs_r.alloc;
  assign o_resolved      = exec_resolved_r;
  assign o_seq           = exec_cmd_r.seq;

  assign o_meta_write      = meta_write;
  assign o_meta_write_fptr = meta_write_fptr;
  assign o_meta_write_word = meta_write_word;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  assign exec_evict   = i_load && (i_cmd.kind == RC_INSTALL) && i_meta.valid;
  assign rel_done_nxt = exec_done && exec_jobs_r.release_done;
  assign move_done_nxt = exec_done && exec_move_r;

  always_comb begin
    events_nxt              = '0;
    events_nxt.global_evict = exec_evict;
    events_nxt.writeback    = wbb_fire;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_valid_r   <= 1'b0;
      exec_first_r   <= 1'b0;
      exec_walk_r    <= 1'b0;
      exec_move_r    <= 1'b0;
      exec_jobs_r    <= '0;
      exec_retired_r <= 1'b0;
      exec_addr_ok_r <= 1'b0;
      rdata_due_r    <= 1'b0;
      maint_r        <= '0;
      maint_retire_r <= 1'b0;
      pair_r         <= '0;
      pair_retire_r  <= 1'b0;
      rel_done_r     <= 1'b0;
      move_done_r    <= 1'b0;
      events_r       <= '0;
    end else begin
      exec_valid_r   <= exec_valid_nxt;
      exec_first_r   <= exec_first_nxt;
      if (i_load) begin
        exec_walk_r <= i_walk;
        exec_move_r <= i_move;
      end
      exec_jobs_r    <= i_load ? enter_jobs : exec_jobs_nxt;
      exec_retired_r <= i_load ? pair_now : exec_retired_nxt;
      exec_addr_ok_r <= i_load ? (i_cmd.kind == RC_INVALIDATE) : exec_addr_ok_nxt;
      rdata_due_r    <= maint_r[0].valid && !maint_r[0].write && i_maint_ready;
      maint_r        <= maint_nxt;
      maint_retire_r <= maint_retire_nxt;
      pair_r         <= pair_nxt;
      pair_retire_r  <= pair_retire_nxt;
      rel_done_r     <= rel_done_nxt;
      move_done_r    <= move_done_nxt;
      events_r       <= events_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      exec_cmd_r  <= i_cmd;
      exec_meta_r <= i_meta;
      exec_word_r <= i_word;
      exec_addr_r <= i_cmd.addr;
    end else begin
      exec_addr_r <= exec_addr_nxt;
    end
  end

  // Retire only counts in a cycle the port takes the writes, so it is gated
  // with the ready it would otherwise repeat under.
  assign o_maint[1:0]   = maint_r;
  assign o_maint[3:2]   = pair_r;
  assign o_maint_retire = i_maint_ready ? retire_t'(maint_retire_r) + retire_t'(pair_retire_r) : '0;
  assign o_rel_done     = rel_done_r;
  assign o_move_done    = move_done_r;
  assign o_events       = events_r;

  // ---------------------------------------------------------------------------
  // Data command queue and output register
  // ---------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Data command queue and output register
  // ---------------------------------------------------------------------------

  // An empty queue passes a command straight to the output register.
  assign out_load       = !out_valid_r || i_dcmd_ready;
  assign dq_pop         = out_load && !dq_empty;
  assign dq_push        = dcmd_push && !(out_load && dq_empty);

  dbl_fifo #(
      .WIDTH(DCMD_W),
      .DEPTH(DCMD_DEPTH)
  ) u_dcmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dq_push),
      .i_data (dcmd_push_data),
      .o_full (dq_full),
      .i_pop  (dq_pop),
      .o_data (dq_head_bits),
      .o_empty(dq_empty),
      .o_count(dq_count)
  );

  always_comb begin
    out_valid_nxt = out_valid_r;
    out_nxt       = out_r;
    if (out_load) begin
      out_valid_nxt = !dq_empty || dcmd_push;
      out_nxt       = dq_empty ? dcmd_push_data : dcmd_t'(dq_head_bits);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
  end

  assign o_dcmd_valid = out_valid_r;
  assign o_dcmd       = out_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_victim_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rdata_due_r |-> victim_tag.valid && (victim_tag.fptr == exec_cmd_r.fptr))
  else $error("dbl_repl_exec: victim tag does not point back at its entry");

  a_dcmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dcmd_valid && !i_dcmd_ready |=> o_dcmd_valid && $stable(
      o_dcmd
  ))
  else $error("dbl_repl_exec: data command dropped or changed while stalled");

  a_wbb_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wbb_alloc_valid |=> !o_wbb_alloc_valid)
  else $error("dbl_repl_exec: second WBB allocation for one victim");

  a_maint_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_busy && !i_maint_ready |=> $stable(
      o_maint
  ) && $stable(
      maint_retire_r
  ))
  else $error("dbl_repl_exec: maintenance op changed while stalled");

  a_maint_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_maint[0].valid && o_maint[1].valid |->
    ({o_maint[0].loc.skew, o_maint[0].loc.way} != {o_maint[1].loc.skew, o_maint[1].loc.way}))
  else $error("dbl_repl_exec: two maintenance ops on one RAM");

  a_pair_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pair_r[0].valid |-> maint_retire_r && pair_retire_r && o_maint[0].valid)
  else $error("dbl_repl_exec: paired tag writes without the writes of the command ahead");

  a_pair_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pair_now |-> !load_jobs.tag_read && !load_jobs.alloc && !load_jobs.meta_clear && !load_jobs.meta_move)
  else $error("dbl_repl_exec: paired command that needs more than its tag writes");

  a_mark_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mark_pend_r |-> !o_wbb_alloc_valid && !(dcmd_push && (dcmd_push_data.kind != DC_MARK)))
  else $error("dbl_repl_exec: data command pushed ahead of a trailing mark");

  a_maint_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint[1].valid |-> o_maint[0].valid)
  else $error("dbl_repl_exec: maintenance op 1 without op 0");

  a_retire_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    maint_retire_r |-> (o_maint[0].valid && o_maint[0].write))
  else $error("dbl_repl_exec: retire without a tag write");

  a_retire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    maint_load && maint_retire_nxt |-> !exec_retired_r)
  else $error("dbl_repl_exec: second retire for one command");

  a_retire_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_done && exec_retire |-> exec_retired_nxt)
  else $error("dbl_repl_exec: install or invalidate finished without a retire");

  a_dcmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dq_push |-> !dq_full && (dq_count != DCMD_COUNT_W'(DCMD_DEPTH)))
  else $error("dbl_repl_exec: data command queue overflow");

  a_meta_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (meta_clear_now || meta_move_now) |-> !exec_first_r)
  else $error("dbl_repl_exec: two metadata writes for one command");

  a_move_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    meta_write && exec_move_r && exec_jobs_r.meta_move |->
    o_maint[0].valid && o_maint[0].write && !o_maint[0].wdata.valid && i_maint_ready
    && (o_maint[0].loc == exec_meta_r.rptr) && o_maint[1].valid && o_maint[1].write
    && o_maint[1].wdata.valid && (o_maint[1].loc == exec_cmd_r.rptr))
  else $error("dbl_repl_exec: moved entry repointed apart from its tag writes");

  a_release_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    meta_write && (exec_cmd_r.kind == RC_RELEASE) && !exec_move_r && exec_meta_r.valid |->
    o_maint[0].valid && o_maint[0].write && !o_maint[0].wdata.valid && i_maint_ready
    && (o_maint[0].loc == exec_meta_r.rptr))
  else $error("dbl_repl_exec: released entry cleared before its tag write");
`endif

endmodule
