// =============================================================================
// dbl_data_tb.sv
// Self-checking unit testbench of the data store
// =============================================================================

module dbl_data_tb;
  import dbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int unsigned USED_ENTRIES = (ENTRIES < 32) ? ENTRIES : 32;
  localparam int unsigned RANDOM_CYCLES = 3000;
  localparam int unsigned ROUNDS = 6;
  localparam int unsigned RATE_CYCLES = 600;
  localparam int unsigned TIMEOUT = 200000;

  typedef logic [2*BEAT_W-1:0] line_bits_t;

  typedef struct {
    id_t        id;
    status_e    status;
    logic       two;
    line_bits_t data;
    slot_t      slot;
    longint     cycle;
  } exp_rsp_t;

  typedef struct {
    seq_t seq;
    int   index;
  } exp_mark_t;

  typedef enum int {
    PH_PRELOAD,
    PH_RANDOM,
    PH_DRAIN,
    PH_LATENCY,
    PH_RATE,
    PH_DONE
  } phase_e;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                       clk;
  logic                       rst_n;

  logic                       dec_valid;
  logic                       dec_ready;
  dcmd_t                      dec_cmd;
  logic                       rep_valid;
  logic                       rep_ready;
  dcmd_t                      rep_cmd;
  logic                       trk_valid;
  logic                       trk_ready;
  dcmd_t                      trk_cmd;
  logic                       rbeat_valid;
  logic                       rbeat_ready;
  rbeat_t                     rbeat;
  logic                       pool_rd_en;
  slot_t                      pool_rd_slot;
  beat_t     [LINE_BEATS-1:0] pool_rd_data;
  be_t       [LINE_BEATS-1:0] pool_rd_be;
  logic                       wbb_wr_valid;
  wbb_wr_t                    wbb_wr;
  logic                       mark_valid;
  seq_t                       mark_seq;
  rsp_cnt_t                   rsp_queued;
  rsp_cnt_t                   rsp_placed;
  logic                       rsp_valid;
  logic                       rsp_ready;
  id_t                        rsp_id;
  status_e                    rsp_status;
  beat_t                      rsp_data;
  logic                       rsp_last;
  logic                       rsp_done_valid;
  rsp_done_t                  rsp_done;

  dbl_data u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dec_valid     (dec_valid),
      .o_dec_ready     (dec_ready),
      .i_dec_cmd       (dec_cmd),
      .i_rep_valid     (rep_valid),
      .o_rep_ready     (rep_ready),
      .i_rep_cmd       (rep_cmd),
      .i_trk_valid     (trk_valid),
      .o_trk_ready     (trk_ready),
      .i_trk_cmd       (trk_cmd),
      .i_rbeat_valid   (rbeat_valid),
      .o_rbeat_ready   (rbeat_ready),
      .i_rbeat         (rbeat),
      .o_pool_rd_en    (pool_rd_en),
      .o_pool_rd_slot  (pool_rd_slot),
      .i_pool_rd_data  (pool_rd_data),
      .i_pool_rd_be    (pool_rd_be),
      .o_wbb_wr_valid  (wbb_wr_valid),
      .o_wbb_wr        (wbb_wr),
      .o_mark_valid    (mark_valid),
      .o_mark_seq      (mark_seq),
      .o_rsp_queued    (rsp_queued),
      .o_rsp_placed    (rsp_placed),
      .o_rsp_valid     (rsp_valid),
      .i_rsp_ready     (rsp_ready),
      .o_rsp_id        (rsp_id),
      .o_rsp_status    (rsp_status),
      .o_rsp_data      (rsp_data),
      .o_rsp_last      (rsp_last),
      .o_rsp_done_valid(rsp_done_valid),
      .o_rsp_done      (rsp_done),
      .i_slot_internal ('0)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  line_bits_t              ref_line    [   ENTRIES];
  line_bits_t              pool_data   [POOL_SLOTS];
  logic       [2*BE_W-1:0] pool_be     [POOL_SLOTS];
  logic                    pool_busy   [POOL_SLOTS];
  int                      pool_index  [POOL_SLOTS];

  int                      last_index  [   ENTRIES];
  int                      presented   [   ENTRIES];
  logic                    fill_owned  [   ENTRIES];

  exp_rsp_t                exp_cmd     [         $];
  exp_rsp_t                exp_fwd     [         $];
  wbb_wr_t                 exp_wbb     [         $];
  exp_mark_t               exp_mark    [         $];
  rsp_done_t               exp_done    [         $];

  // Tracker stand-ins sending memory beats
  logic                    trk_active  [  TRACKERS];
  logic                    trk_fill    [  TRACKERS];
  logic                    trk_forward [  TRACKERS];
  fptr_t                   trk_fptr    [  TRACKERS];
  id_t                     trk_id      [  TRACKERS];
  slot_t                   trk_slot    [  TRACKERS];
  logic       [       1:0] trk_err     [  TRACKERS];
  line_bits_t              trk_data    [  TRACKERS];
  logic                    trk_next    [  TRACKERS];

  longint                  cycle;
  int                      errors;
  int                      cmd_index;
  int                      answers_taken;
  int                      completed;
  int                      room;
  int                      next_id;
  int                      next_fwd_id;
  seq_t                    next_seq;
  phase_e                  phase;
  int                      round;
  longint                  phase_start;
  int                      ready_mode;
  int                      stall_left;
  logic                    rsp_open;
  exp_rsp_t                rsp_cur;
  logic                    rsp_src_fwd;
  logic                    hold_valid;
  id_t                     hold_id;
  status_e                 hold_status;
  beat_t                   hold_data;
  logic                    hold_last;
  longint                  lat_cycle;
  logic                    lat_seen;
  int                      rate_beats;
  int                      rate_cmds;
  int                      counts      [         8];
  int                      preload_pos;
  int                      fill_beats;
  int                      forwards;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic int rand_below(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic logic chance(int percent);
    return rand_below(100) < percent;
  endfunction

  function automatic line_bits_t rand_line();
    line_bits_t value;
    for (int w = 0; w < 2 * BEAT_W / 32; w++) begin
      value[32*w+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic beat_t rand_beat();
    beat_t value;
    for (int w = 0; w < BEAT_W / 32; w++) begin
      value[32*w+:32] = $urandom;
    end
    return value;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int beats_of(dcmd_t cmd);
    if (cmd.kind == DC_READ) return 2;
    if ((cmd.kind == DC_WRITE) && cmd.respond) return 1;
    if (cmd.kind == DC_RESPOND) return (cmd.op == OP_READ) ? 2 : 1;
    return 0;
  endfunction

  function automatic logic uses_entry(dcmd_kind_e kind);
    return (kind == DC_READ) || (kind == DC_WRITE) || (kind == DC_VICTIM);
  endfunction

  function automatic logic uses_pool(dcmd_kind_e kind);
    return (kind == DC_WRITE) || (kind == DC_POOL_TO_WB);
  endfunction

  function automatic int pick_entry();
    int start;
    start = rand_below(USED_ENTRIES);
    for (int k = 0; k < USED_ENTRIES; k++) begin
      if (!fill_owned[(start+k)%USED_ENTRIES]) return (start + k) % USED_ENTRIES;
    end
    return -1;
  endfunction

  function automatic int pick_pool_slot();
    int start;
    start = rand_below(POOL_SLOTS);
    for (int k = 0; k < POOL_SLOTS; k++) begin
      if (!pool_busy[(start+k)%POOL_SLOTS]) return (start + k) % POOL_SLOTS;
    end
    return -1;
  endfunction

  // Builds a command for one port, or returns 0 when no resources are free.
  function automatic logic make_cmd(int port, output dcmd_t cmd);
    int choice;
    int entry;
    int slot;
    dcmd_kind_e kind;
    cmd = '0;
    choice = rand_below(100);
    case (port)
      0: kind = (choice < 40) ? DC_MARK : (choice < 75) ? DC_VICTIM : DC_WRITE;
      1: kind = (choice < 35) ? DC_POOL_TO_WB : (choice < 65) ? DC_RESPOND : DC_READ;
      default: kind = (choice < 55) ? DC_READ : (choice < 85) ? DC_WRITE : DC_RESPOND;
    endcase
    cmd.kind    = kind;
    cmd.op      = op_e'(rand_below(4));
    cmd.status  = status_e'(rand_below(3));
    cmd.wbb     = wbb_t'(rand_below(WBB_ENTRIES));
    cmd.slot    = slot_t'(rand_below(POOL_SLOTS));
    cmd.respond = (kind == DC_WRITE) && ((port != 0) || chance(50));
    cmd.fptr    = fptr_t'(rand_below(ENTRIES));
    cmd.id      = id_t'(next_id % 128);
    if (kind == DC_MARK) begin
      cmd.seq = next_seq;
    end
    if (uses_entry(kind)) begin
      entry = pick_entry();
      if (entry < 0) return 1'b0;
      cmd.fptr = fptr_t'(entry);
    end
    if (beats_of(cmd) > room) return 1'b0;
    if (uses_pool(kind)) begin
      slot = pick_pool_slot();
      if (slot < 0) return 1'b0;
      cmd.slot = slot_t'(slot);
      pool_busy[slot] = 1'b1;
      pool_index[slot] = -1;
      pool_data[slot] = rand_line();
      case (rand_below(
          4
      ))
        0: pool_be[slot] = '1;
        1: pool_be[slot] = '0;
        default: begin
          for (int w = 0; w < 2 * BE_W / 32; w++) pool_be[slot][32*w+:32] = $urandom & $urandom;
        end
      endcase
    end
    if (kind == DC_MARK) next_seq++;
    next_id++;
    room -= beats_of(cmd);
    if (uses_entry(kind)) presented[cmd.fptr]++;
    return 1'b1;
  endfunction

  // Applies an accepted command to the model in execution order.
  task automatic accept(dcmd_t cmd);
    exp_rsp_t rsp;
    wbb_wr_t beat;
    line_bits_t merged;
    counts[cmd.kind]++;
    if ((cmd.kind == DC_READ) || (cmd.kind == DC_RESPOND) || ((cmd.kind == DC_WRITE) && cmd.respond))
      answers_taken++;
    if (uses_entry(cmd.kind)) begin
      presented[cmd.fptr]--;
      last_index[cmd.fptr] = cmd_index;
    end
    if (uses_pool(cmd.kind)) begin
      pool_index[cmd.slot] = cmd_index;
    end
    rsp.id     = cmd.id;
    rsp.status = RSP_OKAY;
    rsp.two    = 1'b0;
    rsp.data   = '0;
    rsp.slot   = cmd.slot;
    rsp.cycle  = cycle;
    case (cmd.kind)
      DC_READ: begin
        rsp.two  = 1'b1;
        rsp.data = ref_line[cmd.fptr];
        exp_cmd.push_back(rsp);
      end
      DC_WRITE: begin
        merged = ref_line[cmd.fptr];
        for (int k = 0; k < 2 * BE_W; k++) begin
          if (pool_be[cmd.slot][k]) merged[8*k+:8] = pool_data[cmd.slot][8*k+:8];
        end
        ref_line[cmd.fptr] = merged;
        if (cmd.respond) exp_cmd.push_back(rsp);
      end
      DC_VICTIM: begin
        for (int h = 0; h < LINE_BEATS; h++) begin
          beat.wbb  = cmd.wbb;
          beat.beat = 1'(h);
          beat.data = ref_line[cmd.fptr][BEAT_W*h+:BEAT_W];
          beat.strb = '1;
          exp_wbb.push_back(beat);
        end
      end
      DC_MARK: begin
        exp_mark.push_back('{seq: cmd.seq, index: cmd_index});
      end
      DC_RESPOND: begin
        rsp.status = cmd.status;
        rsp.two    = (cmd.op == OP_READ);
        exp_cmd.push_back(rsp);
      end
      DC_POOL_TO_WB: begin
        for (int h = 0; h < LINE_BEATS; h++) begin
          beat.wbb  = cmd.wbb;
          beat.beat = 1'(h);
          beat.data = pool_data[cmd.slot][BEAT_W*h+:BEAT_W];
          beat.strb = pool_be[cmd.slot][BE_W*h+:BE_W];
          exp_wbb.push_back(beat);
        end
      end
      default: fail("unknown command kind");
    endcase
    cmd_index++;
  endtask

  // Starts a tracker's memory read: fill only, forward only or both.
  task automatic start_tracker(int t);
    int mode;
    int entry;
    int start;
    mode  = rand_below(3);
    entry = -1;
    if (mode != 1) begin
      start = rand_below(USED_ENTRIES);
      for (int k = 0; k < USED_ENTRIES; k++) begin
        int e;
        e = (start + k) % USED_ENTRIES;
        if (!fill_owned[e] && (presented[e] == 0) && (last_index[e] < completed)) begin
          entry = e;
          break;
        end
      end
      if (entry < 0) mode = 1;
    end
    if ((mode != 0) && (room < 2)) return;
    trk_active[t]  = 1'b1;
    trk_fill[t]    = (mode != 1);
    trk_forward[t] = (mode != 0);
    trk_fptr[t]    = (entry < 0) ? fptr_t'(rand_below(ENTRIES)) : fptr_t'(entry);
    trk_id[t]      = id_t'(128 + (next_fwd_id % 128));
    trk_slot[t]    = slot_t'(rand_below(POOL_SLOTS));
    trk_err[t]     = {chance(8), chance(8)};
    trk_data[t]    = rand_line();
    trk_next[t]    = 1'b0;
    next_fwd_id++;
    if (trk_fill[t]) fill_owned[entry] = 1'b1;
    if (trk_forward[t]) room -= 2;
  endtask

  function automatic rbeat_t tracker_beat(int t);
    rbeat_t value;
    value.trk     = trk_t'(t);
    value.beat    = trk_next[t];
    value.data    = trk_data[t][BEAT_W*trk_next[t]+:BEAT_W];
    value.err     = trk_err[t][trk_next[t]];
    value.fill    = trk_fill[t];
    value.fptr    = trk_fptr[t];
    value.forward = trk_forward[t];
    value.slot    = trk_slot[t];
    value.id      = trk_id[t];
    return value;
  endfunction

  task automatic beat_taken(rbeat_t value);
    int t;
    exp_rsp_t rsp;
    t = int'(value.trk);
    if (value.fill) fill_beats++;
    if (value.forward && value.beat) forwards++;
    if (value.fill && !value.err) begin
      ref_line[value.fptr][BEAT_W*value.beat+:BEAT_W] = value.data;
    end
    if (value.beat) begin
      if (value.forward) begin
        rsp.id     = trk_id[t];
        rsp.status = (trk_err[t] != 2'b00) ? RSP_MEM_ERR : RSP_OKAY;
        rsp.two    = 1'b1;
        rsp.data   = trk_data[t];
        rsp.slot   = trk_slot[t];
        rsp.cycle  = cycle;
        exp_fwd.push_back(rsp);
      end
      if (value.fill) fill_owned[value.fptr] = 1'b0;
      trk_active[t] = 1'b0;
    end else begin
      trk_next[t] = 1'b1;
    end
  endtask

  function automatic logic generating();
    return (phase == PH_RANDOM) || (phase == PH_RATE);
  endfunction

  function automatic logic quiet();
    logic busy;
    busy = (exp_cmd.size() != 0) || (exp_fwd.size() != 0) || (exp_wbb.size() != 0)
        || (exp_mark.size() != 0) || (exp_done.size() != 0) || rsp_open
        || dec_valid || rep_valid || trk_valid || rbeat_valid;
    for (int t = 0; t < TRACKERS; t++) busy |= trk_active[t];
    return !busy;
  endfunction

  // ---------------------------------------------------------------------------
  // Pool model
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (pool_rd_en) begin
      if (rst_n && !pool_busy[pool_rd_slot]) fail("pool read of an idle slot");
      for (int h = 0; h < LINE_BEATS; h++) begin
        pool_rd_data[h] <= pool_data[pool_rd_slot][BEAT_W*h+:BEAT_W];
        pool_rd_be[h]   <= pool_be[pool_rd_slot][BE_W*h+:BE_W];
      end
    end else begin
      for (int h = 0; h < LINE_BEATS; h++) begin
        pool_rd_data[h] <= rand_beat();
        pool_rd_be[h]   <= be_t'($urandom);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------

  int rep_start;
  int trk_start;
  int dec_start;
  bit rep_seen;
  bit trk_seen;
  bit dec_seen;
  int dec_overtakes;
  int rep_overtaken;

  always @(posedge clk) begin
    dcmd_t cmd;
    rbeat_t value;
    int taken;
    if (rst_n) begin
      cycle++;

      // Command handshakes, one a cycle, oldest first. Commands arriving in
      // one cycle go install engine, tracker, decision.
      taken = 0;
      if (rep_valid && !rep_seen) rep_start = cycle;
      if (trk_valid && !trk_seen) trk_start = cycle;
      if (dec_valid && !dec_seen) dec_start = cycle;
      rep_seen = rep_valid && !rep_ready;
      trk_seen = trk_valid && !trk_ready;
      dec_seen = dec_valid && !dec_ready;
      if (rep_valid && rep_ready) begin
        if (dec_valid && dec_start < rep_start) fail("install port taken over an older decision");
        if (trk_valid && trk_start < rep_start) fail("install port taken over an older tracker command");
        accept(rep_cmd);
        taken++;
      end
      if (trk_valid && trk_ready) begin
        if (rep_valid && !(trk_start < rep_start)) fail("tracker port taken over the install port");
        if (dec_valid && dec_start < trk_start) fail("tracker port taken over an older decision");
        if (rep_valid) rep_overtaken++;
        accept(trk_cmd);
        taken++;
      end
      if (dec_valid && dec_ready) begin
        if ((rep_valid && !(dec_start < rep_start)) || (trk_valid && !(dec_start < trk_start)))
          fail("decision port taken out of priority");
        if (trk_valid) dec_overtakes++;
        if (rep_valid) rep_overtaken++;
        accept(dec_cmd);
        taken++;
      end
      if (taken > 1) fail("more than one command taken in a cycle");
      if (phase == PH_RATE && dec_valid && dec_ready) rate_cmds++;

      // Memory beats
      if (rbeat_valid && rbeat_ready) beat_taken(rbeat);

      // Marks
      if (mark_valid) begin
        if (exp_mark.size() == 0) begin
          fail("unexpected mark");
        end else begin
          if (mark_seq != exp_mark[0].seq)
            fail($sformatf("mark %0d, expected %0d", mark_seq, exp_mark[0].seq));
          completed = exp_mark[0].index;
          void'(exp_mark.pop_front());
          for (int s = 0; s < POOL_SLOTS; s++) begin
            if (pool_busy[s] && (pool_index[s] >= 0) && (pool_index[s] < completed))
              pool_busy[s] = 1'b0;
          end
        end
      end

      // Write-back buffer sink
      if (wbb_wr_valid) begin
        if (exp_wbb.size() == 0) begin
          fail("unexpected write-back buffer write");
        end else begin
          if (wbb_wr != exp_wbb[0]) begin
            fail($sformatf(
                 "write-back buffer beat mismatch, entry %0d beat %0d", wbb_wr.wbb, wbb_wr.beat));
          end
          void'(exp_wbb.pop_front());
        end
      end

      // Response port
      if (hold_valid) begin
        if (!rsp_valid) fail("response valid dropped before the beat was taken");
        else if ((rsp_id != hold_id) || (rsp_status != hold_status) || (rsp_data != hold_data)
            || (rsp_last != hold_last))
          fail("response beat changed while waiting");
      end
      if (rsp_open && !rsp_valid) fail("gap between the beats of one response");
      if (phase == PH_LATENCY && rsp_valid && !lat_seen) begin
        lat_seen = 1'b1;
        if (cycle - lat_cycle != 3) fail($sformatf("read latency %0d cycles", cycle - lat_cycle));
      end
      if (rsp_valid && rsp_ready) begin
        if (phase == PH_RATE) rate_beats++;
        if (!rsp_open) begin
          rsp_src_fwd = rsp_id[ID_W-1];
          if (rsp_src_fwd ? (exp_fwd.size() == 0) : (exp_cmd.size() == 0)) begin
            fail($sformatf("unexpected response id %0d", rsp_id));
          end else begin
            rsp_cur = rsp_src_fwd ? exp_fwd.pop_front() : exp_cmd.pop_front();
            if (!rsp_src_fwd && (exp_fwd.size() != 0) && (exp_fwd[0].cycle < rsp_cur.cycle)) begin
              fail("forwarded response overtaken by a later command");
            end
            if ((rsp_id != rsp_cur.id) || (rsp_status != rsp_cur.status)
                || (rsp_data != rsp_cur.data[BEAT_W-1:0]) || (rsp_last != !rsp_cur.two)) begin
              fail($sformatf("response beat 0 id %0d, expected %0d", rsp_id, rsp_cur.id));
            end
            if (rsp_cur.two) rsp_open = 1'b1;
            else exp_done.push_back('{slot: rsp_cur.slot, beats: 2'd1});
          end
        end else begin
          if ((rsp_id != rsp_cur.id) || (rsp_status != rsp_cur.status)
              || (rsp_data != rsp_cur.data[2*BEAT_W-1:BEAT_W]) || !rsp_last) begin
            fail($sformatf("response beat 1 id %0d, expected %0d", rsp_id, rsp_cur.id));
          end
          rsp_open = 1'b0;
          exp_done.push_back('{slot: rsp_cur.slot, beats: 2'd2});
        end
      end
      hold_valid  = rsp_valid && !rsp_ready;
      hold_id     = rsp_id;
      hold_status = rsp_status;
      hold_data   = rsp_data;
      hold_last   = rsp_last;

      // Completions return room
      if (rsp_done_valid) begin
        if (exp_done.size() == 0) begin
          fail("unexpected response completion");
        end else begin
          if (rsp_done != exp_done[0]) fail("response completion mismatch");
          room += int'(rsp_done.beats);
          void'(exp_done.pop_front());
        end
      end

      // Phase control
      case (phase)
        PH_RANDOM:
        if (cycle - phase_start >= longint'(RANDOM_CYCLES)) begin
          phase = PH_DRAIN;
          phase_start = cycle;
        end
        PH_DRAIN:
        if (quiet() && (cycle - phase_start > 8)) begin
          if (round >= ROUNDS) begin
            phase = PH_DONE;
          end else begin
            phase = PH_LATENCY;
            lat_seen = 1'b0;
          end
          phase_start = cycle;
        end
        PH_LATENCY:
        if (lat_seen && quiet()) begin
          round++;
          phase = (round == ROUNDS / 2) ? PH_RATE : PH_RANDOM;
          phase_start = cycle;
          rate_beats = 0;
          rate_cmds = 0;
        end
        PH_RATE:
        if (cycle - phase_start >= longint'(RATE_CYCLES)) begin
          $display("rate: %0d beats and %0d reads in %0d cycles", rate_beats, rate_cmds,
                   RATE_CYCLES);
          if (rate_beats * 100 < RATE_CYCLES * 90)
            fail("response port below 90% with reads offered every cycle");
          phase = PH_DRAIN;
          phase_start = cycle;
        end
        default: ;
      endcase

      // Response port readiness
      if (stall_left > 0) stall_left--;
      if (cycle % 250 == 0) ready_mode = rand_below(4);
      if ((ready_mode == 3) && (stall_left == 0) && chance(3)) stall_left = 10 + rand_below(40);
      case (ready_mode)
        0: rsp_ready <= 1'b1;
        1: rsp_ready <= chance(50);
        2: rsp_ready <= chance(85);
        default: rsp_ready <= (stall_left == 0);
      endcase
      if (phase == PH_RATE || phase == PH_LATENCY) rsp_ready <= 1'b1;

      // Command ports
      if (rep_valid && rep_ready) rep_valid <= 1'b0;
      if (trk_valid && trk_ready) trk_valid <= 1'b0;
      if (dec_valid && dec_ready) dec_valid <= 1'b0;
      if (phase == PH_RANDOM) begin
        if ((!rep_valid || rep_ready) && chance(30) && make_cmd(0, cmd)) begin
          rep_valid <= 1'b1;
          rep_cmd   <= cmd;
        end
        if ((!trk_valid || trk_ready) && chance(30) && make_cmd(1, cmd)) begin
          trk_valid <= 1'b1;
          trk_cmd   <= cmd;
        end
        if ((!dec_valid || dec_ready) && chance(45) && make_cmd(2, cmd)) begin
          dec_valid <= 1'b1;
          dec_cmd   <= cmd;
        end
      end else if (phase == PH_RATE) begin
        if ((!dec_valid || dec_ready) && (room >= 2)) begin
          cmd = '0;
          cmd.kind = DC_READ;
          cmd.fptr = fptr_t'(rand_below(USED_ENTRIES));
          cmd.id = id_t'(next_id % 128);
          cmd.slot = slot_t'(rand_below(POOL_SLOTS));
          next_id++;
          room -= 2;
          presented[cmd.fptr]++;
          dec_valid <= 1'b1;
          dec_cmd   <= cmd;
        end
      end else if ((phase == PH_LATENCY) && !lat_seen && (lat_cycle < phase_start)
                   && !dec_valid) begin
        cmd = '0;
        cmd.kind = DC_READ;
        cmd.fptr = fptr_t'(rand_below(USED_ENTRIES));
        cmd.id = id_t'(next_id % 128);
        cmd.slot = slot_t'(rand_below(POOL_SLOTS));
        next_id++;
        room -= 2;
        presented[cmd.fptr]++;
        dec_valid <= 1'b1;
        dec_cmd   <= cmd;
        lat_cycle = cycle + 1;
      end

      // Memory beats
      if (rbeat_valid && rbeat_ready) rbeat_valid <= 1'b0;
      if (phase == PH_RANDOM) begin
        for (int t = 0; t < TRACKERS; t++) begin
          if (!trk_active[t] && chance(6)) start_tracker(t);
        end
      end
      if (phase == PH_PRELOAD) begin
        if (!rbeat_valid || rbeat_ready) begin
          if (preload_pos < 2 * USED_ENTRIES) begin
            value = '0;
            value.fill = 1'b1;
            value.fptr = fptr_t'(preload_pos / 2);
            value.beat = 1'(preload_pos % 2);
            value.data = ref_line[preload_pos/2][BEAT_W*(preload_pos%2)+:BEAT_W];
            rbeat_valid <= 1'b1;
            rbeat       <= value;
            preload_pos++;
          end else begin
            phase = PH_DRAIN;
            phase_start = cycle;
          end
        end
      end else if ((!rbeat_valid || rbeat_ready) && chance(70)) begin
        int start;
        start = rand_below(TRACKERS);
        for (int k = 0; k < TRACKERS; k++) begin
          int t;
          t = (start + k) % TRACKERS;
          if (trk_active[t]) begin
            rbeat_valid <= 1'b1;
            rbeat       <= tracker_beat(t);
            break;
          end
        end
      end

      if ((cycle > longint'(TIMEOUT)) && (phase != PH_DONE)) begin
        fail($sformatf(
             "timeout in phase %0d round %0d: %0d command, %0d forwarded, %0d write-back, %0d mark and %0d completion expectations open, room %0d",
             phase,
             round,
             exp_cmd.size(),
             exp_fwd.size(),
             exp_wbb.size(),
             exp_mark.size(),
             exp_done.size(),
             room
             ));
        phase = PH_DONE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n       = 1'b0;
    dec_valid   = 1'b0;
    rep_valid   = 1'b0;
    trk_valid   = 1'b0;
    rbeat_valid = 1'b0;
    rsp_ready   = 1'b0;
    dec_cmd     = '0;
    rep_cmd     = '0;
    trk_cmd     = '0;
    rbeat       = '0;
    cycle       = 0;
    errors      = 0;
    cmd_index   = 0;
    completed   = 0;
    room        = RSP_ROOM;
    next_id     = 0;
    next_fwd_id = 0;
    next_seq    = '0;
    answers_taken = 0;
    phase       = PH_PRELOAD;
    preload_pos = 0;
    fill_beats  = 0;
    forwards    = 0;
    round       = 0;
    phase_start = 0;
    ready_mode  = 0;
    stall_left  = 0;
    rsp_open    = 1'b0;
    hold_valid  = 1'b0;
    lat_cycle   = 0;
    lat_seen    = 1'b0;
    rate_beats  = 0;
    rate_cmds   = 0;
    for (int k = 0; k < 8; k++) counts[k] = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      ref_line[e]   = rand_line();
      last_index[e] = -1;
      presented[e]  = 0;
      fill_owned[e] = 1'b0;
    end
    for (int s = 0; s < POOL_SLOTS; s++) begin
      pool_busy[s]  = 1'b0;
      pool_index[s] = -1;
      pool_data[s]  = '0;
      pool_be[s]    = '0;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      trk_active[t]  = 1'b0;
      trk_fill[t]    = 1'b0;
      trk_forward[t] = 1'b0;
      trk_next[t]    = 1'b0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    wait (phase == PH_DONE);
    repeat (4) @(posedge clk);
    $display("commands: read %0d, write %0d, victim %0d, mark %0d, respond %0d, pool to buffer %0d",
             counts[DC_READ], counts[DC_WRITE], counts[DC_VICTIM], counts[DC_MARK],
             counts[DC_RESPOND], counts[DC_POOL_TO_WB]);
    $display("memory beats: %0d fill beats, %0d forwarded responses", fill_beats, forwards);
    $display("decision commands taken ahead of a later tracker command: %0d", dec_overtakes);
    $display("install commands taken after an older command of another port: %0d", rep_overtaken);
    if (dec_overtakes == 0) fail("no decision command was older than a waiting tracker command");
    if (rep_overtaken == 0) fail("no command was older than a waiting install command");
    if (!quiet()) fail("work left over at the end");
    if ((rsp_queued != rsp_cnt_t'(answers_taken)) || (rsp_placed != rsp_cnt_t'(answers_taken)))
      fail($sformatf("answer counts %0d queued, %0d placed at the end, %0d answers taken modulo %0d",
                     rsp_queued, rsp_placed, answers_taken % (1 << RSP_CNT_W), 1 << RSP_CNT_W));
    if (room != RSP_ROOM) fail($sformatf("response room %0d at the end", room));
    if (errors == 0) begin
      $display("PASS data_unit");
      $finish;
    end else begin
      $display("FAIL data_unit");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
