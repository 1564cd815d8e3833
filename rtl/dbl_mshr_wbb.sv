// =============================================================================
// dbl_mshr_wbb.sv
// Write-back buffer and AXI4 write channels
// =============================================================================

module dbl_mshr_wbb
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Allocation from the install engine
  input  logic                             i_alloc_valid,
  output wbb_t                             o_alloc_idx,
  input  addr_t                            i_alloc_addr,
  input  logic                             i_alloc_owned,
  input  ent_t                             i_alloc_ent,

  // Allocation for uncached writes
  input  logic                             i_req_valid,
  input  addr_t                            i_req_addr,
  input  ent_t                             i_req_ent,
  output logic                             o_req_grant,
  output wbb_t                             o_req_idx,

  // Beat data
  input  logic                             i_wr_valid,
  input  wbb_wr_t                          i_wr,

  // Entries held behind a read of their address
  input  logic [WBB_ENTRIES-1:0]           i_hold,

  // Entry state to the trackers
  output logic [WBB_ENTRIES-1:0]           o_busy,
  output logic [WBB_ENTRIES-1:0]           o_filled,
  output addr_t [WBB_ENTRIES-1:0]          o_addr,
  output logic                             o_new_valid,
  output wbb_t                             o_new_idx,
  output logic                             o_new_owned,
  output ent_t                             o_new_ent,
  output logic                             o_done_valid,
  output wbb_t                             o_done_idx,
  output logic                             o_done_err,
  output logic                             o_done_owned,
  output ent_t                             o_done_ent,

  // AXI4 write address
  output logic                             o_axi_awvalid,
  input  logic                             i_axi_awready,
  output logic [AXI_ID_W-1:0]              o_axi_awid,
  output logic [AXI_ADDR_W-1:0]            o_axi_awaddr,
  output logic [7:0]                       o_axi_awlen,
  output logic [2:0]                       o_axi_awsize,
  output logic [1:0]                       o_axi_awburst,

  // AXI4 write data
  output logic                             o_axi_wvalid,
  input  logic                             i_axi_wready,
  output logic [AXI_DATA_W-1:0]            o_axi_wdata,
  output logic [BE_W-1:0]                  o_axi_wstrb,
  output logic                             o_axi_wlast,

  // AXI4 write response
  input  logic                             i_axi_bvalid,
  output logic                             o_axi_bready,
  input  logic [AXI_ID_W-1:0]              i_axi_bid,
  input  logic [1:0]                       i_axi_bresp,

  // Write errors
  output logic                             o_wr_err,
  output addr_t                            o_wr_err_addr
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned RAM_DEPTH = WBB_ENTRIES * LINE_BEATS;
  localparam int unsigned RAM_WIDTH = BEAT_W + BE_W;
  localparam int unsigned RAM_ADDR_W = WBB_W + 1;
  localparam int unsigned WBUF_DEPTH = 4;
  localparam int unsigned WBUF_W = RAM_WIDTH + 1;
  localparam int unsigned WBUF_CNT_W = $clog2(WBUF_DEPTH + 1);
  localparam int unsigned ORDER_CNT_W = $clog2(WBB_ENTRIES + 1);

  function automatic wbb_t first_wbb(input logic [WBB_ENTRIES-1:0] req);
    wbb_t idx;
    idx = '0;
    for (int i = WBB_ENTRIES - 1; i >= 0; i--) begin
      if (req[i]) begin
        idx = wbb_t'(i);
      end
    end
    return idx;
  endfunction

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  logic  [WBB_ENTRIES-1:0] busy_r;
  logic  [WBB_ENTRIES-1:0] busy_nxt;
  addr_t                   addr_r      [WBB_ENTRIES];
  logic  [WBB_ENTRIES-1:0] owned_r;
  logic  [WBB_ENTRIES-1:0] victim_r;
  ent_t                    owner_r     [WBB_ENTRIES];
  logic  [LINE_BEATS-1:0]  filled_r    [WBB_ENTRIES];
  logic  [LINE_BEATS-1:0]  filled_nxt  [WBB_ENTRIES];
  logic  [WBB_ENTRIES-1:0] issued_r;
  logic  [WBB_ENTRIES-1:0] issued_nxt;
  logic  [WBB_ENTRIES-1:0] older_r     [WBB_ENTRIES];
  logic  [WBB_ENTRIES-1:0] older_nxt   [WBB_ENTRIES];

  logic                    alloc_any;
  logic                    alloc_fire;
  wbb_t                    alloc_idx;
  addr_t                   alloc_addr;
  logic                    alloc_owned;
  ent_t                    alloc_ent;
  logic  [WBB_ENTRIES-1:0] alloc_vec;
  logic  [WBB_ENTRIES-1:0] alloc_same;
  logic                    b_take;
  wbb_t                    b_idx;
  logic  [WBB_ENTRIES-1:0] b_vec;
  logic                    b_err;

  // Every allocation was reserved at its decision, so a free entry is always
  // found. Install engine allocations go first and an uncached write takes
  // the next cycle.
  always_comb begin
    alloc_any   = |(~busy_r);
    alloc_idx   = first_wbb(~busy_r);
    alloc_fire  = alloc_any && (i_alloc_valid || i_req_valid);
    o_req_grant = alloc_any && !i_alloc_valid && i_req_valid;

    if (i_alloc_valid) begin
      alloc_addr  = i_alloc_addr;
      alloc_owned = i_alloc_owned;
      alloc_ent   = i_alloc_ent;
    end else begin
      alloc_addr  = i_req_addr;
      alloc_owned = 1'b1;
      alloc_ent   = i_req_ent;
    end

    alloc_vec = '0;
    if (alloc_fire) begin
      alloc_vec[alloc_idx] = 1'b1;
    end

    for (int e = 0; e < WBB_ENTRIES; e++) begin
      alloc_same[e] = busy_r[e] && (addr_r[e] == alloc_addr);
    end
  end

  assign o_alloc_idx   = alloc_idx;
  assign o_req_idx     = alloc_idx;

  assign b_take = i_axi_bvalid && o_axi_bready;
  assign b_idx  = wbb_t'(i_axi_bid);
  assign b_err  = (i_axi_bresp != AXI_RESP_OKAY);

  always_comb begin
    b_vec = '0;
    if (b_take) begin
      b_vec[b_idx] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write address
  // ---------------------------------------------------------------------------

  logic  [WBB_ENTRIES-1:0] aw_ready_vec;
  wbb_t                    aw_pick;
  logic                    aw_load;
  logic                    aw_valid_r;
  logic                    aw_take;
  wbb_t                    aw_idx_r;
  addr_t                   aw_addr_r;

  // An entry waits for every older entry of its address to finish, so one
  // write per address is outstanding and write-backs keep their order. It
  // also waits while a tracker reads its address, because the read was
  // ordered first and must not see the new data. A victim entry does not
  // wait for its beats, which follow the AW as the data store copies them
  // in. An uncached write waits for its whole line from the pool.
  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      aw_ready_vec[e] = busy_r[e] && !issued_r[e] && (victim_r[e] || (&filled_r[e]))
                     && (older_r[e] == '0) && !i_hold[e];
    end
    aw_pick = first_wbb(aw_ready_vec);
    aw_load = (|aw_ready_vec) && (!aw_valid_r || i_axi_awready);
    aw_take = aw_valid_r && i_axi_awready;
  end

  // ---------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------

  always_comb begin
    busy_nxt   = (busy_r | alloc_vec) & ~b_vec;
    issued_nxt = issued_r & ~alloc_vec;
    if (aw_load) begin
      issued_nxt[aw_pick] = 1'b1;
    end

    for (int e = 0; e < WBB_ENTRIES; e++) begin
      filled_nxt[e] = alloc_vec[e] ? '0 : filled_r[e];
      if (i_wr_valid && (i_wr.wbb == wbb_t'(e))) begin
        filled_nxt[e][i_wr.beat] = 1'b1;
      end

      older_nxt[e] = alloc_vec[e] ? (alloc_same & ~b_vec) : (older_r[e] & ~b_vec);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= '0;
      issued_r <= '0;
      victim_r <= '0;
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        filled_r[e] <= '0;
        older_r[e]  <= '0;
      end
    end else begin
      busy_r   <= busy_nxt;
      issued_r <= issued_nxt;
      if (alloc_fire) begin
        victim_r[alloc_idx] <= i_alloc_valid;
      end
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        filled_r[e] <= filled_nxt[e];
        older_r[e]  <= older_nxt[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_fire) begin
      addr_r[alloc_idx]  <= alloc_addr;
      owned_r[alloc_idx] <= alloc_owned;
      owner_r[alloc_idx] <= alloc_ent;
    end
  end

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      o_addr[e]   = addr_r[e];
      o_filled[e] = &filled_r[e];
    end
  end

  assign o_busy       = busy_r;
  assign o_new_valid  = alloc_fire;
  assign o_new_idx    = alloc_idx;
  assign o_new_owned  = alloc_owned;
  assign o_new_ent    = alloc_ent;
  assign o_done_valid = b_take;
  assign o_done_idx   = b_idx;
  assign o_done_err   = b_err;
  assign o_done_owned = owned_r[b_idx];
  assign o_done_ent   = owner_r[b_idx];

  // ---------------------------------------------------------------------------
  // Beat storage
  // ---------------------------------------------------------------------------

  logic                    ram_rd_en;
  logic [RAM_ADDR_W-1:0]   ram_rd_addr;
  logic [RAM_WIDTH-1:0]    ram_rd_data;

  dbl_ram_2p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_en   (i_wr_valid),
      .i_wr_addr ({i_wr.wbb, i_wr.beat}),
      .i_wr_data ({i_wr.strb, i_wr.data}),
      .i_rd_en   (ram_rd_en),
      .i_rd_addr (ram_rd_addr),
      .o_rd_data (ram_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Write data order
  // ---------------------------------------------------------------------------

  logic                    order_full;
  logic                    order_empty;
  wbb_t                    order_head;
  logic [ORDER_CNT_W-1:0]  order_count;
  logic                    order_pop;
  logic                    beat_sel_r;
  logic                    read_pend_r;
  logic                    read_last_r;
  logic                    wbuf_full;
  logic                    wbuf_empty;
  logic [WBUF_W-1:0]       wbuf_head;
  logic [WBUF_CNT_W-1:0]   wbuf_count;
  logic                    w_take;
  logic                    w_last_take;
  logic [ORDER_CNT_W-1:0]  aw_open_r;
  logic [ORDER_CNT_W-1:0]  aw_open_nxt;

  dbl_fifo #(
      .WIDTH(WBB_W),
      .DEPTH(WBB_ENTRIES)
  ) u_order (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (aw_load),
      .i_data  (aw_pick),
      .o_full  (order_full),
      .i_pop   (order_pop),
      .o_data  (order_head),
      .o_empty (order_empty),
      .o_count (order_count)
  );

  // An entry joins the data order when its address is loaded. Each beat is
  // read once it is filled, and leaves only once the AW of its burst has been
  // taken, counted in aw_open_r.

  // The beat buffer counts reads still in the RAM, so it never overflows.
  always_comb begin
    ram_rd_en   = !order_empty && filled_r[order_head][beat_sel_r]
               && ((WBUF_CNT_W + 1)'(wbuf_count) + (WBUF_CNT_W + 1)'(read_pend_r)
                   < (WBUF_CNT_W + 1)'(WBUF_DEPTH));
    ram_rd_addr = {order_head, beat_sel_r};
    order_pop   = ram_rd_en && beat_sel_r;
    w_take      = o_axi_wvalid && i_axi_wready;
    w_last_take = w_take && o_axi_wlast;
  end

  // AW handshakes ahead of the data
  always_comb begin
    aw_open_nxt = aw_open_r;
    if (aw_take && !w_last_take) begin
      aw_open_nxt = aw_open_r + ORDER_CNT_W'(1);
    end else if (!aw_take && w_last_take) begin
      aw_open_nxt = aw_open_r - ORDER_CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
    end else begin
      aw_open_r <= aw_open_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_sel_r  <= 1'b0;
      read_pend_r <= 1'b0;
      read_last_r <= 1'b0;
    end else begin
      if (ram_rd_en) begin
        beat_sel_r <= !beat_sel_r;
      end
      read_pend_r <= ram_rd_en;
      read_last_r <= beat_sel_r;
    end
  end

  dbl_fifo #(
      .WIDTH(WBUF_W),
      .DEPTH(WBUF_DEPTH)
  ) u_wbuf (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (read_pend_r),
      .i_data  ({read_last_r, ram_rd_data}),
      .o_full  (wbuf_full),
      .i_pop   (w_take),
      .o_data  (wbuf_head),
      .o_empty (wbuf_empty),
      .o_count (wbuf_count)
  );

  assign o_axi_wvalid = !wbuf_empty && (aw_open_r != '0);
  assign o_axi_wdata  = wbuf_head[BEAT_W-1:0];
  assign o_axi_wstrb  = wbuf_head[BEAT_W+:BE_W];
  assign o_axi_wlast  = wbuf_head[RAM_WIDTH];

  // ---------------------------------------------------------------------------
  // Address and response registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      o_wr_err   <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_valid_r <= 1'b1;
      end else if (i_axi_awready) begin
        aw_valid_r <= 1'b0;
      end
      o_wr_err <= b_take && b_err;
    end
  end

  // Ready follows the reset input directly. A register would still be low in
  // the first cycle out of reset.
  assign o_axi_bready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_idx_r  <= aw_pick;
      aw_addr_r <= addr_r[aw_pick];
    end
    if (b_take && b_err) begin
      o_wr_err_addr <= addr_r[b_idx];
    end
  end

  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_awid    = AXI_ID_W'(aw_idx_r);
  assign o_axi_awaddr  = {aw_addr_r, 6'b0};
  assign o_axi_awlen   = AXI_LEN_LINE;
  assign o_axi_awsize  = AXI_SIZE_BEAT;
  assign o_axi_awburst = AXI_BURST_INCR;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [WBB_ENTRIES-1:0] aw_same_open;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      aw_same_open[e] = busy_r[e] && issued_r[e] && (e != int'(aw_pick))
                     && (addr_r[e] == addr_r[aw_pick]);
    end
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready
    |=> o_axi_awvalid && $stable(
      o_axi_awid
  ) && $stable(
      o_axi_awaddr
  ))
  else $error("dbl_mshr_wbb: write address changed while stalled");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && !i_axi_wready
    |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ))
  else $error("dbl_mshr_wbb: write data changed while stalled");

  a_one_write_per_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_load |-> (aw_same_open == '0))
  else $error("dbl_mshr_wbb: second write of one address outstanding");

  a_b_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_bvalid |-> busy_r[b_idx] && issued_r[b_idx]
                     && (AXI_ID_W'(b_idx) == i_axi_bid))
  else $error("dbl_mshr_wbb: write response for an idle entry");

  a_wr_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> busy_r[i_wr.wbb] && !filled_r[i_wr.wbb][i_wr.beat])
  else $error("dbl_mshr_wbb: beat write to an idle entry");

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_load |-> !order_full)
  else $error("dbl_mshr_wbb: write order queue overflow");

  a_wbuf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pend_r |-> !wbuf_full)
  else $error("dbl_mshr_wbb: write beat buffer overflow");

  a_alloc_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> alloc_any)
  else $error("dbl_mshr_wbb: reserved allocation refused");

  a_req_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !i_alloc_valid |-> o_req_grant)
  else $error("dbl_mshr_wbb: reserved uncached write refused");

  a_aw_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (w_last_take |-> (aw_open_r != '0)) and (32'(aw_open_r) <= WBB_ENTRIES))
  else $error("dbl_mshr_wbb: write data without its address");

  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count) <= WBB_ENTRIES)
  else $error("dbl_mshr_wbb: write order count out of range");
`endif

endmodule
