// =============================================================================
// dbl_top.sv
// Dibbler-LLC cache slice top level
// =============================================================================

module dbl_top
  import dbl_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  // Upstream request channel
  input  logic                      i_req_valid,
  output logic                      o_req_ready,
  input  op_e                       i_req_op,
  input  addr_t                     i_req_addr,
  input  dom_t                      i_req_domain,
  input  id_t                       i_req_id,
  input  beat_t                     i_req_data,
  input  be_t                       i_req_be,
  input  logic                      i_req_last,

  // Upstream response channel
  output logic                      o_rsp_valid,
  input  logic                      i_rsp_ready,
  output id_t                       o_rsp_id,
  output status_e                   o_rsp_status,
  output beat_t                     o_rsp_data,
  output logic                      o_rsp_last,

  // AXI4 write address
  output logic                      o_axi_awvalid,
  input  logic                      i_axi_awready,
  output logic [AXI_ID_W-1:0]       o_axi_awid,
  output logic [AXI_ADDR_W-1:0]     o_axi_awaddr,
  output logic [7:0]                o_axi_awlen,
  output logic [2:0]                o_axi_awsize,
  output logic [1:0]                o_axi_awburst,

  // AXI4 write data
  output logic                      o_axi_wvalid,
  input  logic                      i_axi_wready,
  output logic [AXI_DATA_W-1:0]     o_axi_wdata,
  output logic [BE_W-1:0]           o_axi_wstrb,
  output logic                      o_axi_wlast,

  // AXI4 write response
  input  logic                      i_axi_bvalid,
  output logic                      o_axi_bready,
  input  logic [AXI_ID_W-1:0]       i_axi_bid,
  input  logic [1:0]                i_axi_bresp,

  // AXI4 read address
  output logic                      o_axi_arvalid,
  input  logic                      i_axi_arready,
  output logic [AXI_ID_W-1:0]       o_axi_arid,
  output logic [AXI_ADDR_W-1:0]     o_axi_araddr,
  output logic [7:0]                o_axi_arlen,
  output logic [2:0]                o_axi_arsize,
  output logic [1:0]                o_axi_arburst,

  // AXI4 read data
  input  logic                      i_axi_rvalid,
  output logic                      o_axi_rready,
  input  logic [AXI_ID_W-1:0]       i_axi_rid,
  input  logic [AXI_DATA_W-1:0]     i_axi_rdata,
  input  logic [1:0]                i_axi_rresp,
  input  logic                      i_axi_rlast,

  // APB4 slave
  input  logic                      i_apb_psel,
  input  logic                      i_apb_penable,
  input  logic                      i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0]     i_apb_paddr,
  input  logic [APB_DATA_W-1:0]     i_apb_pwdata,
  input  logic [APB_DATA_W/8-1:0]   i_apb_pstrb,
  input  logic [2:0]                i_apb_pprot,
  output logic [APB_DATA_W-1:0]     o_apb_prdata,
  output logic                      o_apb_pready,
  output logic                      o_apb_pslverr,

  // Interrupt
  output logic                      o_irq
);

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------

  // Configuration
  part_t [DOMAINS-1:0]              dom_part;
  bitmap_t [PARTITIONS-1:0]         part_bitmap;
  logic [PARTITIONS-1:0][3:0]       part_weight;
  logic [PARTITIONS-1:0][TRK_W:0]   part_min;
  logic [PARTITIONS-1:0][TRK_W:0]   part_max;
  waycnt_t                          usable_ways;
  logic                             tie_skew1;

  logic [1:0]                       reloc_attempts;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CNT_W-1:0]                 conflict_threshold;

  // Keys
  logic                             key_wr;
  logic [2:0]                       key_word;
  logic [31:0]                      key_data;
  logic                             key_commit;
  logic                             keys_valid;
  logic                             shadow_committed;
  key_t                             gen_key;
  logic                             gen_reseed;

  // Admission and index
  logic                             enable;
  logic                             adm_valid;
  logic                             adm_ready;
  req_t                             adm_req;
  logic                             idx_valid;
  logic                             idx_ready;
  req_t                             idx_req;
  set_t [SKEWS-1:0]                 idx_set;
  spread_t [SKEWS-1:0]              idx_spread;

  // Relocation index pass
  logic                             reloc_idx_valid;
  logic                             reloc_idx_ready;
  logic                             reloc_idx_skew;
  addr_t                            reloc_idx_addr;
  dom_t                             reloc_idx_dom;
  logic                             reloc_set_valid;
  set_t                             reloc_set;

  // Key refresh
  logic                             refresh_cmd;
  logic                             refresh_busy;
  logic                             key_request;
  logic                             adm_stop;
  logic                             ingress_idle;
  logic                             walk_all;
  logic                             walk_busy;
  logic                             wbb_empty;
  logic                             conflict_clear;
  events_t                          idx_events;

  // Replays and credits
  logic                             replay_valid;
  logic                             replay_ready;
  slot_t                            replay_slot;
  ent_t                             replay_ent;
  logic [1:0]                       replay_gen;
  logic                             replay_err;
  logic                             replay_wbb;
  logic                             credit_valid;
  part_t                            credit_part;
  logic                             ent_free_valid;
  part_t                            ent_free_part;

  // Miss-entry search and allocation
  logic                             search_valid;
  addr_t                            search_addr;
  logic                             search_replay;
  ent_t                             search_ent;
  logic [1:0]                       search_gen;
  search_t                          search;
  logic [MISS_ENTRIES-1:0]          search_pin;
  logic                             alloc_ok;
  ent_t                             alloc_ent;

  // Victim draw and locks
  part_t                            draw_part;
  logic                             draw_take;
  logic                             draw_valid;
  fptr_t                            draw_fptr;
  logic                             draw_tie;
  logic                             draw_empty;
  logic                             draw_locked;
  logic                             draw_next_valid;
  fptr_t                            draw_next_fptr;
  logic                             draw_next_tie;
  logic                             draw_next_locked;
  logic [MISS_ENTRIES-1:0]          lock_valid;
  fptr_t [MISS_ENTRIES-1:0]         lock_fptr;
  logic [MISS_ENTRIES-1:0]          fill_valid;

  // Decisions
  logic                             dec_valid;
  dec_t                             dec;
  logic                             rcmd_valid;
  logic                             rcmd_ready;
  rcmd_t                            rcmd;
  logic                             dec_dcmd_valid;
  logic                             dec_dcmd_ready;
  dcmd_t                            dec_dcmd;

  // Maintenance
  maint_op_t [MAINT_OPS-1:0]        maint;
  logic                             maint_ready;
  tag_t                             maint_rdata;
  retire_t                          maint_retire;

  // Release and write-back buffer
  logic                             rel_valid;
  logic                             rel_ready;
  fptr_t                            rel_fptr;
  logic                             rel_done;
  logic                             wbb_alloc_valid;
  logic [WBB_W:0]                   wbb_avail;
  logic                             wbb_claim;
  logic                             wbb_giveback;
  wbb_t                             wbb_alloc_idx;
  addr_t                            wbb_alloc_addr;
  logic                             wbb_alloc_owned;
  ent_t                             wbb_alloc_ent;
  logic                             wbb_wr_valid;
  wbb_wr_t                          wbb_wr;

  // Data store
  logic                             rep_dcmd_valid;
  logic                             rep_dcmd_ready;
  dcmd_t                            rep_dcmd;
  logic                             trk_dcmd_valid;
  logic                             trk_dcmd_ready;
  dcmd_t                            trk_dcmd;
  logic                             rbeat_valid;
  logic                             rbeat_ready;
  rbeat_t                           rbeat;
  logic                             mark_valid;
  seq_t                             mark_seq;
  rsp_cnt_t                         rsp_queued;
  rsp_cnt_t                         rsp_placed;
  logic                             resolved_valid;
  seq_t                             resolved_seq;
  logic                             pool_rd_en;
  slot_t                            pool_rd_slot;
  beat_t [LINE_BEATS-1:0]           pool_rd_data;
  be_t [LINE_BEATS-1:0]             pool_rd_be;
  logic                             rsp_done_valid;
  rsp_done_t                        rsp_done;

  // Relocation moves and conflict events
  logic                             reloc_hold;
  logic                             repl_quiet;
  logic                             move_valid;
  logic                             move_ready;
  logic                             move_done;
  logic [15:0]                      draw_scale;
  logic                             conflict_valid;
  dom_t                             conflict_dom;
  fptr_t                            move_fptr;
  rptr_t                            move_from;
  rptr_t                            move_to;
  addr_t                            move_addr;
  dom_t                             move_dom;

  // Status, errors and events
  logic                             tag_clear_done;
  logic                             repl_clear_done;
  logic                             clear_done;
  logic                             rd_err;
  logic                             wr_err;
  addr_t                            wr_err_addr;
  logic                             malformed;
  events_t                          tag_events;
  events_t                          repl_events;
  events_t                          mshr_events;
  events_t                          events;

  // Region walker and counters
  logic [PARTITIONS-1:0]            part_hold;
  logic                             walk_op_valid;
  logic                             walk_op_ready;
  addr_t                            walk_op_addr;
  dom_t                             walk_op_dom;
  logic                             walk_op_done;
  logic [POOL_SLOTS-1:0]            slot_internal;
  logic                             walk_rd_valid;
  logic                             walk_rd_ready;
  fptr_t                            walk_rd_fptr;
  logic                             walk_rsp_valid;
  logic                             walk_rsp_line;
  addr_t                            walk_rsp_addr;
  dom_t                             walk_rsp_dom;
  logic [CNT_W-1:0]                 conflict_count;
  logic                             dom_cnt_rd_valid;
  dom_t                             dom_cnt_rd_dom;
  logic                             dom_cnt_rsp_valid;
  logic [CNT_W-1:0]                 dom_cnt_rsp_data;

  assign clear_done = tag_clear_done & repl_clear_done;
  assign enable     = clear_done & keys_valid;
  assign events     = tag_events | repl_events | mshr_events | idx_events;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------

  dbl_ingress u_ingress (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_req_valid      (i_req_valid),
    .o_req_ready      (o_req_ready),
    .i_req_op         (i_req_op),
    .i_req_addr       (i_req_addr),
    .i_req_domain     (i_req_domain),
    .i_req_id         (i_req_id),
    .i_req_data       (i_req_data),
    .i_req_be         (i_req_be),
    .i_req_last       (i_req_last),
    .i_enable         (enable),
    .i_dom_part       (dom_part),
    .i_part_weight    (part_weight),
    .i_part_min       (part_min),
    .i_part_max       (part_max),
    .i_part_hold      (part_hold),
    .i_adm_stop       (adm_stop),
    .o_ingress_idle   (ingress_idle),
    .i_walk_op_valid  (walk_op_valid),
    .o_walk_op_ready  (walk_op_ready),
    .i_walk_op_addr   (walk_op_addr),
    .i_walk_op_dom    (walk_op_dom),
    .o_walk_op_done   (walk_op_done),
    .o_slot_internal  (slot_internal),
    .i_replay_valid   (replay_valid),
    .o_replay_ready   (replay_ready),
    .i_replay_slot    (replay_slot),
    .i_replay_trk     (replay_ent),
    .i_replay_gen     (replay_gen),
    .i_replay_err     (replay_err),
    .i_replay_wbb     (replay_wbb),
    .o_adm_valid      (adm_valid),
    .i_adm_ready      (adm_ready),
    .o_adm_req        (adm_req),
    .i_credit_valid   (credit_valid),
    .i_credit_part    (credit_part),
    .i_ent_free_valid (ent_free_valid),
    .i_ent_free_part  (ent_free_part),
    .i_rsp_done_valid (rsp_done_valid),
    .i_rsp_done       (rsp_done),
    .i_pool_rd_en     (pool_rd_en),
    .i_pool_rd_slot   (pool_rd_slot),
    .o_pool_rd_data   (pool_rd_data),
    .o_pool_rd_be     (pool_rd_be),
    .o_malformed      (malformed)
  );

  // ---------------------------------------------------------------------------
  // Index functions
  // ---------------------------------------------------------------------------

  dbl_idx u_idx (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_valid            (adm_valid),
    .o_ready            (adm_ready),
    .i_req              (adm_req),
    .o_valid            (idx_valid),
    .i_ready            (idx_ready),
    .o_req              (idx_req),
    .o_set              (idx_set),
    .o_spread           (idx_spread),
    .i_reloc_idx_valid  (reloc_idx_valid),
    .o_reloc_idx_ready  (reloc_idx_ready),
    .i_reloc_idx_skew   (reloc_idx_skew),
    .i_reloc_idx_addr   (reloc_idx_addr),
    .i_reloc_idx_dom    (reloc_idx_dom),
    .o_reloc_set_valid  (reloc_set_valid),
    .o_reloc_set        (reloc_set),
    .i_key_wr           (key_wr),
    .i_key_word         (key_word),
    .i_key_data         (key_data),
    .i_key_commit       (key_commit),
    .o_keys_valid       (keys_valid),
    .o_shadow_committed (shadow_committed),
    .o_gen_key          (gen_key),
    .o_gen_reseed       (gen_reseed),
    .i_clear_done       (clear_done),
    .i_refresh_cmd      (refresh_cmd),
    .i_conflict_threshold (conflict_threshold),
    .i_conflict_count   (conflict_count),
    .i_ingress_idle     (ingress_idle),
    .i_walk_busy        (walk_busy),
    .i_wbb_empty        (wbb_empty),
    .o_refresh_busy     (refresh_busy),
    .o_key_request      (key_request),
    .o_adm_stop         (adm_stop),
    .o_walk_all         (walk_all),
    .o_conflict_clear   (conflict_clear),
    .o_events           (idx_events)
  );

  // ---------------------------------------------------------------------------
  // Tag store and decision
  // ---------------------------------------------------------------------------

  dbl_tag u_tag (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_valid         (idx_valid),
    .o_ready         (idx_ready),
    .i_req           (idx_req),
    .i_set           (idx_set),
    .i_spread        (idx_spread),
    .i_usable_ways   (usable_ways),
    .i_tie_skew1     (tie_skew1),
    .i_reloc_attempts(reloc_attempts),
    .i_part_bitmap   (part_bitmap),
    .i_lock_valid    (lock_valid),
    .i_lock_fptr     (lock_fptr),
    .o_search_valid  (search_valid),
    .o_search_addr   (search_addr),
    .o_search_replay (search_replay),
    .o_search_trk    (search_ent),
    .o_search_gen    (search_gen),
    .i_search        (search),
    .o_search_pin    (search_pin),
    .o_draw_part     (draw_part),
    .o_draw_take     (draw_take),
    .i_draw_valid    (draw_valid),
    .i_draw_fptr     (draw_fptr),
    .i_draw_tie      (draw_tie),
    .i_draw_empty    (draw_empty),
    .i_draw_locked   (draw_locked),
    .i_draw_next_valid (draw_next_valid),
    .i_draw_next_fptr  (draw_next_fptr),
    .i_draw_next_tie   (draw_next_tie),
    .i_draw_next_locked(draw_next_locked),
    .i_draw_scale    (draw_scale),
    .o_reloc_idx_valid(reloc_idx_valid),
    .i_reloc_idx_ready(reloc_idx_ready),
    .o_reloc_idx_skew(reloc_idx_skew),
    .o_reloc_idx_addr(reloc_idx_addr),
    .o_reloc_idx_dom (reloc_idx_dom),
    .i_reloc_set_valid(reloc_set_valid),
    .i_reloc_set     (reloc_set),
    .o_hold          (reloc_hold),
    .i_repl_quiet    (repl_quiet),
    .o_move_valid    (move_valid),
    .i_move_ready    (move_ready),
    .o_move_fptr     (move_fptr),
    .o_move_from     (move_from),
    .o_move_to       (move_to),
    .o_move_addr     (move_addr),
    .o_move_dom      (move_dom),
    .i_move_done     (move_done),
    .i_alloc_ok      (alloc_ok),
    .i_alloc_trk     (alloc_ent),
    .i_wbb_avail     (wbb_avail),
    .o_wbb_claim     (wbb_claim),
    .o_dec_valid     (dec_valid),
    .o_dec           (dec),
    .o_rcmd_valid    (rcmd_valid),
    .i_rcmd_ready    (rcmd_ready),
    .o_rcmd          (rcmd),
    .o_dcmd_valid    (dec_dcmd_valid),
    .i_dcmd_ready    (dec_dcmd_ready),
    .o_dcmd          (dec_dcmd),
    .o_credit_valid  (credit_valid),
    .o_credit_part   (credit_part),
    .i_maint         (maint),
    .o_maint_ready   (maint_ready),
    .o_maint_rdata   (maint_rdata),
    .i_maint_retire  (maint_retire),
    .o_clear_done    (tag_clear_done),
    .o_events        (tag_events),
    .o_conflict_valid(conflict_valid),
    .o_conflict_dom  (conflict_dom)
  );

  // ---------------------------------------------------------------------------
  // Replacement and install engine
  // ---------------------------------------------------------------------------

  dbl_repl u_repl (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_draw_part       (draw_part),
    .i_draw_take       (draw_take),
    .o_draw_valid      (draw_valid),
    .o_draw_fptr       (draw_fptr),
    .o_draw_tie        (draw_tie),
    .o_draw_empty      (draw_empty),
    .o_draw_locked     (draw_locked),
    .o_draw_next_valid (draw_next_valid),
    .o_draw_next_fptr  (draw_next_fptr),
    .o_draw_next_tie   (draw_next_tie),
    .o_draw_next_locked(draw_next_locked),
    .o_draw_scale      (draw_scale),
    .i_part_bitmap     (part_bitmap),
    .i_gen_key         (gen_key),
    .i_gen_reseed      (gen_reseed),
    .i_lock_valid      (lock_valid),
    .i_lock_fptr       (lock_fptr),
    .i_rcmd_valid      (rcmd_valid),
    .o_rcmd_ready      (rcmd_ready),
    .i_rcmd            (rcmd),
    .i_rel_valid       (rel_valid),
    .o_rel_ready       (rel_ready),
    .i_rel_fptr        (rel_fptr),
    .o_rel_done        (rel_done),
    .i_walk_rd_valid   (walk_rd_valid),
    .o_walk_rd_ready   (walk_rd_ready),
    .i_walk_rd_fptr    (walk_rd_fptr),
    .o_walk_rsp_valid  (walk_rsp_valid),
    .o_walk_rsp_line   (walk_rsp_line),
    .o_walk_rsp_addr   (walk_rsp_addr),
    .o_walk_rsp_dom    (walk_rsp_dom),
    .i_hold            (reloc_hold),
    .o_quiet           (repl_quiet),
    .i_move_valid      (move_valid),
    .o_move_ready      (move_ready),
    .i_move_fptr       (move_fptr),
    .i_move_from       (move_from),
    .i_move_to         (move_to),
    .i_move_addr       (move_addr),
    .i_move_dom        (move_dom),
    .o_move_done       (move_done),
    .i_conflict_valid  (conflict_valid),
    .i_conflict_dom    (conflict_dom),
    .i_conflict_clear  (conflict_clear),
    .o_conflict_count  (conflict_count),
    .i_dom_cnt_rd_valid(dom_cnt_rd_valid),
    .i_dom_cnt_rd_dom  (dom_cnt_rd_dom),
    .o_dom_cnt_rsp_valid(dom_cnt_rsp_valid),
    .o_dom_cnt_rsp_data(dom_cnt_rsp_data),
    .o_maint           (maint),
    .i_maint_ready     (maint_ready),
    .i_maint_rdata     (maint_rdata),
    .o_maint_retire    (maint_retire),
    .o_resolved_valid  (resolved_valid),
    .o_resolved_seq    (resolved_seq),
    .o_wbb_giveback    (wbb_giveback),
    .o_wbb_alloc_valid (wbb_alloc_valid),
    .i_wbb_alloc_idx   (wbb_alloc_idx),
    .o_wbb_alloc_addr  (wbb_alloc_addr),
    .o_wbb_alloc_owned (wbb_alloc_owned),
    .o_wbb_alloc_trk   (wbb_alloc_ent),
    .o_dcmd_valid      (rep_dcmd_valid),
    .i_dcmd_ready      (rep_dcmd_ready),
    .o_dcmd            (rep_dcmd),
    .o_clear_done      (repl_clear_done),
    .o_events          (repl_events)
  );

  // ---------------------------------------------------------------------------
  // Miss trackers and memory port
  // ---------------------------------------------------------------------------

  dbl_mshr u_mshr (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_search_valid    (search_valid),
    .i_search_addr     (search_addr),
    .i_search_replay   (search_replay),
    .i_search_ent      (search_ent),
    .i_search_gen      (search_gen),
    .o_search          (search),
    .i_search_pin      (search_pin),
    .o_alloc_ok        (alloc_ok),
    .o_alloc_ent       (alloc_ent),
    .i_dec_valid       (dec_valid),
    .i_dec             (dec),
    .o_lock_valid      (lock_valid),
    .o_lock_fptr       (lock_fptr),
    .o_fill_valid      (fill_valid),
    .o_replay_valid    (replay_valid),
    .i_replay_ready    (replay_ready),
    .o_replay_slot     (replay_slot),
    .o_replay_ent      (replay_ent),
    .o_replay_gen      (replay_gen),
    .o_replay_err      (replay_err),
    .o_replay_wbb      (replay_wbb),
    .o_ent_free_valid  (ent_free_valid),
    .o_ent_free_part   (ent_free_part),
    .i_part_min        (part_min),
    .i_part_max        (part_max),
    .i_mark_valid      (mark_valid),
    .i_mark_seq        (mark_seq),
    .i_resolved_valid  (resolved_valid),
    .i_resolved_seq    (resolved_seq),
    .i_rsp_queued      (rsp_queued),
    .i_rsp_placed      (rsp_placed),
    .o_rel_valid       (rel_valid),
    .i_rel_ready       (rel_ready),
    .o_rel_fptr        (rel_fptr),
    .i_rel_done        (rel_done),
    .i_wbb_alloc_valid (wbb_alloc_valid),
    .o_wbb_alloc_idx   (wbb_alloc_idx),
    .i_wbb_alloc_addr  (wbb_alloc_addr),
    .i_wbb_alloc_owned (wbb_alloc_owned),
    .i_wbb_alloc_ent   (wbb_alloc_ent),
    .o_wbb_avail       (wbb_avail),
    .i_wbb_claim       (wbb_claim),
    .i_wbb_giveback    (wbb_giveback),
    .i_slot_internal   (slot_internal),
    .i_wbb_wr_valid    (wbb_wr_valid),
    .i_wbb_wr          (wbb_wr),
    .o_dcmd_valid      (trk_dcmd_valid),
    .i_dcmd_ready      (trk_dcmd_ready),
    .o_dcmd            (trk_dcmd),
    .o_rbeat_valid     (rbeat_valid),
    .i_rbeat_ready     (rbeat_ready),
    .o_rbeat           (rbeat),
    .o_axi_awvalid     (o_axi_awvalid),
    .i_axi_awready     (i_axi_awready),
    .o_axi_awid        (o_axi_awid),
    .o_axi_awaddr      (o_axi_awaddr),
    .o_axi_awlen       (o_axi_awlen),
    .o_axi_awsize      (o_axi_awsize),
    .o_axi_awburst     (o_axi_awburst),
    .o_axi_wvalid      (o_axi_wvalid),
    .i_axi_wready      (i_axi_wready),
    .o_axi_wdata       (o_axi_wdata),
    .o_axi_wstrb       (o_axi_wstrb),
    .o_axi_wlast       (o_axi_wlast),
    .i_axi_bvalid      (i_axi_bvalid),
    .o_axi_bready      (o_axi_bready),
    .i_axi_bid         (i_axi_bid),
    .i_axi_bresp       (i_axi_bresp),
    .o_axi_arvalid     (o_axi_arvalid),
    .i_axi_arready     (i_axi_arready),
    .o_axi_arid        (o_axi_arid),
    .o_axi_araddr      (o_axi_araddr),
    .o_axi_arlen       (o_axi_arlen),
    .o_axi_arsize      (o_axi_arsize),
    .o_axi_arburst     (o_axi_arburst),
    .i_axi_rvalid      (i_axi_rvalid),
    .o_axi_rready      (o_axi_rready),
    .i_axi_rid         (i_axi_rid),
    .i_axi_rdata       (i_axi_rdata),
    .i_axi_rresp       (i_axi_rresp),
    .i_axi_rlast       (i_axi_rlast),
    .o_rd_err          (rd_err),
    .o_wr_err          (wr_err),
    .o_wr_err_addr     (wr_err_addr),
    .o_wbb_empty       (wbb_empty),
    .o_events          (mshr_events)
  );

  // ---------------------------------------------------------------------------
  // Data store and response path
  // ---------------------------------------------------------------------------

  dbl_data u_data (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_dec_valid      (dec_dcmd_valid),
    .o_dec_ready      (dec_dcmd_ready),
    .i_dec_cmd        (dec_dcmd),
    .i_rep_valid      (rep_dcmd_valid),
    .o_rep_ready      (rep_dcmd_ready),
    .i_rep_cmd        (rep_dcmd),
    .i_trk_valid      (trk_dcmd_valid),
    .o_trk_ready      (trk_dcmd_ready),
    .i_trk_cmd        (trk_dcmd),
    .i_rbeat_valid    (rbeat_valid),
    .o_rbeat_ready    (rbeat_ready),
    .i_rbeat          (rbeat),
    .o_pool_rd_en     (pool_rd_en),
    .o_pool_rd_slot   (pool_rd_slot),
    .i_pool_rd_data   (pool_rd_data),
    .i_pool_rd_be     (pool_rd_be),
    .i_slot_internal  (slot_internal),
    .o_wbb_wr_valid   (wbb_wr_valid),
    .o_wbb_wr         (wbb_wr),
    .o_mark_valid     (mark_valid),
    .o_mark_seq       (mark_seq),
    .o_rsp_queued     (rsp_queued),
    .o_rsp_placed     (rsp_placed),
    .o_rsp_valid      (o_rsp_valid),
    .i_rsp_ready      (i_rsp_ready),
    .o_rsp_id         (o_rsp_id),
    .o_rsp_status     (o_rsp_status),
    .o_rsp_data       (o_rsp_data),
    .o_rsp_last       (o_rsp_last),
    .o_rsp_done_valid (rsp_done_valid),
    .o_rsp_done       (rsp_done)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  dbl_csr u_csr (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_apb_psel           (i_apb_psel),
    .i_apb_penable        (i_apb_penable),
    .i_apb_pwrite         (i_apb_pwrite),
    .i_apb_paddr          (i_apb_paddr),
    .i_apb_pwdata         (i_apb_pwdata),
    .i_apb_pstrb          (i_apb_pstrb),
    .i_apb_pprot          (i_apb_pprot),
    .o_apb_prdata         (o_apb_prdata),
    .o_apb_pready         (o_apb_pready),
    .o_apb_pslverr        (o_apb_pslverr),
    .o_dom_part           (dom_part),
    .o_part_bitmap        (part_bitmap),
    .o_part_weight        (part_weight),
    .o_part_min           (part_min),
    .o_part_max           (part_max),
    .o_usable_ways        (usable_ways),
    .o_reloc_attempts     (reloc_attempts),
    .o_tie_skew1          (tie_skew1),
    .o_conflict_threshold (conflict_threshold),
    .o_key_wr             (key_wr),
    .o_key_word           (key_word),
    .o_key_data           (key_data),
    .o_key_commit         (key_commit),
    .i_keys_valid         (keys_valid),
    .i_shadow_committed   (shadow_committed),
    .o_refresh_cmd        (refresh_cmd),
    .i_refresh_busy       (refresh_busy),
    .i_key_request        (key_request),
    .i_walk_all           (walk_all),
    .o_walk_busy          (walk_busy),
    .i_conflict_count     (conflict_count),
    .o_dom_cnt_rd_valid   (dom_cnt_rd_valid),
    .o_dom_cnt_rd_dom     (dom_cnt_rd_dom),
    .i_dom_cnt_rsp_valid  (dom_cnt_rsp_valid),
    .i_dom_cnt_rsp_data   (dom_cnt_rsp_data),
    .i_fill_valid         (fill_valid),
    .i_fill_fptr          (lock_fptr),
    .o_walk_rd_valid      (walk_rd_valid),
    .i_walk_rd_ready      (walk_rd_ready),
    .o_walk_rd_fptr       (walk_rd_fptr),
    .i_walk_rsp_valid     (walk_rsp_valid),
    .i_walk_rsp_line      (walk_rsp_line),
    .i_walk_rsp_addr      (walk_rsp_addr),
    .i_walk_rsp_dom       (walk_rsp_dom),
    .o_walk_op_valid      (walk_op_valid),
    .i_walk_op_ready      (walk_op_ready),
    .o_walk_op_addr       (walk_op_addr),
    .o_walk_op_dom        (walk_op_dom),
    .i_walk_op_done       (walk_op_done),
    .o_part_hold          (part_hold),
    .i_clear_done         (clear_done),
    .i_events             (events),
    .i_rd_err             (rd_err),
    .i_wr_err             (wr_err),
    .i_wr_err_addr        (wr_err_addr),
    .i_malformed          (malformed),
    .o_irq                (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // No transfer is accepted before the clear and the first key set
  a_req_ready_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_ready |-> enable)
  else $error("dbl_top: request port open before the slice is enabled");

  // Response beats hold until taken
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      {o_rsp_id, o_rsp_status, o_rsp_data, o_rsp_last}
  ))
  else $error("dbl_top: response beat changed before it was taken");

  // AXI channels hold until accepted
  a_axi_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr}
  ))
  else $error("dbl_top: AR changed before it was accepted");

  a_axi_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {o_axi_awid, o_axi_awaddr}
  ))
  else $error("dbl_top: AW changed before it was accepted");

  a_axi_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ))
  else $error("dbl_top: W changed before it was accepted");

  // Line bursts only
  a_axi_ar_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> o_axi_arlen == AXI_LEN_LINE && o_axi_arsize == AXI_SIZE_BEAT)
  else $error("dbl_top: read burst is not one line");

  a_axi_aw_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> o_axi_awlen == AXI_LEN_LINE && o_axi_awsize == AXI_SIZE_BEAT)
  else $error("dbl_top: write burst is not one line");

  // STATUS shows the command pulse as busy, so the sequencer must follow it
  a_refresh_cmd_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refresh_cmd && !refresh_busy |=> refresh_busy)
  else $error("dbl_top: refresh command pulse did not start a refresh");

  // Readies stay low in reset. Registers hold their random start value until
  // the first reset edge, so the check starts at the second.
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n && $past(!i_rst_n) |-> !o_req_ready && !o_axi_rready)
  else $error("dbl_top: a port is open in reset");
`endif

endmodule
