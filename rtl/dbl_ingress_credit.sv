// =============================================================================
// dbl_ingress_credit.sv
// Miss-entry counts and partition quota
// =============================================================================

module dbl_ingress_credit
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic [PARTITIONS-1:0][TRK_W:0] i_part_min,
    input logic [PARTITIONS-1:0][TRK_W:0] i_part_max,

    // Entry taken
    input logic                  i_charge_valid,
    input logic [PARTITIONS-1:0] i_charge_onehot,

    // Entry returns
    input logic  i_credit_valid,
    input part_t i_credit_part,
    input logic  i_ent_free_valid,
    input part_t i_ent_free_part,

    // Partitions that may take an entry, partitions below their entry limit
    output logic [PARTITIONS-1:0] o_quota_ok,
    output logic [PARTITIONS-1:0] o_below_max,

    // The charge of this cycle takes an entry reserved by a minimum
    output logic o_charge_reserved,

    // Internal operation may take a shared entry, partitions below minimum
    output logic                  o_int_ok,
    output logic [PARTITIONS-1:0] o_below_min,

    // Every entry returned
    output logic o_all_free
);

  // ---------------------------------------------------------------------------
  // Widths and types
  // ---------------------------------------------------------------------------

  localparam int unsigned HELD_W = $clog2(MISS_ENTRIES + 1);
  localparam int unsigned RESERVE_W = HELD_W + PART_W + 1;

  // Entries a partition may hold beyond its tracker maximum
  localparam int unsigned SPARE_ENTRIES = MISS_ENTRIES - TRACKERS;

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [RESERVE_W-1:0] reserve_t;
  typedef logic [PARTITIONS-1:0] part_vec_t;
  typedef logic [TRK_W:0] quota_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic part_t encode_part(part_vec_t onehot);
    encode_part = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      if (onehot[p]) encode_part |= part_t'(p);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  held_t     [PARTITIONS-1:0] held_r;
  held_t                      free_r;
  part_vec_t                  quota_none_r;
  part_vec_t                  quota_self_r;
  part_vec_t                  quota_below_r;
  part_vec_t                  quota_above_r;
  part_vec_t                  use_none_r;
  part_vec_t                  use_self_r;
  part_vec_t                  use_below_r;
  part_vec_t                  use_above_r;
  logic                       int_none_r;
  logic                       int_above_r;
  logic                       charged_above_r;
  part_vec_t                  below_min_r;
  part_vec_t                  below_max_r;
  logic                       all_free_r;
  reserve_t                   reserve_r;
  logic                       reserve_down_r;
  quota_t    [PARTITIONS-1:0] min_r;
  quota_t    [PARTITIONS-1:0] max_r;
  quota_t    [PARTITIONS-1:0] min_prev_r;

  // ---------------------------------------------------------------------------
  // Unmet minimums
  // ---------------------------------------------------------------------------

  // The minimums and maximums are copied into registers at the unit border,
  // because unit layout times them as inputs. A write therefore reaches the
  // quota a cycle later. The sum of unmet minimums is registered a cycle early.
  // It adds the returns of its cycle exactly but not the charge, which
  // reserve_down_r takes off only when the charged partition was below its
  // minimum, so the reserve in use is never below the true one and the lag can
  // only delay a grant. Shared entries wait while a changed minimum is newer
  // than the sum.
  reserve_t  reserve_sum;
  reserve_t  reserve_up;
  logic      min_changed;
  part_vec_t below_min;
  part_vec_t below_max;
  reserve_t  free_wide;

  always_comb begin
    reserve_sum = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      below_min[p] = held_r[p] < held_t'(min_r[p]);
      below_max[p] = held_r[p] < held_t'(max_r[p]) + held_t'(SPARE_ENTRIES);
      if (held_r[p] < held_t'(min_r[p])) begin
        reserve_sum += reserve_t'(min_r[p]) - reserve_t'(held_r[p]);
      end
    end
  end

  always_comb begin
    held_t credit_held;
    held_t free_held;

    credit_held = held_r[i_credit_part];
    free_held   = held_r[i_ent_free_part];
    reserve_up  = '0;
    if (i_credit_valid && (credit_held <= held_t'(min_r[i_credit_part]))) begin
      reserve_up += reserve_t'(1);
    end
    if (i_ent_free_valid) begin
      if (i_credit_valid && (i_credit_part == i_ent_free_part)) begin
        if ((free_held - held_t'(1)) <= held_t'(min_r[i_ent_free_part])) begin
          reserve_up += reserve_t'(1);
        end
      end else if (free_held <= held_t'(min_r[i_ent_free_part])) begin
        reserve_up += reserve_t'(1);
      end
    end
  end

  assign min_changed = min_r != min_prev_r;
  assign free_wide   = reserve_t'(free_r) + reserve_t'(reserve_down_r);

  // ---------------------------------------------------------------------------
  // Quota
  // ---------------------------------------------------------------------------

  // The quota flags are registered one cycle ahead in four versions, one for
  // each kind of charge the current cycle may make. The charge also registers
  // which version each partition uses, copied per partition to avoid fanout.
  // Entry returns of the current cycle are seen one cycle later, which only
  // delays a grant.
  part_vec_t quota_none_nxt;
  part_vec_t quota_self_nxt;
  part_vec_t quota_below_nxt;
  part_vec_t quota_above_nxt;
  part_t     charge_part;
  logic      charge_below;

  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      logic under_max;
      logic under_max_next;
      logic below_min_next;
      logic shared_ok;
      logic shared_ok_self;
      logic shared_ok_above;

      under_max = below_max[p];
      under_max_next = (held_r[p] + held_t'(1)) < held_t'(max_r[p]) + held_t'(SPARE_ENTRIES);
      below_min_next = (held_r[p] + held_t'(1)) < held_t'(min_r[p]);
      shared_ok = !min_changed && (free_wide > reserve_r);
      shared_ok_self = !min_changed &&
                       (free_wide + reserve_t'(below_min[p]) > reserve_r + reserve_t'(1));
      shared_ok_above = !min_changed && (free_wide > reserve_r + reserve_t'(1));

      quota_none_nxt[p] = under_max && (free_r >= held_t'(1)) && (below_min[p] || shared_ok);
      quota_self_nxt[p]  = under_max_next && (free_r >= held_t'(2)) &&
                           (below_min_next || shared_ok_self);
      quota_below_nxt[p] = under_max && (free_r >= held_t'(2)) && (below_min[p] || shared_ok);
      quota_above_nxt[p] = under_max && (free_r >= held_t'(2)) &&
                           (below_min[p] || shared_ok_above);
    end
  end

  // An internal operation ignores every maximum and takes only an entry
  // that no minimum reserves. A charge to a partition below its minimum
  // lowers free and reserved entries alike, so only a charge above the
  // minimum needs its own version.
  logic int_none_nxt;
  logic int_above_nxt;

  assign int_none_nxt  = !min_changed && (free_wide > reserve_r);
  assign int_above_nxt = !min_changed && (free_wide > reserve_r + reserve_t'(1));

  assign charge_part  = encode_part(i_charge_onehot);
  assign charge_below = |(i_charge_onehot & below_min);

  assign o_quota_ok = (use_none_r & quota_none_r) | (use_self_r & quota_self_r) |
                      (use_below_r & quota_below_r) | (use_above_r & quota_above_r);

  // ---------------------------------------------------------------------------
  // Entry counts
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r          <= '0;
      free_r          <= held_t'(MISS_ENTRIES);
      quota_none_r    <= '0;
      quota_self_r    <= '0;
      quota_below_r   <= '0;
      quota_above_r <= '0;
      use_none_r      <= '1;
      use_self_r      <= '0;
      use_below_r     <= '0;
      use_above_r     <= '0;
      int_none_r      <= 1'b0;
      int_above_r     <= 1'b0;
      charged_above_r <= 1'b0;
      below_min_r     <= '0;
      below_max_r     <= '0;
      all_free_r      <= 1'b0;
      reserve_r       <= '0;
      reserve_down_r  <= 1'b0;
      min_r           <= '0;
      max_r           <= {PARTITIONS{quota_t'(TRACKERS)}};
      min_prev_r      <= '0;
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        held_r[p] <= held_r[p]
                   + held_t'(i_charge_valid && (charge_part == part_t'(p)))
                   - held_t'(i_credit_valid && (i_credit_part == part_t'(p)))
                   - held_t'(i_ent_free_valid && (i_ent_free_part == part_t'(p)));
      end
      free_r          <= free_r - held_t'(i_charge_valid) + held_t'(i_credit_valid)
                       + held_t'(i_ent_free_valid);
      quota_none_r    <= quota_none_nxt;
      quota_self_r    <= quota_self_nxt;
      quota_below_r   <= quota_below_nxt;
      quota_above_r   <= quota_above_nxt;
      use_none_r      <= i_charge_valid ? '0 : '1;
      use_self_r      <= i_charge_valid ? i_charge_onehot : '0;
      use_below_r     <= (i_charge_valid && charge_below) ? ~i_charge_onehot : '0;
      use_above_r     <= (i_charge_valid && !charge_below) ? ~i_charge_onehot : '0;
      int_none_r      <= int_none_nxt;
      int_above_r     <= int_above_nxt;
      charged_above_r <= i_charge_valid && !charge_below;
      below_min_r     <= below_min;
      below_max_r     <= below_max;
      all_free_r      <= free_r == held_t'(MISS_ENTRIES);
      reserve_r       <= reserve_sum + reserve_up;
      reserve_down_r  <= i_charge_valid && charge_below;
      min_r           <= i_part_min;
      max_r           <= i_part_max;
      min_prev_r      <= min_r;
    end
  end

  assign o_charge_reserved = i_charge_valid && charge_below;

  assign o_int_ok    = charged_above_r ? int_above_r : int_none_r;
  assign o_below_min = below_min_r;
  assign o_below_max = below_max_r;
  assign o_all_free  = all_free_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  held_t    held_sum;
  reserve_t reserve_true;

  always_comb begin
    held_sum     = free_r;
    reserve_true = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      held_sum += held_r[p];
      if (held_r[p] < held_t'(min_r[p])) begin
        reserve_true += reserve_t'(min_r[p]) - reserve_t'(held_r[p]);
      end
    end
  end

  a_entry_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_r <= held_t'(MISS_ENTRIES)) && (held_sum == held_t'(MISS_ENTRIES)));

  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_credit_valid |-> held_r[i_credit_part] != '0);

  a_ent_free_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ent_free_valid |-> held_r[i_ent_free_part] != '0);

  a_entry_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_charge_valid |-> (free_r != '0) && $onehot(
      i_charge_onehot
  ));

  // The reserve in use is never below the unmet minimums of the held counts
  a_reserve_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !min_changed |-> reserve_r >= reserve_true + reserve_t'(reserve_down_r));
`endif

endmodule
