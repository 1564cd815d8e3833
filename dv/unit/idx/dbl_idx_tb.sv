// =============================================================================
// dbl_idx_tb.sv
// Index stages, relocation pass and key refresh test
// =============================================================================

module dbl_idx_tb;
  import dbl_pkg::*;

  localparam string NAME = "dbl_idx_tb";
  localparam int unsigned MIN_INDEX = 16;
  localparam int unsigned TIMEOUT = 400000;
  localparam int unsigned LATENCY = 2;
  localparam int unsigned RELOC_LATENCY = 2;
  localparam int unsigned WAIT_LIMIT = 2000;
  localparam int unsigned REQ_W = $bits(req_t);

  // Sequencer states, in the order of the RTL enumeration
  localparam int unsigned ST_IDLE = 0;
  localparam int unsigned ST_CLEAR = 1;
  localparam int unsigned ST_KEY = 2;
  localparam int unsigned ST_STOP = 3;
  localparam int unsigned ST_DRAIN = 4;
  localparam int unsigned ST_WALK_START = 5;
  localparam int unsigned ST_WALK_RISE = 6;
  localparam int unsigned ST_WALK = 7;
  localparam int unsigned ST_WBB = 8;
  localparam int unsigned ST_SWAP = 9;
  localparam int unsigned ST_DONE = 10;
  localparam int unsigned STATES = 11;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  logic                idx_in_valid;
  logic                idx_in_ready;
  req_t                idx_in_req;
  logic                idx_out_valid;
  logic                idx_out_ready;
  req_t                idx_out_req;
  set_t    [SKEWS-1:0] idx_out_set;
  spread_t [SKEWS-1:0] idx_out_spread;
  logic                reloc_valid;
  logic                reloc_ready;
  logic                reloc_skew;
  addr_t               reloc_addr;
  dom_t                reloc_dom;
  logic                reloc_set_valid;
  set_t                reloc_set;
  logic                key_wr;
  logic    [      2:0] key_word;
  logic    [     31:0] key_data;
  logic                key_commit;
  logic                keys_valid;
  logic                shadow_committed;
  key_t                gen_key;
  logic                gen_reseed;
  logic                clear_done;
  logic                refresh_cmd;
  logic    [CNT_W-1:0] conflict_threshold;
  logic    [CNT_W-1:0] conflict_count;
  logic                ingress_idle;
  logic                walk_busy;
  logic                wbb_empty;
  logic                refresh_busy;
  logic                key_request;
  logic                adm_stop;
  logic                walk_all;
  logic                conflict_clear;
  events_t             events;

  dbl_idx u_idx (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_valid             (idx_in_valid),
      .o_ready             (idx_in_ready),
      .i_req               (idx_in_req),
      .o_valid             (idx_out_valid),
      .i_ready             (idx_out_ready),
      .o_req               (idx_out_req),
      .o_set               (idx_out_set),
      .o_spread            (idx_out_spread),
      .i_reloc_idx_valid   (reloc_valid),
      .o_reloc_idx_ready   (reloc_ready),
      .i_reloc_idx_skew    (reloc_skew),
      .i_reloc_idx_addr    (reloc_addr),
      .i_reloc_idx_dom     (reloc_dom),
      .o_reloc_set_valid   (reloc_set_valid),
      .o_reloc_set         (reloc_set),
      .i_key_wr            (key_wr),
      .i_key_word          (key_word),
      .i_key_data          (key_data),
      .i_key_commit        (key_commit),
      .o_keys_valid        (keys_valid),
      .o_shadow_committed  (shadow_committed),
      .o_gen_key           (gen_key),
      .o_gen_reseed        (gen_reseed),
      .i_clear_done        (clear_done),
      .i_refresh_cmd       (refresh_cmd),
      .i_conflict_threshold(conflict_threshold),
      .i_conflict_count    (conflict_count),
      .i_ingress_idle      (ingress_idle),
      .i_walk_busy         (walk_busy),
      .i_wbb_empty         (wbb_empty),
      .o_refresh_busy      (refresh_busy),
      .o_key_request       (key_request),
      .o_adm_stop          (adm_stop),
      .o_walk_all          (walk_all),
      .o_conflict_clear    (conflict_clear),
      .o_events            (events)
  );

  function automatic int unsigned state();
    return int'(u_idx.u_refresh.state_r);
  endfunction

  // ---------------------------------------------------------------------------
  // Shared vectors, keys and lookup stream
  // ---------------------------------------------------------------------------

  `include "dbl_idx_driver.svh"

  // ---------------------------------------------------------------------------
  // Keys
  // ---------------------------------------------------------------------------

  // Active set from the vectors, then a random set committed in the shadow
  key_t next_keys[3];

  task automatic bring_up(input bit second_set);
    write_key_set(index_keys);
    commit_keys();
    if (keys_valid !== 1'b1 || gen_key !== index_keys[2] || shadow_committed !== 1'b0) begin
      fail("first commit did not activate the vector keys");
    end
    if (second_set) begin
      commit_random_set();
    end
  endtask

  task automatic commit_random_set();
    foreach (next_keys[k]) begin
      next_keys[k] = {$urandom, $urandom};
    end
    write_key_set(next_keys);
    commit_keys();
    if (shadow_committed !== 1'b1) begin
      fail("second commit did not mark the shadow set");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lookup output
  // ---------------------------------------------------------------------------

  // Output held stable while stalled
  req_t             held_req;
  set_t [SKEWS-1:0] held_set;
  bit               held;

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      if (held && (!idx_out_valid || idx_out_req !== held_req || idx_out_set !== held_set)) begin
        fail("lookup output changed while stalled");
      end
      held     <= idx_out_valid && !idx_out_ready;
      held_req <= idx_out_req;
      held_set <= idx_out_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Relocation pass
  // ---------------------------------------------------------------------------

  int reloc_vector[$];
  logic reloc_skews[$];
  int reloc_cycle[$];
  int reloc_checks;
  int reloc_blocked;
  bit reloc_enable;
  int reloc_rate;

  always @(negedge clk) begin
    int unsigned vector;
    if (rst_n && reloc_enable && ($urandom_range(99) < reloc_rate)) begin
      vector = $urandom_range(index_doms.size() - 1);
      reloc_valid <= 1'b1;
      reloc_skew  <= 1'($urandom);
      reloc_addr  <= index_addrs[vector];
      reloc_dom   <= index_doms[vector];
      reloc_vector.push_back(vector);
    end else begin
      reloc_valid <= 1'b0;
      reloc_skew  <= 1'($urandom);
      reloc_addr  <= addr_t'({$urandom, $urandom});
      reloc_dom   <= dom_t'($urandom);
    end
  end

  // Queue entries are pushed at the falling edge and completed here
  always @(posedge clk) begin
    if (rst_n && reloc_valid) begin
      if (reloc_ready !== 1'b1) begin
        fail("relocation request not taken");
      end
      if (idx_in_ready !== 1'b0) begin
        fail("lookup input ready beside a relocation");
      end
      if (idx_in_valid) begin
        reloc_blocked++;
      end
      reloc_skews.push_back(reloc_skew);
      reloc_cycle.push_back(cycle);
    end
    if (rst_n && reloc_set_valid) begin
      if (reloc_cycle.size() == 0) begin
        fail("relocation set without request");
      end else begin
        int   vector;
        int   start;
        logic skew;
        vector = reloc_vector.pop_front();
        skew   = reloc_skews.pop_front();
        start  = reloc_cycle.pop_front();
        if (cycle - start != RELOC_LATENCY) begin
          fail($sformatf("relocation latency %0d cycles", cycle - start));
        end
        if (reloc_set !== expected_set(vector, skew)) begin
          fail($sformatf(
               "relocation set %h for vector %0d skew %0d, expected %h",
               reloc_set,
               vector,
               skew,
               expected_set(
                   vector, skew
               )
               ));
        end
        reloc_checks++;
      end
    end
  end

  task automatic drain_reloc();
    reloc_enable = 1'b0;
    repeat (RELOC_LATENCY + 2) @(posedge clk);
    if (reloc_cycle.size() != 0) begin
      fail("relocation results missing");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Refresh environment
  // ---------------------------------------------------------------------------

  // Admission: a grant is still possible in the first cycle of adm_stop, and
  // ingress_idle shows it from the next cycle.
  int outstanding;
  bit traffic;
  bit stop_seen_r;
  int grants_after_stop;

  // Walker: busy rises one or two cycles after walk_all, a region walk can
  // already be running, and write-backs are queued while busy.
  int walk_delay;
  int walk_left;
  int region_walk_left;
  bit wbb_hold;
  bit walk_all_running;
  bit walk_all_done;
  int wbb_count;
  int walk_all_count;

  // Conflict counter, cleared the cycle after conflict_clear
  int conflict_add;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding       <= 0;
      stop_seen_r       <= 1'b0;
      grants_after_stop <= 0;
      walk_delay        <= 0;
      walk_left         <= 0;
      walk_all_running  <= 1'b0;
      walk_all_done     <= 1'b0;
      wbb_count         <= 0;
      conflict_count    <= '0;
    end else begin
      int next_outstanding;
      next_outstanding = outstanding;
      if (traffic && !stop_seen_r && ($urandom_range(99) < 60)) begin
        next_outstanding++;
        if (adm_stop) begin
          grants_after_stop <= grants_after_stop + 1;
        end
      end
      if (outstanding > 0 && ($urandom_range(99) < 25)) begin
        next_outstanding--;
      end
      outstanding <= next_outstanding;
      stop_seen_r <= adm_stop;

      if (adm_stop && !stop_seen_r) begin
        walk_all_done <= 1'b0;
      end

      if (walk_all) begin
        if (walk_busy) begin
          fail("walk_all while the walker is busy");
        end
        if (outstanding != 0 || !stop_seen_r) begin
          fail("walk_all before admission drained");
        end
        walk_delay       <= $urandom_range(2, 1);
        walk_left        <= $urandom_range(40, 1);
        walk_all_running <= 1'b1;
        walk_all_done    <= 1'b0;
        walk_all_count   <= walk_all_count + 1;
      end else if (walk_delay > 0) begin
        walk_delay <= walk_delay - 1;
      end else if (walk_left > 0) begin
        walk_left <= walk_left - 1;
        if (walk_left == 1) begin
          walk_all_running <= 1'b0;
          walk_all_done    <= 1'b1;
        end
      end

      if ((walk_left > 0 && walk_delay == 0) && ($urandom_range(99) < 30)) begin
        wbb_count <= wbb_count + 1;
      end else if (wbb_count > 0 && walk_left == 0 && ($urandom_range(99) < 20)) begin
        wbb_count <= wbb_count - 1;
      end

      if (conflict_clear) begin
        conflict_count <= '0;
      end else begin
        conflict_count <= conflict_count + CNT_W'(conflict_add);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      region_walk_left <= 0;
    end else if (region_walk_left > 0) begin
      region_walk_left <= region_walk_left - 1;
    end
  end

  assign ingress_idle = (outstanding == 0);
  assign walk_busy    = (walk_left > 0 && walk_delay == 0) || (region_walk_left > 0);
  assign wbb_empty    = (wbb_count == 0) && !wbb_hold;

  // ---------------------------------------------------------------------------
  // Refresh checks
  // ---------------------------------------------------------------------------

  int   refresh_events;
  int   resets_checked;
  int   swaps;
  int   requests_seen;
  bit   busy_r;
  bit   stop_r;
  bit   clear_r;
  bit   key_request_r;
  bit   committed_r;
  bit   request_r;
  bit   trip_r;
  bit   trip_seen_r;
  bit   done_r;
  bit   event_r;
  key_t swap_gen_key;

  always @(posedge clk) begin
    event_r <= rst_n && events.refresh;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_r        <= 1'b0;
      stop_r        <= 1'b0;
      clear_r       <= 1'b0;
      key_request_r <= 1'b0;
      committed_r   <= 1'b0;
      request_r     <= 1'b0;
      trip_r        <= 1'b0;
      trip_seen_r   <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      bit      trip;
      events_t other_events;
      trip = (conflict_threshold != 0) && (conflict_count >= conflict_threshold);

      // Start only on a command or the threshold reached
      if (refresh_busy && !busy_r && !request_r) begin
        fail("refresh started without a request");
      end
      if (adm_stop && !stop_r) begin
        if (!busy_r || !committed_r || !clear_done) begin
          fail("admission stopped before the clear and a committed set");
        end
      end
      if (adm_stop && !refresh_busy) begin
        fail("admission stopped outside a refresh");
      end
      if (key_request && (shadow_committed || !refresh_busy)) begin
        fail("key request with a committed set or no refresh");
      end
      if (refresh_busy && !clear_done && (adm_stop || key_request)) begin
        fail("refresh went on before the RAM clear ended");
      end

      // Swap only after the walk and the write-backs
      if (conflict_clear) begin
        swaps++;
        swap_gen_key = u_idx.shadow_r[2];
        if (!walk_all_done || walk_all_running || !wbb_empty || !stop_r) begin
          fail("key swap before the walk and the write-back buffer finished");
        end
        if (!shadow_committed) begin
          fail("key swap without a committed set");
        end
      end
      if (events.refresh) begin
        refresh_events++;
        if (!done_r) begin
          fail("refresh event not one cycle after the swap");
        end
      end
      if (done_r) begin
        if (!events.refresh || !gen_reseed || gen_key !== swap_gen_key || shadow_committed) begin
          fail("swap did not load the committed set and reseed");
        end
      end
      if (!refresh_busy && busy_r && stop_r && !event_r) begin
        fail("refresh ended without its event");
      end
      if (refresh_busy && !adm_stop && stop_r) begin
        fail("admission resumed inside a refresh");
      end
      other_events         = events;
      other_events.refresh = 1'b0;
      if (other_events != '0) begin
        fail("event other than refresh");
      end

      busy_r        <= refresh_busy;
      stop_r        <= adm_stop;
      clear_r       <= clear_done;
      key_request_r <= key_request;
      committed_r   <= shadow_committed;
      request_r     <= refresh_cmd || (trip_r && !trip_seen_r);
      trip_r        <= trip;
      trip_seen_r   <= trip_r;
      done_r        <= conflict_clear;
      if (refresh_cmd || (trip_r && !trip_seen_r)) begin
        requests_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Refresh tasks
  // ---------------------------------------------------------------------------

  task automatic pulse_command();
    @(negedge clk);
    refresh_cmd = 1'b1;
    @(negedge clk);
    refresh_cmd = 1'b0;
  endtask

  task automatic wait_state(input int unsigned target, input string what);
    int unsigned waited;
    waited = 0;
    while (state() != target && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (state() != target) begin
      fail($sformatf("sequencer never reached %s", what));
    end
  endtask

  task automatic wait_idle(input string what);
    int unsigned waited;
    waited = 0;
    while (refresh_busy && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (refresh_busy) begin
      fail($sformatf("refresh did not end: %s", what));
    end
    @(negedge clk);
  endtask

  task automatic expect_quiet(input int unsigned cycles, input string what);
    repeat (cycles) begin
      @(negedge clk);
      if (refresh_busy || adm_stop || walk_all || key_request) begin
        fail($sformatf("refresh activity after %s", what));
        break;
      end
    end
  endtask

  task automatic reset_unit(input bit clear_at_once);
    @(negedge clk);
    rst_n              = 1'b0;
    traffic            = 1'b0;
    conflict_add       = 0;
    refresh_cmd        = 1'b0;
    key_wr             = 1'b0;
    key_commit         = 1'b0;
    idx_in_valid       = 1'b0;
    reloc_enable       = 1'b0;
    conflict_threshold = '0;
    clear_done         = 1'b0;
    sent_req.delete();
    sent_vector.delete();
    sent_cycle.delete();
    reloc_vector.delete();
    reloc_skews.delete();
    reloc_cycle.delete();
    repeat (2) @(negedge clk);
    rst_n      = 1'b1;
    clear_done = clear_at_once;
  endtask

  // Command while traffic runs and a region walk is under way
  task automatic run_command();
    int events_before;
    events_before = refresh_events;
    traffic       = 1'b1;
    repeat (10) @(negedge clk);
    region_walk_left = 12;
    pulse_command();
    wait_state(ST_DRAIN, "the drain wait");
    traffic = 1'b0;
    wait_idle("command");
    if (refresh_events != events_before + 1) begin
      fail("command did not give exactly one refresh");
    end
    expect_quiet(40, "the command refresh");
  endtask

  // Threshold, with the count left above it until the swap clears it
  task automatic run_threshold();
    int events_before;
    events_before = refresh_events;
    commit_random_set();
    conflict_threshold = CNT_W'(7);
    @(negedge clk);
    conflict_add = 1;
    repeat (5) @(negedge clk);
    conflict_add = 0;
    expect_quiet(10, "a count below the threshold");
    conflict_add = 1;
    wait_state(ST_STOP, "the stop after the threshold");
    wait_idle("threshold");
    conflict_add = 0;
    if (refresh_events != events_before + 1) begin
      fail("threshold did not give exactly one refresh");
    end
    expect_quiet(40, "the threshold refresh");
    conflict_threshold = '0;
  endtask

  // No committed set: wait with key_request, then go on after a commit
  task automatic run_no_key();
    int events_before;
    events_before = refresh_events;
    if (shadow_committed) begin
      fail("shadow set still committed after a refresh");
    end
    pulse_command();
    repeat (30) @(negedge clk);
    if (state() != ST_KEY || !key_request || adm_stop || !refresh_busy) begin
      fail("no key wait without a committed set");
    end
    commit_random_set();
    if (key_request) begin
      fail("key request held after the commit");
    end
    wait_idle("late commit");
    if (refresh_events != events_before + 1) begin
      fail("late commit did not give exactly one refresh");
    end
  endtask

  // Shadow rewritten during the walk: the swap waits for a new commit
  task automatic run_late_rewrite();
    int events_before;
    events_before = refresh_events;
    commit_random_set();
    pulse_command();
    wait_state(ST_WALK, "the walk");
    write_key_word(1, $urandom);
    wait_state(ST_SWAP, "the swap wait");
    repeat (10) @(negedge clk);
    if (state() != ST_SWAP || !key_request || !adm_stop) begin
      fail("swap did not wait for a new commit");
    end
    commit_keys();
    wait_idle("rewrite during the walk");
    if (refresh_events != events_before + 1) begin
      fail("rewrite during the walk did not give exactly one refresh");
    end
  endtask

  // Request during the RAM clear, held until it ends
  task automatic run_during_clear();
    int events_before;
    events_before = refresh_events;
    reset_unit(1'b0);
    pulse_command();
    bring_up(1'b1);
    repeat (20) @(negedge clk);
    if (state() != ST_CLEAR || !refresh_busy || adm_stop || key_request) begin
      fail("request during the clear not held");
    end
    clear_done = 1'b1;
    wait_idle("request during the clear");
    if (refresh_events != events_before + 1) begin
      fail("request during the clear did not give exactly one refresh");
    end
  endtask

  // Requests while one is pending or running add nothing
  task automatic run_repeat_requests();
    int events_before;
    events_before = refresh_events;
    commit_random_set();
    conflict_threshold = CNT_W'(3);
    pulse_command();
    pulse_command();
    wait_state(ST_WALK, "the walk");
    wbb_hold = 1'b1;
    pulse_command();
    conflict_add = 3;
    wait_state(ST_WBB, "the write-back wait");
    conflict_add = 0;
    pulse_command();
    wbb_hold = 1'b0;
    wait_idle("repeated requests");
    if (refresh_events != events_before + 1) begin
      fail($sformatf("repeated requests gave %0d refreshes", refresh_events - events_before));
    end
    expect_quiet(40, "repeated requests");
    conflict_threshold = '0;
  endtask

  // Reset in every state returns every output to its reset value
  task automatic run_reset_in(input int unsigned target);
    reset_unit(1'b1);
    bring_up(target != ST_KEY);
    wbb_hold = (target == ST_WBB) || (target == ST_SWAP);
    traffic  = (target == ST_DRAIN);
    pulse_command();
    if (target == ST_SWAP) begin
      wait_state(ST_WBB, "the write-back wait");
      write_key_word(0, $urandom);
      wbb_hold = 1'b0;
    end
    wait_state(target, $sformatf("state %0d", target));
    rst_n = 1'b0;
    @(negedge clk);
    wbb_hold = 1'b0;
    traffic  = 1'b0;
    if (refresh_busy || adm_stop || key_request || walk_all || conflict_clear || events != '0
        || keys_valid || shadow_committed || gen_key != '0 || idx_out_valid || reloc_set_valid) begin
      fail($sformatf("outputs not at reset values after a reset in state %0d", target));
    end
    if (state() != ST_IDLE) begin
      fail($sformatf("sequencer not idle after a reset in state %0d", target));
    end
    @(negedge clk);
    rst_n = 1'b1;
    expect_quiet(30, $sformatf("a reset in state %0d", target));
    resets_checked++;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    cycle              = 0;
    rst_n              = 1'b0;
    idx_in_valid       = 1'b0;
    idx_in_req         = '0;
    key_wr             = 1'b0;
    key_word           = '0;
    key_data           = '0;
    key_commit         = 1'b0;
    clear_done         = 1'b0;
    refresh_cmd        = 1'b0;
    conflict_threshold = '0;
    traffic            = 1'b0;
    conflict_add       = 0;
    region_walk_left   = 0;
    walk_all_count     = 0;
    stall_enable       = 1'b0;
    hold_output        = 1'b0;
    check_latency      = 1'b1;
    reloc_enable       = 1'b0;
    reloc_rate         = 0;
    wbb_hold           = 1'b0;

    load_vectors(0, MIN_INDEX);

    repeat (4) @(negedge clk);
    rst_n      = 1'b1;
    clear_done = 1'b1;

    if (errors == 0) begin
      bring_up(1'b0);
      run_lookups();

      // Relocations beside lookups and stalls
      reloc_rate   = 30;
      reloc_enable = 1'b1;
      repeat (3) begin
        drive_index(1'b1);
      end
      drain_index();
      drain_reloc();

      // Tag stage held, lookups waiting, relocations back to back
      fork
        drive_index(1'b0);
        begin
          @(negedge clk);
          hold_output = 1'b1;
          repeat (6) @(negedge clk);
          reloc_rate   = 100;
          reloc_enable = 1'b1;
          repeat (12) @(negedge clk);
          reloc_enable = 1'b0;
          repeat (4) @(negedge clk);
          hold_output = 1'b0;
        end
      join
      drain_index();
      drain_reloc();
      if (reloc_blocked == 0) begin
        fail("no lookup waited behind a relocation");
      end

      // Refresh scenarios
      stall_enable = 1'b0;
      commit_random_set();
      run_command();
      run_threshold();
      run_no_key();
      run_late_rewrite();
      run_repeat_requests();
      run_during_clear();
      for (int unsigned s = ST_CLEAR; s < STATES; s++) begin
        run_reset_in(s);
      end
    end

    $display(
        "%s: %0d index records, %0d relocations, %0d refreshes, %0d resets checked, %0d errors",
        NAME, index_checks, reloc_checks, swaps, resets_checked, errors);
    finish_test(errors == 0 && index_checks >= 8 * MIN_INDEX && reloc_checks >= 20 &&
                resets_checked == 10);
  end

endmodule
