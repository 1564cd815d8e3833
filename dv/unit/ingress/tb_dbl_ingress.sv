// =============================================================================
// tb_dbl_ingress.sv
// Unit testbench of request admission
// =============================================================================

`timescale 1ns / 1ps

module tb;
  import dbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Build figures
  // ---------------------------------------------------------------------------

`ifdef DBL_CFG_FORMAL
  localparam int EXP_TRACKERS = 4;
  localparam int EXP_ENTRIES = 6;
  localparam int EXP_SLOTS = 8;
`else
  localparam int EXP_TRACKERS = 32;
  localparam int EXP_ENTRIES = 40;
  localparam int EXP_SLOTS = 64;
`endif
  localparam int EXP_SPARE = EXP_ENTRIES - EXP_TRACKERS;
  localparam int EXP_ROOM = 2 * EXP_ENTRIES + 16;
  localparam int MAX_BEATS = 4;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                                clk;
  logic                                rst_n;
  logic                                req_valid;
  logic                                req_ready;
  op_e                                 req_op;
  addr_t                               req_addr;
  dom_t                                req_domain;
  id_t                                 req_id;
  beat_t                               req_data;
  be_t                                 req_be;
  logic                                req_last;
  logic                                enable;
  part_t     [   DOMAINS-1:0]          dom_part;
  logic      [PARTITIONS-1:0][    3:0] part_weight;
  logic      [PARTITIONS-1:0][TRK_W:0] part_min;
  logic      [PARTITIONS-1:0][TRK_W:0] part_max;
  logic                                replay_valid;
  logic                                replay_ready;
  slot_t                               replay_slot;
  ent_t                                replay_trk;
  logic      [           1:0]          replay_gen;
  logic                                replay_err;
  logic                                replay_wbb;
  logic                                adm_valid;
  logic                                adm_ready;
  req_t                                adm_req;
  logic                                credit_valid;
  part_t                               credit_part;
  logic                                ent_free_valid;
  part_t                               ent_free_part;
  logic                                rsp_done_valid;
  rsp_done_t                           rsp_done;
  logic                                pool_rd_en;
  slot_t                               pool_rd_slot;
  beat_t     [LINE_BEATS-1:0]          pool_rd_data;
  be_t       [LINE_BEATS-1:0]          pool_rd_be;
  logic                                malformed;
  logic      [PARTITIONS-1:0]          part_hold;
  logic                                adm_stop;
  logic                                ingress_idle;
  logic                                walk_op_valid;
  logic                                walk_op_ready;
  addr_t                               walk_op_addr;
  dom_t                                walk_op_dom;
  logic                                walk_op_done;
  logic      [EXP_SLOTS-1:0]           slot_internal;

  dbl_ingress u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req_op        (req_op),
      .i_req_addr      (req_addr),
      .i_req_domain    (req_domain),
      .i_req_id        (req_id),
      .i_req_data      (req_data),
      .i_req_be        (req_be),
      .i_req_last      (req_last),
      .i_enable        (enable),
      .i_dom_part      (dom_part),
      .i_part_weight   (part_weight),
      .i_part_min      (part_min),
      .i_part_max      (part_max),
      .i_part_hold     (part_hold),
      .i_adm_stop      (adm_stop),
      .o_ingress_idle  (ingress_idle),
      .i_walk_op_valid (walk_op_valid),
      .o_walk_op_ready (walk_op_ready),
      .i_walk_op_addr  (walk_op_addr),
      .i_walk_op_dom   (walk_op_dom),
      .o_walk_op_done  (walk_op_done),
      .o_slot_internal (slot_internal),
      .i_replay_valid  (replay_valid),
      .o_replay_ready  (replay_ready),
      .i_replay_slot   (replay_slot),
      .i_replay_trk    (replay_trk),
      .i_replay_gen    (replay_gen),
      .i_replay_err    (replay_err),
      .i_replay_wbb    (replay_wbb),
      .o_adm_valid     (adm_valid),
      .i_adm_ready     (adm_ready),
      .o_adm_req       (adm_req),
      .i_credit_valid  (credit_valid),
      .i_credit_part   (credit_part),
      .i_ent_free_valid(ent_free_valid),
      .i_ent_free_part (ent_free_part),
      .i_rsp_done_valid(rsp_done_valid),
      .i_rsp_done      (rsp_done),
      .i_pool_rd_en    (pool_rd_en),
      .i_pool_rd_slot  (pool_rd_slot),
      .o_pool_rd_data  (pool_rd_data),
      .o_pool_rd_be    (pool_rd_be),
      .o_malformed     (malformed)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int errors;
  int checks;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL tb_dbl_ingress: %s", what);
      $error("check failed");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Request records
  // ---------------------------------------------------------------------------

  typedef struct packed {
    op_e                              op;
    addr_t                            addr;
    dom_t                             dom;
    logic [2:0]                       beats;
    logic [MAX_BEATS-1:0][BEAT_W-1:0] data;
    logic [MAX_BEATS-1:0][BE_W-1:0]   be;
  } stim_t;

  // Expected record of an accepted request, indexed by its id
  typedef struct {
    bit    live;
    bit    admitted;
    int    seq;
    stim_t stim;
    part_t part;
    bit    malformed;
    bit    full;
    slot_t slot;
  } expect_t;

  stim_t   send_q    [        $];
  expect_t by_id     [      256];
  int      id_of_slot[EXP_SLOTS];
  int      next_id;
  int      next_seq;
  int      cycle;

  function automatic int op_beats(op_e op);
    return (op == OP_READ || op == OP_CLEAN_INV) ? 1 : 2;
  endfunction

  function automatic int rsp_beats(op_e op);
    return (op == OP_READ) ? 2 : 1;
  endfunction

  function automatic stim_t make_req(op_e op, addr_t addr, dom_t dom, int beats, bit all_be);
    stim_t r;
    r.op    = op;
    r.addr  = addr;
    r.dom   = dom;
    r.beats = 3'(beats);
    for (int b = 0; b < MAX_BEATS; b++) begin
      for (int w = 0; w < BEAT_W / 32; w++) r.data[b][w*32+:32] = $urandom();
      r.be[b] = all_be ? '1 : {$urandom(), $urandom()};
    end
    return r;
  endfunction

  function automatic stim_t good_req(op_e op, addr_t addr, dom_t dom);
    return make_req(op, addr, dom, op_beats(op), $urandom_range(0, 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Environment knobs and model state
  // ---------------------------------------------------------------------------

  int adm_ready_pct;
  int valid_pct;
  bit credits_on;
  bit rsp_on;
  int credit_delay;
  int rsp_delay;
  int held[PARTITIONS];
  int room_used;
  int admitted_new;
  int admitted_replay;
  int grants_of[PARTITIONS];
  int malformed_seen;
  int malformed_sent;
  int first_adm_cycle;
  int last_accept_cycle;

  typedef struct packed {
    int    due;
    part_t part;
  } credit_t;

  typedef struct packed {
    int    due;
    slot_t slot;
    int    beats;
  } done_t;

  credit_t       credit_q        [$];
  done_t         done_q          [$];

  // Internal operations: offered, handed over and waiting for completion
  addr_t         walk_addr_q     [$];
  dom_t          walk_dom_q      [$];
  addr_t         int_addr_q      [$];
  dom_t          int_dom_q       [$];
  done_t         int_done_q      [$];
  int            int_handed;
  int            int_admitted;
  int            int_done_seen;
  int            readback_id;
  bit            int_hold;
  addr_t         int_slot_addr   [EXP_SLOTS];
  dom_t          int_slot_dom    [EXP_SLOTS];

  // Replays to offer, and replays taken by the port but not yet admitted
  typedef struct packed {
    slot_t      slot;
    ent_t       ent;
    logic [1:0] gen;
    logic       err;
    logic       wbb;
  } replay_t;

  replay_t       replay_q        [$];
  replay_t       replay_pend     [$];
  replay_t       replay_cur;
  bit            replay_drop;
  int            new_at_replay;
  int            replay_order[$];
  int            replays_internal;
  int            internal_err_seen;
  int            port_err_seen;
  bit            req_hold;

  // Beat driver state
  stim_t         cur;
  bit            cur_active;
  int            cur_beat;
  bit            cur_first_done;

  // ---------------------------------------------------------------------------
  // Driver and monitor, one step per cycle at the falling edge
  // ---------------------------------------------------------------------------

  // Inputs are driven at the falling edge, and the handshakes that the next
  // rising edge completes are judged here from registered outputs.
  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      req_valid      <= 1'b0;
      credit_valid   <= 1'b0;
      ent_free_valid <= 1'b0;
      rsp_done_valid <= 1'b0;
      pool_rd_en     <= 1'b0;
      replay_valid   <= 1'b0;
      adm_ready      <= 1'b0;
    end else begin
      step();
    end
  end

  task automatic step();
    int id;

    if (malformed) malformed_seen++;

    // Pool read-back of the slot read in the previous cycle, then its release
    rsp_done_valid = 1'b0;
    if (readback_id >= 0) begin
      id = readback_id;
      check(pool_rd_data[0] == by_id[id].stim.data[0] && pool_rd_be[0] == by_id[id].stim.be[0],
            $sformatf("pool beat 0 of id %0d", id));
      if (by_id[id].stim.beats >= 2) begin
        check(pool_rd_data[1] == by_id[id].stim.data[1] && pool_rd_be[1] == by_id[id].stim.be[1],
              $sformatf("pool beat 1 of id %0d", id));
      end
      rsp_done_valid = 1'b1;
      rsp_done.slot  = by_id[id].slot;
      rsp_done.beats = 2'(rsp_beats(by_id[id].stim.op));
      room_used -= rsp_beats(by_id[id].stim.op);
      id_of_slot[by_id[id].slot] = -1;
      by_id[id].live             = 0;
      readback_id                = -1;
    end
    pool_rd_en = 1'b0;
    if (rsp_on && done_q.size() > 0 && done_q[0].due <= cycle) begin
      pool_rd_en   = 1'b1;
      pool_rd_slot = done_q[0].slot;
      readback_id  = id_of_slot[done_q[0].slot];
      void'(done_q.pop_front());
    end

    // Internal completions use cycles without a request completion
    if (!rsp_done_valid && rsp_on && !int_hold && int_done_q.size() > 0 &&
        int_done_q[0].due <= cycle) begin
      rsp_done_valid = 1'b1;
      rsp_done.slot  = int_done_q[0].slot;
      rsp_done.beats = 2'd0;
      void'(int_done_q.pop_front());
    end
    if (walk_op_done) int_done_seen++;

    // Walker operations, held until taken
    walk_op_valid = walk_addr_q.size() > 0;
    if (walk_op_valid) begin
      walk_op_addr = walk_addr_q[0];
      walk_op_dom  = walk_dom_q[0];
    end
    if (walk_op_valid && walk_op_ready) begin
      int_addr_q.push_back(walk_addr_q.pop_front());
      int_dom_q.push_back(walk_dom_q.pop_front());
      int_handed++;
    end

    // Credit returns on both return ports
    credit_valid   = 1'b0;
    ent_free_valid = 1'b0;
    if (credits_on && credit_q.size() > 0 && credit_q[0].due <= cycle) begin
      credit_valid = 1'b1;
      credit_part  = credit_q[0].part;
      held[credit_q[0].part]--;
      void'(credit_q.pop_front());
    end
    if (credits_on && credit_q.size() > 0 && credit_q[0].due <= cycle) begin
      ent_free_valid = 1'b1;
      ent_free_part  = credit_q[0].part;
      held[credit_q[0].part]--;
      void'(credit_q.pop_front());
    end

    // Admission sink
    adm_ready = ($urandom_range(1, 100) <= adm_ready_pct);
    if (adm_valid && adm_ready) on_admit();

    // Replays
    if (replay_drop) begin
      replay_valid = 1'b0;
      replay_drop  = 0;
    end
    if (!replay_valid && replay_q.size() > 0) begin
      replay_cur   = replay_q.pop_front();
      replay_valid = 1'b1;
      replay_slot  = replay_cur.slot;
      replay_trk   = replay_cur.ent;
      replay_gen   = replay_cur.gen;
      replay_err   = replay_cur.err;
      replay_wbb   = replay_cur.wbb;
    end
    if (replay_valid && replay_ready) begin
      replay_pend.push_back(replay_cur);
      replay_drop = 1;
    end

    // Request beats, held until accepted
    if (!req_hold) begin
      req_valid = 1'b0;
      if (!cur_active && send_q.size() > 0) begin
        cur        = send_q.pop_front();
        cur_active = 1;
        cur_beat   = 0;
      end
      if (cur_active && $urandom_range(1, 100) <= valid_pct) begin
        req_valid  = 1'b1;
        req_op     = cur.op;
        req_addr   = cur.addr;
        req_domain = cur.dom;
        req_id     = id_t'(next_id);
        req_data   = cur.data[cur_beat%MAX_BEATS];
        req_be     = cur.be[cur_beat%MAX_BEATS];
        req_last   = (cur_beat == int'(cur.beats) - 1);
        // Fields of later beats carry no meaning
        if (cur_beat > 0) begin
          req_op     = op_e'($urandom_range(0, 3));
          req_addr   = {$urandom(), $urandom()};
          req_domain = dom_t'($urandom());
        end
      end
    end
    if (req_valid && req_ready) begin
      on_accept();
      req_hold = 0;
    end else begin
      req_hold = req_valid;
    end
  endtask

  task automatic on_accept();
    int id;
    id = next_id;
    if (cur_beat == 0) begin
      check(!by_id[id].live, "id free at acceptance");
      by_id[id].live = 1;
      by_id[id].admitted = 0;
      by_id[id].seq = next_seq++;
      by_id[id].stim = cur;
      by_id[id].part = dom_part[cur.dom];
      by_id[id].malformed = int'(cur.beats) != op_beats(cur.op);
      by_id[id].full = !by_id[id].malformed && op_beats(cur.op) == 2 && (&cur.be[0]) &&
          (&cur.be[1]);
      last_accept_cycle = cycle;
      if (by_id[id].malformed) malformed_sent++;
    end
    cur_beat++;
    // The next ID skips requests that are still live, such as those whose
    // slots a test keeps for replays
    if (req_last) begin
      cur_active = 0;
      next_id    = (next_id + 1) % 256;
      for (int n = 0; n < 256 && by_id[next_id].live; n++) next_id = (next_id + 1) % 256;
    end
  endtask

  // A grant above the partition's minimum, and every internal operation, takes
  // an entry only while the free entries exceed the unmet minimums. Returns
  // reach this model before the design, so it never sees fewer free entries.
  task automatic check_shared(part_t part, bit internal);
    int free;
    int reserve;
    free = EXP_ENTRIES;
    reserve = 0;
    for (int p = 0; p < PARTITIONS; p++) begin
      free -= held[p];
      if (held[p] < int'(part_min[p])) reserve += int'(part_min[p]) - held[p];
    end
    if (internal || held[part] >= int'(part_min[part])) begin
      check(free > reserve, $sformatf(
            "partition %0d takes a shared entry with %0d free and %0d reserved", part, free,
            reserve));
    end
  endtask

  task automatic on_admit();
    int id;
    id = int'(adm_req.id);
    if (first_adm_cycle < 0) first_adm_cycle = cycle;
    if (slot_internal[adm_req.slot] && !adm_req.replay) begin
      check(int_addr_q.size() > 0, "internal operation admitted after its handshake");
      if (int_addr_q.size() > 0) begin
        check(adm_req.op == OP_CLEAN_INV && adm_req.addr == int_addr_q[0] &&
                adm_req.dom == int_dom_q[0] && adm_req.part == dom_part[int_dom_q[0]] &&
                !adm_req.replay && !adm_req.malformed && !adm_req.full,
              "internal operation fields");
        int_slot_addr[adm_req.slot] = int_addr_q.pop_front();
        int_slot_dom[adm_req.slot]  = int_dom_q.pop_front();
      end
      check_shared(adm_req.part, 1);
      int_admitted++;
      held[adm_req.part]++;
      credit_q.push_back('{due: cycle + credit_delay, part: adm_req.part});
      int_done_q.push_back('{due: cycle + rsp_delay, slot: adm_req.slot, beats: 0});
      return;
    end
    if (adm_req.replay) begin
      int at;
      at = -1;
      foreach (replay_pend[i]) if (at < 0 && replay_pend[i].slot == adm_req.slot) at = i;
      check(at >= 0, "replay admitted after its handshake");
      if (at < 0) return;
      // A walker slot's replay is decided by lookup, so its error flag is dropped
      check(
          adm_req.ent == replay_pend[at].ent && adm_req.gen == replay_pend[at].gen &&
            adm_req.err == (replay_pend[at].err && !slot_internal[adm_req.slot]) &&
            adm_req.wbb_held == replay_pend[at].wbb,
          "replay fields from the replay port");
      for (int i = 0; i < at; i++) begin
        check(replay_pend[i].ent != adm_req.ent, $sformatf(
              "replay of slot %0d overtakes an older replay of its entry", adm_req.slot));
      end
      replay_order.push_back(int'(adm_req.slot));
      replay_pend.delete(at);
      if (slot_internal[adm_req.slot]) begin
        check(adm_req.op == OP_CLEAN_INV && adm_req.addr == int_slot_addr[adm_req.slot] &&
                adm_req.dom == int_slot_dom[adm_req.slot],
              "walker replay record rebuilt from the slot");
        replays_internal++;
        if (adm_req.err) internal_err_seen++;
      end else begin
        check(
            id_of_slot[adm_req.slot] >= 0 && adm_req.id == id_t'(id_of_slot[adm_req.slot]) &&
              adm_req.addr == by_id[id_of_slot[adm_req.slot]].stim.addr,
            "replay record rebuilt from the slot");
        if (adm_req.err) port_err_seen++;
      end
      admitted_replay++;
      new_at_replay = admitted_new;
      return;
    end
    check(!adm_stop, "no new request admitted while admission is stopped");
    check(by_id[id].live && !by_id[id].admitted, $sformatf("admitted id %0d is waiting", id));
    check(
        adm_req.op == by_id[id].stim.op && adm_req.addr == by_id[id].stim.addr &&
          adm_req.dom == by_id[id].stim.dom && adm_req.part == by_id[id].part,
        $sformatf("fields of id %0d", id));
    check(adm_req.malformed == by_id[id].malformed, $sformatf("malformed flag of id %0d", id));
    check(adm_req.full == by_id[id].full, $sformatf("full flag of id %0d", id));
    check(!adm_req.replay && adm_req.ent == '0 && adm_req.gen == '0 && !adm_req.err
            && !adm_req.wbb_held,
          "new request carries no replay fields");
    check(id_of_slot[adm_req.slot] < 0, "slot of an admitted request is unique");
    for (int o = 0; o < 256; o++) begin
      if (by_id[o].live && !by_id[o].admitted && by_id[o].stim.addr == adm_req.addr &&
          by_id[o].seq < by_id[id].seq) begin
        check(0, $sformatf("id %0d overtakes older id %0d on its address", id, o));
      end
    end
    check_shared(adm_req.part, 0);
    by_id[id].admitted       = 1;
    by_id[id].slot           = adm_req.slot;
    id_of_slot[adm_req.slot] = id;
    admitted_new++;
    grants_of[adm_req.part]++;
    held[adm_req.part]++;
    room_used += rsp_beats(adm_req.op);
    check(held[adm_req.part] <= int'(part_max[adm_req.part]) + EXP_SPARE,
          "partition within its entry limit");
    check(room_used <= EXP_ROOM, "response room never exceeded");
    begin
      int total;
      total = 0;
      for (int p = 0; p < PARTITIONS; p++) total += held[p];
      check(total <= EXP_ENTRIES, "entries within the miss-entry count");
    end
    credit_q.push_back('{due: cycle + credit_delay, part: adm_req.part});
    done_q.push_back('{due: cycle + rsp_delay, slot: adm_req.slot, beats: rsp_beats(adm_req.op)
                     });
  endtask

  // ---------------------------------------------------------------------------
  // Sequence helpers
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_idle(int limit = 20000);
    int n;
    n = 0;
    while ((send_q.size() > 0 || cur_active) && n < limit) begin
      @(negedge clk);
      n++;
    end
    wait_cycles(40);
  endtask

  function automatic int waiting();
    int n;
    n = 0;
    for (int i = 0; i < 256; i++) if (by_id[i].live && !by_id[i].admitted) n++;
    return n;
  endfunction

  task automatic drain();
    credits_on    = 1;
    rsp_on        = 1;
    adm_ready_pct = 100;
    wait_idle();
    for (
        int n = 0; n < 5000 && (waiting() > 0 || done_q.size() > 0 || credit_q.size() > 0); n++
    ) begin
      @(negedge clk);
    end
    wait_cycles(4);
    check(waiting() == 0 && done_q.size() == 0, "every accepted request admitted and released");
  endtask

  task automatic default_config();
    for (int d = 0; d < DOMAINS; d++) dom_part[d] = part_t'(d % PARTITIONS);
    for (int p = 0; p < PARTITIONS; p++) begin
      part_weight[p] = 4'd1;
      part_min[p]    = '0;
      part_max[p]    = (TRK_W+1)'(EXP_TRACKERS);
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    wait_cycles(3);
    send_q.delete();
    credit_q.delete();
    done_q.delete();
    for (int i = 0; i < 256; i++) by_id[i].live = 0;
    for (int s = 0; s < EXP_SLOTS; s++) id_of_slot[s] = -1;
    for (int p = 0; p < PARTITIONS; p++) begin
      held[p]      = 0;
      grants_of[p] = 0;
    end
    cur_active      = 0;
    room_used       = 0;
    readback_id     = -1;
    replay_q.delete();
    replay_pend.delete();
    replay_drop     = 0;
    req_hold        = 0;
    walk_addr_q.delete();
    walk_dom_q.delete();
    int_addr_q.delete();
    int_dom_q.delete();
    int_done_q.delete();
    int_hold        = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic addr_t unique_addr();
    return {$urandom(), $urandom()};
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_latency();
    send_q.push_back(good_req(OP_READ, unique_addr(), 8'd3));
    first_adm_cycle = -1;
    wait_cycles(12);
    check(first_adm_cycle == last_accept_cycle + 2, $sformatf(
          "admission %0d cycles after the beat", first_adm_cycle - last_accept_cycle));
    drain();
  endtask

  task automatic test_acceptance();
    op_e op;
    valid_pct     = 70;
    adm_ready_pct = 60;
    for (int i = 0; i < 600; i++) begin
      op = op_e'($urandom_range(0, 3));
      send_q.push_back(good_req(op, addr_t'($urandom_range(0, 40)), dom_t'($urandom())));
    end
    drain();
    valid_pct = 100;
  endtask

  task automatic test_malformed();
    int sent;
    sent = malformed_sent;
    malformed_seen = 0;
    send_q.push_back(make_req(OP_READ, unique_addr(), 8'd1, 2, 0));
    send_q.push_back(make_req(OP_WRITE, unique_addr(), 8'd2, 1, 1));
    send_q.push_back(make_req(OP_STASH, unique_addr(), 8'd3, 4, 1));
    send_q.push_back(make_req(OP_CLEAN_INV, unique_addr(), 8'd4, 3, 0));
    send_q.push_back(make_req(OP_WRITE, unique_addr(), 8'd5, 2, 1));
    send_q.push_back(make_req(OP_STASH, unique_addr(), 8'd6, 3, 1));
    drain();
    check(malformed_sent - sent == 5 && malformed_seen == 5, $sformatf(
          "malformed pulses %0d", malformed_seen));
  endtask

  task automatic test_same_address();
    addr_t a;
    a = unique_addr();
    // Partition 2 holds every entry it may, so its request waits
    part_max[2] = 1;
    credits_on = 0;
    dom_part[9] = 4'd2;
    for (int i = 0; i < 1 + EXP_SPARE; i++) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd9));
    wait_idle();
    send_q.push_back(good_req(OP_WRITE, a, 8'd9));
    wait_idle();
    // The domain moves to partition 5, whose queue is free
    dom_part[9] = 4'd5;
    send_q.push_back(good_req(OP_READ, a, 8'd9));
    send_q.push_back(good_req(OP_READ, unique_addr(), 8'd10));
    wait_idle();
    wait_cycles(30);
    check(waiting() == 2, $sformatf("younger same-address request waits (%0d)", waiting()));
    drain();
    part_max[2]   = (TRK_W + 1)'(EXP_TRACKERS);
    dom_part[9]   = 4'd9;

    // Random same-address traffic across moving domains
    adm_ready_pct = 70;
    credit_delay  = 5;
    for (int i = 0; i < 800; i++) begin
      if ($urandom_range(0, 20) == 0) dom_part[$urandom_range(0, 3)] = part_t'($urandom());
      send_q.push_back(
          good_req(
          op_e'($urandom_range(0, 3)), addr_t'($urandom_range(0, 6)), dom_t'($urandom_range(0, 3))
          ));
      if (send_q.size() > 4) wait_cycles(1);
    end
    drain();
    credit_delay = 2;
    default_config();
  endtask

  task automatic test_weights();
    int weights[4] = '{4, 2, 1, 1};
    int start[4];
    int total;
    int sent[4];
    default_config();
    for (int p = 0; p < 4; p++) part_weight[p] = 4'(weights[p]);
    credit_delay  = 1;
    rsp_delay     = 2;
    // Downstream takes half the cycles, so arbitration sets the shares
    adm_ready_pct = 50;
    for (int p = 0; p < PARTITIONS; p++) grants_of[p] = 0;
    for (int p = 0; p < 4; p++) sent[p] = 0;
    // Keep every partition backlogged
    for (int n = 0; n < 12000; n++) begin
      int low;
      int lowest_wait;
      lowest_wait = 1 << 30;
      low = 0;
      for (int p = 0; p < 4; p++) begin
        if (sent[p] - grants_of[p] < lowest_wait) begin
          lowest_wait = sent[p] - grants_of[p];
          low = p;
        end
      end
      if (send_q.size() < 2) begin
        send_q.push_back(good_req(OP_READ, unique_addr(), dom_t'(low)));
        sent[low]++;
      end
      if (n == 2000) for (int p = 0; p < 4; p++) start[p] = grants_of[p];
      @(negedge clk);
    end
    total = 0;
    for (int p = 0; p < 4; p++) total += grants_of[p] - start[p];
    for (int p = 0; p < 4; p++) begin
      real share;
      share = real'(grants_of[p] - start[p]) / real'(total);
      $display("weight %0d share %0.4f of %0d grants", weights[p], share, total);
      check(share > weights[p] / 8.0 - 0.02 && share < weights[p] / 8.0 + 0.02, $sformatf(
            "share of weight %0d is %0.4f", weights[p], share));
    end
    drain();
    default_config();
    credit_delay = 2;
    rsp_delay    = 4;
  endtask

  task automatic test_credits();
    int base;
    int reserve;
    // Maximum of one partition plus the spare entries, no returns
    credits_on = 0;
    part_max[1] = 3;
    base = admitted_new;
    for (int i = 0; i < 3 + EXP_SPARE + 3; i++) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd1));
    wait_idle();
    check(admitted_new - base == 3 + EXP_SPARE, $sformatf("maximum 3 admitted %0d entries",
                                                          admitted_new - base));
    credits_on = 1;
    drain();
    default_config();

    // Every miss entry in use
    credits_on = 0;
    base = admitted_new;
    for (int i = 0; i < EXP_ENTRIES + 6 && i < EXP_SLOTS - 2; i++) begin
      send_q.push_back(good_req(OP_CLEAN_INV, unique_addr(), dom_t'(i % 3)));
    end
    wait_idle();
    check(admitted_new - base == EXP_ENTRIES, $sformatf(
          "entry count %0d admitted %0d", EXP_ENTRIES, admitted_new - base));

    // A returned entry is granted again within two cycles of its pulse
    if (waiting() > 0) begin
      int at;
      credit_q[0].due = cycle + 1;
      credits_on = 1;
      base = admitted_new;
      at = cycle;
      while (admitted_new == base && cycle < at + 20) @(negedge clk);
      check(cycle - at <= 4, $sformatf("freed entry granted %0d cycles after its return",
                                       cycle - at - 2));
    end
    credits_on = 1;
    drain();

    // Minimum held back for partition 1 while partition 0 floods
    reserve     = EXP_TRACKERS / 4;
    part_min[1] = (TRK_W + 1)'(reserve);
    credits_on  = 0;
    base        = admitted_new;
    for (int i = 0; i < EXP_ENTRIES && i < EXP_SLOTS - 2; i++) begin
      send_q.push_back(good_req(OP_READ, unique_addr(), 8'd0));
    end
    wait_idle();
    check(held[0] == EXP_ENTRIES - reserve, $sformatf("unreserved entries taken %0d", held[0]));
    for (int i = 0; i < reserve + 2; i++) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd1));
    wait_idle();
    check(held[1] == reserve, $sformatf("reserved entries taken %0d", held[1]));

    // A minimum raised while every shared entry is taken reserves the next
    // returns, and partition 0 takes none of them
    part_min[2] = (TRK_W + 1)'(reserve);
    for (int i = 0; i < reserve; i++) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd2));
    wait_idle();
    credits_on = 1;
    for (int n = 0; n < 400 && held[2] < reserve; n++) @(negedge clk);
    check(held[2] == reserve, $sformatf("raised minimum filled with %0d entries", held[2]));
    credits_on = 1;
    drain();
    default_config();
  endtask

  // Minimums of partitions 0 to 2 leave one shared tracker, and every
  // partition keeps a request waiting. Partitions below their minimum are
  // granted from their own trackers between the contests for the shared one.
  task automatic test_shared_contest();
    localparam int LIFE = 40;
    int gap_max[PARTITIONS];
    int gap[PARTITIONS];
    int open[PARTITIONS];
    int last_grants[PARTITIONS];
    int bound;
    int worst;
    default_config();
    for (int p = 0; p < 3; p++) begin
      part_min[p] = (TRK_W + 1)'((EXP_TRACKERS - 1) / 3 + ((p < (EXP_TRACKERS - 1) % 3) ? 1 : 0));
    end
    credit_delay = LIFE;
    rsp_delay    = 4;
    for (int p = 0; p < PARTITIONS; p++) begin
      gap_max[p]     = 0;
      gap[p]         = 0;
      last_grants[p] = grants_of[p];
    end
    for (int n = 0; n < 30000; n++) begin
      int low;
      for (int p = 0; p < PARTITIONS; p++) open[p] = 0;
      for (int i = 0; i < 256; i++) if (by_id[i].live && !by_id[i].admitted) open[by_id[i].part]++;
      low = 0;
      for (int p = 1; p < PARTITIONS; p++) if (open[p] < open[low]) low = p;
      // Requester IDs wrap at 256, so a new request waits for the ID it will take
      if (send_q.size() < 2 && !by_id[(next_id+cur_active+send_q.size())%256].live) begin
        send_q.push_back(good_req(OP_READ, unique_addr(), dom_t'(low)));
      end
      @(negedge clk);
      for (int p = 0; p < PARTITIONS; p++) begin
        if (grants_of[p] != last_grants[p] || open[p] == 0) gap[p] = 0;
        else gap[p]++;
        if (gap[p] > gap_max[p]) gap_max[p] = gap[p];
        last_grants[p] = grants_of[p];
      end
    end

    // Each contest follows a shared tracker life, and a partition waits out
    // at most its own round and one grant to every other partition
    bound = 2 * PARTITIONS * (LIFE + 4);
    worst = 0;
    for (int p = 0; p < PARTITIONS; p++) if (gap_max[p] > gap_max[worst]) worst = p;
    $display("shared contest: longest wait %0d cycles in partition %0d, bound %0d", gap_max[worst],
             worst, bound);
    for (int p = 0; p < PARTITIONS; p++) begin
      check(gap_max[p] <= bound, $sformatf(
            "partition %0d waited %0d cycles for a grant", p, gap_max[p]));
    end
    drain();
    credit_delay = 2;
    default_config();
  endtask

  task automatic test_room();
    int base;
    rsp_on = 0;
    base   = admitted_new;
    for (int i = 0; i < EXP_SLOTS - 4; i++)
      send_q.push_back(good_req(OP_READ, unique_addr(), 8'd4));
    wait_idle();
    check(
        admitted_new - base == EXP_ROOM / 2 || (EXP_ROOM / 2 > EXP_SLOTS - 4 &&
          admitted_new - base == EXP_SLOTS - 4),
        $sformatf("reads within room admitted %0d", admitted_new - base));
    check(room_used <= EXP_ROOM, "room held");
    drain();

    // Room for one beat left admits a write and holds a read
    rsp_on = 0;
    base   = admitted_new;
    if (EXP_ROOM / 2 + 2 <= EXP_SLOTS) begin
      send_q.push_back(good_req(OP_WRITE, unique_addr(), 8'd4));
      for (int i = 0; i < (EXP_ROOM - 2) / 2; i++) begin
        send_q.push_back(good_req(OP_READ, unique_addr(), 8'd4));
      end
    end
    wait_idle();
    if (EXP_ROOM - room_used == 1) begin
      send_q.push_back(good_req(OP_READ, unique_addr(), 8'd5));
      send_q.push_back(good_req(OP_WRITE, unique_addr(), 8'd6));
      wait_idle();
      check(room_used == EXP_ROOM && waiting() == 1, "last beat of room goes to the write");
    end
    drain();
  endtask

  function automatic replay_t mk_replay(int id, int trk);
    replay_t r;
    r.slot = by_id[id].slot;
    r.ent  = ent_t'(trk);
    r.gen  = 2'($urandom());
    r.err  = 1'($urandom());
    r.wbb  = 1'($urandom());
    return r;
  endfunction

  // Live admitted requests of one domain, kept out of the response model so
  // their slots stay allocated for replays
  task automatic hold_slots(dom_t dom, int count, ref int ids[$], ref done_t kept[$]);
    int base;
    rsp_on = 0;
    base = admitted_new;
    for (int i = 0; i < count; i++) send_q.push_back(good_req(OP_WRITE, unique_addr(), dom));
    wait_idle();
    ids.delete();
    for (int s = 0; s < EXP_SLOTS; s++) begin
      if (id_of_slot[s] >= 0 && by_id[id_of_slot[s]].stim.dom == dom) ids.push_back(id_of_slot[s]);
    end
    check(ids.size() == count, $sformatf("%0d live slots of domain %0d", ids.size(), dom));
    for (int i = done_q.size() - 1; i >= 0; i--) begin
      if (id_of_slot[done_q[i].slot] >= 0 && by_id[id_of_slot[done_q[i].slot]].stim.dom == dom) begin
        kept.push_back(done_q[i]);
        done_q.delete(i);
      end
    end
    rsp_on = 1;
  endtask

  task automatic test_replay();
    int ids7[$];
    int ids12[$];
    int ids13[$];
    done_t kept[$];
    int base;
    int base_new;
    int base_grants;
    int replays;
    default_config();
    hold_slots(8'd7, 3, ids7, kept);

    // No entries and no room for new requests, a replay goes anyway
    credits_on = 0;
    part_max[8] = 1;
    adm_ready_pct = 0;
    for (int i = 0; i < 4 + EXP_SPARE; i++) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd8));
    wait_idle();
    base = admitted_replay;
    replay_q.push_back(mk_replay(ids7[0], EXP_TRACKERS - 1));
    wait_cycles(3);
    adm_ready_pct = 100;
    wait_cycles(10);
    check(admitted_replay == base + 1, "replay admitted while new requests wait");
    credits_on = 1;
    drain();
    default_config();

    // A replay goes ahead of its own partition's waiting requests
    adm_ready_pct = 0;
    for (int i = 0; i < 4; i++) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd7));
    wait_idle();
    base        = admitted_replay;
    base_grants = grants_of[7];
    replay_q.push_back(mk_replay(ids7[1], 1));
    wait_cycles(4);
    adm_ready_pct = 100;
    wait_cycles(12);
    check(admitted_replay == base + 1, "replay of a partition with a backlog admitted");
    drain();

    // Replays of one partition take its turns only, weights 1 and 3
    part_weight[1] = 4'd3;
    replays  = admitted_replay;
    base_grants = grants_of[1];
    for (int n = 0; n < 600; n++) begin
      if (replay_q.size() < 2 && replay_pend.size() < 4) begin
        replay_q.push_back(mk_replay(ids7[n % 3], n % 3));
      end
      if (send_q.size() < 2) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd1));
      if (n == 100) begin
        base_grants = grants_of[1];
        replays     = admitted_replay;
      end
      @(negedge clk);
    end
    begin
      int reps;
      int news;
      reps = admitted_replay - replays;
      news = grants_of[1] - base_grants;
      $display("replay share: %0d replays of partition 7, %0d new requests of partition 1", reps,
               news);
      // The formal size has too few slots to keep partition 1 backlogged
      check((EXP_SLOTS < 32 || news * 100 >= (reps + news) * 65) && reps > 0, $sformatf(
            "partition 1 got %0d of %0d grants beside replays", news, reps + news));
    end
    wait_cycles(20);
    drain();
    part_weight[1] = 4'd1;

    // A refresh stop holds new requests only, replays still get turns
    adm_stop = 1'b1;
    wait_cycles(2);
    base_new = admitted_new;
    base     = admitted_replay;
    for (int i = 0; i < 3; i++) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd7));
    replay_q.push_back(mk_replay(ids7[2], 2));
    replay_q.push_back(mk_replay(ids7[0], 3));
    wait_idle();
    wait_cycles(20);
    check(admitted_replay == base + 2 && admitted_new == base_new,
          "replays admitted while admission is stopped");
    adm_stop = 1'b0;
    drain();

    // Replays of one entry in two partitions keep their order. Partition 12
    // is granted last, so the search starts after it and would reach 13 first.
    hold_slots(8'd12, 1, ids12, kept);
    hold_slots(8'd13, 1, ids13, kept);
    send_q.push_back(good_req(OP_READ, unique_addr(), 8'd12));
    wait_idle();
    adm_ready_pct = 0;
    for (int i = 0; i < 3; i++) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd5));
    wait_cycles(20);
    replay_order.delete();
    replay_q.push_back(mk_replay(ids12[0], 5));
    replay_q.push_back(mk_replay(ids13[0], 5));
    replay_q.push_back(mk_replay(ids7[1], 6));
    wait_cycles(12);
    adm_ready_pct = 100;
    wait_cycles(20);
    check(replay_order.size() == 3, $sformatf("%0d of 3 ordered replays admitted",
                                              replay_order.size()));
    drain();

    // Give the kept slots back
    foreach (kept[i]) done_q.push_back('{due: cycle + 1, slot: kept[i].slot, beats: kept[i].beats});
    drain();
    default_config();
  endtask

  task automatic push_walk_ops(int count);
    for (int i = 0; i < count; i++) begin
      walk_addr_q.push_back(unique_addr());
      walk_dom_q.push_back(dom_t'($urandom()));
    end
  endtask

  task automatic wait_walk_ops(int limit = 5000);
    for (int n = 0; n < limit && (walk_addr_q.size() > 0 || int_addr_q.size() > 0 ||
                                  int_done_q.size() > 0); n++) begin
      @(negedge clk);
    end
    wait_cycles(4);
  endtask

  task automatic test_internal();
    int base_handed;
    int base_done;
    int base_new;
    int accepted;
    int reserve;

    // Mixed with request traffic, every operation admitted and reported done
    base_handed = int_handed;
    base_done   = int_done_seen;
    valid_pct     = 80;
    adm_ready_pct = 70;
    for (int i = 0; i < 200; i++) begin
      send_q.push_back(good_req(op_e'($urandom_range(0, 3)), addr_t'($urandom_range(0, 30)),
                                dom_t'($urandom())));
    end
    push_walk_ops(40);
    wait_walk_ops();
    drain();
    check(int_handed - base_handed == 40 && int_done_seen - base_done == 40, $sformatf(
          "internal operations %0d handed, %0d done", int_handed - base_handed,
          int_done_seen - base_done));
    check(ingress_idle, "idle after the drain");

    // A pool filled by the port still takes walker operations
    reserve  = (EXP_SLOTS >= 32) ? 4 : 1;
    rsp_on   = 0;
    base_new = admitted_new;
    for (int i = 0; i < EXP_SLOTS; i++) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd2));
    wait_cycles(3 * EXP_SLOTS + 40);
    accepted = EXP_SLOTS - send_q.size() - (cur_active ? 1 : 0);
    check(accepted == EXP_SLOTS - reserve, $sformatf(
          "port takes %0d slots, expected %0d", accepted, EXP_SLOTS - reserve));
    base_handed = int_handed;
    push_walk_ops(reserve);
    wait_cycles(40);
    check(int_handed - base_handed == reserve, "walker slots taken in a full pool");
    check(int_addr_q.size() == 0 || admitted_new - base_new < EXP_ROOM / 2,
          "walker operations admitted without response room");
    rsp_on = 1;
    wait_walk_ops();
    drain();

    // Internal operations charge no partition's maximum
    part_max[2] = 1;
    credits_on  = 0;
    base_handed = int_handed;
    for (int i = 0; i < 3; i++) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd2));
    wait_idle();
    walk_addr_q.push_back(unique_addr());
    walk_dom_q.push_back(8'd2);
    wait_cycles(30);
    check(int_admitted > 0 && int_addr_q.size() == 0, "internal operation past a partition at its maximum");
    credits_on = 1;
    wait_walk_ops();
    drain();
    default_config();
  endtask

  // Replays of a walker slot reach the decision without the error flag,
  // whatever the miss entry sent, while a request slot keeps it
  task automatic test_internal_replay();
    int       ids9[$];
    done_t    kept[$];
    slot_t    walk_slot;
    replay_t  r;
    int       base;
    int       base_int;
    int       base_err;
    int       base_port_err;

    default_config();
    hold_slots(8'd9, 1, ids9, kept);
    int_hold = 1;
    walk_addr_q.push_back(unique_addr());
    walk_dom_q.push_back(8'd9);
    wait_cycles(30);
    check(int_addr_q.size() == 0 && int_done_q.size() == 1, "walker operation admitted and held");
    walk_slot = int_done_q[0].slot;
    check(slot_internal[walk_slot], "held walker slot flagged internal");

    base          = admitted_replay;
    base_int      = replays_internal;
    base_err      = internal_err_seen;
    base_port_err = port_err_seen;
    for (int i = 0; i < 6; i++) begin
      r      = mk_replay(ids9[0], 4);
      r.slot = walk_slot;
      r.err  = i[0] || i[1];
      replay_q.push_back(r);
      r      = mk_replay(ids9[0], 5);
      r.err  = 1'b1;
      replay_q.push_back(r);
    end
    wait_cycles(80);
    check(admitted_replay == base + 12 && replays_internal == base_int + 6, $sformatf(
          "%0d of 12 replays admitted, %0d of 6 from the walker slot", admitted_replay - base,
          replays_internal - base_int));
    check(internal_err_seen == base_err, "no walker replay admitted with the error flag");
    check(port_err_seen == base_port_err + 6, "request replays keep the error flag");

    int_hold = 0;
    wait_walk_ops();
    foreach (kept[i]) done_q.push_back('{due: cycle + 1, slot: kept[i].slot, beats: kept[i].beats});
    drain();
    check(!slot_internal[walk_slot], "walker slot released");
    default_config();
  endtask

  task automatic test_hold();
    int base;
    int base_int;
    // Held partition admits nothing new, the others go on
    part_hold    = '0;
    part_hold[3] = 1'b1;
    wait_cycles(2);
    base = grants_of[3];
    for (int i = 0; i < 20; i++) begin
      send_q.push_back(good_req(OP_READ, unique_addr(), 8'd3));
      send_q.push_back(good_req(OP_READ, unique_addr(), 8'd4));
    end
    wait_idle();
    wait_cycles(100);
    check(grants_of[3] == base && grants_of[4] > 0, "held partition waits");
    part_hold = '0;
    drain();
    check(grants_of[3] == base + 20, "held partition resumes");

    // Stopped admission still takes walker operations
    adm_stop = 1'b1;
    wait_cycles(2);
    base     = admitted_new;
    base_int = int_admitted;
    for (int i = 0; i < 10; i++) send_q.push_back(good_req(OP_WRITE, unique_addr(), 8'd5));
    push_walk_ops(3);
    wait_idle();
    wait_cycles(100);
    check(admitted_new == base && int_admitted == base_int + 3, "stop holds new requests only");
    adm_stop = 1'b0;
    wait_walk_ops();
    drain();
    check(admitted_new == base + 10, "admission resumes");
  endtask

  task automatic test_reset_in_traffic();
    valid_pct     = 90;
    adm_ready_pct = 50;
    for (int i = 0; i < 200; i++) begin
      send_q.push_back(
          good_req(op_e'($urandom_range(0, 3)), addr_t'($urandom_range(0, 9)), dom_t'($urandom())));
    end
    wait_cycles(150);
    do_reset();
    valid_pct = 100;
    for (int i = 0; i < 50; i++) send_q.push_back(good_req(OP_READ, unique_addr(), 8'd0));
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    errors          = 0;
    checks          = 0;
    cycle           = 0;
    next_id         = 0;
    next_seq        = 0;
    adm_ready_pct   = 100;
    valid_pct       = 100;
    credits_on      = 1;
    rsp_on          = 1;
    credit_delay    = 2;
    rsp_delay       = 4;
    malformed_seen  = 0;
    malformed_sent  = 0;
    admitted_new    = 0;
    admitted_replay = 0;
    first_adm_cycle = -1;
    enable          = 1'b1;
    req_valid       = 1'b0;
    req_op          = OP_READ;
    req_addr        = '0;
    req_domain      = '0;
    req_id          = '0;
    req_data        = '0;
    req_be          = '0;
    req_last        = 1'b0;
    replay_valid    = 1'b0;
    replay_slot     = '0;
    replay_trk      = '0;
    replay_gen      = '0;
    replay_err      = 1'b0;
    replay_wbb      = 1'b0;
    credit_valid    = 1'b0;
    credit_part     = '0;
    ent_free_valid  = 1'b0;
    ent_free_part   = '0;
    rsp_done_valid  = 1'b0;
    rsp_done        = '0;
    pool_rd_en      = 1'b0;
    pool_rd_slot    = '0;
    adm_ready       = 1'b0;
    part_hold       = '0;
    adm_stop        = 1'b0;
    walk_op_valid   = 1'b0;
    walk_op_addr    = '0;
    walk_op_dom     = '0;
    int_handed      = 0;
    int_admitted    = 0;
    int_done_seen   = 0;
    replays_internal  = 0;
    internal_err_seen = 0;
    port_err_seen     = 0;
    int_hold        = 0;
    default_config();
    do_reset();

    test_latency();
    test_acceptance();
    test_malformed();
    test_same_address();
`ifndef DBL_CFG_FORMAL
    test_weights();
`endif
    test_credits();
    test_shared_contest();
    test_room();
    test_replay();
    test_internal();
    test_internal_replay();
    test_hold();
    test_reset_in_traffic();

    if (errors == 0 && checks > 0) begin
      $display("PASS tb_dbl_ingress (%0d checks, %0d admitted)", checks, admitted_new);
      $finish;
    end else begin
      $display("FAIL tb_dbl_ingress (%0d of %0d checks failed)", errors, checks);
      $fatal(1);
    end
  end

  initial begin
    #20ms;
    $display("FAIL tb_dbl_ingress (timeout)");
    $fatal(1);
  end

endmodule
