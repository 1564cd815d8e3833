// =============================================================================
// dbl_formal_part.sv
// Partition property of installs, with its invariants
// =============================================================================

module dbl_formal_part
  import dbl_pkg::*;
#(
    parameter bit CHECKS     = 1'b1,
    parameter bit INVARIANTS = 1'b0,
    parameter bit SCRIPT     = 1'b0
) (
    input logic                     i_clk,
    input logic                     i_started,
    input logic                     i_stores_live,
    input bitmap_t [PARTITIONS-1:0] i_part_bitmap,

    // Decision stage
    input logic  i_fire,
    input logic  i_install,
    input logic  i_choice,
    input fptr_t i_install_fptr,
    input logic  i_draw_try,
    input logic  i_miss_fill,
    input logic  i_hit_access,
    input logic  i_d_first,
    input logic  i_d_hit,
    input logic  i_idx_valid,
    input part_t i_idx_part,
    input logic  i_d_valid,
    input part_t i_d_part,
    input logic  i_d_refill,
    input logic  i_d_known,
    input logic  i_d_empty,
    input logic  i_d_cand_valid,
    input fptr_t i_d_cand_fptr,
    input logic  i_c_valid,
    input part_t i_c_part,
    input part_t i_draw_part,

    // Draw unit
    input logic                     i_draw_valid,
    input fptr_t                    i_draw_fptr,
    input logic                     i_draw_next_valid,
    input fptr_t                    i_draw_next_fptr,
    input bitmap_t [PARTITIONS-1:0] i_unit_bitmap,

    // Conflict engine
    input logic  [           3:0] i_conf_state,
    input logic                   i_conf_done,
    input logic  [           1:0] i_conf_result,
    input logic                   i_conf_relocating,
    input logic  [SKEWS*WAYS-1:0] i_conf_mask,
    input fptr_t [SKEWS*WAYS-1:0] i_conf_cand_fptr,
    input logic  [           2:0] i_conf_rank      [SKEWS*WAYS],
    input logic  [           2:0] i_conf_count,
    input logic  [           2:0] i_conf_pick,
    input fptr_t                  i_conf_fptr,

    // Relocation move and tag store
    input logic  i_move_take,
    input rptr_t i_move_to,
    input tag_t  i_tag      [SKEWS][SETS][WAYS],

    // Register script and RAM clear
    input logic    [2:0] i_script_step,
    input logic          i_script_access,
    input bitmap_t       i_script_regions,
    input logic          i_pready,
    input logic          i_pslverr,
    input logic          i_cnt_wait,
    input set_t          i_clear_set,
    input logic          i_clear_done
);

  localparam int unsigned CANDS = SKEWS * WAYS;
  localparam int unsigned RANK_W = $clog2(CANDS + 1);

  // Conflict engine states and results
  localparam logic [3:0] CONF_IDLE = 4'd0;
  localparam logic [3:0] CONF_DRAIN = 4'd1;
  localparam logic [3:0] CONF_COUNT = 4'd5;
  localparam logic [3:0] CONF_PICK = 4'd6;
  localparam logic [3:0] CONF_SELECT = 4'd7;
  localparam logic [3:0] CONF_TAG = 4'd8;
  localparam logic [1:0] CONF_CHOICE = 2'd1;
  localparam logic [1:0] CONF_RELOC = 2'd2;

  function automatic logic in_bitmap(input bitmap_t bitmap, input fptr_t fptr);
    return bitmap[fptr[FPTR_W-1-:REGION_W]];
  endfunction

  // ---------------------------------------------------------------------------
  // Evicted entry
  // ---------------------------------------------------------------------------

  // Every install names the entry it evicts in its install command: the drawn
  // candidate for a drawn install (also after a relocation), the picked tag's
  // entry for a conflict choice. A relocation move keeps its entry.
  bitmap_t own_bitmap;
  logic    install_checked;
  logic    install_ok;
  logic    draw_checked;
  logic    draw_ok;
  logic    move_way_ok;
  way_t    move_way;
  tag_t    move_tag;

  assign own_bitmap      = i_part_bitmap[i_d_part];
  assign install_checked = i_fire && i_install;
  assign install_ok      = in_bitmap(own_bitmap, i_install_fptr);
  assign draw_checked    = i_draw_try && !i_d_empty;
  assign draw_ok         = in_bitmap(own_bitmap, i_d_cand_fptr);
  assign move_way_ok     = 32'(i_move_to.way) < WAYS;
  assign move_way        = move_way_ok ? i_move_to.way : '0;
  assign move_tag        = i_tag[i_move_to.skew][i_move_to.set][move_way];

  if (CHECKS) begin : g_checks
    a_draw_region :
    assert property (@(posedge i_clk) !(i_started && draw_checked) || draw_ok);

    a_install_region :
    assert property (@(posedge i_clk) !(i_started && install_checked) || install_ok);

    // The invariants do not cover the tag store, so the move check is left
    // out of the induction.
    if (!INVARIANTS) begin : g_move
      a_move_free :
      assert property (@(posedge i_clk) !(i_stores_live && i_move_take) ||
          (move_way_ok && !move_tag.valid));
    end

    // While the conflict engine runs, the decision neither fires nor turns
    // into a hit. The cut proofs take the first as an assumption.
    a_conf_quiet :
    assert property (@(posedge i_clk) !(i_started && (i_conf_state != CONF_IDLE)) || !i_fire);

    a_conf_miss :
    assert property (@(posedge i_clk) !(i_started && (i_conf_state != CONF_IDLE)) || !i_d_hit);

    // Scope of the cut proofs
    // Lookups carry the partitions of the script's domains, partition 1 only
    // after its regions were written. The split leaves regions to both
    // partitions, so that no lookup meets an empty bitmap.
    if (SCRIPT) begin : g_scope
      a_scope_parts :
      assert property (@(posedge i_clk) !(i_started && i_idx_valid) ||
          (i_idx_part == part_t'(0)) || ((i_idx_part == part_t'(1)) && (i_script_step >= 3'd3)));

      a_scope_split :
      assert property (@(posedge i_clk) !i_started ||
          ((i_script_regions != '0) && (i_script_regions != '1)));
    end

    // Reach
    c_install_drawn :
    cover property (@(posedge i_clk) i_started && install_checked && !i_choice);

    c_install_choice :
    cover property (@(posedge i_clk) i_started && install_checked && i_choice);

    c_install_relocated :
    cover property (@(posedge i_clk) i_started && install_checked && i_conf_done &&
        (i_conf_result == CONF_RELOC));

    c_part1_install :
    cover property (@(posedge i_clk) i_started && install_checked && (i_d_part == part_t'(1)));

    c_part1_regions :
    cover property (@(posedge i_clk) i_started && (i_part_bitmap[1] != '0));

    c_move :
    cover property (@(posedge i_clk) i_started && i_move_take);
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------

  if (INVARIANTS) begin : g_invariants
    logic port_ok;
    logic cand_ok;
    logic head_ok;
    logic next_ok;
    logic conf_owner_ok;
    logic conf_hold_ok;
    logic split_owned;
    logic empty_ok;
    logic conf_state_ok;
    logic conf_mask_ok;
    logic conf_rank_ok;
    logic conf_choice_ok;
    logic conf_held;
    logic cand_in;
    logic head_in;
    logic next_in;
    part_t port_part;
    bitmap_t port_bits;
    bitmap_t cand_bits;

    // Draw port and the decision's candidate
    assign port_part = (i_d_refill || !i_c_valid) ? i_d_part : i_c_part;
    assign port_ok = !(i_d_valid || i_c_valid) || (i_draw_part == port_part);
    assign port_bits = i_part_bitmap[i_draw_part];
    assign cand_bits = i_unit_bitmap[i_d_part];
    assign cand_in = in_bitmap(cand_bits, i_d_cand_fptr);
    assign head_in = in_bitmap(port_bits, i_draw_fptr);
    assign next_in = in_bitmap(port_bits, i_draw_next_fptr);
    assign cand_ok   = !(i_d_valid && i_d_cand_valid) ||
        (i_d_known && (i_d_empty == (cand_bits == '0)) && (i_d_empty || cand_in));
    assign head_ok = !(i_draw_valid && (port_bits != '0)) || head_in;
    assign next_ok = !(i_draw_next_valid && (port_bits != '0)) || next_in;

    // Conflict engine
    // The engine serves the decision it started for, and a choice mask, its
    // ranks and the pick stay inside the decision's current bitmap.
    assign conf_owner_ok = !((i_conf_state != CONF_IDLE) || i_conf_done) || i_d_valid;

    // The running engine's operation still draws, and its partition owns
    // regions. A re-read may turn the held miss into a hit, which waits for
    // the engine, so hits are allowed here.
    assign split_owned = !SCRIPT || ((i_script_regions != '0) && (i_script_regions != '1));
    assign conf_hold_ok = (i_conf_state == CONF_IDLE) || !split_owned ||
        ((i_miss_fill || i_hit_access) && !i_d_empty && !i_d_first && (own_bitmap != '0));

    // A known draw that found regions still has them, because a partition
    // of the script never loses its last region.
    assign empty_ok = !(i_d_valid && i_d_known && !i_d_empty) || !split_owned || (own_bitmap != '0);

    // A result waits in the idle state, and the drain and relocation states
    // belong to a relocation.
    assign conf_state_ok = (!i_conf_done || (i_conf_state == CONF_IDLE)) &&
        (((i_conf_state != CONF_DRAIN) && (i_conf_state < CONF_TAG)) || i_conf_relocating);

    always_comb begin
      logic counted;
      counted      = (i_conf_state == CONF_COUNT) || (i_conf_state == CONF_PICK) ||
          (i_conf_state == CONF_SELECT);
      conf_mask_ok = 1'b1;
      for (int c = 0; c < CANDS; c++) begin
        if (counted && !i_conf_relocating && i_conf_mask[c]) begin
          conf_mask_ok &= in_bitmap(own_bitmap, i_conf_cand_fptr[c]);
        end
      end
    end

    always_comb begin
      logic [RANK_W-1:0] below;
      below        = '0;
      conf_rank_ok = 1'b1;
      for (int c = 0; c < CANDS; c++) begin
        if (i_conf_state >= CONF_PICK) conf_rank_ok &= i_conf_rank[c] == below;
        below = below + RANK_W'(i_conf_mask[c]);
      end
      if (i_conf_state >= CONF_PICK) conf_rank_ok &= i_conf_count == below;
      if (i_conf_state == CONF_SELECT) conf_rank_ok &= i_conf_pick < i_conf_count;
    end

    assign conf_held      = i_conf_done && (i_conf_result == CONF_CHOICE);
    assign conf_choice_ok = !conf_held || in_bitmap(own_bitmap, i_conf_fptr);

    a_inv_draw_port :
    assert property (@(posedge i_clk) !i_started || port_ok);

    a_inv_candidate :
    assert property (@(posedge i_clk) !i_started || cand_ok);

    a_inv_draw_head :
    assert property (@(posedge i_clk) !i_started || head_ok);

    a_inv_draw_next :
    assert property (@(posedge i_clk) !i_started || next_ok);

    a_inv_empty :
    assert property (@(posedge i_clk) !i_started || empty_ok);

    a_inv_conf_owner :
    assert property (@(posedge i_clk) !i_started || conf_owner_ok);

    a_inv_conf_hold :
    assert property (@(posedge i_clk) !i_started || conf_hold_ok);

    a_inv_conf_state :
    assert property (@(posedge i_clk) !i_started || conf_state_ok);

    a_inv_conf_mask :
    assert property (@(posedge i_clk) !i_started || conf_mask_ok);

    a_inv_conf_rank :
    assert property (@(posedge i_clk) !i_started || conf_rank_ok);

    a_inv_conf_choice :
    assert property (@(posedge i_clk) !i_started || conf_choice_ok);

    // Register script
    // Regions leave a partition only in the script's second write, which ends
    // before the tag clear does, so no decision sees a bitmap shrink.
    if (SCRIPT) begin : g_script
      logic script_ok;
      logic quiet_ok;
      logic parts_ok;

      always_comb begin
        script_ok = !i_cnt_wait && (!i_script_access || i_pready);
        if (i_script_step <= 3'd1) begin
          script_ok &= !i_clear_done &&
              (32'(i_clear_set) == 2 * 32'(i_script_step) + 32'(i_script_access));
          script_ok &= (i_part_bitmap[0] == '1) && !(i_script_access && i_pslverr);
          for (int p = 1; p < PARTITIONS; p++) script_ok &= i_part_bitmap[p] == '0;
        end else begin
          script_ok &= i_part_bitmap[0] == ~i_script_regions;
          script_ok &= (i_part_bitmap[1] == '0) || (i_part_bitmap[1] == i_script_regions);
          for (int p = 2; p < PARTITIONS; p++) script_ok &= i_part_bitmap[p] == '0;
          if (i_script_step >= 3'd3) script_ok &= i_part_bitmap[1] == i_script_regions;
        end
      end

      assign quiet_ok = i_clear_done ||
          (!i_c_valid && !i_d_valid && (i_conf_state == CONF_IDLE) && !i_conf_done);

      // Held operations belong to the script's partitions
      assign parts_ok = (!i_c_valid || (i_c_part == part_t'(0)) ||
          ((i_c_part == part_t'(1)) && (i_script_step >= 3'd3))) &&
          (!i_d_valid || (i_d_part == part_t'(0)) ||
          ((i_d_part == part_t'(1)) && (i_script_step >= 3'd3)));

      a_inv_parts :
      assert property (@(posedge i_clk) !i_started || parts_ok);

      a_inv_script :
      assert property (@(posedge i_clk) !i_started || script_ok);

      a_inv_quiet :
      assert property (@(posedge i_clk) !i_started || quiet_ok);
    end
  end

endmodule
