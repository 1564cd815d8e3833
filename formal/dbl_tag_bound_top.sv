// =============================================================================
// dbl_tag_bound_top.sv
// Tag stage harness for the redraw and replay bounds
// =============================================================================

module dbl_tag_bound_top
  import dbl_pkg::*;
(
  input logic i_clk,

  // Lookups
  input logic             i_valid,
  input req_t             i_req,
  input set_t [SKEWS-1:0] i_set,
  input spread_t [SKEWS-1:0] i_spread,

  // Modes
  input waycnt_t       i_usable_ways,
  input logic          i_tie_skew1,
  input logic    [1:0] i_reloc_attempts,

  // Regions, locks and tracker search
  input bitmap_t [PARTITIONS-1:0] i_part_bitmap,
  input logic    [MISS_ENTRIES-1:0] i_lock_valid,
  input fptr_t   [MISS_ENTRIES-1:0] i_lock_fptr,
  input search_t                  i_search,

  // Victim draw
  input logic         i_draw_valid,
  input fptr_t        i_draw_fptr,
  input logic         i_draw_tie,
  input logic         i_draw_empty,
  input logic         i_draw_locked,
  input logic         i_draw_next_valid,
  input fptr_t        i_draw_next_fptr,
  input logic         i_draw_next_tie,
  input logic         i_draw_next_locked,
  input logic  [15:0] i_draw_scale,

  // Relocation
  input logic i_reloc_idx_ready,
  input logic i_reloc_set_valid,
  input set_t i_reloc_set,
  input logic i_repl_quiet,
  input logic i_move_ready,
  input logic i_move_done,

  // Trackers and outputs
  input logic i_alloc_ok,
  input ent_t i_alloc_ent,
  input logic i_rcmd_ready,
  input logic i_dcmd_ready,

  // Maintenance port
  input maint_op_t [MAINT_OPS-1:0] i_maint,
  input retire_t                   i_maint_retire
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = started_r;

  // ---------------------------------------------------------------------------
  // Tag stage
  // ---------------------------------------------------------------------------

  logic                   ready;
  logic                   search_valid;
  addr_t                  search_addr;
  logic                   search_replay;
  ent_t                   search_ent;
  logic    [         1:0] search_gen;
  logic    [MISS_ENTRIES-1:0] search_pin;
  part_t                  draw_part;
  logic                   draw_take;
  logic                   reloc_idx_valid;
  logic                   reloc_idx_skew;
  addr_t                  reloc_idx_addr;
  dom_t                   reloc_idx_dom;
  logic                   hold;
  logic                   move_valid;
  fptr_t                  move_fptr;
  rptr_t                  move_from;
  rptr_t                  move_to;
  addr_t                  move_addr;
  dom_t                   move_dom;
  logic                   dec_valid;
  dec_t                   dec;
  logic                   rcmd_valid;
  rcmd_t                  rcmd;
  logic                   dcmd_valid;
  dcmd_t                  dcmd;
  logic                   credit_valid;
  part_t                  credit_part;
  logic                   maint_ready;
  tag_t                   maint_rdata;
  logic                   clear_done;
  events_t                events;
  logic                   conflict_valid;
  dom_t                   conflict_dom;

  dbl_tag u_tag (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_valid           (i_valid),
      .o_ready           (ready),
      .i_req             (i_req),
      .i_set             (i_set),
      .i_spread          (i_spread),
      .i_usable_ways     (i_usable_ways),
      .i_tie_skew1       (i_tie_skew1),
      .i_reloc_attempts  (i_reloc_attempts),
      .i_part_bitmap     (i_part_bitmap),
      .i_lock_valid      (i_lock_valid),
      .i_lock_fptr       (i_lock_fptr),
      .o_search_valid    (search_valid),
      .o_search_addr     (search_addr),
      .o_search_replay   (search_replay),
      .o_search_trk      (search_ent),
      .o_search_gen      (search_gen),
      .i_search          (i_search),
      .o_search_pin      (search_pin),
      .o_draw_part       (draw_part),
      .o_draw_take       (draw_take),
      .i_draw_valid      (i_draw_valid),
      .i_draw_fptr       (i_draw_fptr),
      .i_draw_tie        (i_draw_tie),
      .i_draw_empty      (i_draw_empty),
      .i_draw_locked     (i_draw_locked),
      .i_draw_next_valid (i_draw_next_valid),
      .i_draw_next_fptr  (i_draw_next_fptr),
      .i_draw_next_tie   (i_draw_next_tie),
      .i_draw_next_locked(i_draw_next_locked),
      .i_draw_scale      (i_draw_scale),
      .o_reloc_idx_valid (reloc_idx_valid),
      .i_reloc_idx_ready (i_reloc_idx_ready),
      .o_reloc_idx_skew  (reloc_idx_skew),
      .o_reloc_idx_addr  (reloc_idx_addr),
      .o_reloc_idx_dom   (reloc_idx_dom),
      .i_reloc_set_valid (i_reloc_set_valid),
      .i_reloc_set       (i_reloc_set),
      .o_hold            (hold),
      .i_repl_quiet      (i_repl_quiet),
      .o_move_valid      (move_valid),
      .i_move_ready      (i_move_ready),
      .o_move_fptr       (move_fptr),
      .o_move_from       (move_from),
      .o_move_to         (move_to),
      .o_move_addr       (move_addr),
      .o_move_dom        (move_dom),
      .i_move_done       (i_move_done),
      .i_alloc_ok        (i_alloc_ok),
      .i_alloc_trk       (i_alloc_ent),
      .o_dec_valid       (dec_valid),
      .o_dec             (dec),
      .o_rcmd_valid      (rcmd_valid),
      .i_rcmd_ready      (i_rcmd_ready),
      .o_rcmd            (rcmd),
      .o_dcmd_valid      (dcmd_valid),
      .i_dcmd_ready      (i_dcmd_ready),
      .o_dcmd            (dcmd),
      .o_credit_valid    (credit_valid),
      .o_credit_part     (credit_part),
      .i_maint           (i_maint),
      .o_maint_ready     (maint_ready),
      .o_maint_rdata     (maint_rdata),
      .i_maint_retire    (i_maint_retire),
      .o_clear_done      (clear_done),
      .o_events          (events),
      .o_conflict_valid  (conflict_valid),
      .o_conflict_dom    (conflict_dom)
  );

  // ---------------------------------------------------------------------------
  // Draw tries of the held operation
  // ---------------------------------------------------------------------------

  localparam int unsigned TRIES_W = 3;

  logic               draw_try;
  logic               fire;
  logic [TRIES_W-1:0] tries_r;

  assign draw_try = u_tag.u_dec.draw_try;
  assign fire     = u_tag.fire;

  always_ff @(posedge i_clk) begin
    if (!rst_n) tries_r <= '0;
    else if (u_tag.c_move || fire) tries_r <= '0;
    else if (draw_try) tries_r <= tries_r + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Replay outcomes
  // ---------------------------------------------------------------------------

  logic replay_fire;
  logic replay_new;
  logic dec_primary;

  assign replay_fire = fire && u_tag.is_replay;
  assign replay_new  = replay_fire && !u_tag.u_dec.sel_squash && !u_tag.u_dec.sel_error && u_tag.new_trk;
  assign dec_primary = u_tag.u_dec.dec_valid_nxt && ((u_tag.u_dec.dec_nxt.kind == DEC_REPLAY_PRIMARY) ||
      (u_tag.u_dec.dec_nxt.kind == DEC_REPLAY_WBB_WAIT));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Four locked draws end in an uncached decision
  a_tries_match :
  assert property (@(posedge i_clk) !(rst_n && u_tag.d_valid_r) || (tries_r == TRIES_W'(u_tag.d_tries_r)));

  a_tries_limit :
  assert property (@(posedge i_clk) !(rst_n && draw_try) || (tries_r < TRIES_W'(4)));

  a_give_up_fires :
  assert property (@(posedge i_clk) !(rst_n && u_tag.u_dec.give_up) || (fire && u_tag.u_dec.dec_nxt.uncached &&
      !u_tag.u_dec.dec_nxt.install));

  a_try_ends :
  assert property (@(posedge i_clk) !(rst_n && draw_try) || fire || (u_tag.redraw &&
      (tries_r < TRIES_W'(3))));

  // A replay never merges and a replay that misses is its tracker's primary
  a_replay_no_merge :
  assert property (@(posedge i_clk) !(rst_n && replay_fire) || !u_tag.u_dec.sel_merge);

  a_replay_primary :
  assert property (@(posedge i_clk) !(rst_n && replay_new) || (dec_primary &&
      (u_tag.u_dec.dec_nxt.ent == u_tag.d_req_r.ent)));

  a_primary_own :
  assert property (@(posedge i_clk) !(rst_n && dec_primary) || (u_tag.is_replay &&
      (u_tag.u_dec.dec_nxt.ent == u_tag.d_req_r.ent)));

  c_give_up :
  cover property (@(posedge i_clk) rst_n && u_tag.u_dec.give_up && fire);

  c_replay_primary :
  cover property (@(posedge i_clk) rst_n && replay_new);

endmodule
