// =============================================================================
// dbl_tag_conf.sv
// Relocation attempts and conflict choice
// =============================================================================

module dbl_tag_conf
  import dbl_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // Decision stage at a conflict
  input  logic                          i_start,
  input  logic                          i_clear,
  input  logic [1:0]                    i_attempts,
  input  set_t [SKEWS-1:0]              i_set,
  input  part_t                         i_part,
  output logic                          o_busy,
  output logic                          o_done,
  output logic                          o_reloc,
  output logic                          o_choice,
  output logic                          o_choice_lost,
  output rptr_t                         o_loc,
  output fptr_t                         o_fptr,

  // Tag reads through the lookup port, compared one cycle later
  output logic                          o_read,
  output set_t [SKEWS-1:0]              o_read_set,
  input  logic                          i_read_taken,
  input  logic [SKEWS-1:0][WAYS-1:0]    i_cand,
  input  fptr_t [SKEWS-1:0][WAYS-1:0]   i_fptr,
  input  tag_t [SKEWS-1:0][WAYS-1:0]    i_tag,
  input  logic [SKEWS-1:0]              i_has_invalid,
  input  rptr_t [SKEWS-1:0]             i_first_loc,

  // Generator outputs
  input  logic                          i_draw_valid,
  input  logic [15:0]                   i_draw_scale,
  output logic                          o_draw_take,

  // Regions and held entries of the conflict choice
  input  bitmap_t [PARTITIONS-1:0]      i_part_bitmap,
  input  logic [MISS_ENTRIES-1:0]           i_lock_valid,
  input  fptr_t [MISS_ENTRIES-1:0]          i_lock_fptr,

  // Older tag writes finished and the install engine idle
  input  logic                          i_drained,
  output logic                          o_hold,

  // Index of the other skew
  output logic                          o_idx_valid,
  input  logic                          i_idx_ready,
  output logic                          o_idx_skew,
  output addr_t                         o_idx_addr,
  output dom_t                          o_idx_dom,
  input  logic                          i_set_valid,
  input  set_t                          i_set_other,

  // Move through the install engine
  output logic                          o_move_valid,
  input  logic                          i_move_ready,
  output fptr_t                         o_move_fptr,
  output rptr_t                         o_move_from,
  output rptr_t                         o_move_to,
  output addr_t                         o_move_addr,
  output dom_t                          o_move_dom,
  input  logic                          i_move_done,

  // Event pulses
  output logic                          o_attempt,
  output logic                          o_success
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------

  localparam int unsigned CANDS   = SKEWS * WAYS;
  localparam int unsigned RANK_W  = $clog2(CANDS + 1);
  localparam int unsigned GROUPS  = (CANDS + 3) / 4;
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned PROD_W  = SCALE_W + RANK_W;
  localparam int unsigned INDEX_W = $clog2(CANDS);

  typedef enum logic [3:0] {
    S_IDLE,
    S_DRAIN,
    S_READ,
    S_READ_WAIT,
    S_MASK,
    S_COUNT,
    S_PICK,
    S_SELECT,
    S_TAG,
    S_TAG_WAIT,
    S_INDEX,
    S_INDEX_WAIT,
    S_TARGET,
    S_TARGET_WAIT,
    S_MOVE,
    S_MOVE_WAIT
  } state_e;

  typedef enum logic [1:0] {
    R_NONE,
    R_CHOICE,
    R_RELOC
  } result_e;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  state_e                  state_r;
  state_e                  state_nxt;
  logic                    done_r;
  logic                    done_nxt;
  result_e                 result_r;
  result_e                 result_nxt;
  logic                    relocating_r;
  logic                    relocating_nxt;
  logic [1:0]              left_r;
  logic [1:0]              left_nxt;
  logic                    scale_held_r;
  logic                    scale_held_nxt;

  logic [CANDS-1:0]        cand_r;
  fptr_t [CANDS-1:0]       fptr_r;
  logic [CANDS-1:0]        mask_r;
  logic [CANDS-1:0]        mask_nxt;
  logic [RANK_W-1:0]       count_r;
  logic [RANK_W-1:0]       rank_r      [CANDS];
  logic [RANK_W-1:0]       pick_r;
  logic [SCALE_W-1:0]      scale_r;
  rptr_t                   loc_r;
  fptr_t                   pick_fptr_r;
  addr_t                   addr_r;
  dom_t                    dom_r;
  set_t                    other_r;
  rptr_t                   to_r;

  logic                    pick;
  logic                    take;
  logic [SCALE_W-1:0]      scale;
  bitmap_t                 own_bitmap;
  logic                    choice_lost;
  logic [CANDS-1:0]        choice_ok;
  logic [CANDS-1:0]        select;
  logic [INDEX_W-1:0]      select_index;
  fptr_t                   select_fptr;
  logic [RANK_W-1:0]       group_base  [GROUPS+1];
  logic [1:0]              group_below [CANDS];
  addr_t                   loc_addr;
  dom_t                    loc_dom;
  logic                    select_skew;
  way_t                    select_way;

  // ---------------------------------------------------------------------------
  // Candidate masks
  // ---------------------------------------------------------------------------

  assign own_bitmap = i_part_bitmap[i_part];

  // Conflict choice: the entry's region belongs to the partition and no
  // tracker holds it
  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      logic [MISS_ENTRIES-1:0] held;
      for (int t = 0; t < MISS_ENTRIES; t++) begin
        held[t] = i_lock_valid[t] && (i_lock_fptr[t] == fptr_r[c]);
      end
      choice_ok[c] = cand_r[c] && own_bitmap[fptr_r[c][FPTR_W-1-:REGION_W]] && !(|held);
    end
  end

  assign mask_nxt = relocating_r ? cand_r : choice_ok;

  // Pick of rank pick_r
  always_comb begin
    select_index = '0;
    select_fptr  = '0;
    for (int c = 0; c < CANDS; c++) begin
      select[c] = mask_r[c] && (rank_r[c] == pick_r);
      if (select[c]) begin
        select_index = select_index | INDEX_W'(c);
        select_fptr  = select_fptr | fptr_r[c];
      end
    end
    select_skew = (32'(select_index) >= WAYS);
    select_way  = select_skew ? way_t'(32'(select_index) - WAYS) : way_t'(select_index);
  end

  // Tag at the picked location
  always_comb begin
    loc_addr = '0;
    loc_dom  = '0;
    for (int s = 0; s < SKEWS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if ((loc_r.skew == 1'(s)) && (loc_r.way == way_t'(w))) begin
          loc_addr = i_tag[s][w].addr;
          loc_dom  = i_tag[s][w].dom;
        end
      end
    end
  end

  // Region of a held choice
  // The partition can lose the picked region after the mask was formed. The
  // decision is then held in that cycle and the mask is formed again, and the
  // new pick reuses the output already taken so that the choice still consumes
  // one. The flag only holds the decision, so the forwarded claim and the
  // command fields stay off the bitmap select.
  assign choice_lost = done_r && (result_r == R_CHOICE) &&
      !own_bitmap[pick_fptr_r[FPTR_W-1-:REGION_W]];

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  assign pick  = (state_r == S_PICK) && (count_r != '0) && (scale_held_r || i_draw_valid);
  assign take  = pick && !scale_held_r;
  assign scale = scale_held_r ? scale_r : i_draw_scale;

  always_comb begin
    state_nxt      = state_r;
    done_nxt       = done_r;
    result_nxt     = result_r;
    relocating_nxt = relocating_r;
    left_nxt       = left_r;
    scale_held_nxt = scale_held_r;

    case (state_r)
      S_IDLE: begin
        if (choice_lost) begin
          done_nxt  = 1'b0;
          state_nxt = S_MASK;
        end else if (i_start) begin
          relocating_nxt = (i_attempts != '0);
          left_nxt       = i_attempts;
          scale_held_nxt = 1'b0;
          state_nxt      = (i_attempts != '0) ? S_DRAIN : S_READ;
        end
      end
      S_DRAIN: begin
        if (i_drained) state_nxt = S_READ;
      end
      S_READ: begin
        if (i_read_taken) state_nxt = S_READ_WAIT;
      end
      S_READ_WAIT: begin
        state_nxt = S_MASK;
      end
      S_MASK: begin
        state_nxt = S_COUNT;
      end
      S_COUNT: begin
        state_nxt = S_PICK;
      end
      S_PICK: begin
        if (count_r == '0) begin
          // No relocation candidate skips the attempts left, and no choice
          // candidate leaves the request uncached.
          if (relocating_r) begin
            relocating_nxt = 1'b0;
            state_nxt      = S_MASK;
          end else begin
            done_nxt   = 1'b1;
            result_nxt = R_NONE;
            state_nxt  = S_IDLE;
          end
        end else if (pick) begin
          if (!relocating_r) scale_held_nxt = 1'b1;
          state_nxt = S_SELECT;
        end
      end
      S_SELECT: begin
        if (relocating_r) begin
          state_nxt = S_TAG;
        end else begin
          done_nxt   = 1'b1;
          result_nxt = R_CHOICE;
          state_nxt  = S_IDLE;
        end
      end
      S_TAG: begin
        if (i_read_taken) state_nxt = S_TAG_WAIT;
      end
      S_TAG_WAIT: begin
        state_nxt = S_INDEX;
      end
      S_INDEX: begin
        if (i_idx_ready) state_nxt = S_INDEX_WAIT;
      end
      S_INDEX_WAIT: begin
        if (i_set_valid) state_nxt = S_TARGET;
      end
      S_TARGET: begin
        if (i_read_taken) state_nxt = S_TARGET_WAIT;
      end
      S_TARGET_WAIT: begin
        if (i_has_invalid[!loc_r.skew]) begin
          state_nxt = S_MOVE;
        end else if (left_r == 2'd1) begin
          relocating_nxt = 1'b0;
          state_nxt      = S_MASK;
        end else begin
          left_nxt  = left_r - 1'b1;
          state_nxt = S_PICK;
        end
      end
      S_MOVE: begin
        if (i_move_ready) state_nxt = S_MOVE_WAIT;
      end
      S_MOVE_WAIT: begin
        if (i_move_done) begin
          done_nxt   = 1'b1;
          result_nxt = R_RELOC;
          state_nxt  = S_IDLE;
        end
      end
      default: begin
        state_nxt = S_IDLE;
      end
    endcase

    if (i_clear) begin
      state_nxt      = S_IDLE;
      done_nxt       = 1'b0;
      relocating_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      done_r       <= 1'b0;
      result_r     <= R_NONE;
      relocating_r <= 1'b0;
      left_r       <= '0;
      scale_held_r <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      done_r       <= done_nxt;
      result_r     <= result_nxt;
      relocating_r <= relocating_nxt;
      left_r       <= left_nxt;
      scale_held_r <= scale_held_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Data path
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    // Candidates of the two conflict sets
    if (state_r == S_READ_WAIT) begin
      for (int s = 0; s < SKEWS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          cand_r[s*WAYS+w] <= i_cand[s][w];
          fptr_r[s*WAYS+w] <= i_fptr[s][w];
        end
      end
    end

    if (state_r == S_MASK) mask_r <= mask_nxt;

    // Rank of every candidate
    if (state_r == S_COUNT) begin
      for (int c = 0; c < CANDS; c++) rank_r[c] <= group_base[c/4] + RANK_W'(group_below[c]);
    end

    if (pick) begin
      // Only the integer part of the scaled output is kept.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [PROD_W-1:0] product;
      /* verilator lint_on UNUSEDSIGNAL */
      product = PROD_W'(scale) * PROD_W'(count_r);
      pick_r <= product[SCALE_W+:RANK_W];
    end

    if (take) scale_r <= i_draw_scale;

    if (state_r == S_SELECT) begin
      loc_r       <= {select_skew, i_set[select_skew], select_way};
      pick_fptr_r <= select_fptr;
    end

    if (state_r == S_TAG_WAIT) begin
      addr_r <= loc_addr;
      dom_r  <= loc_dom;
    end

    if ((state_r == S_INDEX_WAIT) && i_set_valid) other_r <= i_set_other;

    if (state_r == S_TARGET_WAIT) to_r <= i_first_loc[!loc_r.skew];
  end

  // Counts in groups of four
  // A running sum over all candidates ripples through every one of them and
  // misses the clock, so the masks are counted per group of four first.
  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      group_below[c] = '0;
      for (int b = (c / 4) * 4; b < c; b++) group_below[c] = group_below[c] + 2'(mask_r[b]);
    end
    group_base[0] = '0;
    for (int g = 0; g < GROUPS; g++) begin
      logic [RANK_W-1:0] group_count;
      group_count = '0;
      for (int b = g * 4; (b < g * 4 + 4) && (b < CANDS); b++) begin
        group_count = group_count + RANK_W'(mask_r[b]);
      end
      group_base[g+1] = group_base[g] + group_count;
    end
  end

  // Population count of the masked candidates
  always_ff @(posedge i_clk) begin
    if (state_r == S_COUNT) count_r <= group_base[GROUPS];
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign o_busy        = (state_r != S_IDLE);
  assign o_done        = done_r;
  assign o_reloc       = done_r && (result_r == R_RELOC);
  assign o_choice      = done_r && (result_r == R_CHOICE);
  assign o_choice_lost = choice_lost;
  assign o_loc    = loc_r;
  assign o_fptr   = pick_fptr_r;

  // Reads of the conflict sets, then of the target set in the other skew
  assign o_read = (state_r == S_READ) || (state_r == S_TAG) || (state_r == S_TARGET);

  always_comb begin
    o_read_set = i_set;
    if (state_r == S_TARGET) o_read_set[!loc_r.skew] = other_r;
  end

  assign o_draw_take = take;
  assign o_hold      = relocating_r && (state_r != S_IDLE);

  assign o_idx_valid = (state_r == S_INDEX);
  assign o_idx_skew  = !loc_r.skew;
  assign o_idx_addr  = addr_r;
  assign o_idx_dom   = dom_r;

  assign o_move_valid = (state_r == S_MOVE);
  assign o_move_fptr  = pick_fptr_r;
  assign o_move_from  = loc_r;
  assign o_move_to    = to_r;
  assign o_move_addr  = addr_r;
  assign o_move_dom   = dom_r;

  assign o_attempt = take && relocating_r;
  assign o_success = (state_r == S_MOVE_WAIT) && i_move_done;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_pick_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_SELECT) |-> (pick_r < count_r) && $onehot(select))
  else $error("dbl_tag_conf: pick outside the candidates");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !done_r)
  else $error("dbl_tag_conf: start with a result pending");

  a_move_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_move_valid |-> (o_move_from.skew != o_move_to.skew))
  else $error("dbl_tag_conf: move within one skew");

  a_move_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_move_valid && !i_move_ready |=> o_move_valid && $stable(
      {o_move_fptr, o_move_from, o_move_to, o_move_addr, o_move_dom}
  ))
  else $error("dbl_tag_conf: move changed while stalled");

  a_idx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idx_valid && !i_idx_ready |=> o_idx_valid && $stable(
      {o_idx_skew, o_idx_addr, o_idx_dom}
  ))
  else $error("dbl_tag_conf: index request changed while stalled");

  a_clear_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> done_r)
  else $error("dbl_tag_conf: decision fired before its conflict was resolved");

  a_choice_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear && o_choice |-> own_bitmap[o_fptr[FPTR_W-1-:REGION_W]])
  else $error("dbl_tag_conf: conflict choice used outside the partition's regions");

  a_choice_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scale_held_r |-> !o_draw_take)
  else $error("dbl_tag_conf: second output taken for one conflict choice");
`endif

endmodule
