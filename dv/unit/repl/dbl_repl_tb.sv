// =============================================================================
// dbl_repl_tb.sv
// Unit testbench of the replacement unit
// =============================================================================

module dbl_repl_tb;
  import dbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int unsigned RANDOM_COMMANDS = 3000;
  localparam int unsigned CHI_DRAWS = 16000;
  localparam bitmap_t CHI_BITMAP = 16'h1249;
  localparam part_t CHI_PART = part_t'(5);
  localparam int unsigned STREAM_LENGTH = 64;
  localparam int unsigned POOL_SIZE = (ENTRIES > 24) ? 24 : ENTRIES;
  localparam int unsigned LOC_SETS = (SETS > 8) ? 8 : SETS;
  localparam int unsigned LOCS = SKEWS * LOC_SETS * WAYS;
  localparam int unsigned RELEASE_SPACING = 5;
  localparam int unsigned TIMEOUT_CYCLES = 2000;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit under test
  // ---------------------------------------------------------------------------

  logic                       clk;
  logic                       rst_n;

  part_t                      draw_part;
  logic                       draw_take;
  logic                       draw_valid;
  fptr_t                      draw_fptr;
  logic                       draw_tie;
  logic                       draw_empty;
  logic                       draw_locked;
  bitmap_t   [PARTITIONS-1:0] part_bitmap;
  key_t                       gen_key;
  logic                       gen_reseed;
  logic      [MISS_ENTRIES-1:0] lock_valid;
  fptr_t     [MISS_ENTRIES-1:0] lock_fptr;
  logic                       rcmd_valid;
  logic                       rcmd_ready;
  rcmd_t                      rcmd;
  logic                       rel_valid;
  logic                       rel_ready;
  fptr_t                      rel_fptr;
  logic                       rel_done;
  maint_op_t [MAINT_OPS-1:0] maint;
  logic                       maint_ready;
  tag_t                       maint_rdata;
  retire_t                    maint_retire;
  logic                       resolved_valid;
  seq_t                       resolved_seq;
  logic                       wbb_giveback;
  logic                       wbb_alloc_valid;
  wbb_t                       wbb_alloc_idx;
  addr_t                      wbb_alloc_addr;
  logic                       wbb_alloc_owned;
  ent_t                       wbb_alloc_trk;
  logic                       dcmd_valid;
  logic                       dcmd_ready;
  dcmd_t                      dcmd;
  logic                       clear_done;
  events_t                    events;
  logic                       walk_rd_valid;
  logic                       walk_rd_ready;
  fptr_t                      walk_rd_fptr;
  logic                       walk_rsp_valid;
  logic                       walk_rsp_line;
  addr_t                      walk_rsp_addr;
  dom_t                       walk_rsp_dom;
  logic                       hold;
  logic                       quiet;
  logic                       move_valid;
  logic                       move_ready;
  fptr_t                      move_fptr;
  rptr_t                      move_from;
  rptr_t                      move_to;
  addr_t                      move_addr;
  dom_t                       move_dom;
  logic                       move_done;

  initial clk = 1'b0;
  always #1 clk = !clk;

  dbl_repl u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_draw_part      (draw_part),
      .i_draw_take      (draw_take),
      .o_draw_valid     (draw_valid),
      .o_draw_fptr      (draw_fptr),
      .o_draw_tie       (draw_tie),
      .o_draw_empty     (draw_empty),
      .o_draw_locked    (draw_locked),
      .i_part_bitmap    (part_bitmap),
      .i_gen_key        (gen_key),
      .i_gen_reseed     (gen_reseed),
      .i_lock_valid     (lock_valid),
      .i_lock_fptr      (lock_fptr),
      .i_rcmd_valid     (rcmd_valid),
      .o_rcmd_ready     (rcmd_ready),
      .i_rcmd           (rcmd),
      .i_rel_valid      (rel_valid),
      .o_rel_ready      (rel_ready),
      .i_rel_fptr       (rel_fptr),
      .o_rel_done       (rel_done),
      .i_walk_rd_valid  (walk_rd_valid),
      .o_walk_rd_ready  (walk_rd_ready),
      .i_walk_rd_fptr   (walk_rd_fptr),
      .o_walk_rsp_valid (walk_rsp_valid),
      .o_walk_rsp_line  (walk_rsp_line),
      .o_walk_rsp_addr  (walk_rsp_addr),
      .o_walk_rsp_dom   (walk_rsp_dom),
      .i_hold           (hold),
      .o_quiet          (quiet),
      .i_move_valid     (move_valid),
      .o_move_ready     (move_ready),
      .i_move_fptr      (move_fptr),
      .i_move_from      (move_from),
      .i_move_to        (move_to),
      .i_move_addr      (move_addr),
      .i_move_dom       (move_dom),
      .o_move_done      (move_done),
      .o_maint          (maint),
      .i_maint_ready    (maint_ready),
      .i_maint_rdata    (maint_rdata),
      .o_maint_retire   (maint_retire),
      .o_resolved_valid (resolved_valid),
      .o_resolved_seq   (resolved_seq),
      .o_wbb_giveback   (wbb_giveback),
      .o_wbb_alloc_valid(wbb_alloc_valid),
      .i_wbb_alloc_idx  (wbb_alloc_idx),
      .o_wbb_alloc_addr (wbb_alloc_addr),
      .o_wbb_alloc_owned(wbb_alloc_owned),
      .o_wbb_alloc_trk  (wbb_alloc_trk),
      .o_dcmd_valid     (dcmd_valid),
      .i_dcmd_ready     (dcmd_ready),
      .o_dcmd           (dcmd),
      .o_clear_done     (clear_done),
      .o_events         (events)
  );

  // ---------------------------------------------------------------------------
  // Error reporting
  // ---------------------------------------------------------------------------

  int unsigned errors;
  bit          trace;
  int unsigned cycle;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Reference state of the install engine
  // ---------------------------------------------------------------------------

  typedef struct {
    bit    read;
    rptr_t loc;
    tag_t  wdata;
    bit    retire;
  } exp_op_t;

  typedef struct {
    addr_t addr;
    bit    owned;
    ent_t  ent;
  } exp_alloc_t;

  typedef struct {
    seq_t        seq;
    int unsigned allocs;
    bit          clean;
  } exp_resolve_t;

  meta_t       model_meta          [    ENTRIES];
  addr_t       model_addr          [    ENTRIES];
  int unsigned model_touch         [    ENTRIES];
  bit          model_busy          [    ENTRIES];
  bit          loc_used            [       LOCS];
  exp_op_t     exp_ops             [          $];
  exp_op_t     exp_rel_ops         [          $];
  exp_alloc_t  exp_allocs          [          $];
  dcmd_t       exp_dcmds           [          $];
  wbb_t        alloc_order         [          $];
  exp_resolve_t exp_resolves       [          $];
  int unsigned allocs_expected;
  int unsigned allocs_seen;
  int unsigned resolves_seen;
  int unsigned givebacks_seen;
  int unsigned resolve_lead;
  int unsigned accepted;
  int unsigned releases_sent;
  int unsigned releases_done;
  int unsigned evictions_expected;
  int unsigned evictions_seen;
  int unsigned writebacks_expected;
  int unsigned writebacks_seen;
  int unsigned retires_expected;
  int unsigned retires_seen;
  int unsigned maint_cycles;
  int unsigned paired_cycles;
  int unsigned marks_seen;
  seq_t        next_seq;

  // Stub tag array, WBB allocator and handshake pacing
  tag_t        stub_tags           [       LOCS];
  bit          stub_wbb_busy       [WBB_ENTRIES];
  int unsigned stub_wbb_free       [WBB_ENTRIES];
  bit          engine_check;
  int unsigned ready_percent;

  function automatic int unsigned loc_index(input rptr_t loc);
    return (int'(loc.skew) * LOC_SETS + int'(loc.set)) * WAYS + int'(loc.way);
  endfunction

  function automatic rptr_t loc_of(input int unsigned index);
    rptr_t loc;
    loc.way  = way_t'(index % WAYS);
    loc.set  = set_t'((index / WAYS) % LOC_SETS);
    loc.skew = 1'(index / (WAYS * LOC_SETS));
    return loc;
  endfunction

  function automatic string loc_text(input rptr_t loc);
    return $sformatf("skew %0d set %0d way %0d", loc.skew, loc.set, loc.way);
  endfunction

  function automatic string op_text(input maint_op_t op);
    return $sformatf(
        "%s %s valid %0b fptr %0h",
        op.write ? "write" : "read",
        loc_text(
            op.loc
        ),
        op.wdata.valid,
        op.wdata.fptr
    );
  endfunction

  function automatic fptr_t pool_entry(input int unsigned index);
    return fptr_t'(index);
  endfunction

  task automatic model_reset();
    for (int i = 0; i < ENTRIES; i++) begin
      model_meta[i]  = '0;
      model_addr[i]  = '0;
      model_touch[i] = 0;
      model_busy[i]  = 1'b0;
    end
    for (int i = 0; i < LOCS; i++) begin
      loc_used[i] = 1'b0;
    end
    exp_ops.delete();
    exp_rel_ops.delete();
    exp_allocs.delete();
    exp_dcmds.delete();
    alloc_order.delete();
    exp_resolves.delete();
    allocs_expected = 0;
    allocs_seen = 0;
    givebacks_seen = 0;
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      stub_wbb_busy[i] = 1'b0;
    end
    next_seq = seq_t'(1);
  endtask

  // Expected effects of one command, in command order
  task automatic model_apply(input rcmd_t command);
    meta_t   old;
    exp_op_t op;
    dcmd_t   data;
    fptr_t   entry;

    entry              = command.fptr;
    old                = model_meta[entry];
    model_touch[entry] = accepted;
    accepted++;

    unique case (command.kind)
      RC_INSTALL: begin
        if (old.valid) begin
          evictions_expected++;
          if (old.dirty) begin
            op = '{read: 1'b1, loc: old.rptr, wdata: '0, retire: 1'b0};
            exp_ops.push_back(op);
            exp_allocs.push_back('{addr: model_addr[entry], owned: 1'b0, ent: '0});
            allocs_expected++;
            data      = '0;
            data.kind = DC_VICTIM;
            data.fptr = entry;
            exp_dcmds.push_back(data);
            writebacks_expected++;
          end
          op = '{read: 1'b0, loc: old.rptr, wdata: '0, retire: 1'b0};
          exp_ops.push_back(op);
          loc_used[loc_index(old.rptr)] = 1'b0;
        end
        exp_resolves.push_back('{seq: command.seq, allocs: allocs_expected,
                                 clean: !(old.valid && old.dirty)});
        op             = '{read: 1'b0, loc: command.rptr, wdata: '0, retire: 1'b1};
        op.wdata.valid = 1'b1;
        op.wdata.dom   = command.dom;
        op.wdata.addr  = command.addr;
        op.wdata.fptr  = entry;
        exp_ops.push_back(op);
        retires_expected++;
        loc_used[loc_index(command.rptr)] = 1'b1;
        if (command.write) begin
          data         = '0;
          data.kind    = DC_WRITE;
          data.fptr    = entry;
          data.slot    = command.slot;
          data.id      = command.id;
          data.op      = command.op;
          data.respond = 1'b1;
          exp_dcmds.push_back(data);
        end
        data      = '0;
        data.kind = DC_MARK;
        data.fptr = entry;
        data.seq  = command.seq;
        exp_dcmds.push_back(data);
        model_meta[entry] = '{valid: 1'b1, dirty: command.dirty, rptr: command.rptr};
        model_addr[entry] = command.addr;
      end
      RC_INVALIDATE: begin
        if (old.valid && old.dirty) begin
          exp_allocs.push_back('{addr: command.addr, owned: 1'b1, ent: command.ent});
          allocs_expected++;
          data      = '0;
          data.kind = DC_VICTIM;
          data.fptr = entry;
          exp_dcmds.push_back(data);
          writebacks_expected++;
        end
        exp_resolves.push_back('{seq: command.seq, allocs: allocs_expected,
                                 clean: !(old.valid && old.dirty)});
        op = '{read: 1'b0, loc: command.rptr, wdata: '0, retire: 1'b1};
        exp_ops.push_back(op);
        retires_expected++;
        loc_used[loc_index(command.rptr)] = 1'b0;
        data                              = '0;
        data.kind                         = DC_MARK;
        data.fptr                         = entry;
        data.seq                          = command.seq;
        exp_dcmds.push_back(data);
        model_meta[entry] = '0;
      end
      RC_SET_DIRTY: begin
        model_meta[entry] = '{valid: 1'b1, dirty: 1'b1, rptr: command.rptr};
      end
      default: begin
        fail("bad command kind in the testbench");
      end
    endcase
  endtask

  task automatic model_release(input fptr_t entry);
    exp_op_t op;
    if (model_meta[entry].valid) begin
      op = '{read: 1'b0, loc: model_meta[entry].rptr, wdata: '0, retire: 1'b0};
      exp_rel_ops.push_back(op);
      loc_used[loc_index(model_meta[entry].rptr)] = 1'b0;
    end
    model_meta[entry] = '0;
    releases_sent++;
  endtask

  // ---------------------------------------------------------------------------
  // Command makers
  // ---------------------------------------------------------------------------

  function automatic bit pick_valid(output fptr_t entry);
    fptr_t candidates[$];
    for (int i = 0; i < POOL_SIZE; i++) begin
      if (model_meta[i].valid && !model_busy[i]) begin
        candidates.push_back(pool_entry(i));
      end
    end
    if (candidates.size() == 0) begin
      return 1'b0;
    end
    entry = candidates[$urandom_range(0, candidates.size()-1)];
    return 1'b1;
  endfunction

  bit stream_far = 1'b0;

  function automatic rptr_t pick_loc(input meta_t victim);
    int unsigned free_locs[$];
    int unsigned near_locs[$];
    rptr_t       loc;
    for (int i = 0; i < LOCS; i++) begin
      if (!loc_used[i]) begin
        loc = loc_of(i);
        free_locs.push_back(i);
        if (victim.valid && loc.skew == victim.rptr.skew && loc.way == victim.rptr.way) begin
          near_locs.push_back(i);
        end
      end
    end
    // Every third install reuses the victim's RAM to take the two-cycle path,
    // except in the streams that measure paired installs
    if (near_locs.size() != 0 && $urandom_range(0, 2) == 0 && !stream_far) begin
      return loc_of(near_locs[$urandom_range(0, near_locs.size()-1)]);
    end
    return loc_of(free_locs[$urandom_range(0, free_locs.size()-1)]);
  endfunction

  function automatic rcmd_t make_install(input fptr_t entry, input bit write, input bit dirty);
    rcmd_t command;
    command       = '0;
    command.kind  = RC_INSTALL;
    command.seq   = next_seq;
    command.ent   = ent_t'($urandom);
    command.fptr  = entry;
    command.rptr  = pick_loc(model_meta[entry]);
    command.addr  = addr_t'({$urandom, $urandom});
    command.dom   = dom_t'($urandom);
    command.dirty = dirty;
    command.write = write;
    command.slot  = slot_t'($urandom);
    command.id    = id_t'($urandom);
    command.op    = write ? OP_WRITE : OP_READ;
    return command;
  endfunction

  function automatic bit make_random(output rcmd_t command);
    int unsigned choice;
    fptr_t       entry;
    bit          write;
    choice  = $urandom_range(0, 99);
    command = '0;
    if (choice < 60) begin
      do begin
        entry = pool_entry($urandom_range(0, POOL_SIZE - 1));
      end while (model_busy[entry]);
      write   = 1'($urandom_range(0, 1));
      command = make_install(entry, write, write);
      return 1'b1;
    end
    if (!pick_valid(entry)) begin
      return 1'b0;
    end
    command.fptr = entry;
    command.rptr = model_meta[entry].rptr;
    if (choice < 80) begin
      command.kind = RC_SET_DIRTY;
      command.seq  = next_seq - 1'b1;
    end else begin
      command.kind = RC_INVALIDATE;
      command.seq  = next_seq;
      command.addr = model_addr[entry];
      command.ent  = ent_t'($urandom);
      command.op   = OP_CLEAN_INV;
    end
    return 1'b1;
  endfunction

  // One command through the ready/valid port, then into the model
  task automatic send(input rcmd_t command);
    rcmd_valid = 1'b1;
    rcmd       = command;
    do begin
      @(posedge clk);
    end while (!rcmd_ready);
    model_apply(command);
    if (trace) begin
      $display("cycle %0d: accept kind %0d fptr %0h rptr %s", cycle, command.kind, command.fptr,
               loc_text(command.rptr));
    end
    if (command.kind != RC_SET_DIRTY) begin
      next_seq = next_seq + 1'b1;
    end
    @(negedge clk);
    rcmd_valid = 1'b0;
  endtask

  // Back-to-back variant that leaves valid high for the next command
  task automatic send_stream(input rcmd_t command);
    rcmd_valid = 1'b1;
    rcmd       = command;
    do begin
      @(posedge clk);
    end while (!rcmd_ready);
    model_apply(command);
    if (command.kind != RC_SET_DIRTY) begin
      next_seq = next_seq + 1'b1;
    end
    #0.5;
  endtask

  // ---------------------------------------------------------------------------
  // Stubs and checks on the engine ports
  // ---------------------------------------------------------------------------

  logic        read_due;
  tag_t        read_word;
  int unsigned last_activity;

  always @(posedge clk) begin
    exp_op_t    want;
    int unsigned retire_wanted;
    bit         consumed_any;
    exp_alloc_t alloc_want;
    dcmd_t      data_want;

    read_due      = 1'b0;
    retire_wanted = 0;
    consumed_any  = 1'b0;

    if (rst_n && engine_check) begin
      // Maintenance port
      if (maint_ready) begin
        for (int port = 0; port < MAINT_OPS; port++) begin
          if (maint[port].valid) begin
            if (trace) begin
              $display("cycle %0d: port %0d %s", cycle, port, op_text(maint[port]));
            end
            consumed_any  = 1'b1;
            last_activity = cycle;
            if (port % 2 == 1 && !maint[port-1].valid) begin
              fail($sformatf("maintenance op on port %0d alone", port));
            end
            if (port >= 2 && !maint[0].valid) begin
              fail("paired maintenance op without the ops of the command ahead");
            end
            // A release is issued ahead of commands still queued, so its
            // write is matched aside when the command stream does not match.
            if (exp_rel_ops.size() != 0 && maint[port].write && !maint[port].wdata.valid
                && maint[port].loc == exp_rel_ops[0].loc
                && !(exp_ops.size() != 0 && !exp_ops[0].read && !exp_ops[0].wdata.valid
                     && exp_ops[0].loc == maint[port].loc)) begin
              void'(exp_rel_ops.pop_front());
            end else if (exp_ops.size() == 0) begin
              fail($sformatf("unexpected maintenance op %s", op_text(maint[port])));
            end else begin
              want = exp_ops.pop_front();
              if (maint[port].write == want.read || maint[port].loc != want.loc
                  || maint[port].wdata.valid != want.wdata.valid
                  || (want.wdata.valid && maint[port].wdata != want.wdata)) begin
                fail($sformatf(
                     "maintenance op %s, expected %s read %0b retire %0b",
                     op_text(
                         maint[port]
                     ),
                     loc_text(
                         want.loc
                     ),
                     want.read,
                     want.retire
                     ));
              end
              retire_wanted += int'(want.retire);
            end
            if (maint[port].write) begin
              stub_tags[loc_index(maint[port].loc)] = maint[port].wdata;
            end else begin
              read_due  = 1'b1;
              read_word = stub_tags[loc_index(maint[port].loc)];
            end
          end
        end
      end
      retires_seen += int'(maint_retire);
      if (maint_ready && consumed_any) maint_cycles++;
      if (maint_ready && maint[2].valid) paired_cycles++;
      if (int'(maint_retire) != retire_wanted) begin
        fail($sformatf("retire %0d, expected %0d", maint_retire, retire_wanted));
      end
      if (maint_retire != '0 && !consumed_any) begin
        fail("retire without a maintenance write");
      end

      // WBB allocation, reserved at the decision and never refused
      if (wbb_alloc_valid) begin
        last_activity = cycle;
        if (exp_allocs.size() == 0) begin
          fail("unexpected WBB allocation");
        end else begin
          alloc_want = exp_allocs.pop_front();
          if (wbb_alloc_addr != alloc_want.addr || wbb_alloc_owned != alloc_want.owned
              || (alloc_want.owned && wbb_alloc_trk != alloc_want.ent)) begin
            fail($sformatf(
                 "WBB allocation %h %0b %0d, expected %h %0b %0d",
                 wbb_alloc_addr,
                 wbb_alloc_owned,
                 wbb_alloc_trk,
                 alloc_want.addr,
                 alloc_want.owned,
                 alloc_want.ent
                 ));
          end
        end
        alloc_order.push_back(wbb_alloc_idx);
        allocs_seen++;
        stub_wbb_busy[wbb_alloc_idx] = 1'b1;
        stub_wbb_free[wbb_alloc_idx] = cycle + 20 + $urandom_range(0, 40);
      end

      // Victim resolution: in command order, after a dirty victim's WBB
      // allocation and ahead of the command's mark
      if (wbb_giveback) begin
        givebacks_seen++;
        if (!resolved_valid) begin
          fail("reservation given back without a resolution");
        end
      end
      if (resolved_valid) begin
        resolves_seen++;
        if (exp_resolves.size() == 0) begin
          fail($sformatf("unexpected resolution of seq %0d", resolved_seq));
        end else begin
          if (resolved_seq != exp_resolves[0].seq) begin
            fail($sformatf("resolved seq %0d, expected %0d", resolved_seq, exp_resolves[0].seq));
          end
          if (allocs_seen < exp_resolves[0].allocs) begin
            fail($sformatf("seq %0d resolved before its WBB allocation", resolved_seq));
          end
          if (wbb_giveback != exp_resolves[0].clean) begin
            fail($sformatf("seq %0d give-back %0b, expected %0b", resolved_seq, wbb_giveback,
                           exp_resolves[0].clean));
          end
          void'(exp_resolves.pop_front());
        end
      end

      // Data commands
      if (dcmd_valid && dcmd_ready) begin
        last_activity = cycle;
        if (exp_dcmds.size() == 0) begin
          fail($sformatf("unexpected data command %p", dcmd));
        end else begin
          data_want = exp_dcmds.pop_front();
          if (data_want.kind == DC_VICTIM) begin
            if (alloc_order.size() == 0) begin
              fail("DC_VICTIM before its WBB allocation");
            end else begin
              data_want.wbb = alloc_order.pop_front();
            end
          end
          if (data_want.kind != DC_MARK && dcmd != data_want) begin
            fail($sformatf("data command %p, expected %p", dcmd, data_want));
          end
          if (data_want.kind == DC_MARK
              && (dcmd.kind != DC_MARK || dcmd.seq != data_want.seq)) begin
            fail($sformatf("data command %p, expected mark %0d", dcmd, data_want.seq));
          end
          if (dcmd.kind == DC_MARK) begin
            marks_seen++;
            if (exp_resolves.size() != 0 && exp_resolves[0].seq == dcmd.seq) begin
              fail($sformatf("mark of seq %0d ahead of its resolution", dcmd.seq));
            end
          end
        end
      end

      if (rel_done) begin
        if (trace) begin
          $display("cycle %0d: release done", cycle);
        end
        releases_done++;
      end
      if (events.global_evict) begin
        evictions_seen++;
      end
      if (events.writeback) begin
        writebacks_seen++;
      end
      for (int i = 0; i < WBB_ENTRIES; i++) begin
        if (stub_wbb_busy[i] && cycle >= stub_wbb_free[i]) begin
          stub_wbb_busy[i] = 1'b0;
        end
      end
    end
  end

  // Handshake pacing, changed away from the sampling edge
  always @(negedge clk) begin
    maint_rdata = read_due ? read_word : tag_t'({$urandom, $urandom, $urandom});
    maint_ready = ($urandom_range(0, 99) < ready_percent) || (ready_percent == 100);
    dcmd_ready = ($urandom_range(0, 99) < ready_percent);
    wbb_alloc_idx = wbb_t'($urandom);
    for (int i = WBB_ENTRIES - 1; i >= 0; i--) begin
      if (!stub_wbb_busy[i]) begin
        wbb_alloc_idx = wbb_t'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < ENTRIES / 16 + 4; i++) begin
      @(negedge clk);
      if (clear_done) begin
        break;
      end
    end
    if (!clear_done) begin
      fail("metadata clear did not finish in ENTRIES/16 cycles");
    end
  endtask

  task automatic wait_drained();
    int unsigned start;
    start = cycle;
    while ((exp_ops.size() != 0 || exp_rel_ops.size() != 0 || exp_dcmds.size() != 0
            || exp_allocs.size() != 0 || exp_resolves.size() != 0
            || releases_done != releases_sent)
           && cycle - start < TIMEOUT_CYCLES) begin
      @(negedge clk);
    end
    repeat (8) @(negedge clk);
    if (exp_ops.size() != 0 || exp_rel_ops.size() != 0 || exp_dcmds.size() != 0
        || exp_allocs.size() != 0) begin
      fail($sformatf(
           "engine stuck: %0d ops, %0d release ops, %0d data commands, %0d allocations left",
           exp_ops.size(),
           exp_rel_ops.size(),
           exp_dcmds.size(),
           exp_allocs.size()
           ));
    end
    if (releases_done != releases_sent) begin
      fail($sformatf("%0d releases done of %0d", releases_done, releases_sent));
    end
    if (exp_resolves.size() != 0) begin
      fail($sformatf("%0d victims never resolved", exp_resolves.size()));
    end
  endtask

  // Generator and draw against the vector file
  task automatic run_vectors();
    int                 file;
    string              path;
    string              line;
    int                 part;
    int                 number;
    int                 tie;
    int                 empty;
    logic        [41:0] output_word;
    logic        [63:0] key;
    logic        [15:0] bitmap;
    int                 entry_full;
    int                 entry_layout;
    int                 entry_formal;
    fptr_t              expected;
    bit                 locked;
    int unsigned        draws;

    if (!$value$plusargs("vectors=%s", path)) begin
      path = "dv/tests/cases/gen_vectors.txt";
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    void'($fgets(line, file));
    if (line.substr(0, 11) != "# Generated ") begin
      fail("vector file has no title line");
    end

    draws = 0;
    while ($fgets(
        line, file
    ) != 0) begin
      @(negedge clk);
      draw_take  = 1'b0;
      lock_valid = '0;
      if (line[0] == "B") begin
        void'($sscanf(line, "B %d %h", part, bitmap));
        part_bitmap[part] = bitmap;
      end else if (line[0] == "K") begin
        void'($sscanf(line, "K %h", key));
        gen_key    = key;
        gen_reseed = 1'b1;
        @(negedge clk);
        gen_reseed = 1'b0;
      end else if (line[0] == "D") begin
        void'($sscanf(
            line,
            "D %d %d %h %d %d %h %h %h",
            number,
            part,
            output_word,
            tie,
            empty,
            entry_full,
            entry_layout,
            entry_formal
        ));
        expected = (FPTR_W == 15) ? fptr_t'(entry_full)
                 : (FPTR_W == 11) ? fptr_t'(entry_layout) : fptr_t'(entry_formal);

        repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0) @(negedge clk);
        while (!draw_valid) begin
          @(negedge clk);
        end

        // Locks: random, sometimes the drawn entry, sometimes one bit away
        locked = 1'b0;
        for (int t = 0; t < MISS_ENTRIES; t++) begin
          lock_valid[t] = 1'($urandom_range(0, 1));
          lock_fptr[t]  = fptr_t'($urandom);
          unique case ($urandom_range(
              0, 5
          ))
            0:       lock_fptr[t] = expected;
            1:       lock_fptr[t] = expected ^ fptr_t'(1 << $urandom_range(0, FPTR_W - 1));
            default: ;
          endcase
          locked = locked || (lock_valid[t] && lock_fptr[t] == expected);
        end
        draw_part = part_t'(part);
        #0.2;
        if (draw_empty != 1'(empty)) begin
          fail($sformatf("draw %0d: empty %0b, expected %0d", number, draw_empty, empty));
        end
        if (empty == 0 && (draw_fptr != expected || draw_tie != 1'(tie))) begin
          fail($sformatf(
               "draw %0d part %0d: entry %0h tie %0b, expected %0h %0d",
               number,
               part,
               draw_fptr,
               draw_tie,
               expected,
               tie
               ));
        end
        if (empty == 0 && draw_locked != locked) begin
          fail($sformatf("draw %0d: locked %0b, expected %0b", number, draw_locked, locked));
        end
        draw_take = 1'b1;
        draws++;
      end
    end
    @(negedge clk);
    draw_take  = 1'b0;
    lock_valid = '0;
    $fclose(file);
    $display("draw vectors: %0d draws checked", draws);
    if (draws < 100) begin
      fail("too few draw vectors");
    end
  endtask

  // Uniformity within a partition of five regions
  task automatic run_chi_square();
    localparam int unsigned SUB_BITS = (OFFSET_W >= 2) ? 2 : 0;
    localparam int unsigned BINS = 5 << SUB_BITS;
    int unsigned counts   [BINS];
    int unsigned rank;
    int unsigned sub;
    int unsigned stalls;
    real         expected;
    real         chi;
    real         df;
    real         limit;
    region_t     region;

    for (int i = 0; i < BINS; i++) begin
      counts[i] = 0;
    end
    @(negedge clk);
    part_bitmap[CHI_PART] = CHI_BITMAP;
    draw_part             = CHI_PART;
    gen_key               = 64'h5DEECE66D_1234567;
    gen_reseed            = 1'b1;
    @(negedge clk);
    gen_reseed = 1'b0;
    while (!draw_valid) begin
      @(negedge clk);
    end

    stalls = 0;
    for (int i = 0; i < CHI_DRAWS; i++) begin
      if (!draw_valid) begin
        stalls++;
        draw_take = 1'b0;
        @(negedge clk);
        i--;
        continue;
      end
      #0.2;
      region = draw_fptr[FPTR_W-1-:REGION_W];
      if (!CHI_BITMAP[region]) begin
        fail($sformatf("draw outside the partition: entry %0h", draw_fptr));
      end
      rank = 0;
      for (int r = 0; r < int'(region); r++) begin
        rank += CHI_BITMAP[r];
      end
      sub = (SUB_BITS == 0) ? 0 : (int'(draw_fptr) >> (OFFSET_W - SUB_BITS)) % (1 << SUB_BITS);
      counts[(rank<<SUB_BITS)+sub]++;
      draw_take = 1'b1;
      @(negedge clk);
    end
    draw_take = 1'b0;

    expected  = real'(CHI_DRAWS) / real'(BINS);
    chi       = 0.0;
    for (int i = 0; i < BINS; i++) begin
      chi += (real'(counts[i]) - expected) ** 2 / expected;
    end

    // Wilson-Hilferty bound at p = 0.001
    df    = real'(BINS - 1);
    limit = df * ((1.0 - 2.0 / (9.0 * df) + 3.09 * $sqrt(2.0 / (9.0 * df))) ** 3);
    $display("chi-square: %0.2f over %0d bins, limit %0.2f, %0d empty cycles", chi, BINS, limit,
             stalls);
    if (chi > limit) begin
      fail("victim draws fail the chi-square test");
    end
    if (stalls != 0) begin
      fail("generator queue ran empty under one draw per cycle");
    end
  endtask

  // Random commands and releases against the model
  task automatic run_random(input int unsigned count, input int unsigned idle_percent);
    rcmd_t command;
    bit    stop;
    stop = 1'b0;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          @(negedge clk);
          if ($urandom_range(0, 99) < idle_percent) begin
            continue;
          end
          if (make_random(command)) begin
            send(command);
          end
        end
        stop = 1'b1;
      end
      begin
        fptr_t candidates[$];
        fptr_t entry;
        while (!stop) begin
          @(negedge clk);
          if ($urandom_range(0, 99) >= 4) begin
            continue;
          end
          candidates.delete();
          for (int i = 0; i < POOL_SIZE; i++) begin
            if (model_meta[i].valid && !model_busy[i]
                && accepted >= model_touch[i] + RELEASE_SPACING
                && !(rcmd_valid && rcmd.fptr == pool_entry(
                    i
                ))) begin
              candidates.push_back(pool_entry(i));
            end
          end
          if (candidates.size() == 0) begin
            continue;
          end
          entry             = candidates[$urandom_range(0, candidates.size()-1)];
          model_busy[entry] = 1'b1;
          rel_valid         = 1'b1;
          rel_fptr          = entry;
          // Commands chosen after this point stay off the entry until its
          // release has been accepted.
          do begin
            @(posedge clk);
          end while (!rel_ready);
          model_release(entry);
          if (trace) begin
            $display("cycle %0d: release %0h", cycle, entry);
          end
          model_busy[entry] = 1'b0;
          @(negedge clk);
          rel_valid = 1'b0;
        end
      end
    join
    wait_drained();
  endtask

  // Cycles for a stream of installs with all ports ready
  task automatic run_stream(input bit write, output int unsigned cycles,
                            output int unsigned maint_used);
    int unsigned start;
    int unsigned marks;
    int unsigned maint_start;
    rcmd_t       command;
    @(negedge clk);
    marks       = marks_seen;
    start       = cycle;
    maint_start = maint_cycles;
    stream_far  = 1'b1;
    for (int i = 0; i < STREAM_LENGTH; i++) begin
      command = make_install(pool_entry(i % POOL_SIZE), write, 1'b0);
      send_stream(command);
    end
    stream_far = 1'b0;
    @(negedge clk);
    rcmd_valid = 1'b0;
    while (marks_seen - marks < STREAM_LENGTH && cycle - start < TIMEOUT_CYCLES) begin
      @(negedge clk);
    end
    cycles = cycle - start;
    wait_drained();
    maint_used = maint_cycles - maint_start;
  endtask

  // Back-to-back pairs on one entry, one bank or one word
  task automatic run_hazards();
    rcmd_t command;
    fptr_t entry;
    fptr_t other;
    fptr_t neighbour;
    for (int i = 0; i < 50; i++) begin
      entry     = pool_entry($urandom_range(0, POOL_SIZE - 1));
      other     = fptr_t'((int'(entry) + 16) % POOL_SIZE);
      // Bit 2 is the low lane bit, so the neighbour shares the entry's word
      neighbour = entry ^ fptr_t'(4);
      @(negedge clk);
      send_stream(make_install(entry, 1'b1, 1'b1));
      unique case (i % 5)
        0: begin
          command      = '0;
          command.kind = RC_SET_DIRTY;
          command.fptr = entry;
          command.rptr = model_meta[entry].rptr;
          command.seq  = next_seq - 1'b1;
          send_stream(command);
          send_stream(make_install(entry, 1'b0, 1'b0));
        end
        1: begin
          send_stream(make_install(other, 1'b0, 1'b0));
          send_stream(make_install(entry, 1'b0, 1'b0));
        end
        2: begin
          command      = '0;
          command.kind = RC_INVALIDATE;
          command.fptr = entry;
          command.rptr = model_meta[entry].rptr;
          command.addr = model_addr[entry];
          command.ent  = ent_t'($urandom);
          command.seq  = next_seq;
          send_stream(command);
          send_stream(make_install(entry, 1'b1, 1'b1));
        end
        3: begin
          send_stream(make_install(entry, 1'b0, 1'b0));
          send_stream(make_install(entry, 1'b1, 1'b1));
        end
        default: begin
          send_stream(make_install(neighbour, 1'b1, 1'b1));
          send_stream(make_install(entry, 1'b0, 1'b0));
        end
      endcase
      @(negedge clk);
      rcmd_valid = 1'b0;
    end
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Walker lookups and relocation moves
  // ---------------------------------------------------------------------------

  typedef struct {
    bit    line;
    addr_t addr;
    dom_t  dom;
  } exp_walk_t;

  exp_walk_t   exp_walks[$];
  int unsigned walks_seen;
  int unsigned moves_done;

  always @(posedge clk) begin
    exp_walk_t want;
    if (rst_n && walk_rsp_valid) begin
      walks_seen++;
      if (exp_walks.size() == 0) begin
        fail("walker answer without a lookup");
      end else begin
        want = exp_walks.pop_front();
        if (walk_rsp_line != want.line
            || (want.line && (walk_rsp_addr != want.addr || walk_rsp_dom != want.dom))) begin
          fail($sformatf("walker answer %0b %h %0d, expected %0b %h %0d", walk_rsp_line,
                         walk_rsp_addr, walk_rsp_dom, want.line, want.addr, want.dom));
        end
      end
    end
    if (rst_n && move_done) begin
      moves_done++;
    end
  end

  // Every pool entry, with up to four lookups outstanding
  task automatic run_walk();
    int unsigned sent;
    int unsigned start;
    exp_walk_t   want;
    exp_op_t     op;
    wait_drained();
    walks_seen = 0;
    sent       = 0;
    while (sent < POOL_SIZE) begin
      if (sent - walks_seen < 4) begin
        want.line = model_meta[sent].valid;
        want.addr = '0;
        want.dom  = '0;
        if (want.line) begin
          want.addr = stub_tags[loc_index(model_meta[sent].rptr)].addr;
          want.dom  = stub_tags[loc_index(model_meta[sent].rptr)].dom;
          op        = '{read: 1'b1, loc: model_meta[sent].rptr, wdata: '0, retire: 1'b0};
          exp_ops.push_back(op);
        end
        exp_walks.push_back(want);
        walk_rd_valid = 1'b1;
        walk_rd_fptr  = pool_entry(sent);
        do begin
          @(posedge clk);
        end while (!walk_rd_ready);
        @(negedge clk);
        walk_rd_valid = 1'b0;
        sent++;
      end else begin
        @(negedge clk);
      end
    end
    start = cycle;
    while (walks_seen < POOL_SIZE && cycle - start < TIMEOUT_CYCLES) @(negedge clk);
    if (walks_seen != POOL_SIZE) begin
      fail($sformatf("%0d walker answers of %0d", walks_seen, POOL_SIZE));
    end
  endtask

  // One move of a valid entry's tag to a free place in the other skew, and
  // one with a stale source that must write nothing
  task automatic run_moves();
    fptr_t       entry;
    rptr_t       to;
    tag_t        word;
    exp_op_t     op;
    int unsigned start;
    int unsigned done_before;
    wait_drained();
    for (int round = 0; round < 8; round++) begin
      if (!pick_valid(entry)) break;
      to = '0;
      for (int i = 0; i < LOCS; i++) begin
        if (!loc_used[i] && loc_of(i).skew != model_meta[entry].rptr.skew) to = loc_of(i);
      end
      word = stub_tags[loc_index(model_meta[entry].rptr)];
      done_before = moves_done;
      hold = 1'b1;
      start = cycle;
      while (!quiet && cycle - start < TIMEOUT_CYCLES) @(negedge clk);
      move_fptr = entry;
      move_from = model_meta[entry].rptr;
      move_to   = to;
      move_addr = word.addr;
      move_dom  = word.dom;
      if (round % 2 == 1) begin
        move_from.way = way_t'((int'(move_from.way) + 1) % WAYS);
      end else begin
        op = '{read: 1'b0, loc: model_meta[entry].rptr, wdata: '0, retire: 1'b0};
        exp_ops.push_back(op);
        op = '{read: 1'b0, loc: to, wdata: word, retire: 1'b0};
        exp_ops.push_back(op);
        loc_used[loc_index(model_meta[entry].rptr)] = 1'b0;
        loc_used[loc_index(to)] = 1'b1;
        model_meta[entry].rptr = to;
      end
      move_valid = 1'b1;
      do begin
        @(posedge clk);
      end while (!move_ready);
      @(negedge clk);
      move_valid = 1'b0;
      while (moves_done == done_before && cycle - start < TIMEOUT_CYCLES) @(negedge clk);
      hold = 1'b0;
      if (moves_done == done_before) fail("relocation move never done");
    end
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned cycles_write;
    int unsigned cycles_plain;
    int unsigned maint_write;
    int unsigned maint_plain;
    int unsigned seed;

    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
    end

    errors = 0;
    trace  = 1'b0;
    void'($value$plusargs("trace=%d", trace));
    cycle         = 0;
    rst_n         = 1'b0;
    draw_part     = '0;
    draw_take     = 1'b0;
    part_bitmap   = '0;
    gen_key       = '0;
    gen_reseed    = 1'b0;
    lock_valid    = '0;
    lock_fptr     = '0;
    rcmd_valid    = 1'b0;
    rcmd          = '0;
    rel_valid     = 1'b0;
    rel_fptr      = '0;
    walk_rd_valid = 1'b0;
    walk_rd_fptr  = '0;
    hold          = 1'b0;
    move_valid    = 1'b0;
    move_fptr     = '0;
    move_from     = '0;
    move_to       = '0;
    move_addr     = '0;
    move_dom      = '0;
    walks_seen    = 0;
    moves_done    = 0;
    engine_check  = 1'b0;
    ready_percent = 100;
    for (int i = 0; i < LOCS; i++) begin
      stub_tags[i] = '0;
    end
    model_reset();
    apply_reset();

    // Generator and draw
    run_vectors();
    run_chi_square();

    // Install engine, random with backpressure
    engine_check  = 1'b1;
    ready_percent = 70;
    run_random(RANDOM_COMMANDS, 20);
    ready_percent = 100;
    run_random(RANDOM_COMMANDS / 2, 0);
    run_hazards();
    run_walk();
    run_moves();
    run_walk();
    $display("walker and moves: %0d answers per walk, %0d moves done", walks_seen, moves_done);
    if (moves_done != 8) fail("relocation moves missing");
    run_random(RANDOM_COMMANDS / 4, 20);

    // Reset in the middle of traffic, then traffic again
    ready_percent = 60;
    fork
      run_random(200, 10);
      begin
        repeat (150) @(negedge clk);
      end
    join_any
    disable fork;
    engine_check = 1'b0;
    rcmd_valid   = 1'b0;
    rel_valid    = 1'b0;
    model_reset();
    releases_done   = releases_sent;
    evictions_seen  = evictions_expected;
    writebacks_seen = writebacks_expected;
    retires_seen    = retires_expected;
    resolves_seen   = retires_expected;
    apply_reset();
    engine_check = 1'b1;
    run_random(RANDOM_COMMANDS / 2, 20);

    // Throughput with every port ready
    // The first stream leaves every victim clean for the two measured ones.
    ready_percent = 100;
    run_stream(1'b0, cycles_plain, maint_plain);
    run_stream(1'b1, cycles_write, maint_write);
    run_stream(1'b0, cycles_plain, maint_plain);
    $display("install stream: %0d cycles for %0d installs without write, %0d with write",
             cycles_plain, STREAM_LENGTH, cycles_write);
    $display("install stream: %0d maintenance cycles without write, %0d with write, %0d paired",
             maint_plain, maint_write, paired_cycles);
    if (cycles_write > 2 * STREAM_LENGTH + 12) begin
      fail("clean installs with write slower than one per two cycles");
    end
    if (cycles_plain > 2 * STREAM_LENGTH + 12) begin
      fail("clean installs without write slower than one per two cycles");
    end
    if (maint_plain >= STREAM_LENGTH || paired_cycles == 0) begin
      fail("clean installs never share a maintenance cycle");
    end

    if (evictions_seen != evictions_expected || writebacks_seen != writebacks_expected) begin
      fail($sformatf(
           "events: %0d evictions of %0d, %0d write-backs of %0d",
           evictions_seen,
           evictions_expected,
           writebacks_seen,
           writebacks_expected
           ));
    end
    if (retires_seen != retires_expected) begin
      fail($sformatf("%0d retires, expected %0d", retires_seen, retires_expected));
    end
    if (resolves_seen != retires_expected) begin
      fail($sformatf("%0d resolutions, expected %0d", resolves_seen, retires_expected));
    end
    if (givebacks_seen == 0 || givebacks_seen >= resolves_seen) begin
      fail($sformatf("%0d reservations given back of %0d resolutions", givebacks_seen,
                     resolves_seen));
    end
    $display("engine: %0d commands, %0d releases, %0d evictions, %0d write-backs", accepted,
             releases_sent, evictions_expected, writebacks_expected);

    if (errors == 0) begin
      $display("PASS repl_unit");
      $finish;
    end else begin
      $display("FAIL repl_unit (%0d errors)", errors);
      $fatal(1, "repl_unit failed");
    end
  end

  initial begin
    #2000000;
    $display("FAIL repl_unit (time limit)");
    $fatal(1, "repl_unit time limit");
  end

endmodule
