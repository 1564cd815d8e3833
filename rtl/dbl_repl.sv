// =============================================================================
// dbl_repl.sv
// Generator, victim draw, metadata and install engine
// =============================================================================

module dbl_repl
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Victim draw service
  input  part_t                            i_draw_part,
  input  logic                             i_draw_take,
  output logic                             o_draw_valid,
  output fptr_t                            o_draw_fptr,
  output logic                             o_draw_tie,
  output logic                             o_draw_empty,
  output logic                             o_draw_locked,
  output logic                             o_draw_next_valid,
  output fptr_t                            o_draw_next_fptr,
  output logic                             o_draw_next_tie,
  output logic                             o_draw_next_locked,
  output logic [15:0]                      o_draw_scale,

  // Configuration and keys
  input  bitmap_t [PARTITIONS-1:0]         i_part_bitmap,
  input  key_t                             i_gen_key,
  input  logic                             i_gen_reseed,

  // Entries held by trackers
  input  logic [MISS_ENTRIES-1:0]              i_lock_valid,
  input  fptr_t [MISS_ENTRIES-1:0]             i_lock_fptr,

  // Commands from the decision stage
  input  logic                             i_rcmd_valid,
  output logic                             o_rcmd_ready,
  input  rcmd_t                            i_rcmd,

  // Entry release from the trackers
  input  logic                             i_rel_valid,
  output logic                             o_rel_ready,
  input  fptr_t                            i_rel_fptr,
  output logic                             o_rel_done,

  // Region walker lookup, answered in request order
  input  logic                             i_walk_rd_valid,
  output logic                             o_walk_rd_ready,
  input  fptr_t                            i_walk_rd_fptr,
  output logic                             o_walk_rsp_valid,
  output logic                             o_walk_rsp_line,
  output addr_t                            o_walk_rsp_addr,
  output dom_t                             o_walk_rsp_dom,

  // Relocation move and hold
  input  logic                             i_hold,
  output logic                             o_quiet,
  input  logic                             i_move_valid,
  output logic                             o_move_ready,
  input  fptr_t                            i_move_fptr,
  input  rptr_t                            i_move_from,
  input  rptr_t                            i_move_to,
  input  addr_t                            i_move_addr,
  input  dom_t                             i_move_dom,
  output logic                             o_move_done,

  // Tag maintenance
  output maint_op_t [MAINT_OPS-1:0]        o_maint,
  input  logic                             i_maint_ready,
  input  tag_t                             i_maint_rdata,
  output retire_t                          o_maint_retire,

  // Victims resolved, in command order
  output logic                             o_resolved_valid,
  output seq_t                             o_resolved_seq,

  // Reservation given back by a clean or invalid victim
  output logic                             o_wbb_giveback,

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

  // Conflict counters
  input  logic                             i_conflict_valid,
  input  dom_t                             i_conflict_dom,
  input  logic                             i_conflict_clear,
  output logic [CNT_W-1:0]                 o_conflict_count,
  input  logic                             i_dom_cnt_rd_valid,
  input  dom_t                             i_dom_cnt_rd_dom,
  output logic                             o_dom_cnt_rsp_valid,
  output logic [CNT_W-1:0]                 o_dom_cnt_rsp_data,

  // Status and events
  output logic                             o_clear_done,
  output events_t                          o_events
);

  // ---------------------------------------------------------------------------
  // Local parameters and types
  // ---------------------------------------------------------------------------

  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned CMD_W = $bits(rcmd_t);
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);

  // Sources of the issue stage
  typedef enum logic [1:0] {
    SRC_CMD     = 2'd0,
    SRC_RELEASE = 2'd1,
    SRC_WALK    = 2'd2
  } src_e;

  // Walker lookup or relocation move riding on a release-shaped command
  typedef struct packed {
    logic  walk;
    logic  move;
    rptr_t from;
  } extra_t;

  // ---------------------------------------------------------------------------
  // Generator and victim draw
  // ---------------------------------------------------------------------------

  dbl_repl_draw u_draw (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_draw_part  (i_draw_part),
      .i_draw_take  (i_draw_take),
      .o_draw_valid (o_draw_valid),
      .o_draw_fptr  (o_draw_fptr),
      .o_draw_tie   (o_draw_tie),
      .o_draw_empty (o_draw_empty),
      .o_draw_locked(o_draw_locked),
      .o_draw_next_valid (o_draw_next_valid),
      .o_draw_next_fptr  (o_draw_next_fptr),
      .o_draw_next_tie   (o_draw_next_tie),
      .o_draw_next_locked(o_draw_next_locked),
      .o_draw_scale (o_draw_scale),
      .i_part_bitmap(i_part_bitmap),
      .i_gen_key    (i_gen_key),
      .i_gen_reseed (i_gen_reseed),
      .i_lock_valid (i_lock_valid),
      .i_lock_fptr  (i_lock_fptr)
  );

  // ---------------------------------------------------------------------------
  // Metadata banks and clear
  // ---------------------------------------------------------------------------

  logic                        clear_active;
  logic                        clear_done;
  logic                        meta_write;
  fptr_t                       meta_write_fptr;
  meta_word_t                  meta_write_word;
  logic                        meta_read;
  fptr_t                       meta_read_fptr;
  meta_word_t [META_BANKS-1:0] bank_rd_data;

  dbl_repl_meta u_meta (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (meta_write),
      .i_write_fptr  (meta_write_fptr),
      .i_write_word  (meta_write_word),
      .i_read        (meta_read),
      .i_read_fptr   (meta_read_fptr),
      .o_read_word   (bank_rd_data),
      .o_clear_active(clear_active),
      .o_clear_done  (clear_done)
  );

  assign o_clear_done = clear_done;

  // ---------------------------------------------------------------------------
  // Conflict counters
  // ---------------------------------------------------------------------------

  dbl_repl_count u_count (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_conflict_valid   (i_conflict_valid),
      .i_conflict_dom     (i_conflict_dom),
      .i_conflict_clear   (i_conflict_clear),
      .o_conflict_count   (o_conflict_count),
      .i_dom_cnt_rd_valid (i_dom_cnt_rd_valid),
      .i_dom_cnt_rd_dom   (i_dom_cnt_rd_dom),
      .o_dom_cnt_rsp_valid(o_dom_cnt_rsp_valid),
      .o_dom_cnt_rsp_data (o_dom_cnt_rsp_data)
  );

  // ---------------------------------------------------------------------------
  // Command queue and issue
  // ---------------------------------------------------------------------------

  logic                    cmd_full;
  logic                    cmd_empty;
  logic                    cmd_pop;
  logic                    cmd_push;
  logic                    cmd_direct;
  rcmd_t                   cmd_next;
  logic  [      CMD_W-1:0] cmd_head_bits;
  rcmd_t                   cmd_head;
  logic  [CMD_COUNT_W-1:0] cmd_count;
  rcmd_t                   release_cmd;
  rcmd_t                   walk_cmd;
  rcmd_t                   move_cmd;

  logic  [            2:0] src_req;
  src_e                    src_pick;
  src_e                    last_src_r;
  src_e                    last_src_nxt;
  logic                    issue_valid;
  logic                    issue_release;
  logic                    issue_walk;
  logic                    issue_move;
  logic                    issue_fire;
  logic                    issue_conflict;
  rcmd_t                   issue_cmd;
  extra_t                  issue_extra;

  logic                    read_valid_r;
  logic                    read_valid_nxt;
  logic                    read_fwd_r;
  logic                    read_fwd_nxt;
  logic                    read_hit_write;
  rcmd_t                   read_cmd_r;
  rcmd_t                   read_cmd_nxt;
  extra_t                  read_extra_r;
  extra_t                  read_extra_nxt;
  meta_word_t              read_word_fwd;
  meta_t                   read_meta_fwd;
  logic                    read_move;
  meta_bank_t              read_bank;

  logic                    exec_valid;
  logic                    exec_done;

  dbl_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cmd_push),
      .i_data (i_rcmd),
      .o_full (cmd_full),
      .i_pop  (cmd_pop),
      .o_data (cmd_head_bits),
      .o_empty(cmd_empty),
      .o_count(cmd_count)
  );

  assign cmd_head     = rcmd_t'(cmd_head_bits);

  // An empty queue passes the arriving command straight to the issue stage
  assign cmd_next     = cmd_empty ? i_rcmd : cmd_head;
  assign o_rcmd_ready = !cmd_full;

  always_comb begin
    release_cmd      = '0;
    release_cmd.kind = RC_RELEASE;
    release_cmd.fptr = i_rel_fptr;

    walk_cmd         = '0;
    walk_cmd.kind    = RC_RELEASE;
    walk_cmd.fptr    = i_walk_rd_fptr;

    move_cmd         = '0;
    move_cmd.kind    = RC_RELEASE;
    move_cmd.fptr    = i_move_fptr;
    move_cmd.rptr    = i_move_to;
    move_cmd.addr    = i_move_addr;
    move_cmd.dom     = i_move_dom;
  end

  // Decision commands, releases and walker lookups take turns. A relocation
  // move waits for the commands ahead of it, and the hold keeps releases and
  // lookups off the tags while the relocation reads them.
  assign src_req[SRC_CMD]     = !cmd_empty || i_rcmd_valid;
  assign src_req[SRC_RELEASE] = i_rel_valid && !i_hold;
  assign src_req[SRC_WALK]    = i_walk_rd_valid && !i_hold;

  always_comb begin
    case (last_src_r)
      SRC_CMD: begin
        src_pick = src_req[SRC_RELEASE] ? SRC_RELEASE : (src_req[SRC_WALK] ? SRC_WALK : SRC_CMD);
      end
      SRC_RELEASE: begin
        src_pick = src_req[SRC_WALK] ? SRC_WALK : (src_req[SRC_CMD] ? SRC_CMD : SRC_RELEASE);
      end
      default: begin
        src_pick = src_req[SRC_CMD] ? SRC_CMD : (src_req[SRC_RELEASE] ? SRC_RELEASE : SRC_WALK);
      end
    endcase
  end

  assign issue_move    = i_move_valid && cmd_empty;
  assign issue_valid   = clear_done && ((|src_req) || issue_move);
  assign issue_release = !issue_move && (src_pick == SRC_RELEASE);
  assign issue_walk    = !issue_move && (src_pick == SRC_WALK);

  always_comb begin
    issue_cmd   = cmd_next;
    issue_extra = '0;
    if (issue_move) begin
      issue_cmd        = move_cmd;
      issue_extra.move = 1'b1;
      issue_extra.from = i_move_from;
    end else if (issue_release) begin
      issue_cmd = release_cmd;
    end else if (issue_walk) begin
      issue_cmd        = walk_cmd;
      issue_extra.walk = 1'b1;
    end
  end

  assign read_move = read_valid_r && (!exec_valid || exec_done);
  assign issue_conflict = meta_write && meta_same_word(meta_write_fptr, issue_cmd.fptr);
  assign issue_fire = issue_valid && (!read_valid_r || read_move) && !issue_conflict;

  assign cmd_direct = issue_fire && !issue_move && (src_pick == SRC_CMD) && cmd_empty;
  assign cmd_pop    = issue_fire && !issue_move && (src_pick == SRC_CMD) && !cmd_empty;
  assign cmd_push   = i_rcmd_valid && o_rcmd_ready && !cmd_direct;
  assign o_rel_ready = issue_fire && issue_release;
  assign o_walk_rd_ready = issue_fire && issue_walk;
  assign o_move_ready = issue_fire && issue_move;
  assign meta_read = issue_fire;
  assign meta_read_fptr = issue_cmd.fptr;

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------

  // The stage keeps no copy of its word. The bank output holds it, because
  // no other read is issued until the stage moves on. After a write of the
  // same word, the word comes from the execute stage instead, whose write
  // inputs stay in place until this command moves there.
  assign read_bank      = meta_bank(read_cmd_r.fptr);
  assign read_hit_write = meta_write && meta_same_word(meta_write_fptr, read_cmd_r.fptr);
  assign read_word_fwd  = (read_fwd_r || read_hit_write) ? meta_write_word
                        : bank_rd_data[read_bank];
  assign read_meta_fwd  = read_word_fwd[meta_lane(read_cmd_r.fptr)];

  always_comb begin
    read_valid_nxt   = read_valid_r;
    read_fwd_nxt     = read_fwd_r || (read_valid_r && read_hit_write);
    read_cmd_nxt     = read_cmd_r;
    read_extra_nxt   = read_extra_r;
    last_src_nxt     = last_src_r;
    if (read_move) begin
      read_valid_nxt = 1'b0;
      read_fwd_nxt   = 1'b0;
    end
    if (issue_fire) begin
      read_valid_nxt   = 1'b1;
      read_fwd_nxt     = 1'b0;
      read_cmd_nxt     = issue_cmd;
      read_extra_nxt   = issue_extra;
      if (!issue_move) last_src_nxt = src_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r   <= 1'b0;
      read_fwd_r     <= 1'b0;
      read_extra_r   <= '0;
      last_src_r     <= SRC_CMD;
    end else begin
      read_valid_r   <= read_valid_nxt;
      read_fwd_r     <= read_fwd_nxt;
      read_extra_r   <= read_extra_nxt;
      last_src_r     <= last_src_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    read_cmd_r <= read_cmd_nxt;
  end

  // ---------------------------------------------------------------------------
  // Execute stage
  // ---------------------------------------------------------------------------

  logic                    exec_busy;
  logic                    exec_resolve;
  logic                    exec_resolve_clean;
  logic                    exec_resolved;
  seq_t                    exec_seq;
  logic                    read_resolved_load;

  dbl_repl_exec u_exec (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_load           (read_move),
      .i_cmd            (read_cmd_r),
      .i_meta           (read_meta_fwd),
      .i_word           (read_word_fwd),
      .i_walk           (read_extra_r.walk),
      .i_move           (read_extra_r.move),
      .i_from           (read_extra_r.from),
      .i_resolved       (read_resolved_load),
      .o_valid          (exec_valid),
      .o_done           (exec_done),
      .o_busy           (exec_busy),
      .o_resolve        (exec_resolve),
      .o_resolve_clean  (exec_resolve_clean),
      .o_resolved       (exec_resolved),
      .o_seq            (exec_seq),
      .o_meta_write     (meta_write),
      .o_meta_write_fptr(meta_write_fptr),
      .o_meta_write_word(meta_write_word),
      .o_maint          (o_maint),
      .i_maint_ready    (i_maint_ready),
      .i_maint_rdata    (i_maint_rdata),
      .o_maint_retire   (o_maint_retire),
      .o_wbb_alloc_valid(o_wbb_alloc_valid),
      .i_wbb_alloc_idx  (i_wbb_alloc_idx),
      .o_wbb_alloc_addr (o_wbb_alloc_addr),
      .o_wbb_alloc_owned(o_wbb_alloc_owned),
      .o_wbb_alloc_trk  (o_wbb_alloc_trk),
      .o_dcmd_valid     (o_dcmd_valid),
      .i_dcmd_ready     (i_dcmd_ready),
      .o_dcmd           (o_dcmd),
      .o_walk_rsp_valid (o_walk_rsp_valid),
      .o_walk_rsp_line  (o_walk_rsp_line),
      .o_walk_rsp_addr  (o_walk_rsp_addr),
      .o_walk_rsp_dom   (o_walk_rsp_dom),
      .o_rel_done       (o_rel_done),
      .o_move_done      (o_move_done),
      .o_events         (o_events)
  );

  assign o_quiet = cmd_empty && !read_valid_r && !exec_busy;

  // ---------------------------------------------------------------------------
  // Victim resolution
  // ---------------------------------------------------------------------------

  // A clean or invalid victim is resolved once its metadata is read, ahead of
  // the tag writes, and a dirty one when its WBB entry is taken. The read stage
  // reports only behind a resolved execute stage, so reports stay in order.
  logic read_resolved_r;
  logic read_resolved_nxt;
  logic read_needs;
  logic read_clean;
  logic read_resolve;
  logic resolved_valid_r;
  seq_t resolved_seq_r;
  logic giveback_r;

  assign read_needs   = (read_cmd_r.kind == RC_INSTALL) || (read_cmd_r.kind == RC_INVALIDATE);
  assign read_clean   = !(read_meta_fwd.valid && read_meta_fwd.dirty);
  assign read_resolve = read_valid_r && read_needs && !read_resolved_r && read_clean
                     && (!exec_valid || exec_resolved);
  assign read_resolved_load = !read_needs || read_resolved_r || read_resolve;

  always_comb begin
    read_resolved_nxt = read_resolved_r || read_resolve;
    if (read_move) begin
      read_resolved_nxt = 1'b0;
    end
    if (issue_fire) begin
      read_resolved_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_resolved_r  <= 1'b0;
      resolved_valid_r <= 1'b0;
      giveback_r       <= 1'b0;
    end else begin
      read_resolved_r  <= read_resolved_nxt;
      resolved_valid_r <= exec_resolve || read_resolve;
      giveback_r       <= read_resolve || (exec_resolve && exec_resolve_clean);
    end
  end

  always_ff @(posedge i_clk) begin
    resolved_seq_r <= exec_resolve ? exec_seq : read_cmd_r.seq;
  end

  assign o_resolved_valid = resolved_valid_r;
  assign o_resolved_seq   = resolved_seq_r;

  // Every install and Clean-Invalidate hit holds a reservation, and a victim
  // or line that needs no write-back returns it as it is resolved.
  assign o_wbb_giveback   = giveback_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rcmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rcmd_valid && !o_rcmd_ready |=> i_rcmd_valid && $stable(
      i_rcmd
  ))
  else $error("dbl_repl: command dropped or changed while stalled");

  a_rel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rel_valid && !o_rel_ready |=> i_rel_valid && $stable(
      i_rel_fptr
  ))
  else $error("dbl_repl: release dropped or changed while stalled");

  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_pop |-> !cmd_empty && (cmd_count != '0))
  else $error("dbl_repl: command queue underflow");

  a_word_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    meta_read && meta_write |-> !meta_same_word(meta_read_fptr, meta_write_fptr))
  else $error("dbl_repl: metadata read and write of one word");

  a_read_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_valid_r && read_fwd_r |-> exec_valid && meta_same_word(meta_write_fptr, read_cmd_r.fptr))
  else $error("dbl_repl: forwarded word without its writer in the execute stage");

  a_walk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_rd_valid && !o_walk_rd_ready |=> i_walk_rd_valid && $stable(
      i_walk_rd_fptr
  ))
  else $error("dbl_repl: walker lookup dropped or changed while stalled");

  a_move_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_move_valid && !o_move_ready |=> i_move_valid && $stable(
      {i_move_fptr, i_move_from, i_move_to, i_move_addr, i_move_dom}
  ))
  else $error("dbl_repl: relocation move dropped or changed while stalled");

  a_move_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_move_valid |-> i_hold)
  else $error("dbl_repl: relocation move without the hold");

  a_move_skew :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_move_valid |-> (i_move_from.skew != i_move_to.skew))
  else $error("dbl_repl: relocation move within one skew");

  seq_t resolved_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resolved_last_r <= '0;
    end else if (o_resolved_valid) begin
      resolved_last_r <= o_resolved_seq;
    end
  end

  a_resolved_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resolved_valid |-> (o_resolved_seq == resolved_last_r + 1'b1))
  else $error("dbl_repl: victim resolved out of command order");

  a_giveback_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wbb_giveback |-> o_resolved_valid)
  else $error("dbl_repl: reservation given back without a resolution");

  a_resolved_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_resolve |-> read_needs && !exec_resolve)
  else $error("dbl_repl: resolution of a command without a victim");

  a_clear_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_active |-> !meta_read && !exec_valid)
  else $error("dbl_repl: command issued during the metadata clear");
`endif

endmodule
