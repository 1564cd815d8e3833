// =============================================================================
// dbl_props.sv
// Slice invariants as concurrent assertions, bound to dbl_top
// =============================================================================

module dbl_props
  import dbl_pkg::*;
#(
  parameter int unsigned PEND_DEPTH     = 8,
  // At most 64 pooled requests are ahead of any request, and each holds it
  // for less than 2048 cycles at the slowest test memory (400 cycles per
  // round trip): a write-back entry within 3 x (405 + 16) cycles, as the
  // interface specification gives in section 8.5, then its read. So
  // 64 x 2048 covers every size.
  parameter int unsigned RESPONSE_BOUND = 131072
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,

  // Store writes
  input  logic                            i_tag_clear_done,
  input  maint_op_t [MAINT_OPS-1:0]       i_maint,
  input  logic                            i_meta_clear_done,
  input  logic                            i_meta_write,
  input  fptr_t                           i_meta_fptr,
  input  meta_t                           i_meta_data,

  // Busy entries
  input  logic [PEND_DEPTH-1:0]           i_pend_valid,
  input  logic [FPTR_W+1+RPTR_W-1:0]      i_pend_q       [PEND_DEPTH],

  // Decision
  input  logic                            i_fire,
  input  logic                            i_hit_read,
  input  logic                            i_hit_write,
  input  logic                            i_hit_inv,
  input  rptr_t                           i_hit_loc,
  input  fptr_t                           i_hit_fptr,
  input  req_t                            i_dec_req,
  input  logic                            i_dcmd_load,
  input  dcmd_t                           i_dcmd,

  // Victim draw
  input  logic                            i_draw_take,
  input  logic                            i_draw_empty,
  input  logic                            i_install,
  input  part_t                           i_draw_part,
  input  fptr_t                           i_draw_fptr,
  input  fptr_t                           i_install_fptr,
  input  bitmap_t [PARTITIONS-1:0]        i_part_bitmap,

  // Relocation move and conflict engine
  input  logic                            i_move_take,
  input  rptr_t                           i_move_to,
  input  logic                            i_conf_busy,
  input  logic                            i_dec_hit,

  // Upstream channels
  input  logic                            i_req_valid,
  input  logic                            i_req_ready,
  input  logic                            i_req_last,
  input  id_t                             i_req_id,
  input  logic                            i_rsp_valid,
  input  logic                            i_rsp_ready,
  input  logic                            i_rsp_last,
  input  id_t                             i_rsp_id,

  // Tracker quota
  input  logic [PARTITIONS-1:0][TRK_W:0]  i_part_min,
  input  logic [MISS_ENTRIES-1:0]         i_ar_req,
  input  part_t [MISS_ENTRIES-1:0]        i_ar_part,
  input  logic [PARTITIONS-1:0][TRK_W:0]  i_trk_held,
  input  logic [TRK_W:0]                  i_trk_free,
  input  logic [PARTITIONS-1:0]           i_trk_quota,

  // Region walker
  input  logic                            i_walk_scan,
  input  region_t                         i_walk_region,
  input  logic [MISS_ENTRIES-1:0]         i_fill_valid,
  input  fptr_t [MISS_ENTRIES-1:0]        i_fill_fptr
);

  localparam int unsigned LOCS      = SKEWS * SETS * WAYS;
  localparam bit          FULL_SCAN = LOCS <= 64;
  localparam int unsigned PEND_LSB  = 1 + RPTR_W;

  // ---------------------------------------------------------------------------
  // Store shadows
  // ---------------------------------------------------------------------------

  // Both copies follow the RAM write ports, so they change at the same edge
  // as the RAMs at every geometry.
  tag_t  tag_shadow  [SKEWS][SETS][WAYS];
  meta_t meta_shadow [ENTRIES];
  logic  stores_live;

  // The RAM clear that follows reset writes zeros, so the copies are zeroed
  // in reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SKEWS; s++) begin
        for (int t = 0; t < SETS; t++) begin
          for (int w = 0; w < WAYS; w++) tag_shadow[s][t][w] <= '0;
        end
      end
      for (int e = 0; e < ENTRIES; e++) meta_shadow[e] <= '0;
    end
    for (int m = 0; m < MAINT_OPS; m++) begin
      if (i_tag_clear_done && i_maint[m].valid && i_maint[m].write) begin
        tag_shadow[i_maint[m].loc.skew][i_maint[m].loc.set][i_maint[m].loc.way] <=
            i_maint[m].wdata;
      end
    end
    if (i_meta_clear_done && i_meta_write) begin
      meta_shadow[i_meta_fptr] <= i_meta_data;
    end
  end

  assign stores_live = i_tag_clear_done && i_meta_clear_done;

  function automatic logic is_busy(input fptr_t fptr);
    logic busy;
    busy = 1'b0;
    for (int p = 0; p < PEND_DEPTH; p++) begin
      busy |= i_pend_valid[p] && (i_pend_q[p][PEND_LSB+:FPTR_W] == fptr);
    end
    return busy;
  endfunction

  // ---------------------------------------------------------------------------
  // Whole-store scans, formal geometry only
  // ---------------------------------------------------------------------------

  logic tag_to_meta_ok;
  logic meta_to_tag_ok;
  logic unique_ok;

  if (FULL_SCAN) begin : g_scan
    always_comb begin
      tag_to_meta_ok = 1'b1;
      for (int s = 0; s < SKEWS; s++) begin
        for (int t = 0; t < SETS; t++) begin
          for (int w = 0; w < WAYS; w++) begin
            tag_t  tag;
            meta_t meta;
            tag  = tag_shadow[s][t][w];
            meta = meta_shadow[tag.fptr];
            if (tag.valid && !is_busy(tag.fptr)) begin
              tag_to_meta_ok &= meta.valid && (meta.rptr == rptr_t'({1'(s), set_t'(t), way_t'(w)}));
            end
          end
        end
      end
    end

    always_comb begin
      meta_to_tag_ok = 1'b1;
      for (int e = 0; e < ENTRIES; e++) begin
        meta_t meta;
        tag_t  tag;
        meta = meta_shadow[e];
        if (meta.valid && !is_busy(fptr_t'(e))) begin
          if (32'(meta.rptr.way) < WAYS) begin
            tag = tag_shadow[meta.rptr.skew][meta.rptr.set][meta.rptr.way];
            meta_to_tag_ok &= tag.valid && (tag.fptr == fptr_t'(e));
          end else begin
            meta_to_tag_ok = 1'b0;
          end
        end
      end
    end

    always_comb begin
      tag_t flat[LOCS];
      for (int s = 0; s < SKEWS; s++) begin
        for (int t = 0; t < SETS; t++) begin
          for (int w = 0; w < WAYS; w++) begin
            flat[(s*SETS+t)*WAYS+w] = tag_shadow[s][t][w];
          end
        end
      end
      unique_ok = 1'b1;
      for (int i = 0; i < LOCS; i++) begin
        for (int j = i + 1; j < LOCS; j++) begin
          if (flat[i].valid && flat[j].valid && !is_busy(flat[i].fptr) && !is_busy(flat[j].fptr)) begin
            unique_ok &= (flat[i].addr != flat[j].addr) || (flat[i].dom != flat[j].dom);
          end
        end
      end
    end
  end else begin : g_no_scan
    assign tag_to_meta_ok = 1'b1;
    assign meta_to_tag_ok = 1'b1;
    assign unique_ok      = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Hit checks, every geometry
  // ---------------------------------------------------------------------------

  logic  hit_fire;
  logic  hit_way_ok;
  tag_t  hit_tag;
  meta_t hit_meta;

  assign hit_fire   = i_fire && (i_hit_read || i_hit_write || i_hit_inv);
  assign hit_way_ok = 32'(i_hit_loc.way) < WAYS;
  assign hit_tag    = tag_shadow[i_hit_loc.skew][i_hit_loc.set][hit_way_ok ? i_hit_loc.way : '0];
  assign hit_meta   = meta_shadow[i_hit_fptr];

  // Data access of a hit, followed from its entry back to the tag
  logic  access_load;
  logic  access_way_ok;
  meta_t access_meta;
  tag_t  access_tag;

  assign access_load   = i_dcmd_load && ((i_dcmd.kind == DC_READ) || (i_dcmd.kind == DC_WRITE));
  assign access_meta   = meta_shadow[i_dcmd.fptr];
  assign access_way_ok = 32'(access_meta.rptr.way) < WAYS;
  assign access_tag    = tag_shadow[access_meta.rptr.skew][access_meta.rptr.set]
                                   [access_way_ok ? access_meta.rptr.way : '0];

  // ---------------------------------------------------------------------------
  // Victim draw
  // ---------------------------------------------------------------------------

  bitmap_t draw_bitmap;

  assign draw_bitmap = i_part_bitmap[i_draw_part];

  // A relocation move keeps its entry and must land on an empty way
  logic move_way_ok;
  tag_t move_tag;

  assign move_way_ok = 32'(i_move_to.way) < WAYS;
  assign move_tag    = tag_shadow[i_move_to.skew][i_move_to.set][move_way_ok ? i_move_to.way : '0];

  // ---------------------------------------------------------------------------
  // Response progress
  // ---------------------------------------------------------------------------

  // Request IDs may repeat in the testbench, so simulation bounds the gap
  // between answers while any request is open instead of each request's wait.
  logic [31:0] open_r;
  logic [31:0] wait_r;
  logic        req_done;
  logic        rsp_done;

  assign req_done = i_req_valid && i_req_ready && i_req_last;
  assign rsp_done = i_rsp_valid && i_rsp_ready && i_rsp_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      wait_r <= '0;
    end else begin
      open_r <= open_r + 32'(req_done) - 32'(rsp_done);
      if (rsp_done || (open_r == '0)) wait_r <= '0;
      else if (i_rsp_ready || !i_rsp_valid) wait_r <= wait_r + 1'b1;
    end
  end

  // Per ID, the age counts from the oldest open request of that ID or from
  // its last answer, in cycles in which the response channel could move.
  localparam int unsigned IDS = 2 ** ID_W;

  logic [IDS-1:0][15:0] id_open_r;
  logic [IDS-1:0][31:0] id_age_r;
  logic                 id_age_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_open_r <= '0;
      id_age_r  <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        logic opened;
        logic closed;
        opened = req_done && (i_req_id == id_t'(i));
        closed = rsp_done && (i_rsp_id == id_t'(i));
        id_open_r[i] <= id_open_r[i] + 16'(opened) - 16'(closed);
        if (closed || (id_open_r[i] == '0)) id_age_r[i] <= '0;
        else if (i_rsp_ready || !i_rsp_valid) id_age_r[i] <= id_age_r[i] + 1'b1;
      end
    end
  end

  always_comb begin
    id_age_ok = 1'b1;
    for (int i = 0; i < IDS; i++) begin
      id_age_ok &= (id_open_r[i] == '0) || (id_age_r[i] < RESPONSE_BOUND);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker quota
  // ---------------------------------------------------------------------------

  // A raised minimum cannot take back trackers already bound, so the quota
  // checks wait after a change of the minimums until every tracker is free.
  localparam int unsigned QUOTA_SUM_W = TRK_W + 1 + PART_W;

  logic [PARTITIONS-1:0][TRK_W:0] quota_min_r;
  logic                           quota_settled_r;
  logic                           quota_settled;
  logic [QUOTA_SUM_W-1:0]         trk_reserve;
  logic [PARTITIONS-1:0]          trk_refused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quota_min_r     <= '0;
      quota_settled_r <= 1'b1;
    end else begin
      quota_min_r     <= i_part_min;
      quota_settled_r <= quota_settled;
    end
  end

  assign quota_settled = (quota_min_r == i_part_min) &&
      (quota_settled_r || (32'(i_trk_free) == TRACKERS));

  // Trackers owed to partitions below their minimum, and partitions below
  // their minimum refused a tracker while another holds more than its own
  always_comb begin
    logic [PARTITIONS-1:0] waiting;
    logic [PARTITIONS-1:0] above;
    trk_reserve = '0;
    waiting     = '0;
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      if (i_ar_req[e]) waiting[i_ar_part[e]] = 1'b1;
    end
    for (int p = 0; p < PARTITIONS; p++) begin
      above[p] = i_trk_held[p] > i_part_min[p];
      if (i_trk_held[p] < i_part_min[p]) begin
        trk_reserve += QUOTA_SUM_W'(i_part_min[p] - i_trk_held[p]);
      end
    end
    for (int p = 0; p < PARTITIONS; p++) begin
      trk_refused[p] = waiting[p] && (i_trk_held[p] < i_part_min[p]) &&
          ((above & ~(PARTITIONS'(1) << p)) != '0) && !i_trk_quota[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_tag_to_meta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stores_live |-> tag_to_meta_ok)
  else $error("dbl_props: valid tag whose entry does not point back");

  a_meta_to_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stores_live |-> meta_to_tag_ok)
  else $error("dbl_props: valid entry whose tag does not point back");

  a_one_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stores_live |-> unique_ok)
  else $error("dbl_props: two tags for one address and domain");

  a_hit_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stores_live && hit_fire |->
      hit_way_ok && hit_meta.valid && (hit_meta.rptr == i_hit_loc) && (hit_tag.fptr == i_hit_fptr))
  else $error("dbl_props: hit on an entry whose pointers disagree");

  a_access_bijection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stores_live && access_load |->
      access_meta.valid && access_way_ok && access_tag.valid && (access_tag.fptr == i_dcmd.fptr)
      && (access_tag.dom == i_dec_req.dom) && (access_tag.addr == i_dec_req.addr))
  else $error("dbl_props: data access to an entry whose tag does not point back");

  a_hit_domain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stores_live && hit_fire |->
      hit_tag.valid && (hit_tag.dom == i_dec_req.dom) && (hit_tag.addr == i_dec_req.addr))
  else $error("dbl_props: hit on a line of another domain or address");

  a_draw_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_draw_take && !i_draw_empty |->
      draw_bitmap[i_draw_fptr[FPTR_W-1-:REGION_W]])
  else $error("dbl_props: victim outside the partition's regions");

  a_install_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire && i_install |->
      draw_bitmap[i_install_fptr[FPTR_W-1-:REGION_W]])
  else $error("dbl_props: install evicts outside the partition's regions");

  a_move_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stores_live && i_move_take |->
      move_way_ok && !move_tag.valid)
  else $error("dbl_props: relocation move onto a valid tag");

  a_conf_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_conf_busy |-> !i_dec_hit)
  else $error("dbl_props: conflict decision turned into a hit while the engine ran");

  a_trk_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quota_settled |->
      QUOTA_SUM_W'(i_trk_free) >= trk_reserve)
  else $error("dbl_props: free trackers below the unmet minimums");

  a_trk_no_starve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quota_settled && (trk_refused != '0)
      |=> !quota_settled || ((trk_refused & $past(trk_refused)) == '0))
  else $error("dbl_props: partition below its minimum refused a tracker twice in a row");

  // A removed region is owned by no partition while it is walked, so no
  // install can enter it once the drain has ended. The walker's scan and
  // finish states are the two with the upper state bit set.
  logic walk_fill;

  always_comb begin
    walk_fill = 1'b0;
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      walk_fill |= i_fill_valid[t] && (i_fill_fptr[t][FPTR_W-1-:REGION_W] == i_walk_region);
    end
  end

  a_walk_no_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_scan |-> !walk_fill)
  else $error("dbl_props: install into a removed region after its drain");

  a_answer_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) id_age_ok)
  else $error("dbl_props: an open request ID had no answer for %0d cycles", RESPONSE_BOUND);

  a_answer_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r != '0 |->
      wait_r < RESPONSE_BOUND)
  else $error("dbl_props: no answer for %0d cycles with requests open", RESPONSE_BOUND);

endmodule

bind dbl_top dbl_props u_props (
  .i_clk             (i_clk),
  .i_rst_n           (i_rst_n),
  .i_tag_clear_done  (tag_clear_done),
  .i_maint           (maint),
  .i_meta_clear_done (repl_clear_done),
  .i_meta_write      (u_repl.meta_write),
  .i_meta_fptr       (u_repl.meta_write_fptr),
  .i_meta_data       (u_repl.u_exec.meta_write_data),
  .i_pend_valid      (u_tag.pend_valid_r),
  .i_pend_q          (u_tag.pend_q),
  .i_fire            (u_tag.fire),
  .i_hit_read        (u_tag.u_dec.sel_hit_read),
  .i_hit_write       (u_tag.u_dec.sel_hit_write),
  .i_hit_inv         (u_tag.sel_hit_inv),
  .i_hit_loc         (u_tag.hit_loc),
  .i_hit_fptr        (u_tag.hit_fptr),
  .i_dec_req         (u_tag.d_req_r),
  .i_dcmd_load       (u_tag.u_dec.dcmd_load),
  .i_dcmd            (u_tag.u_dec.dcmd_nxt),
  .i_draw_take       (u_tag.u_dec.draw_try),
  .i_draw_empty      (u_tag.d_empty_r),
  .i_install         (u_tag.install),
  .i_draw_part       (u_tag.d_req_r.part),
  .i_draw_fptr       (u_tag.d_cand_fptr_r),
  .i_install_fptr    (u_tag.dec_fptr),
  .i_part_bitmap     (part_bitmap),
  .i_move_take       (move_valid && move_ready),
  .i_move_to         (move_to),
  .i_conf_busy       (u_tag.conf_busy),
  .i_dec_hit         (u_tag.d_hit_r),
  .i_req_valid       (i_req_valid),
  .i_req_ready       (o_req_ready),
  .i_req_last        (i_req_last),
  .i_req_id          (i_req_id),
  .i_rsp_valid       (o_rsp_valid),
  .i_rsp_ready       (i_rsp_ready),
  .i_rsp_last        (o_rsp_last),
  .i_rsp_id          (o_rsp_id),
  .i_part_min        (part_min),
  .i_ar_req          (u_mshr.u_ent.u_read.i_ar_req),
  .i_ar_part         (u_mshr.u_ent.u_read.i_part),
  .i_trk_held        (u_mshr.u_ent.u_read.held_r),
  .i_trk_free        (u_mshr.u_ent.u_read.free_r),
  .i_trk_quota       (u_mshr.u_ent.u_read.quota),
  .i_walk_scan       (u_csr.u_walk.region_hold_r && u_csr.u_walk.state_r[1]),
  .i_walk_region     (u_csr.u_walk.region_r),
  .i_fill_valid      (fill_valid),
  .i_fill_fptr       (lock_fptr)
);
