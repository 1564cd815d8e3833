// =============================================================================
// dbl_draw_formal_top.sv
// Victim draw proof harness
// =============================================================================

module dbl_draw_formal_top
  import dbl_pkg::*;
(
  input  logic                     i_clk,
  input  part_t                    i_draw_part,
  input  logic                     i_draw_take,
  input  bitmap_t [PARTITIONS-1:0] i_part_bitmap,
  input  key_t                     i_gen_key,
  input  logic                     i_gen_reseed,
  input  logic [TRACKERS-1:0]      i_lock_valid,
  input  fptr_t [TRACKERS-1:0]     i_lock_fptr
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Draw unit
  // ---------------------------------------------------------------------------

  logic  draw_valid;
  fptr_t draw_fptr;
  logic  draw_tie;
  logic  draw_empty;
  logic  draw_locked;
  logic  next_valid;
  fptr_t next_fptr;
  logic  next_tie;
  logic  next_locked;

  dbl_repl_draw u_draw (
    .i_clk         (i_clk),
    .i_rst_n       (started_r),
    .i_draw_part   (i_draw_part),
    .i_draw_take   (i_draw_take && draw_valid),
    .o_draw_valid  (draw_valid),
    .o_draw_fptr   (draw_fptr),
    .o_draw_tie    (draw_tie),
    .o_draw_empty  (draw_empty),
    .o_draw_locked (draw_locked),
    .o_draw_next_valid (next_valid),
    .o_draw_next_fptr  (next_fptr),
    .o_draw_next_tie   (next_tie),
    .o_draw_next_locked(next_locked),
    .i_part_bitmap (i_part_bitmap),
    .i_gen_key     (i_gen_key),
    .i_gen_reseed  (i_gen_reseed),
    .i_lock_valid  (i_lock_valid),
    .i_lock_fptr   (i_lock_fptr)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  bitmap_t draw_bitmap;
  logic    draw_inside;
  logic    next_inside;

  assign draw_bitmap = i_part_bitmap[i_draw_part];
  assign draw_inside = draw_bitmap[draw_fptr[FPTR_W-1-:REGION_W]];
  assign next_inside = draw_bitmap[next_fptr[FPTR_W-1-:REGION_W]];

  a_draw_region :
  assert property (@(posedge i_clk) !(started_r && draw_valid && !draw_empty) || draw_inside);

  a_draw_next_region :
  assert property (@(posedge i_clk) !(started_r && next_valid && !draw_empty) || next_inside);

  // Reach of the draw checks
  c_draw_take :
  cover property (@(posedge i_clk) started_r && draw_valid && !draw_empty && i_draw_take);

  c_draw_next :
  cover property (@(posedge i_clk) started_r && next_valid && !draw_empty && i_draw_take);

endmodule
