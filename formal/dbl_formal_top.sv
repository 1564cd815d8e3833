// =============================================================================
// dbl_formal_top.sv
// Slice proof harness with memory model and invariants
// =============================================================================

module dbl_formal_top
  import dbl_pkg::*;
  import dbl_formal_pkg::*;
#(
  parameter int unsigned MEM_LATENCY    = 0,
  parameter int unsigned BOUND          = 40,
  parameter bit          PARTS          = 1'b0,
  parameter bit          INDUCT         = 1'b0,
  parameter bit          BIJECTION_ONLY = 1'b0,
  parameter bit          PARTITION_ONLY = 1'b0,
  parameter int unsigned REACH          = 0,
  parameter bit          PAST_HOLDS     = 1'b0
) (
  input  logic                                i_clk,

  // Constants for the whole trace
  input  logic [INDEX_WORDS-1:0][INDEX_WORD_W-1:0] i_index_table,
  input  id_t                                 i_watch_id,
  input  bitmap_t                             i_part1_regions,

  // Upstream requests
  input  logic                                i_req_valid,
  input  op_e                                 i_req_op,
  input  logic [REQ_ADDR_W-1:0]               i_req_addr,
  input  logic [REQ_DOM_W-1:0]                i_req_domain,
  input  be_t                                 i_req_be,
  input  logic                                i_req_last,
  input  logic                                i_rsp_ready,

  // Memory choices
  input  logic                                i_arready,
  input  logic                                i_rvalid,
  input  logic [1:0]                          i_rresp,
  input  logic                                i_awready,
  input  logic                                i_wready,
  input  logic                                i_bvalid,
  input  logic [1:0]                          i_bresp
);

  // ---------------------------------------------------------------------------
  // Reset and constants
  // ---------------------------------------------------------------------------

  // Reset is held in the first cycle only, so every trace starts from it.
  // The constants are sampled from the inputs in that cycle and held, so
  // no assumption is needed for them.
  logic                                       started_r = 1'b0;
  logic                                       rst_n;
  logic [INDEX_WORDS-1:0][INDEX_WORD_W-1:0]   table_r;
  id_t                                        watch_id_r;
  bitmap_t                                    part1_regions_r;
  logic [INDEX_WORDS-1:0][INDEX_WORD_W-1:0]   index_table;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      table_r         <= i_index_table;
      watch_id_r      <= i_watch_id;
      part1_regions_r <= i_part1_regions;
    end
  end

  assign rst_n       = started_r;
  assign index_table = started_r ? table_r : i_index_table;

  // ---------------------------------------------------------------------------
  // Slice
  // ---------------------------------------------------------------------------

  logic                      req_ready;
  id_t                       req_id_r;
  logic                      req_done;
  logic                      rsp_valid;
  logic                      rsp_ready;
  id_t                       rsp_id;
  status_e                   rsp_status;
  beat_t                     rsp_data;
  logic                      rsp_last;

  logic                      awvalid;
  logic                      awready;
  logic [AXI_ID_W-1:0]       awid;
  logic [AXI_ADDR_W-1:0]     awaddr;
  logic [7:0]                awlen;
  logic [2:0]                awsize;
  logic [1:0]                awburst;
  logic                      wvalid;
  logic                      wready;
  logic [AXI_DATA_W-1:0]     wdata;
  logic [BE_W-1:0]           wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic [AXI_ID_W-1:0]       bid;
  logic                      arvalid;
  logic                      arready;
  logic [AXI_ID_W-1:0]       arid;
  logic [AXI_ADDR_W-1:0]     araddr;
  logic [7:0]                arlen;
  logic [2:0]                arsize;
  logic [1:0]                arburst;
  logic                      rvalid;
  logic                      rready;
  logic [AXI_ID_W-1:0]       rid;
  logic                      rlast;

  logic                      apb_psel;
  logic                      apb_penable;
  logic [APB_ADDR_W-1:0]     apb_addr;
  logic [APB_DATA_W-1:0]     apb_wdata;
  logic [APB_DATA_W-1:0]     apb_prdata;
  logic                      apb_pready;
  logic                      apb_pslverr;
  logic                      irq;

  // Requests take their ID from a count, so every ID in a trace is unique.
  assign req_done  = i_req_valid && req_ready && i_req_last;
  assign rsp_ready = (MEM_LATENCY != 0) ? 1'b1 : i_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) req_id_r <= '0;
    else if (req_done) req_id_r <= req_id_r + 1'b1;
  end

  dbl_top u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_req_valid   (i_req_valid),
    .o_req_ready   (req_ready),
    .i_req_op      (i_req_op),
    .i_req_addr    (ADDR_W'(i_req_addr)),
    .i_req_domain  (DOM_W'(i_req_domain)),
    .i_req_id      (req_id_r),
    .i_req_data    ('0),
    .i_req_be      (i_req_be),
    .i_req_last    (i_req_last),
    .o_rsp_valid   (rsp_valid),
    .i_rsp_ready   (rsp_ready),
    .o_rsp_id      (rsp_id),
    .o_rsp_status  (rsp_status),
    .o_rsp_data    (rsp_data),
    .o_rsp_last    (rsp_last),
    .o_axi_awvalid (awvalid),
    .i_axi_awready (awready),
    .o_axi_awid    (awid),
    .o_axi_awaddr  (awaddr),
    .o_axi_awlen   (awlen),
    .o_axi_awsize  (awsize),
    .o_axi_awburst (awburst),
    .o_axi_wvalid  (wvalid),
    .i_axi_wready  (wready),
    .o_axi_wdata   (wdata),
    .o_axi_wstrb   (wstrb),
    .o_axi_wlast   (wlast),
    .i_axi_bvalid  (bvalid),
    .o_axi_bready  (bready),
    .i_axi_bid     (bid),
    .i_axi_bresp   (i_bresp),
    .o_axi_arvalid (arvalid),
    .i_axi_arready (arready),
    .o_axi_arid    (arid),
    .o_axi_araddr  (araddr),
    .o_axi_arlen   (arlen),
    .o_axi_arsize  (arsize),
    .o_axi_arburst (arburst),
    .i_axi_rvalid  (rvalid),
    .o_axi_rready  (rready),
    .i_axi_rid     (rid),
    .i_axi_rdata   ('0),
    .i_axi_rresp   (i_rresp),
    .i_axi_rlast   (rlast),
    .i_apb_psel    (apb_psel),
    .i_apb_penable (apb_penable),
    .i_apb_pwrite  (1'b1),
    .i_apb_paddr   (apb_addr),
    .i_apb_pwdata  (apb_wdata),
    .i_apb_pstrb   ('1),
    .i_apb_pprot   ('0),
    .o_apb_prdata  (apb_prdata),
    .o_apb_pready  (apb_pready),
    .o_apb_pslverr (apb_pslverr),
    .o_irq         (irq)
  );

  // ---------------------------------------------------------------------------
  // Register script
  // ---------------------------------------------------------------------------

  // The key commit makes the first key set active. With PARTS set,
  // partition 1 then takes a free set of regions from partition 0, and
  // domain 1 moves to it.
  localparam int unsigned APB_WRITES = PARTS ? 4 : 1;
  localparam int unsigned APB_STEP_W = 3;

  logic [APB_STEP_W-1:0]  apb_step_r;
  logic                   apb_access_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      apb_step_r   <= '0;
      apb_access_r <= 1'b0;
    end else if (apb_psel) begin
      if (!apb_access_r) begin
        apb_access_r <= 1'b1;
      end else if (apb_pready) begin
        apb_access_r <= 1'b0;
        // Partition 1 may take its regions only after their walk, so the
        // refused write is repeated.
        if (!(apb_pslverr && (apb_step_r == APB_STEP_W'(2)))) apb_step_r <= apb_step_r + 1'b1;
      end
    end
  end

  always_comb begin
    case (apb_step_r)
      APB_STEP_W'(0): begin
        apb_addr  = APB_KEY_COMMIT;
        apb_wdata = APB_DATA_W'(1);
      end
      APB_STEP_W'(1): begin
        apb_addr  = APB_PART_REGIONS0;
        apb_wdata = APB_DATA_W'(~part1_regions_r);
      end
      APB_STEP_W'(2): begin
        apb_addr  = APB_PART_REGIONS1;
        apb_wdata = APB_DATA_W'(part1_regions_r);
      end
      default: begin
        apb_addr  = APB_DOMAIN_PART1;
        apb_wdata = APB_DATA_W'(1);
      end
    endcase
  end

  assign apb_psel    = rst_n && (32'(apb_step_r) < APB_WRITES);
  assign apb_penable = apb_access_r;

  // ---------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------

  // Bursts are answered in the order of their addresses, which AXI allows,
  // with zero data and any response code. With MEM_LATENCY set, every ready
  // and valid below is raised at the latest MEM_LATENCY cycles after it can
  // be, and a raised valid holds until it is taken.
  localparam int unsigned LAT_W = 4;

  logic [AXI_ID_W-1:0]    rd_id_q    [MEM_DEPTH];
  logic [MEM_PTR_W-1:0]   rd_head_r;
  logic [MEM_PTR_W-1:0]   rd_tail_r;
  logic [MEM_COUNT_W-1:0] rd_count_r;
  logic                   rd_beat_r;
  logic                   rd_push;
  logic                   rd_pop;

  logic [AXI_ID_W-1:0]    wr_id_q    [MEM_DEPTH];
  logic [MEM_PTR_W-1:0]   wr_head_r;
  logic [MEM_PTR_W-1:0]   wr_tail_r;
  logic [MEM_COUNT_W-1:0] wr_count_r;
  logic [MEM_COUNT_W-1:0] wdone_count_r;
  logic                   wr_push;
  logic                   wr_pop;
  logic                   wdone_push;

  logic                   ar_room;
  logic                   r_data;
  logic                   aw_room;
  logic                   w_room;
  logic                   b_data;

  assign ar_room = rd_count_r != MEM_COUNT_W'(MEM_DEPTH);
  assign r_data  = rd_count_r != '0;
  assign aw_room = wr_count_r != MEM_COUNT_W'(MEM_DEPTH);
  assign w_room  = wdone_count_r != MEM_COUNT_W'(MEM_DEPTH);
  assign b_data  = (wr_count_r != '0) && (wdone_count_r != '0);

  // Latency bound
  logic [LAT_W-1:0] ar_wait_r;
  logic [LAT_W-1:0] r_wait_r;
  logic [LAT_W-1:0] aw_wait_r;
  logic [LAT_W-1:0] w_wait_r;
  logic [LAT_W-1:0] b_wait_r;
  logic             r_hold_r;
  logic             b_hold_r;
  logic             ar_due;
  logic             r_due;
  logic             aw_due;
  logic             w_due;
  logic             b_due;

  assign ar_due = (MEM_LATENCY != 0) && (32'(ar_wait_r) + 1 >= MEM_LATENCY);
  assign r_due  = (MEM_LATENCY != 0) && (32'(r_wait_r) + 1 >= MEM_LATENCY);
  assign aw_due = (MEM_LATENCY != 0) && (32'(aw_wait_r) + 1 >= MEM_LATENCY);
  assign w_due  = (MEM_LATENCY != 0) && (32'(w_wait_r) + 1 >= MEM_LATENCY);
  assign b_due  = (MEM_LATENCY != 0) && (32'(b_wait_r) + 1 >= MEM_LATENCY);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ar_wait_r <= '0;
      r_wait_r  <= '0;
      aw_wait_r <= '0;
      w_wait_r  <= '0;
      b_wait_r  <= '0;
      r_hold_r  <= 1'b0;
      b_hold_r  <= 1'b0;
    end else begin
      ar_wait_r <= (arvalid && ar_room && !arready) ? ar_wait_r + 1'b1 : '0;
      r_wait_r  <= (r_data && !rvalid) ? r_wait_r + 1'b1 : '0;
      aw_wait_r <= (awvalid && aw_room && !awready) ? aw_wait_r + 1'b1 : '0;
      w_wait_r  <= (wvalid && w_room && !wready) ? w_wait_r + 1'b1 : '0;
      b_wait_r  <= (b_data && !bvalid) ? b_wait_r + 1'b1 : '0;
      r_hold_r  <= rvalid && !rready;
      b_hold_r  <= bvalid && !bready;
    end
  end

  // Read channel
  assign arready = (i_arready || ar_due) && ar_room;
  assign rvalid  = (i_rvalid || r_due || r_hold_r) && r_data;
  assign rid     = rd_id_q[rd_head_r];
  assign rlast   = rd_beat_r;
  assign rd_push = arvalid && arready;
  assign rd_pop  = rvalid && rready && rlast;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rd_head_r  <= '0;
      rd_tail_r  <= '0;
      rd_count_r <= '0;
      rd_beat_r  <= 1'b0;
    end else begin
      if (rd_push) rd_tail_r <= rd_tail_r + 1'b1;
      if (rd_pop) rd_head_r <= rd_head_r + 1'b1;
      rd_count_r <= rd_count_r + MEM_COUNT_W'(rd_push) - MEM_COUNT_W'(rd_pop);
      if (rvalid && rready) rd_beat_r <= !rd_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_push) rd_id_q[rd_tail_r] <= arid;
  end

  // Write channels
  assign awready    = (i_awready || aw_due) && aw_room;
  assign wready     = (i_wready || w_due) && w_room;
  assign bvalid     = (i_bvalid || b_due || b_hold_r) && b_data;
  assign bid        = wr_id_q[wr_head_r];
  assign wr_push    = awvalid && awready;
  assign wr_pop     = bvalid && bready;
  assign wdone_push = wvalid && wready && wlast;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wr_head_r     <= '0;
      wr_tail_r     <= '0;
      wr_count_r    <= '0;
      wdone_count_r <= '0;
    end else begin
      if (wr_push) wr_tail_r <= wr_tail_r + 1'b1;
      if (wr_pop) wr_head_r <= wr_head_r + 1'b1;
      wr_count_r    <= wr_count_r + MEM_COUNT_W'(wr_push) - MEM_COUNT_W'(wr_pop);
      wdone_count_r <= wdone_count_r + MEM_COUNT_W'(wdone_push) - MEM_COUNT_W'(wr_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_push) wr_id_q[wr_tail_r] <= awid;
  end

  // ---------------------------------------------------------------------------
  // Store views
  // ---------------------------------------------------------------------------

  localparam int unsigned LOCS       = SKEWS * SETS * WAYS;
  localparam int unsigned PEND_DEPTH = 8;

  tag_t                 tag_at   [SKEWS][SETS][WAYS];
  meta_t                meta_at  [ENTRIES];
  logic [ENTRIES-1:0]   busy;
  logic                 stores_live;

  for (genvar s = 0; s < SKEWS; s++) begin : g_tag_skew
    for (genvar w = 0; w < WAYS; w++) begin : g_tag_way
      for (genvar t = 0; t < SETS; t++) begin : g_tag_set
        assign tag_at[s][t][w] = tag_t'(u_dut.u_tag.u_ram.g_skew[s].g_way[w].u_ram.g_array.mem_r[t]);
      end
    end
  end

  // Four metadata banks of four entries per word
  for (genvar e = 0; e < ENTRIES; e++) begin : g_meta
    assign meta_at[e] = meta_t'(
        u_dut.u_repl.u_meta.g_bank[e%4].u_ram.g_array.mem_r[0][(e/4)*$bits(meta_t)+:$bits(meta_t)]);
  end

  // An entry is busy while the pending list of the tag stage holds it as the
  // evicted or removed entry.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      busy[e] = 1'b0;
      for (int p = 0; p < PEND_DEPTH; p++) begin
        busy[e] |= u_dut.u_tag.pend_valid_r[p] && (u_dut.u_tag.pend_q[p].busy == fptr_t'(e));
      end
    end
  end

  assign stores_live = started_r && u_dut.u_tag.clear_done && u_dut.u_repl.u_meta.clear_done_r;

  // ---------------------------------------------------------------------------
  // Bijection between tags and entries
  // ---------------------------------------------------------------------------

  logic tag_to_meta_ok;
  logic meta_to_tag_ok;

  always_comb begin
    tag_to_meta_ok = 1'b1;
    for (int s = 0; s < SKEWS; s++) begin
      for (int t = 0; t < SETS; t++) begin
        for (int w = 0; w < WAYS; w++) begin
          tag_t  tag;
          meta_t meta;
          tag  = tag_at[s][t][w];
          meta = meta_at[tag.fptr];
          if (tag.valid && !busy[tag.fptr]) begin
            tag_to_meta_ok &= meta.valid && (meta.rptr.skew == 1'(s)) &&
                (meta.rptr.set == set_t'(t)) && (meta.rptr.way == way_t'(w));
          end
        end
      end
    end
  end

  always_comb begin
    meta_to_tag_ok = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      meta_t meta;
      tag_t  tag;
      logic  way_ok;
      meta   = meta_at[e];
      way_ok = 32'(meta.rptr.way) < WAYS;
      tag    = tag_at[meta.rptr.skew][meta.rptr.set][way_ok ? meta.rptr.way : '0];
      if (meta.valid && !busy[e]) begin
        meta_to_tag_ok &= way_ok && tag.valid && (tag.fptr == fptr_t'(e));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One tag per address and domain
  // ---------------------------------------------------------------------------

  logic unique_ok;

  always_comb begin
    tag_t flat [LOCS];
    for (int s = 0; s < SKEWS; s++) begin
      for (int t = 0; t < SETS; t++) begin
        for (int w = 0; w < WAYS; w++) begin
          flat[(s * SETS + t) * WAYS + w] = tag_at[s][t][w];
        end
      end
    end
    unique_ok = 1'b1;
    for (int i = 0; i < LOCS; i++) begin
      for (int j = i + 1; j < LOCS; j++) begin
        if (flat[i].valid && !busy[flat[i].fptr] && flat[j].valid && !busy[flat[j].fptr]) begin
          unique_ok &= (flat[i].addr != flat[j].addr) || (flat[i].dom != flat[j].dom);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hits stay in their domain
  // ---------------------------------------------------------------------------

  logic  hit_fire;
  rptr_t hit_loc;
  fptr_t hit_fptr;
  tag_t  hit_tag;
  meta_t hit_meta;
  logic  hit_ok;

  assign hit_fire = u_dut.u_tag.fire && (u_dut.u_tag.u_dec.sel_hit_read ||
      u_dut.u_tag.u_dec.sel_hit_write || u_dut.u_tag.sel_hit_inv);
  assign hit_loc  = u_dut.u_tag.hit_loc;
  assign hit_fptr = u_dut.u_tag.hit_fptr;
  assign hit_tag  = tag_at[hit_loc.skew][hit_loc.set][(32'(hit_loc.way) < WAYS) ? hit_loc.way : '0];
  assign hit_meta = meta_at[hit_fptr];
  assign hit_ok   = hit_tag.valid && (hit_tag.dom == u_dut.u_tag.d_req_r.dom) &&
      (hit_tag.addr == u_dut.u_tag.d_req_r.addr) && (hit_tag.fptr == hit_fptr) &&
      hit_meta.valid && (hit_meta.rptr == hit_loc);

  // Properties 1 to 3 as they stood in the previous cycle. A first
  // counterexample holds them in every earlier cycle, so a bounded run may
  // assume this without losing one.
  logic store_ok;
  logic store_ok_r;

  assign store_ok = !stores_live ||
      (tag_to_meta_ok && meta_to_tag_ok && unique_ok && (!hit_fire || hit_ok));

  always_ff @(posedge i_clk) begin
    store_ok_r <= store_ok;
  end

  if (PAST_HOLDS) begin : g_past
    always_comb begin
      if (started_r) assume (store_ok_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Response bound
  // ---------------------------------------------------------------------------

  // Only the bound runs carry the watch logic. Its free state alone kept the
  // induction of the partition proof from closing.
  if (MEM_LATENCY != 0) begin : g_bound
    dbl_formal_bound #(
      .ENABLE (MEM_LATENCY != 0),
      .BOUND  (BOUND)
    ) u_bound (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_watch_id   (watch_id_r),
      .i_req_done   (req_done),
      .i_req_id     (req_id_r),
      .i_rsp_done   (rsp_valid && rsp_ready && rsp_last),
      .i_rsp_id     (rsp_id),
      .i_ent_active (u_dut.u_mshr.u_ent.active_r),
      .i_dec_valid  (u_dut.u_tag.u_dec.dec_valid_nxt),
      .i_dec        (u_dut.u_tag.u_dec.dec_nxt),
      .i_give_up    (u_dut.u_tag.fire && u_dut.u_tag.u_dec.give_up),
      .i_give_up_id (u_dut.u_tag.d_req_r.id)
    );
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------

  // Extra assertions for the k-induction run only. They tie the pending list
  // to the commands in flight, the install engine's partial writes to the
  // stores, the decision registers to the tag RAMs, and locks to busy entries.
  localparam int unsigned CMD_SLOTS  = 7;
  localparam int unsigned CMD_QUEUE  = 4;
  localparam int unsigned PEND_PTR_W = $clog2(PEND_DEPTH);

  logic inv_pend_ok;
  logic inv_claim_ok;
  logic inv_exec_ok;
  logic inv_busy_tag_ok;
  logic inv_meta_all_ok;
  logic inv_dirty_ok;
  logic inv_compare_ok;
  logic inv_decision_ok;
  logic inv_lock_ok;
  logic inv_quiet_ok;
  logic inv_engine_ok;
  logic inv_tracker_ok;

  if (INDUCT) begin : g_induct
    tag_t  tag_by_loc [2**RPTR_W];
    rcmd_t queue_cmd  [CMD_QUEUE];
    rcmd_t slot_cmd   [CMD_SLOTS];
    logic  slot_valid [CMD_SLOTS];
    logic  slot_pend  [CMD_SLOTS];
    retire_t retiring;
    logic  [PEND_PTR_W-1:0] head;

    for (genvar l = 0; l < 2**RPTR_W; l++) begin : g_loc
      localparam rptr_t LOC = rptr_t'(l);
      if (32'(LOC.way) < WAYS) begin : g_used
        assign tag_by_loc[l] = tag_at[LOC.skew][LOC.set][LOC.way];
      end else begin : g_spare
        assign tag_by_loc[l] = '0;
      end
    end

    for (genvar i = 0; i < CMD_QUEUE; i++) begin : g_queue
      assign queue_cmd[i] = rcmd_t'(u_dut.u_repl.u_cmd_fifo.mem_r[i]);
    end

    assign retiring = retire_t'(u_dut.u_repl.u_exec.maint_retire_r) + retire_t'(u_dut.u_repl.u_exec.pair_retire_r);
    assign head     = u_dut.u_tag.pend_head_r;

    // Commands in execution order, oldest first
    always_comb begin
      slot_cmd[0]   = u_dut.u_repl.u_exec.exec_cmd_r;
      slot_valid[0] = u_dut.u_repl.u_exec.exec_valid_r;
      slot_cmd[1]   = u_dut.u_repl.read_cmd_r;
      slot_valid[1] = u_dut.u_repl.read_valid_r;
      for (int i = 0; i < CMD_QUEUE; i++) begin
        slot_cmd[2+i]   = queue_cmd[2'(u_dut.u_repl.u_cmd_fifo.rd_ptr_r + 2'(i))];
        slot_valid[2+i] = i < 32'(u_dut.u_repl.u_cmd_fifo.count_r);
      end
      slot_cmd[6]   = u_dut.u_tag.u_dec.rcmd_r;
      slot_valid[6] = u_dut.u_tag.u_dec.rcmd_valid_r;
      for (int k = 0; k < CMD_SLOTS; k++) begin
        slot_pend[k] = slot_valid[k] &&
            ((slot_cmd[k].kind == RC_INSTALL) || (slot_cmd[k].kind == RC_INVALIDATE));
      end
      slot_pend[0] = slot_pend[0] && !u_dut.u_repl.u_exec.exec_retired_r;
    end

    // Marks on their way from the install engine to the trackers
    localparam int unsigned MARK_SLOTS = 11;

    dcmd_t mark_cmd   [MARK_SLOTS];
    logic  mark_valid [MARK_SLOTS];

    always_comb begin
      for (int i = 0; i < 4; i++) begin
        mark_cmd[i]   = dcmd_t'(u_dut.u_repl.u_exec.u_dcmd_fifo.mem_r[i]);
        mark_valid[i] = (2'(i - 32'(u_dut.u_repl.u_exec.u_dcmd_fifo.rd_ptr_r)) <
                         3'(u_dut.u_repl.u_exec.u_dcmd_fifo.count_r)) && (mark_cmd[i].kind == DC_MARK);
        mark_cmd[4+i]   = dcmd_t'(u_dut.u_data.u_cmdq.mem_r[i]);
        mark_valid[4+i] = (2'(i - 32'(u_dut.u_data.u_cmdq.rd_ptr_r)) <
                           3'(u_dut.u_data.u_cmdq.count_r)) && (mark_cmd[4+i].kind == DC_MARK);
      end
      mark_cmd[8]   = u_dut.u_repl.u_exec.out_r;
      mark_valid[8] = u_dut.u_repl.u_exec.out_valid_r && (mark_cmd[8].kind == DC_MARK);
      mark_cmd[9]   = u_dut.u_data.s1_cmd_r;
      mark_valid[9] = u_dut.u_data.s1_valid_r && (mark_cmd[9].kind == DC_MARK);
      mark_cmd[10]      = '0;
      mark_cmd[10].kind = DC_MARK;
      mark_cmd[10].seq  = u_dut.u_data.mark_seq_r;
      mark_valid[10]    = u_dut.u_data.mark_valid_r;
    end

    // Pending list against the commands
    always_comb begin
      int unsigned count;
      maint_op_t   last;
      logic        group_retire;
      meta_t       meta_new;
      inv_pend_ok = 1'b1;
      count       = 32'(retiring);

      // A paired cycle retires the command of maint_r, then the one of pair_r
      for (int g = 0; g < MAINT_OPS / 2; g++) begin
        logic [PEND_PTR_W-1:0] p;
        p            = head + PEND_PTR_W'(g);
        group_retire = (g == 0) ? u_dut.u_repl.u_exec.maint_retire_r : u_dut.u_repl.u_exec.pair_retire_r;
        last         = u_dut.maint[2*g+1].valid ? u_dut.maint[2*g+1] : u_dut.maint[2*g];
        // The paired command writes its metadata at the edge of its tag writes
        if (g == 0) begin
          meta_new = meta_at[u_dut.u_tag.pend_q[p].busy];
        end else begin
          meta_new = u_dut.u_repl.u_exec.meta_write_data;
          meta_new.valid &= u_dut.u_repl.meta_write &&
              (u_dut.u_repl.meta_write_fptr == u_dut.u_tag.pend_q[p].busy);
        end
        if (group_retire) begin
          inv_pend_ok &= u_dut.u_tag.pend_valid_r[p] && last.valid && last.write &&
              (last.loc == u_dut.u_tag.pend_q[p].loc) &&
              (u_dut.u_tag.pend_q[p].claim ?
                  (last.wdata.valid && (last.wdata.fptr == u_dut.u_tag.pend_q[p].busy) &&
                   meta_new.valid && (meta_new.rptr == last.loc)) :
                  (!last.wdata.valid && !meta_new.valid));
        end
      end
      inv_pend_ok &= !u_dut.u_repl.u_exec.pair_retire_r || u_dut.u_repl.u_exec.maint_retire_r;

      for (int k = 0; k < CMD_SLOTS; k++) begin
        if (slot_pend[k]) begin
          logic [PEND_PTR_W-1:0] p;
          p = head + PEND_PTR_W'(count);
          inv_pend_ok &= (count < PEND_DEPTH) && u_dut.u_tag.pend_valid_r[p] &&
              (u_dut.u_tag.pend_q[p].busy == slot_cmd[k].fptr) &&
              (u_dut.u_tag.pend_q[p].claim == (slot_cmd[k].kind == RC_INSTALL)) &&
              (u_dut.u_tag.pend_q[p].loc == slot_cmd[k].rptr);
          count++;
        end
      end
      for (int i = 0; i < PEND_DEPTH; i++) begin
        inv_pend_ok &= u_dut.u_tag.pend_valid_r[head + PEND_PTR_W'(i)] == (i < count);
      end
      inv_pend_ok &= u_dut.u_tag.pend_tail_r == head + PEND_PTR_W'(count);

      // Pending commands carry consecutive seqs up to the last one issued
      begin
        logic seen;
        seq_t last;
        seen = 1'b0;
        last = '0;
        for (int k = 0; k < CMD_SLOTS; k++) begin
          if (slot_pend[k]) begin
            if (seen) inv_pend_ok &= slot_cmd[k].seq == last + 1'b1;
            seen = 1'b1;
            last = slot_cmd[k].seq;
          end
        end
        inv_pend_ok &= !seen || (last == u_dut.u_tag.u_dec.seq_r);
      end

      // Decision commands are never releases, and the queue pointers agree
      for (int k = 2; k < CMD_SLOTS; k++) begin
        inv_pend_ok &= !slot_valid[k] || (slot_cmd[k].kind != RC_RELEASE);
      end
      inv_pend_ok &= (32'(u_dut.u_repl.u_cmd_fifo.count_r) <= CMD_QUEUE) &&
          (u_dut.u_repl.u_cmd_fifo.wr_ptr_r ==
           2'(u_dut.u_repl.u_cmd_fifo.rd_ptr_r + 2'(u_dut.u_repl.u_cmd_fifo.count_r)));
    end

    // Claimed locations are empty and distinct, busy entries distinct
    always_comb begin
      inv_claim_ok = 1'b1;
      for (int p = 0; p < PEND_DEPTH; p++) begin
        if (u_dut.u_tag.pend_valid_r[p] && u_dut.u_tag.pend_q[p].claim) begin
          inv_claim_ok &= (32'(u_dut.u_tag.pend_q[p].loc.way) < WAYS) &&
              !tag_by_loc[u_dut.u_tag.pend_q[p].loc].valid;
        end
        for (int q = p + 1; q < PEND_DEPTH; q++) begin
          if (u_dut.u_tag.pend_valid_r[p] && u_dut.u_tag.pend_valid_r[q]) begin
            inv_claim_ok &= u_dut.u_tag.pend_q[p].busy != u_dut.u_tag.pend_q[q].busy;
            if (u_dut.u_tag.pend_q[p].claim && u_dut.u_tag.pend_q[q].claim) begin
              inv_claim_ok &= u_dut.u_tag.pend_q[p].loc != u_dut.u_tag.pend_q[q].loc;
            end
          end
        end
      end
    end

    // Partial writes of the command in the execute stage
    always_comb begin
      rcmd_t exec_cmd;
      meta_t exec_meta;
      meta_t now;
      exec_cmd  = u_dut.u_repl.u_exec.exec_cmd_r;
      exec_meta = u_dut.u_repl.u_exec.exec_meta_r;
      now       = meta_at[exec_cmd.fptr];
      inv_exec_ok = 1'b1;
      if (u_dut.u_repl.u_exec.exec_valid_r) begin
        if (u_dut.u_repl.u_exec.exec_first_r) begin
          inv_exec_ok &= now == exec_meta;
        end else if (!u_dut.u_repl.u_exec.exec_retired_r && (exec_cmd.kind == RC_INSTALL)) begin
          inv_exec_ok &= now.valid && (now.rptr == exec_cmd.rptr);
        end else if (!u_dut.u_repl.u_exec.exec_retired_r && (exec_cmd.kind == RC_INVALIDATE)) begin
          inv_exec_ok &= !now.valid;
        end else if ((exec_cmd.kind == RC_RELEASE) && u_dut.u_repl.u_exec.exec_jobs_r.meta_clear) begin
          inv_exec_ok &= now == exec_meta;
        end
        if ((exec_cmd.kind == RC_INVALIDATE) && !u_dut.u_repl.u_exec.exec_retired_r) begin
          inv_exec_ok &= tag_by_loc[exec_cmd.rptr].valid &&
              (tag_by_loc[exec_cmd.rptr].fptr == exec_cmd.fptr);
        end
        if (((exec_cmd.kind == RC_INSTALL) || (exec_cmd.kind == RC_RELEASE)) &&
            exec_meta.valid && u_dut.u_repl.u_exec.exec_jobs_r.tag_victim) begin
          inv_exec_ok &= (32'(exec_meta.rptr.way) < WAYS) && tag_by_loc[exec_meta.rptr].valid &&
              (tag_by_loc[exec_meta.rptr].fptr == exec_cmd.fptr);
        end
      end
      for (int m = 0; m < MAINT_OPS; m++) begin
        if (u_dut.maint[m].valid) begin
          inv_exec_ok &= 32'(u_dut.maint[m].loc.way) < WAYS;
        end
        if (u_dut.maint[m].valid && u_dut.maint[m].write && !u_dut.maint[m].wdata.valid) begin
          inv_exec_ok &= tag_by_loc[u_dut.maint[m].loc].valid;
        end
      end
    end

    // A valid tag of a busy entry is the one its metadata still names, the
    // victim of the command in the execute stage, or written in this cycle
    always_comb begin
      inv_busy_tag_ok = 1'b1;
      for (int l = 0; l < 2**RPTR_W; l++) begin
        tag_t  tag;
        meta_t meta;
        logic  written;
        tag  = tag_by_loc[l];
        meta = meta_at[tag.fptr];
        written = 1'b0;
        for (int m = 0; m < MAINT_OPS; m++) begin
          written |= u_dut.maint[m].valid && u_dut.maint[m].write && (u_dut.maint[m].loc == rptr_t'(l));
        end
        if (tag.valid && busy[tag.fptr]) begin
          inv_busy_tag_ok &= (meta.valid && (meta.rptr == rptr_t'(l))) || written ||
              (u_dut.u_repl.u_exec.exec_valid_r && (u_dut.u_repl.u_exec.exec_cmd_r.fptr == tag.fptr) &&
               (((u_dut.u_repl.u_exec.exec_cmd_r.kind == RC_INSTALL) && u_dut.u_repl.u_exec.exec_meta_r.valid &&
                 (u_dut.u_repl.u_exec.exec_meta_r.rptr == rptr_t'(l))) ||
                ((u_dut.u_repl.u_exec.exec_cmd_r.kind == RC_INVALIDATE) &&
                 (u_dut.u_repl.u_exec.exec_cmd_r.rptr == rptr_t'(l)))));
        end
      end
    end

    // Every valid entry names its tag, except an install between its
    // metadata write and its tag write
    always_comb begin
      inv_meta_all_ok = 1'b1;
      for (int e = 0; e < ENTRIES; e++) begin
        meta_t meta;
        tag_t  tag;
        logic  pending;
        meta    = meta_at[e];
        tag     = tag_by_loc[meta.rptr];
        pending = u_dut.u_repl.u_exec.exec_valid_r && !u_dut.u_repl.u_exec.exec_first_r &&
            !u_dut.u_repl.u_exec.exec_retired_r && (u_dut.u_repl.u_exec.exec_cmd_r.kind == RC_INSTALL) &&
            (u_dut.u_repl.u_exec.exec_cmd_r.fptr == fptr_t'(e));
        for (int m = 0; m < MAINT_OPS; m++) begin
          pending |= u_dut.maint[m].valid && u_dut.maint[m].write && (u_dut.maint[m].loc == meta.rptr) &&
              u_dut.maint[m].wdata.valid && (u_dut.maint[m].wdata.fptr == fptr_t'(e));
        end
        if (meta.valid) begin
          inv_meta_all_ok &= (32'(meta.rptr.way) < WAYS) &&
              ((tag.valid && (tag.fptr == fptr_t'(e))) || pending);
        end
      end
    end

    // A dirty mark in flight names an entry that still points at its tag
    always_comb begin
      inv_dirty_ok = 1'b1;
      for (int k = 0; k < CMD_SLOTS; k++) begin
        if (slot_valid[k] && (slot_cmd[k].kind == RC_SET_DIRTY) &&
            ((k != 0) || u_dut.u_repl.u_exec.exec_first_r)) begin
          inv_dirty_ok &= meta_at[slot_cmd[k].fptr].valid &&
              (meta_at[slot_cmd[k].fptr].rptr == slot_cmd[k].rptr);
          // No older install or invalidation changes the entry under it
          for (int j = 0; j < k; j++) begin
            inv_dirty_ok &= !slot_pend[j] || (slot_cmd[j].fptr != slot_cmd[k].fptr);
          end
          for (int r = 0; r < MAINT_INSTALLS; r++) begin
            inv_dirty_ok &= !((32'(retiring) > r) &&
                (u_dut.u_tag.pend_q[head + PEND_PTR_W'(r)].busy == slot_cmd[k].fptr));
          end
        end
      end
    end

    // RAM outputs under compare hold the stored words, and the compare
    // operand belongs to the operation it serves
    always_comb begin
      inv_compare_ok = 1'b1;
      if (u_dut.u_tag.rd_c_r || u_dut.u_tag.rd_d_r) begin
        for (int s = 0; s < SKEWS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            inv_compare_ok &= u_dut.u_tag.rd_tag[s][w] == tag_at[s][u_dut.u_tag.cmp_set_r[s]][w];
          end
        end
      end
      if (u_dut.u_tag.rd_c_r) begin
        inv_compare_ok &= u_dut.u_tag.c_valid_r && (u_dut.u_tag.cmp_set_r == u_dut.u_tag.c_set_r) &&
            (u_dut.u_tag.cmp_addr_r == u_dut.u_tag.c_req_r.addr) &&
            (u_dut.u_tag.cmp_dom_r == u_dut.u_tag.c_req_r.dom);
      end
      // A stale decision that fires early leaves its re-read unused
      inv_compare_ok &= !(u_dut.u_tag.rd_c_r && u_dut.u_tag.rd_d_r);
      inv_compare_ok &= !u_dut.u_tag.rd_c_r || !(u_dut.u_tag.d_valid_r && u_dut.u_tag.d_stale_r);
      if (u_dut.u_tag.rd_d_r && u_dut.u_tag.d_valid_r) begin
        inv_compare_ok &= (u_dut.u_tag.cmp_set_r == u_dut.u_tag.d_set_r) &&
            (u_dut.u_tag.cmp_addr_r == u_dut.u_tag.d_req_r.addr) &&
            (u_dut.u_tag.cmp_dom_r == u_dut.u_tag.d_req_r.dom);
      end
    end

    // A fresh decision holds a hit that is still valid and free ways that
    // are still free
    always_comb begin
      logic fresh;
      rptr_t loc0;
      rptr_t loc1;
      logic free0;
      logic free1;
      fresh = u_dut.u_tag.d_valid_r && !u_dut.u_tag.d_stale_r;
      loc0  = u_dut.u_tag.d_first_loc_r[0];
      loc1  = u_dut.u_tag.d_first_loc_r[1];
      free0 = (32'(loc0.way) < WAYS) && !tag_by_loc[loc0].valid && (loc0.skew == 1'b0) &&
          (loc0.set == u_dut.u_tag.d_set_r[0]);
      free1 = (32'(loc1.way) < WAYS) && !tag_by_loc[loc1].valid && (loc1.skew == 1'b1) &&
          (loc1.set == u_dut.u_tag.d_set_r[1]);
      for (int p = 0; p < PEND_DEPTH; p++) begin
        if (u_dut.u_tag.pend_valid_r[p] && u_dut.u_tag.pend_q[p].claim) begin
          free0 &= u_dut.u_tag.pend_q[p].loc != loc0;
          free1 &= u_dut.u_tag.pend_q[p].loc != loc1;
        end
      end
      inv_decision_ok = 1'b1;
      if (fresh && u_dut.u_tag.d_hit_r) begin
        inv_decision_ok &= (32'(u_dut.u_tag.d_hit_loc_r.way) < WAYS) &&
            tag_by_loc[u_dut.u_tag.d_hit_loc_r].valid &&
            (tag_by_loc[u_dut.u_tag.d_hit_loc_r].fptr == u_dut.u_tag.d_hit_fptr_r) &&
            (tag_by_loc[u_dut.u_tag.d_hit_loc_r].addr == u_dut.u_tag.d_req_r.addr) &&
            (tag_by_loc[u_dut.u_tag.d_hit_loc_r].dom == u_dut.u_tag.d_req_r.dom) &&
            !busy[u_dut.u_tag.d_hit_fptr_r];
      end
      if (fresh && !u_dut.u_tag.d_conflict_r) begin
        if (u_dut.u_tag.d_skew1_more_r || u_dut.u_tag.d_count_tie_r) inv_decision_ok &= free1;
        if (!u_dut.u_tag.d_skew1_more_r) inv_decision_ok &= free0;
      end
    end

    // Busy entries are locked, and an unlocked candidate is not busy
    always_comb begin
      inv_lock_ok = 1'b1;
      for (int p = 0; p < PEND_DEPTH; p++) begin
        if (u_dut.u_tag.pend_valid_r[p]) begin
          logic held;
          held = 1'b0;
          for (int t = 0; t < MISS_ENTRIES; t++) begin
            held |= u_dut.u_mshr.u_ent.active_r[t] && u_dut.u_mshr.u_ent.hold_r[t] &&
                (u_dut.u_mshr.u_ent.fptr_r[t] == u_dut.u_tag.pend_q[p].busy);
          end
          held |= u_dut.u_tag.u_dec.dec_valid_r &&
              ((u_dut.u_tag.u_dec.dec_r.kind == DEC_ALLOC) || (u_dut.u_tag.u_dec.dec_r.kind == DEC_REPLAY_PRIMARY)) &&
              (u_dut.u_tag.u_dec.dec_r.install || ((u_dut.u_tag.u_dec.dec_r.op == OP_CLEAN_INV) && u_dut.u_tag.u_dec.dec_r.hit)) &&
              (u_dut.u_tag.u_dec.dec_r.fptr == u_dut.u_tag.pend_q[p].busy);
          inv_lock_ok &= held;
        end
      end
      if (u_dut.u_tag.d_valid_r && u_dut.u_tag.d_cand_valid_r && !u_dut.u_tag.d_cand_locked_r &&
          !u_dut.u_tag.d_first_r) begin
        inv_lock_ok &= !busy[u_dut.u_tag.d_cand_fptr_r];
      end
    end

    // Nothing is in flight before both clears are done, and the clears run
    // in their order after reset
    always_comb begin
      inv_quiet_ok = 1'b1;

      // Each clear runs once
      inv_quiet_ok &= !(u_dut.u_repl.u_meta.clear_done_r && u_dut.u_repl.u_meta.clear_active_r);

      // Queue pointers agree with their counts
      inv_quiet_ok &= (32'(u_dut.u_repl.u_cmd_fifo.count_r) <= 4) &&
          (u_dut.u_repl.u_cmd_fifo.wr_ptr_r ==
           2'(u_dut.u_repl.u_cmd_fifo.rd_ptr_r + 2'(u_dut.u_repl.u_cmd_fifo.count_r)));
      inv_quiet_ok &= (32'(u_dut.u_repl.u_exec.u_dcmd_fifo.count_r) <= 4) &&
          (u_dut.u_repl.u_exec.u_dcmd_fifo.wr_ptr_r ==
           2'(u_dut.u_repl.u_exec.u_dcmd_fifo.rd_ptr_r + 2'(u_dut.u_repl.u_exec.u_dcmd_fifo.count_r)));
      inv_quiet_ok &= (32'(u_dut.u_data.u_cmdq.count_r) <= 4) &&
          (u_dut.u_data.u_cmdq.wr_ptr_r ==
           2'(u_dut.u_data.u_cmdq.rd_ptr_r + 2'(u_dut.u_data.u_cmdq.count_r)));
      if (!u_dut.u_repl.u_meta.clear_done_r) begin
        inv_quiet_ok &= u_dut.u_repl.u_meta.clear_active_r && (u_dut.u_tag.u_ram.clear_set_r == '0) &&
            !u_dut.u_tag.clear_done;
      end
      if (!u_dut.u_tag.clear_done) begin
        inv_quiet_ok &= (u_dut.u_tag.pend_valid_r == '0) &&
            (u_dut.u_tag.pend_head_r == u_dut.u_tag.pend_tail_r) && !u_dut.u_tag.u_dec.rcmd_valid_r &&
            !u_dut.u_tag.u_dec.dec_valid_r && !u_dut.u_tag.c_valid_r && !u_dut.u_tag.d_valid_r &&
            !u_dut.u_tag.rd_c_r && !u_dut.u_tag.rd_d_r &&
            (u_dut.u_repl.u_cmd_fifo.count_r == '0) && !u_dut.u_repl.read_valid_r &&
            !u_dut.u_repl.u_exec.exec_valid_r && !u_dut.u_repl.u_exec.maint_r[0].valid &&
            !u_dut.u_repl.u_exec.maint_r[1].valid && !u_dut.u_repl.u_exec.maint_retire_r &&
            !u_dut.u_repl.u_exec.pair_r[0].valid && !u_dut.u_repl.u_exec.pair_r[1].valid &&
            !u_dut.u_repl.u_exec.pair_retire_r &&
            (u_dut.u_mshr.u_ent.active_r == '0) && !u_dut.rel_valid &&
            !u_dut.u_mshr.u_ent.u_cmd.rel_busy_r && (rd_count_r == '0) && !rd_beat_r &&
            !u_dut.u_mshr.r_valid_r && !u_dut.u_mshr.u_ent.u_read.ar_valid_r &&
            !u_dut.u_repl.read_fwd_r && (u_dut.u_repl.u_exec.u_dcmd_fifo.count_r == '0) &&
            !u_dut.u_repl.u_exec.out_valid_r && (u_dut.u_data.u_cmdq.count_r == '0) &&
            !u_dut.u_data.s1_valid_r && !u_dut.u_data.mark_valid_r &&
            (u_dut.u_tag.u_dec.seq_r == '0) && (u_dut.u_mshr.u_ent.u_wait.mark_r == '0) &&
            (u_dut.u_csr.u_walk.state_r == '0) && (u_dut.u_tag.u_conf.state_r == '0) &&
            !u_dut.u_tag.u_conf.done_r;
        for (int t = 0; t < SETS; t++) begin
          for (int s = 0; s < SKEWS; s++) begin
            for (int w = 0; w < WAYS; w++) begin
              if (set_t'(t) < u_dut.u_tag.u_ram.clear_set_r) inv_quiet_ok &= !tag_at[s][t][w].valid;
            end
          end
        end
        if (u_dut.u_repl.u_meta.clear_done_r) begin
          for (int e = 0; e < ENTRIES; e++) inv_quiet_ok &= meta_at[e] == '0;
        end
      end
    end

    // Install engine state agrees with the command it holds
    always_comb begin
      rcmd_t exec_cmd;
      meta_t exec_meta;
      logic  [3:0] jobs;
      logic  word_ok;
      logic  read_ok;
      exec_cmd  = u_dut.u_repl.u_exec.exec_cmd_r;
      exec_meta = u_dut.u_repl.u_exec.exec_meta_r;
      inv_engine_ok = 1'b1;

      // Maintenance register
      inv_engine_ok &= !u_dut.u_repl.u_exec.maint_r[1].valid || u_dut.u_repl.u_exec.maint_r[0].valid;
      inv_engine_ok &= !u_dut.u_repl.u_exec.maint_retire_r ||
          (u_dut.u_repl.u_exec.maint_r[0].valid && u_dut.u_repl.u_exec.maint_r[0].write);
      inv_engine_ok &= !(u_dut.u_repl.u_exec.maint_r[0].valid && u_dut.u_repl.u_exec.maint_r[1].valid) ||
          ({u_dut.u_repl.u_exec.maint_r[0].loc.skew, u_dut.u_repl.u_exec.maint_r[0].loc.way} !=
           {u_dut.u_repl.u_exec.maint_r[1].loc.skew, u_dut.u_repl.u_exec.maint_r[1].loc.way});
      inv_engine_ok &= !u_dut.u_repl.u_exec.pair_r[1].valid || u_dut.u_repl.u_exec.pair_r[0].valid;
      inv_engine_ok &= !u_dut.u_repl.u_exec.pair_retire_r ||
          (u_dut.u_repl.u_exec.pair_r[0].valid && u_dut.u_repl.u_exec.pair_r[0].write &&
           u_dut.u_repl.u_exec.maint_retire_r);
      inv_engine_ok &= !(u_dut.u_repl.u_exec.pair_r[0].valid && u_dut.u_repl.u_exec.pair_r[1].valid) ||
          ({u_dut.u_repl.u_exec.pair_r[0].loc.skew, u_dut.u_repl.u_exec.pair_r[0].loc.way} !=
           {u_dut.u_repl.u_exec.pair_r[1].loc.skew, u_dut.u_repl.u_exec.pair_r[1].loc.way});
      inv_engine_ok &= !u_dut.u_repl.u_exec.exec_first_r || u_dut.u_repl.u_exec.exec_valid_r;

      // Jobs by command kind
      if (u_dut.u_repl.u_exec.exec_valid_r) begin
        inv_engine_ok &= !u_dut.u_repl.u_exec.exec_first_r || !u_dut.u_repl.u_exec.exec_retired_r ||
            u_dut.u_repl.u_exec.pair_retire_r;
        inv_engine_ok &= !u_dut.u_repl.u_exec.exec_jobs_r.tag_read || u_dut.u_repl.u_exec.exec_jobs_r.alloc;
        inv_engine_ok &= !u_dut.u_repl.u_exec.exec_jobs_r.alloc || (exec_meta.valid && exec_meta.dirty);
        inv_engine_ok &= !u_dut.u_repl.u_exec.exec_jobs_r.tag_victim || exec_meta.valid;
        case (exec_cmd.kind)
          RC_INSTALL: begin
            inv_engine_ok &= !u_dut.u_repl.u_exec.exec_jobs_r.meta_clear &&
                !u_dut.u_repl.u_exec.exec_jobs_r.release_done &&
                (u_dut.u_repl.u_exec.exec_retired_r == !u_dut.u_repl.u_exec.exec_jobs_r.tag_new) &&
                (!u_dut.u_repl.u_exec.exec_jobs_r.tag_victim || u_dut.u_repl.u_exec.exec_jobs_r.tag_new) &&
                (!u_dut.u_repl.u_exec.exec_jobs_r.data_write || exec_cmd.write) &&
                (!u_dut.u_repl.u_exec.exec_jobs_r.tag_new || u_dut.u_repl.u_exec.exec_jobs_r.mark);
            if (u_dut.u_repl.u_exec.exec_first_r && !u_dut.u_repl.u_exec.exec_retired_r) begin
              inv_engine_ok &= (u_dut.u_repl.u_exec.exec_jobs_r.tag_victim == exec_meta.valid) &&
                  (u_dut.u_repl.u_exec.exec_jobs_r.alloc == (exec_meta.valid && exec_meta.dirty)) &&
                  (u_dut.u_repl.u_exec.exec_jobs_r.tag_read == (exec_meta.valid && exec_meta.dirty)) &&
                  u_dut.u_repl.u_exec.exec_jobs_r.tag_new && u_dut.u_repl.u_exec.exec_jobs_r.mark &&
                  (u_dut.u_repl.u_exec.exec_jobs_r.data_write == exec_cmd.write);
            end
          end
          RC_INVALIDATE: begin
            inv_engine_ok &= !u_dut.u_repl.u_exec.exec_jobs_r.tag_read &&
                !u_dut.u_repl.u_exec.exec_jobs_r.tag_victim && !u_dut.u_repl.u_exec.exec_jobs_r.data_write &&
                !u_dut.u_repl.u_exec.exec_jobs_r.meta_clear && !u_dut.u_repl.u_exec.exec_jobs_r.release_done &&
                (u_dut.u_repl.u_exec.exec_retired_r == !u_dut.u_repl.u_exec.exec_jobs_r.tag_new) &&
                (!u_dut.u_repl.u_exec.exec_jobs_r.tag_new || u_dut.u_repl.u_exec.exec_jobs_r.mark);
            if (u_dut.u_repl.u_exec.exec_first_r && !u_dut.u_repl.u_exec.exec_retired_r) begin
              inv_engine_ok &= exec_meta.valid && (exec_meta.rptr == exec_cmd.rptr) &&
                  (u_dut.u_repl.u_exec.exec_jobs_r.alloc == exec_meta.dirty) &&
                  u_dut.u_repl.u_exec.exec_jobs_r.tag_new && u_dut.u_repl.u_exec.exec_jobs_r.mark;
            end
          end
          RC_SET_DIRTY: begin
            inv_engine_ok &= u_dut.u_repl.u_exec.exec_first_r && (u_dut.u_repl.u_exec.exec_jobs_r == '0);
          end
          default: begin
            inv_engine_ok &= !u_dut.u_repl.u_exec.exec_retired_r && !u_dut.u_repl.u_exec.exec_jobs_r.tag_read &&
                !u_dut.u_repl.u_exec.exec_jobs_r.alloc && !u_dut.u_repl.u_exec.exec_jobs_r.tag_new &&
                !u_dut.u_repl.u_exec.exec_jobs_r.data_write && !u_dut.u_repl.u_exec.exec_jobs_r.mark &&
                u_dut.u_repl.u_exec.exec_jobs_r.release_done &&
                (u_dut.u_repl.u_exec.exec_jobs_r.meta_clear == (exec_meta.valid &&
                 (u_dut.u_repl.u_exec.exec_jobs_r.tag_victim || u_dut.u_repl.u_exec.exec_first_r ||
                  (u_dut.u_repl.u_exec.maint_r[0].valid && u_dut.u_repl.u_exec.maint_r[0].write &&
                   !u_dut.u_repl.u_exec.maint_r[0].wdata.valid &&
                   (u_dut.u_repl.u_exec.maint_r[0].loc == exec_meta.rptr))))) &&
                (!u_dut.u_repl.u_exec.exec_first_r ||
                 (u_dut.u_repl.u_exec.exec_jobs_r.tag_victim == exec_meta.valid));
          end
        endcase
      end

      // Metadata words held by the read and execute stages
      word_ok = 1'b1;
      read_ok = 1'b1;
      for (int i = 0; i < 4; i++) begin
        fptr_t lane_entry;
        lane_entry = fptr_t'({2'(i), exec_cmd.fptr[1:0]});
        if (u_dut.u_repl.u_exec.exec_first_r ||
            ((exec_cmd.kind == RC_RELEASE) && u_dut.u_repl.u_exec.exec_jobs_r.meta_clear)) begin
          word_ok &= u_dut.u_repl.u_exec.exec_word_r[i] == meta_at[lane_entry];
        end else begin
          word_ok &= u_dut.u_repl.meta_write_word[i] == meta_at[lane_entry];
        end
        lane_entry = fptr_t'({2'(i), u_dut.u_repl.read_cmd_r.fptr[1:0]});
        read_ok &= u_dut.u_repl.read_word_fwd[i] == meta_at[lane_entry];
      end
      inv_engine_ok &= !u_dut.u_repl.u_exec.exec_valid_r || word_ok;
      inv_engine_ok &= !u_dut.u_repl.read_valid_r || u_dut.u_repl.read_hit_write || read_ok;
      inv_engine_ok &= !u_dut.u_repl.read_fwd_r ||
          (u_dut.u_repl.u_exec.exec_valid_r && u_dut.u_repl.read_valid_r &&
           (u_dut.u_repl.u_exec.exec_cmd_r.fptr[1:0] == u_dut.u_repl.read_cmd_r.fptr[1:0]));

      // Invalid metadata is all zero
      for (int e = 0; e < ENTRIES; e++) begin
        inv_engine_ok &= meta_at[e].valid || (meta_at[e] == '0);
      end
    end

    a_inv_engine :
    assert property (@(posedge i_clk) !stores_live || inv_engine_ok);

    // Every command on the pending list belongs to a tracker that holds its
    // entry and waits for its mark, and the mark has not passed its seq
    always_comb begin
      inv_tracker_ok = 1'b1;
      for (int k = 0; k < CMD_SLOTS; k++) begin
        if (slot_pend[k]) begin
          ent_t owner;
          logic fresh;
          logic waiting;
          seq_t gap;
          owner   = slot_cmd[k].ent;
          fresh   = u_dut.u_tag.u_dec.dec_valid_r && (u_dut.u_tag.u_dec.dec_r.ent == owner) &&
              ((u_dut.u_tag.u_dec.dec_r.kind == DEC_ALLOC) ||
               (u_dut.u_tag.u_dec.dec_r.kind == DEC_REPLAY_PRIMARY)) &&
              (u_dut.u_tag.u_dec.dec_r.fptr == slot_cmd[k].fptr) &&
              (u_dut.u_tag.u_dec.dec_r.seq == slot_cmd[k].seq);
          // The tracker may leave its wait once its victim is resolved,
          // before the install retires and its mark arrives.
          waiting = u_dut.u_mshr.u_ent.active_r[owner] && u_dut.u_mshr.u_ent.hold_r[owner] &&
              !u_dut.u_mshr.u_ent.marked[owner] &&
              (u_dut.u_mshr.u_ent.fptr_r[owner] == slot_cmd[k].fptr) &&
              (u_dut.u_mshr.u_ent.seq_r[owner] == slot_cmd[k].seq);
          gap = u_dut.u_mshr.u_ent.u_wait.mark_r - slot_cmd[k].seq;
          inv_tracker_ok &= (fresh || waiting) && gap[SEQ_W-1];
          gap = u_dut.u_tag.u_dec.seq_r - slot_cmd[k].seq;
          inv_tracker_ok &= !gap[SEQ_W-1];
          for (int m = 0; m < MARK_SLOTS; m++) begin
            gap = mark_cmd[m].seq - slot_cmd[k].seq;
            inv_tracker_ok &= !mark_valid[m] || gap[SEQ_W-1];
          end
        end
      end
      // The mark never passes the last issued seq
      begin
        seq_t lag;
        lag = u_dut.u_tag.u_dec.seq_r - u_dut.u_mshr.u_ent.u_wait.mark_r;
        inv_tracker_ok &= !lag[SEQ_W-1];
        for (int m = 0; m < MARK_SLOTS; m++) begin
          lag = u_dut.u_tag.u_dec.seq_r - mark_cmd[m].seq;
          inv_tracker_ok &= !mark_valid[m] || !lag[SEQ_W-1];
        end
      end

      for (int t = 0; t < MISS_ENTRIES; t++) begin
        if (u_dut.u_mshr.u_ent.active_r[t] && u_dut.u_mshr.u_ent.hold_r[t]) begin
          if (u_dut.u_mshr.u_ent.marked[t]) begin
            inv_tracker_ok &= !busy[u_dut.u_mshr.u_ent.fptr_r[t]];
          end
          for (int q = t + 1; q < MISS_ENTRIES; q++) begin
            if (u_dut.u_mshr.u_ent.active_r[q] && u_dut.u_mshr.u_ent.hold_r[q]) begin
              inv_tracker_ok &= u_dut.u_mshr.u_ent.fptr_r[t] != u_dut.u_mshr.u_ent.fptr_r[q];
            end
          end
        end
      end
      // A decision in flight allocates a free tracker or names an active one
      if (u_dut.u_tag.u_dec.dec_valid_r && (u_dut.u_tag.u_dec.dec_r.kind == DEC_ALLOC)) begin
        inv_tracker_ok &= !u_dut.u_mshr.u_ent.active_r[u_dut.u_tag.u_dec.dec_r.ent];
      end
      if (u_dut.u_tag.u_dec.dec_valid_r && (u_dut.u_tag.u_dec.dec_r.kind != DEC_ALLOC)) begin
        inv_tracker_ok &= u_dut.u_mshr.u_ent.active_r[u_dut.u_tag.u_dec.dec_r.ent];
      end
      if (u_dut.u_tag.u_dec.dec_valid_r && ((u_dut.u_tag.u_dec.dec_r.kind == DEC_REPLAY_PRIMARY) ||
                                       (u_dut.u_tag.u_dec.dec_r.kind == DEC_REPLAY_DONE))) begin
        inv_tracker_ok &= u_dut.u_mshr.u_ent.phase_r[u_dut.u_tag.u_dec.dec_r.ent] == P_REPLAY;
      end

      // Read bursts in the memory model and the beat register belong to
      // trackers that wait for read data
      for (int i = 0; i < MEM_DEPTH; i++) begin
        if (i < 32'(rd_count_r)) begin
          ent_t reader;
          reader = u_dut.u_mshr.u_ent.u_read.bound_ent_r[trk_t'(rd_id_q[MEM_PTR_W'(rd_head_r + MEM_PTR_W'(i))])];
          inv_tracker_ok &= u_dut.u_mshr.u_ent.active_r[reader] &&
              (u_dut.u_mshr.u_ent.phase_r[reader] == P_RDATA);
        end
      end
      if (u_dut.u_mshr.u_ent.u_read.ar_valid_r) begin
        ent_t reader;
        reader = u_dut.u_mshr.u_ent.u_read.bound_ent_r[u_dut.u_mshr.u_ent.u_read.ar_trk_r];
        inv_tracker_ok &= u_dut.u_mshr.u_ent.u_read.busy_r[u_dut.u_mshr.u_ent.u_read.ar_trk_r] &&
            u_dut.u_mshr.u_ent.active_r[reader] && (u_dut.u_mshr.u_ent.phase_r[reader] == P_RDATA);
      end
      if (u_dut.u_mshr.u_ent.u_cmd.rel_busy_r) begin
        inv_tracker_ok &= u_dut.u_mshr.u_ent.active_r[u_dut.u_mshr.u_ent.u_cmd.rel_ent_r] &&
            u_dut.u_mshr.u_ent.hold_r[u_dut.u_mshr.u_ent.u_cmd.rel_ent_r] &&
            (u_dut.u_mshr.u_ent.phase_r[u_dut.u_mshr.u_ent.u_cmd.rel_ent_r] == P_RELWAIT) &&
            (u_dut.u_mshr.u_ent.fptr_r[u_dut.u_mshr.u_ent.u_cmd.rel_ent_r] ==
             u_dut.u_mshr.u_ent.u_cmd.rel_fptr_r);
      end
      inv_tracker_ok &= !u_dut.u_mshr.u_ent.u_cmd.rel_valid_r || u_dut.u_mshr.u_ent.u_cmd.rel_busy_r;
      // One burst at a time per tracker, and none behind its last beat
      for (int t = 0; t < TRACKERS; t++) begin
        int unsigned bursts;
        bursts = 32'(u_dut.u_mshr.u_ent.u_read.ar_valid_r &&
                     (u_dut.u_mshr.u_ent.u_read.ar_trk_r == trk_t'(t)));
        for (int i = 0; i < MEM_DEPTH; i++) begin
          if ((i < 32'(rd_count_r)) &&
              (trk_t'(rd_id_q[MEM_PTR_W'(rd_head_r + MEM_PTR_W'(i))]) == trk_t'(t))) bursts++;
        end
        inv_tracker_ok &= bursts <= 1;
        if (u_dut.u_mshr.r_valid_r && (u_dut.u_mshr.r_trk_r == trk_t'(t)) &&
            u_dut.u_mshr.u_ent.beat_r[u_dut.u_mshr.r_ent_r]) begin
          inv_tracker_ok &= bursts == 0;
        end
      end
      if (u_dut.u_mshr.r_valid_r) begin
        inv_tracker_ok &= u_dut.u_mshr.u_ent.active_r[u_dut.u_mshr.r_ent_r] &&
            (u_dut.u_mshr.u_ent.phase_r[u_dut.u_mshr.r_ent_r] == P_RDATA) &&
            (u_dut.u_mshr.u_ent.u_read.bound_ent_r[u_dut.u_mshr.r_trk_r] == u_dut.u_mshr.r_ent_r);
      end

      // Releases in flight name entries that are not pending
      if (u_dut.rel_valid) inv_tracker_ok &= !busy[u_dut.rel_fptr];
      if (u_dut.u_repl.read_valid_r && (u_dut.u_repl.read_cmd_r.kind == RC_RELEASE)) begin
        inv_tracker_ok &= !busy[u_dut.u_repl.read_cmd_r.fptr] &&
            u_dut.u_mshr.u_ent.u_cmd.rel_busy_r && !u_dut.u_mshr.u_ent.u_cmd.rel_valid_r &&
            (u_dut.u_mshr.u_ent.u_cmd.rel_fptr_r == u_dut.u_repl.read_cmd_r.fptr);
      end
      if (u_dut.u_repl.u_exec.exec_valid_r && (u_dut.u_repl.u_exec.exec_cmd_r.kind == RC_RELEASE)) begin
        inv_tracker_ok &= !busy[u_dut.u_repl.u_exec.exec_cmd_r.fptr] &&
            u_dut.u_mshr.u_ent.u_cmd.rel_busy_r && !u_dut.u_mshr.u_ent.u_cmd.rel_valid_r &&
            (u_dut.u_mshr.u_ent.u_cmd.rel_fptr_r == u_dut.u_repl.u_exec.exec_cmd_r.fptr);
      end
    end

    a_inv_tracker :
    assert property (@(posedge i_clk) !stores_live || inv_tracker_ok);

    a_inv_quiet :
    assert property (@(posedge i_clk) !started_r || inv_quiet_ok);

    a_inv_pend :
    assert property (@(posedge i_clk) !stores_live || inv_pend_ok);

    a_inv_claim :
    assert property (@(posedge i_clk) !stores_live || inv_claim_ok);

    a_inv_exec :
    assert property (@(posedge i_clk) !stores_live || inv_exec_ok);

    a_inv_busy_tag :
    assert property (@(posedge i_clk) !stores_live || inv_busy_tag_ok);

    a_inv_meta_all :
    assert property (@(posedge i_clk) !stores_live || inv_meta_all_ok);

    a_inv_dirty :
    assert property (@(posedge i_clk) !stores_live || inv_dirty_ok);

    a_inv_compare :
    assert property (@(posedge i_clk) !stores_live || inv_compare_ok);

    a_inv_decision :
    assert property (@(posedge i_clk) !stores_live || inv_decision_ok);

    a_inv_lock :
    assert property (@(posedge i_clk) !stores_live || inv_lock_ok);

    // A replay that the decision will not squash belongs to a tracker that
    // still replays under the replay's generation
    logic inv_replay_ok;

    always_comb begin
      ent_t owner;
      logic live;
      owner = u_dut.u_tag.d_req_r.ent;
      live  = u_dut.u_tag.d_valid_r && u_dut.u_tag.d_req_r.replay &&
          !u_dut.u_tag.d_search.squash && !u_dut.u_tag.d_fwd_primary_r;
      inv_replay_ok = !live ||
          (u_dut.u_mshr.u_ent.active_r[owner] && (u_dut.u_mshr.u_ent.phase_r[owner] == P_REPLAY) &&
           (u_dut.u_mshr.u_ent.gen_r[owner] == u_dut.u_tag.d_req_r.gen) &&
           !(u_dut.u_tag.u_dec.dec_valid_r && (u_dut.u_tag.u_dec.dec_r.ent == owner) &&
             (u_dut.u_tag.u_dec.dec_r.kind == DEC_REPLAY_PRIMARY)));
    end

    a_inv_replay :
    assert property (@(posedge i_clk) !stores_live || inv_replay_ok);
  end else begin : g_no_induct
    assign inv_pend_ok     = 1'b1;
    assign inv_claim_ok    = 1'b1;
    assign inv_exec_ok     = 1'b1;
    assign inv_busy_tag_ok = 1'b1;
    assign inv_meta_all_ok = 1'b1;
    assign inv_dirty_ok    = 1'b1;
    assign inv_compare_ok  = 1'b1;
    assign inv_decision_ok = 1'b1;
    assign inv_lock_ok     = 1'b1;
    assign inv_quiet_ok    = 1'b1;
    assign inv_engine_ok   = 1'b1;
    assign inv_tracker_ok  = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Partition property
  // ---------------------------------------------------------------------------

  dbl_formal_part #(
    .CHECKS     (!BIJECTION_ONLY),
    .INVARIANTS (PARTITION_ONLY),
    .SCRIPT     (PARTS)
  ) u_part (
    .i_clk             (i_clk),
    .i_started         (started_r),
    .i_stores_live     (stores_live),
    .i_part_bitmap     (u_dut.part_bitmap),
    .i_fire            (u_dut.u_tag.fire),
    .i_install         (u_dut.u_tag.install),
    .i_choice          (u_dut.u_tag.choice),
    .i_install_fptr    (u_dut.u_tag.dec_fptr),
    .i_draw_try        (u_dut.u_tag.u_dec.draw_try),
    .i_miss_fill       (u_dut.u_tag.sel_miss_fill),
    .i_hit_access      (u_dut.u_tag.u_dec.sel_hit_read || u_dut.u_tag.u_dec.sel_hit_write),
    .i_d_first         (u_dut.u_tag.d_first_r),
    .i_d_hit           (u_dut.u_tag.d_hit_r),
    .i_idx_valid       (u_dut.idx_valid),
    .i_idx_part        (u_dut.idx_req.part),
    .i_d_valid         (u_dut.u_tag.d_valid_r),
    .i_d_part          (u_dut.u_tag.d_req_r.part),
    .i_d_refill        (u_dut.u_tag.d_refill_r),
    .i_d_known         (u_dut.u_tag.d_known_r),
    .i_d_empty         (u_dut.u_tag.d_empty_r),
    .i_d_cand_valid    (u_dut.u_tag.d_cand_valid_r),
    .i_d_cand_fptr     (u_dut.u_tag.d_cand_fptr_r),
    .i_c_valid         (u_dut.u_tag.c_valid_r),
    .i_c_part          (u_dut.u_tag.c_req_r.part),
    .i_draw_part       (u_dut.u_tag.draw_part_r),
    .i_draw_valid      (u_dut.u_repl.u_draw.o_draw_valid),
    .i_draw_fptr       (u_dut.u_repl.u_draw.o_draw_fptr),
    .i_draw_next_valid (u_dut.u_repl.u_draw.o_draw_next_valid),
    .i_draw_next_fptr  (u_dut.u_repl.u_draw.o_draw_next_fptr),
    .i_unit_bitmap     (u_dut.u_repl.u_draw.bitmap_r),
    .i_conf_state      (u_dut.u_tag.u_conf.state_r),
    .i_conf_done       (u_dut.u_tag.u_conf.done_r),
    .i_conf_result     (u_dut.u_tag.u_conf.result_r),
    .i_conf_relocating (u_dut.u_tag.u_conf.relocating_r),
    .i_conf_mask       (u_dut.u_tag.u_conf.mask_r),
    .i_conf_cand_fptr  (u_dut.u_tag.u_conf.fptr_r),
    .i_conf_rank       (u_dut.u_tag.u_conf.rank_r),
    .i_conf_count      (u_dut.u_tag.u_conf.count_r),
    .i_conf_pick       (u_dut.u_tag.u_conf.pick_r),
    .i_conf_fptr       (u_dut.u_tag.u_conf.pick_fptr_r),
    .i_move_take       (u_dut.move_valid && u_dut.move_ready),
    .i_move_to         (u_dut.move_to),
    .i_tag             (tag_at),
    .i_script_step     (apb_step_r),
    .i_script_access   (apb_access_r),
    .i_script_regions  (part1_regions_r),
    .i_pready          (u_dut.u_csr.pready_r),
    .i_pslverr         (apb_pslverr),
    .i_cnt_wait        (u_dut.u_csr.cnt_wait_r),
    .i_clear_set       (u_dut.u_tag.u_ram.clear_set_r),
    .i_clear_done      (u_dut.u_tag.clear_done)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  if (!PARTITION_ONLY) begin : g_bijection
    a_tag_to_meta :
    assert property (@(posedge i_clk) !stores_live || tag_to_meta_ok);

    a_meta_to_tag :
    assert property (@(posedge i_clk) !stores_live || meta_to_tag_ok);
  end

  // The induction of the bijection alone leaves out the other properties
  if (!BIJECTION_ONLY && !PARTITION_ONLY) begin : g_pairs
    a_one_tag :
    assert property (@(posedge i_clk) !stores_live || unique_ok);

    a_hit_domain :
    assert property (@(posedge i_clk) !(stores_live && hit_fire) || hit_ok);
  end

  // Reach of the bounded runs
  localparam int unsigned EVENTS = 11;

  logic [EVENTS-1:0] reach_event;

  assign reach_event[0] = stores_live && hit_fire;
  assign reach_event[1] = stores_live && u_dut.u_repl.u_exec.exec_evict;
  assign reach_event[2] = started_r && awvalid && awready;
  assign reach_event[3] = stores_live && u_dut.rel_done;
  assign reach_event[4] = stores_live && hit_fire && u_dut.u_tag.d_req_r.replay;
  assign reach_event[5] = started_r && rsp_valid && rsp_ready && rsp_last;
  assign reach_event[6] = stores_live && (u_dut.maint_retire != '0);
  assign reach_event[7] = stores_live && u_dut.u_tag.u_dec.dec_valid_nxt &&
      (u_dut.u_tag.u_dec.dec_nxt.kind == DEC_REPLAY_PRIMARY);
  assign reach_event[8] = stores_live && u_dut.u_tag.fire && u_dut.u_tag.u_dec.give_up;
  assign reach_event[9] = started_r && u_dut.u_tag.fire && u_dut.u_tag.install &&
      (u_dut.u_tag.d_req_r.part == part_t'(1));
  assign reach_event[10] = stores_live && u_dut.u_tag.u_dec.dec_valid_nxt &&
      (u_dut.u_tag.u_dec.dec_nxt.kind == DEC_REPLAY_PRIMARY) &&
      u_dut.u_mshr.u_ent.hold_r[u_dut.u_tag.u_dec.dec_nxt.ent] &&
      busy[u_dut.u_mshr.u_ent.fptr_r[u_dut.u_tag.u_dec.dec_nxt.ent]];

  c_hit :
  cover property (@(posedge i_clk) reach_event[0]);

  c_evict :
  cover property (@(posedge i_clk) reach_event[1]);

  c_writeback :
  cover property (@(posedge i_clk) reach_event[2]);

  c_release :
  cover property (@(posedge i_clk) reach_event[3]);

  c_replay_hit :
  cover property (@(posedge i_clk) reach_event[4]);

  c_answer :
  cover property (@(posedge i_clk) reach_event[5]);

  c_install :
  cover property (@(posedge i_clk) reach_event[6]);

  c_replay_primary :
  cover property (@(posedge i_clk) reach_event[7]);

  c_give_up :
  cover property (@(posedge i_clk) reach_event[8]);

  c_part1_install :
  cover property (@(posedge i_clk) reach_event[9]);

  c_primary_busy :
  cover property (@(posedge i_clk) reach_event[10]);

  // With REACH = n, event n is asserted never to happen, so a bounded run on
  // a bit-level engine returns its earliest trace as the counterexample.
  if (REACH != 0) begin : g_reach
    a_reach :
    assert property (@(posedge i_clk) !reach_event[REACH-1]);
  end

endmodule
