// =============================================================================
// dbl_axi_mem.sv
// AXI4 memory model with latency, backpressure and errors
// =============================================================================

module dbl_axi_mem
  import dbl_ref_pkg::*;
(
  input  logic         i_clk,
  input  logic         i_rst_n,

  // Write address
  input  logic         i_awvalid,
  output logic         o_awready,
  input  logic [4:0]   i_awid,
  input  logic [47:0]  i_awaddr,
  input  logic [7:0]   i_awlen,
  input  logic [2:0]   i_awsize,
  input  logic [1:0]   i_awburst,

  // Write data
  input  logic         i_wvalid,
  output logic         o_wready,
  input  logic [255:0] i_wdata,
  input  logic [31:0]  i_wstrb,
  input  logic         i_wlast,

  // Write response
  output logic         o_bvalid,
  input  logic         i_bready,
  output logic [4:0]   o_bid,
  output logic [1:0]   o_bresp,

  // Read address
  input  logic         i_arvalid,
  output logic         o_arready,
  input  logic [4:0]   i_arid,
  input  logic [47:0]  i_araddr,
  input  logic [7:0]   i_arlen,
  input  logic [2:0]   i_arsize,
  input  logic [1:0]   i_arburst,

  // Read data
  output logic         o_rvalid,
  input  logic         i_rready,
  output logic [4:0]   o_rid,
  output logic [255:0] o_rdata,
  output logic [1:0]   o_rresp,
  output logic         o_rlast
);

  // Settings, contents and logs live in an object the testbench also holds
  mem_state    st;

  // Outputs as presented during the current cycle
  bit          rv;
  int          r_sel;
  bit          bv;
  int          b_sel;
  int          rready_low;
  int          reset_seen;
  bit          bready_low_seen;
  line_t       w_line;
  line_be_t    w_strb;

  // Previous-cycle samples for the hold checks
  logic        ar_pend;
  logic [52:0] ar_pend_val;
  logic        aw_pend;
  logic [52:0] aw_pend_val;
  logic        w_pend;
  logic [288:0] w_pend_val;

  function automatic bit roll(int unsigned pct);
    return pct >= 100 || $urandom_range(99) < pct;
  endfunction

  // Oldest due beat, or a random due one when reordering; an open burst finishes first
  // unless interleaving is on.
  function automatic int pick_read();
    int cand[$];
    for (int i = 0; i < st.reads.size(); i++) begin
      if (st.reads[i].beat == 1 && !st.interleave) return i;
    end
    for (int i = 0; i < st.reads.size(); i++) begin
      bit older_same_id;
      older_same_id = 0;
      for (int j = 0; j < i; j++) if (st.reads[j].id == st.reads[i].id) older_same_id = 1;
      if (st.reads[i].due <= st.cycle && !older_same_id) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    if (!st.reorder && !st.interleave) return cand[0];
    return cand[$urandom_range(cand.size() - 1)];
  endfunction

  function automatic int pick_write();
    int cand[$];
    for (int i = 0; i < st.writes.size(); i++) if (st.writes[i].due <= st.cycle) cand.push_back(i);
    if (cand.size() == 0) return -1;
    if (!st.reorder) return cand[0];
    return cand[$urandom_range(cand.size() - 1)];
  endfunction

  // ---------------------------------------------------------------------------
  // Slave
  // ---------------------------------------------------------------------------

  initial begin
    o_awready = 0;
    o_wready = 0;
    o_bvalid = 0;
    o_bid = '0;
    o_bresp = '0;
    o_arready = 0;
    o_rvalid = 0;
    o_rid = '0;
    o_rdata = '0;
    o_rresp = '0;
    o_rlast = 0;
    rv = 0;
    bv = 0;
    r_sel = -1;
    b_sel = -1;
    w_line = '0;
    w_strb = '0;
    rready_low = 0;
    reset_seen = 0;
    bready_low_seen = 0;
    ar_pend = 0;
    aw_pend = 0;
    w_pend = 0;
    ar_pend_val = '0;
    aw_pend_val = '0;
    w_pend_val = '0;
  end

  always @(posedge i_clk) begin
    if (st != null && !i_rst_n) begin
      // Transfers in flight are abandoned, memory contents stay
      st.cycle++;
      st.abandon();
      rv = 0;
      bv = 0;
      r_sel = -1;
      b_sel = -1;
      rready_low = 0;
      ar_pend = 0;
      aw_pend = 0;
      w_pend = 0;
      if (reset_seen > 0 && (i_awvalid || i_wvalid || i_arvalid))
        st.fail("AXI valid high during reset");
      reset_seen++;
      o_arready <= 0;
      o_awready <= 0;
      o_wready <= 0;
      o_rvalid <= 0;
      o_bvalid <= 0;
    end else if (st != null) begin
      st.cycle++;
      reset_seen = 0;

      // Hold checks
      if (ar_pend && (!i_arvalid || {i_arid, i_araddr} != ar_pend_val))
        st.fail("AR changed before ready");
      if (aw_pend && (!i_awvalid || {i_awid, i_awaddr} != aw_pend_val))
        st.fail("AW changed before ready");
      if (w_pend && (!i_wvalid || {i_wdata, i_wstrb, i_wlast} != w_pend_val))
        st.fail("W changed before ready");
      ar_pend = i_arvalid && !o_arready;
      ar_pend_val = {i_arid, i_araddr};
      aw_pend = i_awvalid && !o_awready;
      aw_pend_val = {i_awid, i_awaddr};
      w_pend = i_wvalid && !o_wready;
      w_pend_val = {i_wdata, i_wstrb, i_wlast};
      if (!i_bready && !bready_low_seen) begin
        st.fail("BREADY low out of reset");
        bready_low_seen = 1;
      end

      // Read address
      if (i_arvalid && o_arready) begin
        burst_t b;
        ref_addr_t a;
        a = i_araddr[47:6];
        if (i_arlen != 8'd1 || i_arsize != 3'd5 || i_arburst != 2'b01)
          st.fail($sformatf("AR burst len=%0d size=%0d burst=%0d", i_arlen, i_arsize, i_arburst));
        if (i_araddr[5:0] != 0) st.fail($sformatf("AR address %012h not line aligned", i_araddr));
        if (st.rd_id_busy[i_arid]) st.fail($sformatf("ARID %0d reused while outstanding", i_arid));
        if (st.write_pending(a)) st.fail($sformatf("AR of %011h while its write is outstanding", a));
        st.rd_id_busy[i_arid] = 1;
        b.id = i_arid;
        b.addr = a;
        b.data = st.read_line(a);
        b.strb = '1;
        b.hold = st.take_hold(st.rd_hold, a);
        b.due = st.due_after(st.cycle + st.rd_latency +
                             ((st.jitter > 0) ? $urandom_range(st.jitter) : 0), b.hold);
        b.err = st.take_fault(st.rd_err, st.rd_fail_left, a);
        b.beat = 0;
        st.reads.push_back(b);
        st.ar_log.push_back(a);
        st.ar_err_log.push_back(b.err);
        st.ar_count++;
      end

      // Write address
      if (i_awvalid && o_awready) begin
        burst_t b;
        ref_addr_t a;
        a = i_awaddr[47:6];
        if (i_awlen != 8'd1 || i_awsize != 3'd5 || i_awburst != 2'b01)
          st.fail($sformatf("AW burst len=%0d size=%0d burst=%0d", i_awlen, i_awsize, i_awburst));
        if (i_awaddr[5:0] != 0) st.fail($sformatf("AW address %012h not line aligned", i_awaddr));
        if (st.wr_id_busy[i_awid]) st.fail($sformatf("AWID %0d reused while outstanding", i_awid));
        if (st.write_pending(a)) st.fail($sformatf("second write of %011h outstanding", a));
        st.wr_id_busy[i_awid] = 1;
        st.wr_out[a] = st.write_pending(a) ? st.wr_out[a] + 1 : 1;
        b.id = i_awid;
        b.addr = a;
        b.data = '0;
        b.strb = '0;
        b.due = 0;
        b.hold = st.take_hold(st.wr_hold, a);
        b.err = st.take_fault(st.wr_err, st.wr_fail_left, a);
        b.beat = 0;
        st.aw_queue.push_back(b);
        st.aw_count++;
      end

      // Write data
      if (i_wvalid && o_wready) begin
        w_line[256*st.w_beats+:256] = i_wdata;
        w_strb[32*st.w_beats+:32] = i_wstrb;
        if (i_wlast != (st.w_beats == 1)) st.fail("WLAST not on the second beat");
        if (st.w_beats == 1 || i_wlast) begin
          burst_t b;
          b.data = w_line;
          b.strb = w_strb;
          st.w_queue.push_back(b);
          st.w_beats = 0;
          w_line = '0;
          w_strb = '0;
        end else begin
          st.w_beats = 1;
        end
      end

      // Pair data with addresses in order
      while (st.aw_queue.size() > 0 && st.w_queue.size() > 0) begin
        burst_t b;
        b = st.aw_queue.pop_front();
        b.data = st.w_queue[0].data;
        b.strb = st.w_queue[0].strb;
        void'(st.w_queue.pop_front());
        b.due = st.due_after(st.cycle + st.wr_latency +
                             ((st.jitter > 0) ? $urandom_range(st.jitter) : 0), b.hold);
        st.writes.push_back(b);
        st.aw_log.push_back(b.addr);
        st.aw_err_log.push_back(b.err);
        st.aw_data_log.push_back(b.data);
        st.aw_strb_log.push_back(b.strb);
      end

      // Read data
      if (rv && i_rready) begin
        if (st.reads[r_sel].beat == 0) begin
          st.reads[r_sel].beat = 1;
        end else begin
          st.rd_id_busy[st.reads[r_sel].id] = 0;
          st.reads.delete(r_sel);
        end
        rv = 0;
      end
      if (rv && !i_rready) begin
        rready_low++;
        if (rready_low == st.rready_low_limit)
          st.fail($sformatf("RREADY low for %0d cycles", st.rready_low_limit));
      end else begin
        rready_low = 0;
      end
      if (!rv && roll(st.rvalid_pct)) begin
        r_sel = pick_read();
        if (r_sel >= 0) begin
          rv = 1;
          o_rid <= st.reads[r_sel].id;
          o_rdata <= st.reads[r_sel].data[256*st.reads[r_sel].beat+:256];
          o_rresp <= st.reads[r_sel].err ? 2'b10 : 2'b00;
          o_rlast <= (st.reads[r_sel].beat == 1);
        end
      end
      o_rvalid <= rv;

      // Write response
      if (bv && i_bready) begin
        burst_t b;
        b = st.writes[b_sel];
        if (!b.err) st.commit(b.addr, b.data, b.strb);
        st.wr_out[b.addr] = st.wr_out[b.addr] - 1;
        st.b_cycle[b.addr] = st.cycle;
        st.wr_id_busy[b.id] = 0;
        st.writes.delete(b_sel);
        bv = 0;
      end
      if (!bv && roll(st.bvalid_pct)) begin
        b_sel = pick_write();
        if (b_sel >= 0) begin
          bv = 1;
          o_bid <= st.writes[b_sel].id;
          o_bresp <= st.writes[b_sel].err ? 2'b10 : 2'b00;
        end
      end
      o_bvalid <= bv;

      // Ready backpressure
      o_arready <= roll(st.arready_pct);
      o_awready <= roll(st.awready_pct);
      o_wready <= roll(st.wready_pct);
    end
  end

endmodule
