// =============================================================================
// tb_mshr.sv
// Unit testbench of the miss trackers and write-back buffer
// =============================================================================

module tb_mshr;
  import dbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Testbench settings
  // ---------------------------------------------------------------------------

  localparam int unsigned CACHE_ENTRIES = 6;
  localparam int unsigned ADDRS = 16;
  localparam int unsigned TIMEOUT = 400000;

  typedef logic [2*BEAT_W-1:0] line_t;
  typedef logic [2*BE_W-1:0] lbe_t;

  typedef struct packed {
    op_e     op;
    addr_t   addr;
    dom_t    dom;
    id_t     id;
    part_t   part;
    logic    full;
    line_t   data;
    lbe_t    strb;
    status_e exp_status;
    logic    check_data;
    line_t   exp_data;
    logic    internal;
  } pool_t;

  typedef struct packed {
    logic    replay;
    slot_t   slot;
    ent_t    ent;
    logic [1:0] gen;
    logic    err;
    logic    held;
  } look_t;

  typedef struct packed {
    seq_t    seq;
    logic    victim;
    addr_t   victim_addr;
    fptr_t   victim_fptr;
    logic    owned;
    ent_t    ent;
    logic    fill_write;
    slot_t   slot;
    fptr_t   fptr;
  } job_t;

  typedef struct packed {
    wbb_t    wbb;
    logic    beat;
    beat_t   data;
    be_t     strb;
  } wq_t;

  typedef struct packed {
    trk_t    id;
    addr_t   addr;
    int      ready;
    logic    err;
    logic    beat;
  } rd_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    addr_t   addr;
  } aw_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    int      ready;
    logic    err;
  } b_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                       clk;
  logic                       rst_n;

  logic                       search_valid;
  addr_t                      search_addr;
  logic                       search_replay;
  ent_t                       search_ent;
  logic [1:0]                 search_gen;
  search_t                    search;
  logic                       alloc_ok;
  ent_t                       alloc_ent;
  logic                       dec_valid;
  dec_t                       dec;
  logic [MISS_ENTRIES-1:0]    lock_valid;
  fptr_t [MISS_ENTRIES-1:0]   lock_fptr;
  logic [MISS_ENTRIES-1:0]    fill_valid;
  logic                       replay_valid;
  logic                       replay_ready;
  slot_t                      replay_slot;
  ent_t                       replay_ent;
  logic [1:0]                 replay_gen;
  logic                       replay_err;
  logic                       replay_wbb;
  logic                       ent_free_valid;
  part_t                      ent_free_part;
  logic [PARTITIONS-1:0][TRK_W:0] part_min;
  logic [PARTITIONS-1:0][TRK_W:0] part_max;
  logic                       mark_valid;
  seq_t                       mark_seq;
  logic                       resolved_valid;
  seq_t                       resolved_seq;
  logic                       rel_valid;
  logic                       rel_ready;
  fptr_t                      rel_fptr;
  logic                       rel_done;
  logic                       wbb_alloc_valid;
  wbb_t                       wbb_alloc_idx;
  addr_t                      wbb_alloc_addr;
  logic                       wbb_alloc_owned;
  ent_t                       wbb_alloc_ent;
  logic [WBB_W:0]             wbb_avail;
  logic                       wbb_giveback;
  logic [POOL_SLOTS-1:0]      slot_internal;
  logic                       wbb_wr_valid;
  wbb_wr_t                    wbb_wr;
  logic                       dcmd_valid;
  logic                       dcmd_ready;
  dcmd_t                      dcmd;
  logic                       rbeat_valid;
  logic                       rbeat_ready;
  rbeat_t                     rbeat;
  logic                       awvalid;
  logic                       awready;
  logic [AXI_ID_W-1:0]        awid;
  logic [AXI_ADDR_W-1:0]      awaddr;
  logic [7:0]                 awlen;
  logic [2:0]                 awsize;
  logic [1:0]                 awburst;
  logic                       wvalid;
  logic                       wready;
  logic [AXI_DATA_W-1:0]      wdata;
  logic [BE_W-1:0]            wstrb;
  logic                       wlast;
  logic                       bvalid;
  logic                       bready;
  logic [AXI_ID_W-1:0]        bid;
  logic [1:0]                 bresp;
  rsp_cnt_t                   rsp_queued;
  rsp_cnt_t                   rsp_placed;
  logic                       arvalid;
  logic                       arready;
  logic [AXI_ID_W-1:0]        arid;
  logic [AXI_ADDR_W-1:0]      araddr;
  logic [7:0]                 arlen;
  logic [2:0]                 arsize;
  logic [1:0]                 arburst;
  logic                       rvalid;
  logic                       rready;
  logic [AXI_ID_W-1:0]        rid;
  logic [AXI_DATA_W-1:0]      rdata;
  logic [1:0]                 rresp;
  logic                       rlast;
  logic                       rd_err;
  logic                       wr_err;
  addr_t                      wr_err_addr;
  events_t                    events;

  initial clk = 1'b0;
  always #1 clk = !clk;

  dbl_mshr u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_search_valid    (search_valid),
      .i_search_addr     (search_addr),
      .i_search_replay   (search_replay),
      .i_search_ent      (search_ent),
      .i_search_gen      (search_gen),
      .o_search          (search),
      .i_search_pin      ('0),
      .o_alloc_ok        (alloc_ok),
      .o_alloc_ent       (alloc_ent),
      .i_dec_valid       (dec_valid),
      .i_dec             (dec),
      .o_lock_valid      (lock_valid),
      .o_lock_fptr       (lock_fptr),
      .o_fill_valid      (fill_valid),
      .o_replay_valid    (replay_valid),
      .i_replay_ready    (replay_ready),
      .o_replay_slot     (replay_slot),
      .o_replay_ent      (replay_ent),
      .o_replay_gen      (replay_gen),
      .o_replay_err      (replay_err),
      .o_replay_wbb      (replay_wbb),
      .o_ent_free_valid  (ent_free_valid),
      .o_ent_free_part   (ent_free_part),
      .i_part_min        (part_min),
      .i_part_max        (part_max),
      .i_mark_valid      (mark_valid),
      .i_mark_seq        (mark_seq),
      .i_resolved_valid  (resolved_valid),
      .i_resolved_seq    (resolved_seq),
      .i_rsp_queued      (rsp_queued),
      .i_rsp_placed      (rsp_placed),
      .o_rel_valid       (rel_valid),
      .i_rel_ready       (rel_ready),
      .o_rel_fptr        (rel_fptr),
      .i_rel_done        (rel_done),
      .i_wbb_alloc_valid (wbb_alloc_valid),
      .o_wbb_alloc_idx   (wbb_alloc_idx),
      .i_wbb_alloc_addr  (wbb_alloc_addr),
      .i_wbb_alloc_owned (wbb_alloc_owned),
      .i_wbb_alloc_ent   (wbb_alloc_ent),
      .o_wbb_avail       (wbb_avail),
      .i_wbb_claim       (1'b0),
      .i_wbb_giveback    (wbb_giveback),
      .i_slot_internal   (slot_internal),
      .i_wbb_wr_valid    (wbb_wr_valid),
      .i_wbb_wr          (wbb_wr),
      .o_dcmd_valid      (dcmd_valid),
      .i_dcmd_ready      (dcmd_ready),
      .o_dcmd            (dcmd),
      .o_rbeat_valid     (rbeat_valid),
      .i_rbeat_ready     (rbeat_ready),
      .o_rbeat           (rbeat),
      .o_axi_awvalid     (awvalid),
      .i_axi_awready     (awready),
      .o_axi_awid        (awid),
      .o_axi_awaddr      (awaddr),
      .o_axi_awlen       (awlen),
      .o_axi_awsize      (awsize),
      .o_axi_awburst     (awburst),
      .o_axi_wvalid      (wvalid),
      .i_axi_wready      (wready),
      .o_axi_wdata       (wdata),
      .o_axi_wstrb       (wstrb),
      .o_axi_wlast       (wlast),
      .i_axi_bvalid      (bvalid),
      .o_axi_bready      (bready),
      .i_axi_bid         (bid),
      .i_axi_bresp       (bresp),
      .o_axi_arvalid     (arvalid),
      .i_axi_arready     (arready),
      .o_axi_arid        (arid),
      .o_axi_araddr      (araddr),
      .o_axi_arlen       (arlen),
      .o_axi_arsize      (arsize),
      .o_axi_arburst     (arburst),
      .i_axi_rvalid      (rvalid),
      .o_axi_rready      (rready),
      .i_axi_rid         (rid),
      .i_axi_rdata       (rdata),
      .i_axi_rresp       (rresp),
      .i_axi_rlast       (rlast),
      .o_rd_err          (rd_err),
      .o_wr_err          (wr_err),
      .o_wr_err_addr     (wr_err_addr),
      .o_wbb_empty       (),
      .o_events          (events)
  );

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  int          cycle;
  int          errors;
  localparam int ERROR_LIMIT = 1000;
  int          seed;
  int          done_requests;
  int          issued_requests;

  // Knobs of the running test
  int          ready_pct;
  int          mark_delay;
  int          rd_latency;
  int          wr_latency;
  int          wq_pct;
  logic        quiet_source;

  // Request pool and source
  pool_t       pool         [POOL_SLOTS];
  logic        slot_busy    [POOL_SLOTS];
  int          rsp_beats    [POOL_SLOTS];
  status_e     rsp_status   [POOL_SLOTS];
  line_t       rsp_data     [POOL_SLOTS];
  pool_t       new_q        [$];
  slot_t       order_q      [addr_t][$];
  int          credits;

  // Reference memory and golden lines
  line_t       mem          [addr_t];
  line_t       gold         [addr_t];
  logic        rd_err_addr  [addr_t];
  logic        wr_err_addr_set [addr_t];
  int          rd_err_once  [addr_t];
  int          wr_err_once  [addr_t];
  logic        unc_addr     [addr_t];

  // Cache model
  logic        ent_valid    [CACHE_ENTRIES];
  logic        ent_dirty    [CACHE_ENTRIES];
  addr_t       ent_addr     [CACHE_ENTRIES];
  dom_t        ent_dom      [CACHE_ENTRIES];
  line_t       ent_data     [CACHE_ENTRIES];
  int          victim_ptr;
  seq_t        seq_last;
  seq_t        mark_last;
  seq_t        resolved_last;
  seq_t        trk_seq      [MISS_ENTRIES];
  seq_t        trk_older    [MISS_ENTRIES];
  int          ar_quick;
  int          ar_delay;
  int          victim_wbb    [CACHE_ENTRIES];
  int          wbb_beats     [WBB_ENTRIES];
  int          ar_count;
  int          trk_dec_cycle [MISS_ENTRIES];
  addr_t       trk_addr     [MISS_ENTRIES];
  logic        trk_active   [MISS_ENTRIES];
  int          allocs;
  int          frees;
  int          read_frees;
  int          last_read_cycle;
  int          merges;
  int          waits;
  int          squashes;
  int          primaries;
  int          releases;

  // Pipeline of the tag stage
  logic        look_valid;
  look_t       look;
  logic        look_d_valid;
  look_t       look_d;
  logic        dec_reg_valid;
  dec_t        dec_reg;

  // Install engine
  job_t        job_q        [$];
  int          job_state;
  int          job_wait;
  job_t        job;
  wq_t         wq           [$];
  int          rel_wait;

  // Write-back buffer tracking
  logic        wbb_open     [WBB_ENTRIES];
  addr_t       wbb_addr_m   [WBB_ENTRIES];
  int          wbb_order    [WBB_ENTRIES];
  int          wbb_since    [WBB_ENTRIES];
  seq_t        wbb_seq      [WBB_ENTRIES];
  logic        ar_seen;
  int          wbb_count;
  int          wbb_queue    [addr_t][$];

  // Memory
  rd_t         rd_q         [$];
  aw_t         aw_q         [$];
  aw_t         aw_open      [$];
  b_t          b_q          [$];
  logic        w_beat;
  line_t       w_line;
  lbe_t        w_strb;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic line_t init_line(input addr_t addr);
    line_t value;
    for (int i = 0; i < 16; i++) begin
      value[i*32+:32] = addr[31:0] ^ (32'h9E37_79B9 * (i + 1));
    end
    return value;
  endfunction

  function automatic line_t merge_line(input line_t old, input line_t data, input lbe_t strb);
    line_t value;
    value = old;
    for (int i = 0; i < 2 * BE_W; i++) begin
      if (strb[i]) begin
        value[i*8+:8] = data[i*8+:8];
      end
    end
    return value;
  endfunction

  function automatic line_t rand_line();
    line_t value;
    for (int i = 0; i < 16; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic line_t mem_line(input addr_t addr);
    return mem.exists(addr) ? mem[addr] : init_line(addr);
  endfunction

  function automatic line_t gold_line(input addr_t addr);
    return gold.exists(addr) ? gold[addr] : init_line(addr);
  endfunction

  function automatic logic coin(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int find_line(input addr_t addr, input dom_t dom);
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      if (ent_valid[e] && ent_addr[e] == addr && ent_dom[e] == dom) begin
        return e;
      end
    end
    return -1;
  endfunction

  function automatic logic entry_locked(input int e);
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      if (lock_valid[t] && lock_fptr[t] == fptr_t'(e)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Entries of younger installs may appear while a read address waits for
  // the port, and they only hold lines of other domains.
  function automatic logic wbb_holds(input addr_t addr, input seq_t seq);
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (wbb_open[e] && wbb_addr_m[e] == addr && $signed(wbb_seq[e] - seq) <= 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A fault that repeats every cycle ends the run at the error limit, so the
  // count cannot wrap and the log stays small.
  task automatic fail(input string msg);
    errors++;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL mshr_unit (error limit of %0d reached)", ERROR_LIMIT);
      $fatal(1, "mshr_unit failed");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Request source
  // ---------------------------------------------------------------------------

  task automatic issue(input op_e op, input addr_t addr, input dom_t dom, input logic full,
                       input status_e exp_status, input logic check_data);
    pool_t request;
    lbe_t  strb;
    request            = '0;
    request.op         = op;
    request.addr       = addr;
    request.dom        = dom;
    request.id         = id_t'($urandom);
    request.part       = part_t'(dom);
    request.full       = full;
    request.data       = rand_line();
    strb               = full ? '1 : {$urandom, $urandom};
    request.strb       = (op == OP_WRITE || op == OP_STASH) ? strb : '0;
    request.exp_status = exp_status;
    request.check_data = check_data && (exp_status == RSP_OKAY);
    if (op == OP_READ) begin
      request.exp_data = gold_line(addr);
    end
    if ((op == OP_WRITE || op == OP_STASH) && exp_status == RSP_OKAY) begin
      gold[addr] = merge_line(gold_line(addr), request.data, request.strb);
    end
    new_q.push_back(request);
    issued_requests++;
  endtask

  // A walker Clean-Invalidate, answered to the data store but not on the port
  task automatic issue_walk(input addr_t addr, input dom_t dom, input status_e exp_status);
    issue(OP_CLEAN_INV, addr, dom, 1'b0, exp_status, 1'b0);
    new_q[$].internal = 1'b1;
  endtask

  task automatic respond(input slot_t slot, input status_e status, input logic beat,
                         input beat_t data);
    int need;
    pool_t request;
    request = pool[slot];
    need    = (request.op == OP_READ) ? 2 : 1;
    if (!slot_busy[slot]) begin
      fail($sformatf("response for idle slot %0d", slot));
      return;
    end
    if (rsp_beats[slot] == 0) begin
      rsp_status[slot] = status;
    end else if (status != rsp_status[slot]) begin
      rsp_status[slot] = (status != RSP_OKAY) ? status : rsp_status[slot];
    end
    if (need == 2) begin
      rsp_data[slot][beat*BEAT_W+:BEAT_W] = data;
    end
    rsp_beats[slot]++;
    if (rsp_beats[slot] == need) begin
      if (order_q[request.addr].size() == 0 || order_q[request.addr][0] != slot) begin
        fail($sformatf("response of slot %0d out of order on address %0h", slot, request.addr));
      end else begin
        void'(order_q[request.addr].pop_front());
      end
      if (rsp_status[slot] != request.exp_status) begin
        fail($sformatf(
             "slot %0d op %0d addr %0h status %0d, expected %0d",
             slot,
             request.op,
             request.addr,
             rsp_status[slot],
             request.exp_status
             ));
      end
      if (request.op == OP_READ && request.check_data && rsp_data[slot] != request.exp_data) begin
        fail($sformatf("slot %0d read of %0h returned wrong data", slot, request.addr));
      end
      if (request.internal) begin
        slot_internal[slot] = 1'b0;
      end
      slot_busy[slot] = 1'b0;
      done_requests++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Decision model
  // ---------------------------------------------------------------------------

  task automatic install_job(input seq_t seq, input int e, input logic owned, input ent_t ent,
                             input logic fill_write, input slot_t slot);
    job_t item;
    victim_wbb[e] = -1;
    item             = '0;
    item.seq         = seq;
    item.victim      = ent_valid[e] && ent_dirty[e];
    item.victim_addr = ent_addr[e];
    item.victim_fptr = fptr_t'(e);
    item.owned       = owned;
    item.ent         = ent;
    item.fill_write  = fill_write;
    item.slot        = slot;
    item.fptr        = fptr_t'(e);
    job_q.push_back(item);
  endtask

  task automatic decide(output logic fire, output dec_t out);
    pool_t request;
    logic  match;
    ent_t  match_ent;
    logic  squash;
    int    e;
    int    tries;
    logic  found;
    logic  want;
    logic  room;
    logic  wait_wbb;

    request   = pool[look_d.slot];
    out       = '0;
    fire      = 1'b0;
    match     = search.match;
    match_ent = search.ent;
    squash    = search.squash;

    // Forwarding from the decision still in the output register
    if (dec_reg_valid) begin
      if (!look_d.replay && dec_reg.kind inside {DEC_ALLOC, DEC_WBB_WAIT}
          && dec_reg.addr == request.addr) begin
        match     = 1'b1;
        match_ent = dec_reg.ent;
      end
      if (look_d.replay && dec_reg.kind inside {DEC_REPLAY_PRIMARY, DEC_REPLAY_WBB_WAIT}
          && dec_reg.ent == look_d.ent) begin
        squash = 1'b1;
      end
    end

    out.slot = look_d.slot;
    out.op   = request.op;
    out.addr = request.addr;
    out.dom  = request.dom;
    out.id   = request.id;
    out.part = request.part;
    out.full = request.full;
    out.seq  = seq_last;
    out.ent  = look_d.replay ? look_d.ent : alloc_ent;
    fire     = 1'b1;

    if (look_d.replay && squash) begin
      if (look_d.held) begin
        fail($sformatf("replay of slot %0d squashed while it holds a write-back entry",
                       look_d.slot));
      end
      out.kind = DEC_REPLAY_SQUASH;
      return;
    end
    out.wbb_drop = look_d.replay && look_d.held;
    if (look_d.replay && look_d.err) begin
      respond(look_d.slot, RSP_MEM_ERR, 1'b0, '0);
      if (request.op == OP_READ) begin
        respond(look_d.slot, RSP_MEM_ERR, 1'b1, '0);
      end
      out.kind = DEC_REPLAY_DONE;
      return;
    end
    if (!look_d.replay && match) begin
      out.kind = DEC_MERGE;
      out.ent  = match_ent;
      credits--;
      return;
    end

    e = find_line(request.addr, request.dom);

    // Write-back reservation, against the count less the own take presented now
    want = (request.op == OP_CLEAN_INV) ? (e >= 0) :
           ((e < 0) && ((request.op != OP_READ) || !unc_addr.exists(request.addr)));
    room = int'(wbb_avail) > int'(dec_reg_valid && dec_reg.wbb_take);
    wait_wbb = want && !look_d.held && !room;
    if (wait_wbb) begin
      out.kind = look_d.replay ? DEC_REPLAY_WBB_WAIT : DEC_WBB_WAIT;
      out.hit  = (request.op == OP_CLEAN_INV);
      out.fptr = (e >= 0) ? fptr_t'(e) : '0;
      if (!look_d.replay) begin
        if (!alloc_ok) begin
          fail("no free tracker for an admitted request");
        end
        allocs++;
      end
      waits++;
      return;
    end

    if (e >= 0 && request.op != OP_CLEAN_INV) begin
      if (request.op == OP_READ) begin
        respond(look_d.slot, RSP_OKAY, 1'b0, ent_data[e][0+:BEAT_W]);
        respond(look_d.slot, RSP_OKAY, 1'b1, ent_data[e][BEAT_W+:BEAT_W]);
      end else begin
        ent_data[e]  = merge_line(ent_data[e], request.data, request.strb);
        ent_dirty[e] = 1'b1;
        respond(look_d.slot, RSP_OKAY, 1'b0, '0);
      end
      if (look_d.replay) begin
        out.kind = DEC_REPLAY_DONE;
      end else begin
        fire = 1'b0;
        credits--;
      end
      return;
    end

    out.kind = look_d.replay ? DEC_REPLAY_PRIMARY : DEC_ALLOC;
    if (!look_d.replay) begin
      if (!alloc_ok) begin
        fail("no free tracker for an admitted request");
      end
      allocs++;
    end

    if (request.op == OP_CLEAN_INV) begin
      if (e >= 0) begin
        out.wbb_take = !look_d.held;
        out.wbb_drop = 1'b0;
        seq_last++;
        out.seq  = seq_last;
        out.hit  = 1'b1;
        out.fptr = fptr_t'(e);
        install_job(seq_last, e, 1'b1, out.ent, 1'b0, look_d.slot);
        ent_valid[e] = 1'b0;
      end
      trk_seq[out.ent]   = out.seq;
      trk_older[out.ent] = out.seq;
      trk_dec_cycle[out.ent] = cycle;
      trk_addr[out.ent]      = out.addr;
      return;
    end

    // Victim choice skips locked entries and gives up after a full turn
    found = 1'b0;
    if (!unc_addr.exists(request.addr)) begin
      for (tries = 0; tries < CACHE_ENTRIES && !found; tries++) begin
        if (!entry_locked(victim_ptr)) begin
          found = 1'b1;
          e     = victim_ptr;
        end
        victim_ptr = (victim_ptr + 1) % CACHE_ENTRIES;
      end
    end

    if (found || request.op != OP_READ) begin
      out.wbb_take = !look_d.held;
      out.wbb_drop = 1'b0;
    end
    if (found) begin
      seq_last++;
      out.seq     = seq_last;
      out.install = 1'b1;
      out.fptr    = fptr_t'(e);
      install_job(seq_last, e, 1'b0, out.ent, request.full && request.op != OP_READ, look_d.slot);
      ent_valid[e] = 1'b1;
      ent_dirty[e] = (request.op != OP_READ);
      ent_addr[e]  = request.addr;
      ent_dom[e]   = request.dom;
    end else begin
      out.uncached = 1'b1;
    end
    trk_seq[out.ent]   = out.seq;
    trk_older[out.ent] = out.seq;
    trk_dec_cycle[out.ent] = cycle;
    trk_addr[out.ent]      = out.addr;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle model
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    logic  fire;
    dec_t  next_dec;
    pool_t request;
    int    pick;
    slot_t slot;

    cycle++;
    if (!rst_n) begin
      search_valid    <= 1'b0;
      dec_valid       <= 1'b0;
      replay_ready    <= 1'b0;
      mark_valid      <= 1'b0;
      resolved_valid  <= 1'b0;
      rel_ready       <= 1'b0;
      rel_done        <= 1'b0;
      wbb_alloc_valid <= 1'b0;
      wbb_giveback    <= 1'b0;
      wbb_wr_valid    <= 1'b0;
      dcmd_ready      <= 1'b0;
      rbeat_ready     <= 1'b0;
      awready         <= 1'b0;
      wready          <= 1'b0;
      bvalid          <= 1'b0;
      arready         <= 1'b0;
      rvalid          <= 1'b0;
    end else begin
      // Decision for the lookup searched last cycle
      fire = 1'b0;
      next_dec = '0;
      if (look_d_valid) begin
        decide(fire, next_dec);
      end
      look_d_valid = look_valid;
      look_d       = look;
      dec_reg_valid = fire;
      dec_reg       = next_dec;
      if (fire) begin
        merges += int'(next_dec.kind == DEC_MERGE);
        squashes += int'(next_dec.kind == DEC_REPLAY_SQUASH);
        primaries += int'(next_dec.kind == DEC_REPLAY_PRIMARY);
      end
      dec_valid <= fire;
      dec       <= next_dec;

      // Tracker retirement
      if (ent_free_valid) begin
        frees++;
        credits--;
        if (cycle == last_read_cycle + 1) begin
          read_frees++;
        end
      end

      // Admission: replays first
      look_valid = 1'b0;
      if (replay_valid && replay_ready) begin
        look_valid  = 1'b1;
        look.replay = 1'b1;
        look.slot   = replay_slot;
        look.ent    = replay_ent;
        look.gen    = replay_gen;
        look.err    = replay_err && !slot_internal[replay_slot];
        look.held   = replay_wbb;
      end else if (new_q.size() != 0 && !quiet_source && credits < int'(MISS_ENTRIES) && coin(70)) begin
        pick = -1;
        for (int s = 0; s < POOL_SLOTS; s++) begin
          if (!slot_busy[s] && pick < 0) begin
            pick = s;
          end
        end
        if (pick >= 0) begin
          slot            = slot_t'(pick);
          request         = new_q.pop_front();
          pool[slot]      = request;
          slot_busy[slot] = 1'b1;
          rsp_beats[slot] = 0;
          if (request.internal) begin
            slot_internal[slot] = 1'b1;
          end
          order_q[request.addr].push_back(slot);
          credits++;
          look_valid  = 1'b1;
          look.replay = 1'b0;
          look.slot   = slot;
          look.ent    = '0;
          look.gen    = '0;
          look.err    = 1'b0;
          look.held   = 1'b0;
        end
      end
      search_valid  <= look_valid;
      search_addr   <= pool[look.slot].addr;
      search_replay <= look.replay;
      search_ent    <= look.ent;
      search_gen    <= look.gen;
      replay_ready  <= coin(ready_pct);

      model_data_store();
      model_install();
      model_memory();
    end
  end

  // ---------------------------------------------------------------------------
  // Data store model
  // ---------------------------------------------------------------------------

  task automatic model_data_store();
    wq_t item;

    if (rbeat_valid && rbeat_ready) begin
      if (rbeat.fill && victim_wbb[rbeat.fptr] >= 0
          && wbb_beats[victim_wbb[rbeat.fptr]] < 2) begin
        fail($sformatf("fill of entry %0d ahead of its victim's data", rbeat.fptr));
      end
      if (rbeat.fill) begin
        ent_data[rbeat.fptr][rbeat.beat*BEAT_W+:BEAT_W] = rbeat.data;
      end
      if (rbeat.forward) begin
        if (pool[rbeat.slot].id != rbeat.id) begin
          fail("forwarded beat carries the wrong id");
        end
        respond(rbeat.slot, rbeat.err ? RSP_MEM_ERR : RSP_OKAY, rbeat.beat, rbeat.data);
      end
      if (rbeat.beat && rbeat.forward && !rbeat.err) begin
        last_read_cycle = cycle;
      end
    end
    rbeat_ready <= coin(ready_pct);

    if (dcmd_valid && dcmd_ready) begin
      if (dcmd.kind == DC_RESPOND) begin
        if (pool[dcmd.slot].op != dcmd.op || pool[dcmd.slot].id != dcmd.id) begin
          fail("response command fields differ from the request");
        end
        respond(dcmd.slot, dcmd.status, 1'b0, '0);
        if (dcmd.op == OP_READ) begin
          respond(dcmd.slot, dcmd.status, 1'b1, '0);
        end
      end else if (dcmd.kind == DC_POOL_TO_WB) begin
        for (int b = 0; b < 2; b++) begin
          item.wbb  = dcmd.wbb;
          item.beat = b[0];
          item.data = pool[dcmd.slot].data[b*BEAT_W+:BEAT_W];
          item.strb = pool[dcmd.slot].strb[b*BE_W+:BE_W];
          wq.push_back(item);
        end
        for (int f = 0; f < CACHE_ENTRIES; f++) begin
          if (victim_wbb[f] == int'(dcmd.wbb)) begin
            victim_wbb[f] = -1;
          end
        end
        wbb_open[dcmd.wbb]   = 1'b1;
        wbb_beats[dcmd.wbb]  = 0;
        wbb_addr_m[dcmd.wbb] = pool[dcmd.slot].addr;
        wbb_order[dcmd.wbb]  = wbb_count;
        wbb_since[dcmd.wbb]  = cycle;
        wbb_seq[dcmd.wbb]    = mark_last;
        wbb_queue[pool[dcmd.slot].addr].push_back(wbb_count);
        wbb_count++;
      end else begin
        fail("unexpected command kind");
      end
    end
    dcmd_ready <= coin(ready_pct);

    wbb_wr_valid <= 1'b0;
    if (wq.size() != 0 && coin(wq_pct)) begin
      item = wq.pop_front();
      wbb_beats[item.wbb]++;
      wbb_wr_valid <= 1'b1;
      wbb_wr.wbb   <= item.wbb;
      wbb_wr.beat  <= item.beat;
      wbb_wr.data  <= item.data;
      wbb_wr.strb  <= item.strb;
    end

    // Release
    rel_done <= 1'b0;
    if (rel_wait > 0) begin
      rel_wait--;
      if (rel_wait == 0) begin
        rel_done <= 1'b1;
      end
    end
    if (rel_valid && rel_ready) begin
      if (!ent_valid[rel_fptr]) begin
        fail("release of an entry that holds no line");
      end
      ent_valid[rel_fptr] = 1'b0;
      rel_wait = 3;
      releases++;
    end
    rel_ready <= coin(ready_pct);
  endtask

  // ---------------------------------------------------------------------------
  // Install engine model
  // ---------------------------------------------------------------------------

  task automatic model_install();
    wq_t item;

    mark_valid <= 1'b0;
    resolved_valid <= 1'b0;
    wbb_giveback <= 1'b0;
    case (job_state)
      0: begin
        if (job_q.size() != 0) begin
          job       = job_q.pop_front();
          job_wait  = $urandom % (mark_delay + 1);
          job_state = 1;
          // A clean victim resolves at once, well ahead of the mark
          if (!job.victim) begin
            resolved_valid <= 1'b1;
            resolved_seq   <= job.seq;
            resolved_last = job.seq;
            wbb_giveback  <= 1'b1;
          end
        end
      end
      1: begin
        if (job_wait > 0) begin
          job_wait--;
        end else if (job.victim) begin
          wbb_alloc_valid <= 1'b1;
          wbb_alloc_addr  <= job.victim_addr;
          wbb_alloc_owned <= job.owned;
          wbb_alloc_ent   <= job.ent;
          job_state = 2;
        end else begin
          job_state = 3;
        end
      end
      2: begin
        // The buffer takes a reserved allocation in the cycle it is presented
        wbb_alloc_valid <= 1'b0;
        for (int b = 0; b < 2; b++) begin
          item.wbb  = wbb_alloc_idx;
          item.beat = b[0];
          item.data = ent_data[job.victim_fptr][b*BEAT_W+:BEAT_W];
          item.strb = '1;
          wq.push_back(item);
        end
        wbb_open[wbb_alloc_idx]   = 1'b1;
        wbb_beats[wbb_alloc_idx]  = 0;
        for (int f = 0; f < CACHE_ENTRIES; f++) begin
          if (victim_wbb[f] == int'(wbb_alloc_idx)) begin
            victim_wbb[f] = -1;
          end
        end
        victim_wbb[job.victim_fptr] = int'(wbb_alloc_idx);
        wbb_addr_m[wbb_alloc_idx] = job.victim_addr;
        wbb_order[wbb_alloc_idx]  = wbb_count;
        wbb_since[wbb_alloc_idx]  = cycle;
        wbb_seq[wbb_alloc_idx]    = job.seq;
        wbb_queue[job.victim_addr].push_back(wbb_count);
        wbb_count++;
        job_state = 3;
        resolved_valid <= 1'b1;
        resolved_seq   <= job.seq;
        resolved_last = job.seq;
      end
      3: begin
        if (job.fill_write) begin
          ent_data[job.fptr] = pool[job.slot].data;
          respond(job.slot, RSP_OKAY, 1'b0, '0);
        end
        job_state = 4;
      end
      default: begin
        if (wq.size() == 0) begin
          mark_valid <= 1'b1;
          mark_seq   <= job.seq;
          mark_last = job.seq;
          job_state = 0;
        end
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------

  // Miss entry of a read address: the latest decided entry of the address
  function automatic int ar_entry(input addr_t addr);
    int pick;
    pick = -1;
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      if (trk_addr[t] == addr && (pick < 0 || trk_dec_cycle[t] >= trk_dec_cycle[pick])) begin
        pick = t;
      end
    end
    return (pick < 0) ? 0 : pick;
  endfunction

  task automatic model_memory();
    rd_t   rd;
    aw_t   aw;
    b_t    b;
    addr_t addr;
    int    pick;
    int    ar_ent;
    line_t line;

    // Read address, checked when first presented
    addr = araddr[AXI_ADDR_W-1:6];
    ar_ent = ar_entry(addr);
    if (arvalid && !ar_seen) begin
      for (int i = 0; i < rd_q.size(); i++) begin
        if (AXI_ID_W'(rd_q[i].id) == arid) begin
          fail($sformatf("read ID %0d issued while its read is outstanding", arid));
        end
      end
      if ($signed(resolved_last - trk_older[ar_ent]) < 0) begin
        fail($sformatf("read of %0h issued before older victims were resolved", addr));
      end
      ar_count++;
      ar_delay += cycle - trk_dec_cycle[ar_ent];
      if (cycle - trk_dec_cycle[ar_ent] <= 2) begin
        ar_quick++;
      end
      if (wbb_holds(addr, trk_older[ar_ent])) begin
        fail($sformatf("read of %0h issued while a write-back of it is pending", addr));
        for (int e = 0; e < WBB_ENTRIES; e++) begin
          if (wbb_open[e] && wbb_addr_m[e] == addr) begin
            $display("  entry %0d since %0d order %0d trk %0d seq %0d resolved %0d", e,
                     wbb_since[e], wbb_order[e], arid, trk_seq[ar_ent], resolved_last);
          end
        end
      end
    end
    ar_seen = arvalid && !arready;
    if (arvalid && arready) begin
      if (arlen != AXI_LEN_LINE || arsize != AXI_SIZE_BEAT || arburst != AXI_BURST_INCR
          || araddr[5:0] != '0) begin
        fail("read burst shape");
      end
      rd.id    = trk_t'(arid);
      rd.addr  = addr;
      rd.ready = cycle + rd_latency / 2 + int'($urandom % (rd_latency + 1));
      rd.err   = rd_err_addr.exists(addr) || (rd_err_once.exists(addr) && rd_err_once[addr] > 0);
      if (rd_err_once.exists(addr) && rd_err_once[addr] > 0) begin
        rd_err_once[addr]--;
      end
      rd.beat  = 1'b0;
      rd_q.push_back(rd);
    end
    arready <= coin(ready_pct);

    // Read data, bursts interleaved
    if (rvalid && rready) begin
      rvalid <= 1'b0;
    end
    if (!rvalid || rready) begin
      pick = -1;
      for (int i = 0; i < rd_q.size(); i++) begin
        if (rd_q[i].ready <= cycle && (pick < 0 || coin(30))) begin
          pick = i;
        end
      end
      rvalid <= 1'b0;
      if (pick >= 0 && coin(80)) begin
        line = mem_line(rd_q[pick].addr);
        rvalid <= 1'b1;
        rid    <= AXI_ID_W'(rd_q[pick].id);
        rdata  <= line[rd_q[pick].beat*BEAT_W+:BEAT_W];
        rresp  <= rd_q[pick].err ? 2'b10 : 2'b00;
        rlast  <= rd_q[pick].beat;
        if (rd_q[pick].beat) begin
          rd_q.delete(pick);
        end else begin
          rd_q[pick].beat = 1'b1;
        end
      end
    end

    // Write address
    if (awvalid && awready) begin
      addr = awaddr[AXI_ADDR_W-1:6];
      if (awlen != AXI_LEN_LINE || awsize != AXI_SIZE_BEAT || awburst != AXI_BURST_INCR) begin
        fail("write burst shape");
      end
      foreach (aw_open[i]) begin
        if (aw_open[i].addr == addr) begin
          fail($sformatf("second write of %0h outstanding", addr));
        end
      end
      if (!wbb_open[awid[WBB_W-1:0]] || wbb_addr_m[awid[WBB_W-1:0]] != addr) begin
        fail("write address does not match its buffer entry");
      end else if (wbb_queue[addr][0] != wbb_order[awid[WBB_W-1:0]]) begin
        fail($sformatf("write-backs of %0h out of order", addr));
      end else begin
        void'(wbb_queue[addr].pop_front());
      end
      aw.id   = awid;
      aw.addr = addr;
      aw_q.push_back(aw);
      aw_open.push_back(aw);
    end
    awready <= coin(ready_pct);

    // Write data
    if (wvalid && wready) begin
      if (aw_q.size() == 0) begin
        fail("write data ahead of its address");
      end else begin
        w_line[w_beat*BEAT_W+:BEAT_W] = wdata;
        w_strb[w_beat*BE_W+:BE_W]     = wstrb;
        if (wlast != w_beat) begin
          fail("write last flag");
        end
        if (w_beat) begin
          aw     = aw_q.pop_front();
          b.id   = aw.id;
          b.err  = wr_err_addr_set.exists(aw.addr)
                || (wr_err_once.exists(aw.addr) && wr_err_once[aw.addr] > 0);
          if (wr_err_once.exists(aw.addr) && wr_err_once[aw.addr] > 0) begin
            wr_err_once[aw.addr]--;
          end
          b.ready = cycle + wr_latency / 2 + int'($urandom % (wr_latency + 1));
          if (!b.err) begin
            mem[aw.addr] = merge_line(mem_line(aw.addr), w_line, w_strb);
          end
          b_q.push_back(b);
        end
        w_beat = !w_beat;
      end
    end
    wready <= coin(ready_pct);

    // Write responses in any order
    if (bvalid && bready) begin
      for (int i = 0; i < aw_open.size(); i++) begin
        if (aw_open[i].id == bid) begin
          wbb_open[bid[WBB_W-1:0]] = 1'b0;
          aw_open.delete(i);
          break;
        end
      end
      bvalid <= 1'b0;
    end
    if (!bvalid || bready) begin
      pick = -1;
      for (int i = 0; i < b_q.size(); i++) begin
        if (b_q[i].ready <= cycle && (pick < 0 || coin(30))) begin
          pick = i;
        end
      end
      bvalid <= 1'b0;
      if (pick >= 0) begin
        bvalid <= 1'b1;
        bid    <= b_q[pick].id;
        bresp  <= b_q[pick].err ? 2'b10 : 2'b00;
        b_q.delete(pick);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Event and error counts
  // ---------------------------------------------------------------------------

  int rd_err_count;
  int wr_err_count;
  int mem_error_count;

  always @(posedge clk) begin
    if (rst_n) begin
      rd_err_count += int'(rd_err);
      wr_err_count += int'(wr_err);
      mem_error_count += int'(events.mem_error);
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic reset_model();
    new_q.delete();
    job_q.delete();
    wq.delete();
    rd_q.delete();
    aw_q.delete();
    aw_open.delete();
    b_q.delete();
    order_q.delete();
    mem.delete();
    gold.delete();
    rd_err_addr.delete();
    wr_err_addr_set.delete();
    rd_err_once.delete();
    wr_err_once.delete();
    unc_addr.delete();
    wbb_queue.delete();
    for (int s = 0; s < POOL_SLOTS; s++) begin
      slot_busy[s] = 1'b0;
      rsp_beats[s] = 0;
    end
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      ent_valid[e]  = 1'b0;
      ent_dirty[e]  = 1'b0;
      victim_wbb[e] = -1;
    end
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      wbb_open[e] = 1'b0;
    end
    for (int t = 0; t < MISS_ENTRIES; t++) begin
      trk_seq[t]       = '0;
      trk_older[t]     = '0;
      trk_dec_cycle[t] = 0;
      trk_addr[t]      = '0;
    end
    for (int p = 0; p < PARTITIONS; p++) begin
      part_min[p] = '0;
      part_max[p] = (TRK_W + 1)'(TRACKERS);
    end
    credits         = 0;
    victim_ptr      = 0;
    seq_last        = '0;
    mark_last       = '0;
    resolved_last   = '0;
    ar_quick        = 0;
    ar_delay        = 0;
    ar_count        = 0;
    job_state       = 0;
    rel_wait        = 0;
    w_beat          = 1'b0;
    ar_seen         = 1'b0;
    look_valid      = 1'b0;
    look_d_valid    = 1'b0;
    dec_reg_valid   = 1'b0;
    allocs          = 0;
    frees           = 0;
    read_frees      = 0;
    last_read_cycle = -2;
    merges          = 0;
    squashes        = 0;
    primaries       = 0;
    releases        = 0;
    done_requests   = 0;
    issued_requests = 0;
    rd_err_count    = 0;
    wr_err_count    = 0;
    mem_error_count = 0;
    quiet_source    = 1'b0;
    wq_pct          = 80;
    waits           = 0;
    slot_internal   = '0;
    rsp_queued      = '0;
    rsp_placed      = '0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    reset_model();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset, then the knobs of the test
  task automatic start_test(input int ready, input int mark, input int read_latency,
                            input int write_latency);
    do_reset();
    ready_pct  = ready;
    mark_delay = mark;
    rd_latency = read_latency;
    wr_latency = write_latency;
  endtask

  task automatic drain(input string name);
    int start;
    start = cycle;
    while ((done_requests != issued_requests || frees != allocs || wbb_busy_any())
           && cycle - start < 20000) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (done_requests != issued_requests) begin
      fail($sformatf("%s: %0d of %0d requests answered", name, done_requests, issued_requests));
    end
    if (frees != allocs) begin
      fail($sformatf("%s: %0d of %0d trackers retired", name, frees, allocs));
    end
    if (wbb_busy_any()) begin
      fail($sformatf("%s: write-back buffer not empty", name));
    end
    $display("%s: %0d requests, %0d trackers, %0d cycles", name, issued_requests, allocs,
             cycle - start);
  endtask

  function automatic logic wbb_busy_any();
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (wbb_open[e]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Merge and in-order replay: one primary read and waiters of all opcodes
  task automatic test_merge();
    start_test(100, 4, 40, 20);
    issue(OP_READ, 42'h100, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_READ, 42'h100, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_WRITE, 42'h100, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_READ, 42'h100, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_WRITE, 42'h100, 8'd0, 1'b1, RSP_OKAY, 1'b1);
    issue(OP_READ, 42'h100, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_CLEAN_INV, 42'h100, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_READ, 42'h100, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    drain("merge");
    if (merges != 7 || allocs != 1) begin
      fail($sformatf("merge: %0d merges into %0d trackers", merges, allocs));
    end
  endtask

  // A read without waiters returns its credit in the cycle after its last
  // beat, and a read with a waiter keeps its tracker until the replay
  task automatic test_read_retire();
    start_test(100, 2, 20, 20);
    unc_addr[42'h903] = 1'b1;
    for (int i = 0; i < 8; i++) begin
      issue(OP_READ, 42'h900 + 42'(i), 8'd0, 1'b0, RSP_OKAY, 1'b1);
      drain($sformatf("read retire %0d", i));
    end
    if (read_frees != 8) begin
      fail($sformatf("read retire: %0d of 8 credits with the last beat", read_frees));
    end
    // A clean victim resolves at once, so the read does not wait for the mark
    $display("read retire: %0d reads, %0d cycles from decision to read address", ar_count,
             ar_delay);
    if (ar_delay > 4 * ar_count) begin
      fail("read retire: read addresses wait for the marks");
    end

    issue(OP_READ, 42'h910, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_READ, 42'h910, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    drain("read retire with a waiter");
    if (merges != 1 || read_frees != 8) begin
      fail($sformatf("read retire: %0d merges, %0d early credits", merges, read_frees));
    end
  endtask

  // Squash: a waiter of another domain misses and becomes the primary
  task automatic test_squash();
    start_test(100, 2, 30, 20);
    issue(OP_READ, 42'h200, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_READ, 42'h200, 8'd1, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_READ, 42'h200, 8'd1, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_READ, 42'h200, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_READ, 42'h200, 8'd2, 1'b0, RSP_OKAY, 1'b1);
    issue(OP_READ, 42'h200, 8'd1, 1'b0, RSP_OKAY, 1'b1);
    drain("squash");
    if (primaries < 2 || squashes == 0) begin
      fail($sformatf("squash: %0d primaries, %0d squashes", primaries, squashes));
    end
  endtask

  // New requests meet a tracker at every spacing around its retirement
  task automatic test_retire();
    start_test(100, 0, 0, 0);
    for (int gap = 0; gap < 24; gap++) begin
      issue(OP_READ, 42'h800 + 42'(gap), 8'd0, 1'b0, RSP_OKAY, 1'b1);
      wait_cycles(gap);
      issue(OP_READ, 42'h800 + 42'(gap), 8'd1, 1'b0, RSP_OKAY, 1'b1);
      issue(OP_WRITE, 42'h800 + 42'(gap), 8'd0, 1'b1, RSP_OKAY, 1'b1);
      drain($sformatf("retire gap %0d", gap));
    end
    if (merges == 0) begin
      fail("retire: no request merged");
    end
  endtask

  // Reads wait for marks and for a write-back of their address
  task automatic test_wbb_wait();
    start_test(90, 30, 10, 80);
    for (int i = 0; i < CACHE_ENTRIES; i++) begin
      issue(OP_WRITE, 42'h300 + 42'(i), 8'd0, 1'b1, RSP_OKAY, 1'b1);
    end
    for (int i = 0; i < CACHE_ENTRIES; i++) begin
      issue(OP_READ, 42'h400 + 42'(i), 8'd0, 1'b0, RSP_OKAY, 1'b1);
      issue(OP_READ, 42'h300 + 42'(i), 8'd0, 1'b0, RSP_OKAY, 1'b1);
    end
    for (int i = 0; i < CACHE_ENTRIES; i++) begin
      issue(OP_WRITE, 42'h300 + 42'(i), 8'd0, 1'b0, RSP_OKAY, 1'b1);
      issue(OP_CLEAN_INV, 42'h300 + 42'(i), 8'd0, 1'b0, RSP_OKAY, 1'b1);
      issue(OP_READ, 42'h300 + 42'(i), 8'd0, 1'b0, RSP_OKAY, 1'b1);
    end
    drain("wbb wait");
  endtask

  // Fills of entries with dirty victims, victim data slow and memory fast
  task automatic test_victim_data();
    start_test(100, 0, 0, 10);
    for (int i = 0; i < CACHE_ENTRIES; i++) begin
      issue(OP_WRITE, 42'hA00 + 42'(i), 8'd0, 1'b1, RSP_OKAY, 1'b1);
    end
    drain("victim data setup");
    wq_pct = 5;
    for (int i = 0; i < 3 * CACHE_ENTRIES; i++) begin
      issue(i[0] ? OP_WRITE : OP_READ, 42'hA10 + 42'(i), 8'd0, 1'b0, RSP_OKAY, 1'b1);
    end
    drain("victim data");
  endtask

  // Uncached writes of one address keep their order in memory
  task automatic test_uncached();
    start_test(80, 3, 20, 60);
    unc_addr[42'h500] = 1'b1;
    unc_addr[42'h501] = 1'b1;
    for (int i = 0; i < 6; i++) begin
      issue(OP_WRITE, 42'h500, 8'd0, i[0], RSP_OKAY, 1'b1);
      issue(OP_STASH, 42'h501, 8'd0, 1'b0, RSP_OKAY, 1'b1);
      issue(OP_READ, 42'h500, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    end
    issue(OP_CLEAN_INV, 42'h500, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    drain("uncached");
    if (mem_line(42'h500) != gold_line(42'h500)) begin
      fail("uncached writes left wrong data in memory");
    end
  endtask

  // Read errors, write-back errors and uncached write errors
  task automatic test_errors();
    int released;
    start_test(100, 2, 20, 40);

    // Read error on an installing read with waiters
    rd_err_addr[42'h600] = 1'b1;
    issue(OP_READ, 42'h600, 8'd0, 1'b0, RSP_MEM_ERR, 1'b0);
    issue(OP_READ, 42'h600, 8'd0, 1'b0, RSP_MEM_ERR, 1'b0);
    issue(OP_WRITE, 42'h600, 8'd0, 1'b0, RSP_MEM_ERR, 1'b0);
    drain("read error");

    // Read error on a partial write
    rd_err_addr[42'h601] = 1'b1;
    issue(OP_WRITE, 42'h601, 8'd0, 1'b0, RSP_MEM_ERR, 1'b0);
    issue(OP_READ, 42'h601, 8'd0, 1'b0, RSP_MEM_ERR, 1'b0);
    drain("partial write error");
    if (releases != 2) begin
      fail($sformatf("%0d entries released, expected 2", releases));
    end
    if (rd_err_count != 2) begin
      fail($sformatf("%0d read errors reported, expected 2", rd_err_count));
    end

    // Uncached write error
    unc_addr[42'h602] = 1'b1;
    wr_err_addr_set[42'h602] = 1'b1;
    issue(OP_WRITE, 42'h602, 8'd0, 1'b0, RSP_MEM_ERR, 1'b0);
    issue(OP_READ, 42'h602, 8'd0, 1'b0, RSP_MEM_ERR, 1'b0);
    drain("uncached write error");

    // Dirty Clean-Invalidate hit whose write-back fails
    wr_err_addr_set[42'h603] = 1'b1;
    issue(OP_WRITE, 42'h603, 8'd0, 1'b1, RSP_OKAY, 1'b0);
    drain("dirty line");
    issue(OP_CLEAN_INV, 42'h603, 8'd0, 1'b0, RSP_MEM_ERR, 1'b0);
    issue(OP_READ, 42'h603, 8'd0, 1'b0, RSP_MEM_ERR, 1'b0);
    drain("write-back error");
    if (wr_err_count != 2 || mem_error_count != 4) begin
      fail($sformatf("%0d write errors and %0d error events", wr_err_count, mem_error_count));
    end


    // Another domain's dirty copy of 604 is evicted and its write-back
    // fails. A read of 604 that installed and waits for that write is
    // answered MEM_ERR, and its tag and data entry are released like a
    // failed fill.
    wr_err_addr_set[42'h604] = 1'b1;
    issue(OP_WRITE, 42'h604, 8'd2, 1'b1, RSP_OKAY, 1'b0);
    drain("dirty copy");
    for (int i = 0; i < CACHE_ENTRIES && victim_ptr != find_line(42'h604, 8'd2); i++) begin
      issue(OP_READ, 42'h610 + addr_t'(i), 8'd0, 1'b0, RSP_OKAY, 1'b0);
      drain("victim walk");
    end
    released = releases;
    issue(OP_READ, 42'h620, 8'd0, 1'b0, RSP_OKAY, 1'b0);
    issue(OP_READ, 42'h604, 8'd1, 1'b0, RSP_MEM_ERR, 1'b0);
    drain("write-back error under an installed read");
    if (releases != released + 1) begin
      fail($sformatf("installed read on a failed write-back: %0d entries released, expected 1",
                     releases - released));
    end
  endtask

  // A walker Clean-Invalidate waiting behind a failed write-back, a failed
  // read and a failed uncached write is decided again and answered OKAY, and
  // the request waiting behind it is still answered MEM_ERR
  task automatic test_walker_errors();
    int writes;
    start_test(100, 2, 60, 120);

    // Two dirty copies, the first write-back fails
    issue(OP_WRITE, 42'hC00, 8'd1, 1'b1, RSP_OKAY, 1'b0);
    issue(OP_WRITE, 42'hC00, 8'd2, 1'b1, RSP_OKAY, 1'b0);
    drain("walker dirty copies");
    wr_err_once[42'hC00] = 1;
    writes = wr_err_count;
    issue(OP_CLEAN_INV, 42'hC00, 8'd1, 1'b0, RSP_MEM_ERR, 1'b0);
    issue_walk(42'hC00, 8'd2, RSP_OKAY);
    issue(OP_READ, 42'hC00, 8'd3, 1'b0, RSP_MEM_ERR, 1'b0);
    drain("walker behind a failed write-back");
    if (wr_err_count != writes + 1) begin
      fail($sformatf("walker behind a failed write-back: %0d write errors", wr_err_count - writes));
    end
    if (mem_line(42'hC00) != gold_line(42'hC00)) begin
      fail("walker behind a failed write-back: its own copy not written back");
    end

    // Failed installing read, the walker's domain holds no copy
    rd_err_once[42'hC10] = 1;
    issue(OP_READ, 42'hC10, 8'd1, 1'b0, RSP_MEM_ERR, 1'b0);
    issue_walk(42'hC10, 8'd2, RSP_OKAY);
    issue(OP_READ, 42'hC10, 8'd3, 1'b0, RSP_MEM_ERR, 1'b0);
    issue_walk(42'hC10, 8'd1, RSP_OKAY);
    drain("walker behind a failed read");

    // Failed uncached write
    unc_addr[42'hC20] = 1'b1;
    wr_err_once[42'hC20] = 1;
    issue(OP_WRITE, 42'hC20, 8'd1, 1'b0, RSP_MEM_ERR, 1'b0);
    issue_walk(42'hC20, 8'd2, RSP_OKAY);
    issue(OP_READ, 42'hC20, 8'd1, 1'b0, RSP_MEM_ERR, 1'b0);
    drain("walker behind a failed uncached write");

    // Without an error the requests behind a walker are served as usual
    issue(OP_WRITE, 42'hC30, 8'd1, 1'b1, RSP_OKAY, 1'b0);
    drain("walker clean setup");
    issue(OP_CLEAN_INV, 42'hC30, 8'd1, 1'b0, RSP_OKAY, 1'b0);
    issue_walk(42'hC30, 8'd2, RSP_OKAY);
    issue(OP_READ, 42'hC30, 8'd3, 1'b0, RSP_OKAY, 1'b1);
    drain("walker without an error");
  endtask

  // Dirty misses, Clean-Invalidate hits and uncached writes beside a full
  // write-back buffer, some of them in walker slots
  task automatic test_resv();
    start_test(90, 4, 20, 300);

    // The entry of a failed write-back with a waiter is taken again below,
    // also through a wait for a write-back entry, and carries no error
    wr_err_once[42'hB90] = 1;
    issue(OP_WRITE, 42'hB90, 8'd0, 1'b1, RSP_OKAY, 1'b0);
    drain("reservation failed entry setup");
    issue(OP_CLEAN_INV, 42'hB90, 8'd0, 1'b0, RSP_MEM_ERR, 1'b0);
    issue(OP_READ, 42'hB90, 8'd0, 1'b0, RSP_MEM_ERR, 1'b0);
    drain("reservation failed entry");

    for (int s = 3; s < POOL_SLOTS; s += 7) begin
      slot_internal[s] = 1'b1;
    end
    unc_addr[42'hB80] = 1'b1;
    for (int i = 0; i < 3 * int'(WBB_ENTRIES); i++) begin
      issue(OP_WRITE, 42'hB00 + 42'(i), 8'd0, 1'b1, RSP_OKAY, 1'b1);
      if (i % 5 == 4) begin
        issue(OP_CLEAN_INV, 42'hB00 + 42'(i), 8'd0, 1'b0, RSP_OKAY, 1'b1);
        issue(OP_READ, 42'hB00 + 42'(i), 8'd0, 1'b0, RSP_OKAY, 1'b1);
      end
      if (i % 7 == 6) begin
        issue(OP_WRITE, 42'hB80, 8'd0, 1'b0, RSP_OKAY, 1'b1);
      end
    end
    drain("reservation");
    if (waits == 0) begin
      fail("reservation: no decision waited for a write-back entry");
    end
    if (wbb_avail != (WBB_W + 1)'(WBB_ENTRIES)) begin
      fail($sformatf("reservation: %0d entries shown free after the drain", wbb_avail));
    end
    $display("reservation: %0d waits", waits);
  endtask

  // A read answered from memory waits until the answers counted at its
  // decision are placed, and a partial write's read does not
  task automatic test_answer_order();
    start_test(100, 2, 20, 20);
    rsp_queued = rsp_cnt_t'(3);
    issue(OP_READ, 42'hA00, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    wait_cycles(12);
    if (ar_count != 0) begin
      fail("answer order: read address before the older answers were placed");
    end
    issue(OP_WRITE, 42'hA10, 8'd0, 1'b0, RSP_OKAY, 1'b1);
    wait_cycles(14);
    if (ar_count != 1) begin
      fail($sformatf("answer order: %0d read addresses with a partial write waiting", ar_count));
    end
    rsp_placed = rsp_cnt_t'(2);
    wait_cycles(6);
    if (ar_count != 1) begin
      fail("answer order: read address with one older answer not placed");
    end
    rsp_placed = rsp_cnt_t'(3);
    drain("answer order");
    if (ar_count != 2) begin
      fail($sformatf("answer order: %0d read addresses, expected 2", ar_count));
    end
  endtask

  // Random traffic over a few addresses and two domains
  task automatic test_random(input int count, input int pct);
    op_e   op;
    addr_t addr;
    dom_t  dom;
    start_test(pct, 12, 30, 30);
    unc_addr[42'h700] = 1'b1;
    for (int i = 0; i < count; i++) begin
      op   = op_e'($urandom % 4);
      addr = 42'h700 + 42'($urandom % ADDRS);
      // Domain 1 only reads, so memory holds domain 0 data after every write-back
      dom  = (op == OP_READ && coin(25)) ? 8'd1 : 8'd0;
      issue(op, addr, dom, coin(30), RSP_OKAY, dom == 8'd0);
      if (coin(5)) begin
        wait_cycles($urandom % 40);
      end
    end
    drain($sformatf("random %0d%%", pct));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    reset_model();

    test_merge();
    test_squash();
    test_retire();
    test_read_retire();
    test_wbb_wait();
    test_victim_data();
    test_uncached();
    test_errors();
    test_walker_errors();
    test_resv();
    test_answer_order();
    test_random(600, 100);
    test_random(600, 60);

    if (errors == 0) begin
      $display("PASS mshr_unit");
    end else begin
      $display("FAIL mshr_unit (%0d errors)", errors);
      $fatal(1, "mshr_unit failed");
    end
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("FAIL mshr_unit (timeout)");
    $fatal(1, "mshr_unit timed out");
  end

endmodule
