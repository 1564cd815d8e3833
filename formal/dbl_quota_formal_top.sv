// =============================================================================
// dbl_quota_formal_top.sv
// Tracker quota proof harness of the read issue unit
// =============================================================================

module dbl_quota_formal_top
  import dbl_pkg::*;
(
  input  logic                              i_clk,

  // Quota registers, constants of the trace
  input  logic [PARTITIONS-1:0][TRK_W:0]    i_part_min,
  input  logic [PARTITIONS-1:0][TRK_W:0]    i_part_max,

  // Entries
  input  logic  [MISS_ENTRIES-1:0]          i_ar_req,
  input  part_t [MISS_ENTRIES-1:0]          i_part,
  input  logic  [MISS_ENTRIES-1:0]          i_beat,
  input  logic  [MISS_ENTRIES-1:0]          i_read_err,

  // Memory
  input  logic                              i_ar_ready,
  input  logic                              i_free_valid,
  input  trk_t                              i_free_trk,
  input  logic                              i_r_valid,
  input  trk_t                              i_r_trk,
  input  logic                              i_r_err,
  input  logic                              i_rbeat_ready
);

  // ---------------------------------------------------------------------------
  // Reset and constants
  // ---------------------------------------------------------------------------

  logic                           started_r = 1'b0;
  logic [PARTITIONS-1:0][TRK_W:0] min_r;
  logic [PARTITIONS-1:0][TRK_W:0] max_r;
  logic [PARTITIONS-1:0][TRK_W:0] part_min;
  logic [PARTITIONS-1:0][TRK_W:0] part_max;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      min_r <= i_part_min;
      max_r <= i_part_max;
    end
  end

  assign part_min = started_r ? min_r : i_part_min;
  assign part_max = started_r ? max_r : i_part_max;

  // Register file rules: every maximum from 1 to TRACKERS and at least its
  // minimum, and the minimums sum to at most TRACKERS - 1
  logic config_ok;

  always_comb begin
    int unsigned sum;
    sum       = 0;
    config_ok = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) begin
      sum += 32'(part_min[p]);
      config_ok &= (part_max[p] != '0) && (32'(part_max[p]) <= TRACKERS) &&
          (part_min[p] <= part_max[p]);
    end
    config_ok &= sum <= TRACKERS - 1;
  end

  a_config :
  assume property (@(posedge i_clk) config_ok);

  // ---------------------------------------------------------------------------
  // Read issue unit
  // ---------------------------------------------------------------------------

  logic                    ar_load;
  logic [MISS_ENTRIES-1:0] ar_pick_vec;
  logic                    ar_valid;
  trk_t                    ar_trk;
  addr_t                   ar_addr;
  ent_t                    rid_ent;
  logic                    r_take;
  logic                    r_err;
  logic                    rbeat_valid;
  rbeat_t                  rbeat;
  logic                    rd_err;
  logic [TRACKERS-1:0]     trk_busy;
  ent_t                r_ent;

  // Beats come only for bound trackers, with the entry they are bound to
  assign r_ent = u_read.bound_ent_r[i_r_trk];

  a_beat_bound :
  assume property (@(posedge i_clk) !i_r_valid || trk_busy[i_r_trk]);

  // Trackers are freed only while bound
  a_free_bound :
  assume property (@(posedge i_clk) !i_free_valid || trk_busy[i_free_trk]);

  // An entry keeps its read request until it is picked
  a_wait_kept :
  assume property (@(posedge i_clk) !started_r || ((u_read.waiting_r & ~i_ar_req) == '0));

  dbl_mshr_read u_read (
    .i_clk         (i_clk),
    .i_rst_n       (started_r),
    .i_part_min    (part_min),
    .i_part_max    (part_max),
    .i_ar_req      (i_ar_req),
    .i_rdata       ('0),
    .i_addr        ('0),
    .i_part        (i_part),
    .o_ar_load     (ar_load),
    .o_ar_pick_vec (ar_pick_vec),
    .o_ar_valid    (ar_valid),
    .i_ar_ready    (i_ar_ready),
    .o_ar_trk      (ar_trk),
    .o_ar_addr     (ar_addr),
    .i_rid         (i_r_trk),
    .o_rid_ent     (rid_ent),
    .i_free_valid  (i_free_valid),
    .i_free_trk    (i_free_trk),
    .i_beat        (i_beat),
    .i_read_err    (i_read_err),
    .i_fill        ('0),
    .i_forward     ('0),
    .i_fptr        ('0),
    .i_slot        ('0),
    .i_id          ('0),
    .o_r_take      (r_take),
    .o_r_err       (r_err),
    .i_r_valid     (i_r_valid),
    .i_r_trk       (i_r_trk),
    .i_r_ent       (r_ent),
    .i_r_err       (i_r_err),
    .i_r_data      ('0),
    .o_rbeat_valid (rbeat_valid),
    .i_rbeat_ready (i_rbeat_ready),
    .o_rbeat       (rbeat),
    .o_rd_err      (rd_err),
    .o_trk_busy    (trk_busy)
  );

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------

  // A partition below its minimum asks while another holds more than its own
  logic contended;

  assign contended = u_read.u_quota_check.waiting[0] && u_read.u_quota_check.below[0] &&
      (u_read.u_quota_check.above[1]);

  c_contended :
  cover property (@(posedge i_clk) started_r && contended);

  c_contended_bind :
  cover property (@(posedge i_clk) started_r && contended && ar_load && (i_part[first_ent(ar_pick_vec)] == part_t'(0)));

endmodule
