// =============================================================================
// dbl_tb_pkg.sv
// Testbench environment, checks and tests
// =============================================================================

package dbl_tb_pkg;
  import dbl_pkg::*;
  import dbl_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [15:0] REG_ID             = 16'h0000;
  localparam logic [15:0] REG_CONFIG         = 16'h0004;
  localparam logic [15:0] REG_MODE           = 16'h0008;
  localparam logic [15:0] REG_STATUS         = 16'h0010;
  localparam logic [15:0] REG_IRQ_STATUS     = 16'h0018;
  localparam logic [15:0] REG_IRQ_ENABLE     = 16'h001C;
  localparam logic [15:0] REG_ERR_ADDR_LO    = 16'h0020;
  localparam logic [15:0] REG_ERR_ADDR_HI    = 16'h0024;
  localparam logic [15:0] REG_KEY_SKEW0_LO   = 16'h0040;
  localparam logic [15:0] REG_KEY_COMMIT     = 16'h0058;
  localparam logic [15:0] REG_PART_REGIONS   = 16'h0100;
  localparam logic [15:0] REG_DOMAIN_PART    = 16'h0400;
  localparam logic [15:0] REG_CNT_HITS       = 16'h0800;
  localparam logic [15:0] REG_CNT_MISSES     = 16'h0804;
  localparam logic [15:0] REG_CNT_INSTALLS   = 16'h0808;
  localparam logic [15:0] REG_CNT_EVICTIONS  = 16'h080C;
  localparam logic [15:0] REG_CNT_WRITEBACKS = 16'h0810;
  localparam logic [15:0] REG_CNT_CONFLICTS  = 16'h081C;
  localparam logic [15:0] REG_CNT_UNCACHED   = 16'h0820;
  localparam logic [15:0] REG_CNT_MEM_ERRORS = 16'h0828;
  localparam logic [15:0] REG_CNT_STASHES    = 16'h082C;

  localparam logic [31:0] ID_VALUE           = 32'h44424C01;

  // Miss entries of the build, from the configuration table of the specification
`ifdef DBL_CFG_FORMAL
  localparam int SPEC_MISS_ENTRIES = 6;
`else
  localparam int SPEC_MISS_ENTRIES = 40;
`endif

  // Pool slots kept for the region walker
  localparam int WALK_SLOTS = (POOL_SLOTS > 8) ? 4 : 1;

  localparam int IRQ_MEM_READ_ERR  = 0;
  localparam int IRQ_MEM_WRITE_ERR = 1;
  localparam int IRQ_MALFORMED     = 2;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  class dbl_env;

    virtual dbl_tb_if vif;
    mem_state    mem;

    // -------------------------------------------------------------------------
    // Test state
    // -------------------------------------------------------------------------

    string       test_name;
    int unsigned seed;
    longint      budget;
    int          errors;
    int          error_limit;
    int          figures_missed;
    ref_model    model;
    logic [63:0] salt;
    ref_key_t    key_skew0;
    ref_key_t    key_skew1;
    ref_key_t    key_gen;
    longint      reset_release_cycle;
    int          reset_cycles_seen;
    bit          reset_output_seen;

    // Requests
    ref_req      drv_q[$];
    ref_req      inflight[int];
    longint      addr_order[ref_addr_t][$];
    longint      next_seq;
    int          drv_epoch;
    int          gap_pct;
    int          gap_max;
    int          rsp_ready_pct;
    bit          serial_mode;
    bit          traffic_stop;
    bit          debug_counters;

    // Concurrent expectations
    line_t       shadow[ref_addr_t];
    int          owner[ref_addr_t];
    bit          touched[ref_dom_t][ref_addr_t];
    bit          err_line[ref_addr_t];
    line_t       err_versions[ref_addr_t][$];
    longint      err_rsp_count;
    longint      err_read_checks;

    // Response monitor
    ref_req      rsp_open;
    longint      rsp_beats_total;
    longint      rsp_first_cycle;
    longint      rsp_last_cycle;
    longint      rsp_count;
    logic        rsp_hold;
    logic [266:0] rsp_hold_val;
    longint      done_log[$];
    longint      adm_cycle[longint];
    longint      dec_cycle[longint];
    longint      dec_last_cycle[longint];
    longint      replay_cycle[longint];

    // Write round trips at the port, from AW handshake to B handshake
    longint      aw_hs_cycle[int];
    longint      wr_trip_min;
    longint      wr_trip_max;
    longint      wr_trip_count;
    int          wr_outstanding;

    // Partition limits as last written, for the tracker rule at AR issue
    int          spec_part_min[PARTITIONS];
    int          spec_part_max[PARTITIONS];

    // Trackers as the read port shows them
    bit          trk_port_on;
    int          trk_port_part[int];
    int          trk_port_count[PARTITIONS];
    int          trk_port_peak[PARTITIONS];
    int          trk_port_busy;
    longint      trk_port_unknown;
    longint      trk_port_broken;
    longint      trk_ar_at[ref_addr_t];

    function void fail(string msg);
      errors++;
      $display("ERROR %0t cycle %0d: %s", $time, vif.cycle, msg);
      if (errors >= error_limit) finish_test();
    endfunction

    // A figure of the requirements or the specification that a known-issue
    // listing may name, on one line the runner parses. A missed figure fails
    // the test as an error does.
    function void figure(string name, real value, real limit, bit met, string text);
      string verdict;
      verdict = "met";
      if (!met) begin
        verdict = "missed";
        figures_missed++;
      end
      $display("FIGURE %s value %s limit %s %s: %s", name, figure_number(value),
               figure_number(limit), verdict, text);
    endfunction

    function string figure_number(real value);
      if (value == real'(longint'(value))) return $sformatf("%0d", longint'(value));
      return $sformatf("%0.3f", value);
    endfunction

    function void finish_test();
      int total;
      total = errors + mem.errors;
      if (total == 0 && figures_missed == 0) begin
        $display("TEST PASSED %s seed %0d cycles %0d responses %0d", test_name, seed, vif.cycle,
                 rsp_count);
        $finish;
      end else begin
        $display("TEST FAILED %s seed %0d errors %0d figures missed %0d responses %0d", test_name,
                 seed, total, figures_missed, rsp_count);
        $fatal(1, "test failed");
      end
    endfunction

    // -------------------------------------------------------------------------
    // Watchdog and reset-state checks
    // -------------------------------------------------------------------------

    task check_loop();
      forever begin
        @(posedge vif.clk);
        if (budget > 0 && vif.cycle >= budget) begin
          $display("TEST FAILED %s seed %0d watchdog at cycle %0d", test_name, seed, vif.cycle);
          $fatal(1, "cycle watchdog");
        end
        if (!vif.rst_n) begin
          if (reset_cycles_seen >= 1 && !reset_output_seen &&
              (vif.req_ready !== 0 || vif.rsp_valid !== 0 || vif.axi_awvalid !== 0 ||
               vif.axi_wvalid !== 0 || vif.axi_arvalid !== 0 || vif.axi_bready !== 0 ||
               vif.axi_rready !== 0 || vif.apb_pready !== 0 || vif.irq !== 0))
            fail($sformatf({"output not low during reset: req_ready %b rsp_valid %b awvalid %b ",
                            "wvalid %b arvalid %b bready %b rready %b pready %b irq %b"},
                           vif.req_ready, vif.rsp_valid, vif.axi_awvalid, vif.axi_wvalid,
                           vif.axi_arvalid, vif.axi_bready, vif.axi_rready, vif.apb_pready,
                           vif.irq));
          if (reset_cycles_seen >= 1 &&
              (vif.req_ready !== 0 || vif.rsp_valid !== 0 || vif.axi_awvalid !== 0 ||
               vif.axi_wvalid !== 0 || vif.axi_arvalid !== 0 || vif.axi_bready !== 0 ||
               vif.axi_rready !== 0 || vif.apb_pready !== 0 || vif.irq !== 0))
            reset_output_seen = 1;
          reset_cycles_seen++;
        end else begin
          reset_cycles_seen = 0;
          reset_output_seen = 0;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Request driver
    // -------------------------------------------------------------------------

    function ref_req mk(int op, ref_addr_t addr, ref_dom_t dom, line_t data = '0,
                                  line_be_t be = '1);
      ref_req r;
      r = new();
      r.op = op;
      r.addr = addr;
      r.dom = dom;
      r.data = data;
      r.be = (op == REF_READ || op == REF_CLEAN_INV) ? '0 : be;
      r.beats = req_beats(op);
      return r;
    endfunction

    function line_t rand_line();
      line_t l;
      for (int i = 0; i < 16; i++) l[32*i+:32] = $urandom;
      return l;
    endfunction

    function line_be_t rand_be();
      line_be_t b;
      case ($urandom_range(3))
        0: b = '1;
        1: b = {$urandom, $urandom};
        2: b = 64'hFFFFFFFF << (32 * $urandom_range(1));
        default: b = 64'h1 << $urandom_range(63);
      endcase
      return b;
    endfunction

    task drive_loop();
      ref_req r;
      int epoch;
      bit aborted;
      forever begin
        if (!vif.rst_n || drv_q.size() == 0) begin
          vif.req_valid <= 0;
          @(posedge vif.clk);
          continue;
        end
        r = drv_q[0];
        epoch = drv_epoch;
        aborted = 0;
        for (int b = 0; b < r.beats && !aborted; b++) begin
          if (gap_pct > 0 && $urandom_range(99) < gap_pct) begin
            vif.req_valid <= 0;
            repeat ($urandom_range(gap_max, 1)) @(posedge vif.clk);
          end

          // A reset during the gap drops the request before it is shown
          if (epoch != drv_epoch) begin
            aborted = 1;
            break;
          end
          vif.req_valid <= 1;
          vif.req_op <= op_e'(r.op);
          vif.req_addr <= r.addr;
          vif.req_domain <= r.dom;
          vif.req_id <= r.id;
          vif.req_data <= (b < 2) ? r.data[256*b+:256] : {8{$urandom}};
          vif.req_be <= (b < 2) ? r.be[32*b+:32] : $urandom;
          vif.req_last <= (b == r.beats - 1);
          do @(posedge vif.clk); while (!vif.req_ready && epoch == drv_epoch);
          if (epoch != drv_epoch) aborted = 1;
          else if (b == 0) on_accept(r);
        end
        vif.req_valid <= 0;
        if (!aborted) void'(drv_q.pop_front());
      end
    endtask

    function int alloc_id();
      for (int i = 0; i < 256; i++) if (!inflight.exists(i)) return i;
      return -1;
    endfunction

    // Queues a request; waits only for a free requester tag
    task send(ref_req r);
      int id;
      id = alloc_id();
      while (id < 0) begin
        @(posedge vif.clk);
        id = alloc_id();
      end
      r.id = 8'(id);
      r.exp_beats = rsp_beats(r.op);
      if (r.malformed) r.exp_status = ST_REQ_ERR;
      inflight[id] = r;
      drv_q.push_back(r);
    endtask

    // -------------------------------------------------------------------------
    // Expectations at acceptance
    // -------------------------------------------------------------------------

    function line_t shadow_line(ref_addr_t addr);
      if (shadow.exists(addr)) return shadow[addr];
      return mem_init(addr, salt);
    endfunction

    function void on_accept(ref_req r);
      r.accept_cycle = vif.cycle;
      r.seq = next_seq++;
      addr_order[r.addr].push_back(r.seq);
      if (serial_mode || r.malformed) return;
      touched[r.dom][r.addr] = 1;
      if (!owner.exists(r.addr)) owner[r.addr] = r.dom;
      if (err_line.exists(r.addr)) begin
        r.exp_check = CHECK_ERR_LINE;
        return;
      end
      if (owner[r.addr] == r.dom) begin
        case (r.op)
          REF_READ: begin
            r.exp_data = shadow_line(r.addr);
            r.exp_check = CHECK_EXACT;
          end
          REF_WRITE, REF_STASH: shadow[r.addr] = merge(shadow_line(r.addr), r.data, r.be);
          default: ;
        endcase
      end else begin
        if (r.op == REF_WRITE || r.op == REF_STASH)
          fail($sformatf("stimulus wrote %011h from a domain that does not own it", r.addr));
        if (r.op == REF_READ) r.exp_check = CHECK_HISTORY;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Response monitor
    // -------------------------------------------------------------------------

    task ready_loop();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) vif.rsp_ready <= 0;
        else vif.rsp_ready <= (rsp_ready_pct >= 100) || ($urandom_range(99) < rsp_ready_pct);
      end
    endtask

    // A line with injected memory errors may be answered MEM_ERR, so its owner's
    // copy follows the responses, which leave in request order for one address.
    // A line whose writes fail holds undefined data after a failed write-back,
    // so its owner may read any version it wrote or memory held.
    function void check_err_line(ref_req r);
      line_t versions[$];
      bit found;
      if (r.rsp_status !== ST_OKAY && r.rsp_status !== ST_MEM_ERR) begin
        fail($sformatf("status %0d on a line with memory errors: %s", r.rsp_status, r.show()));
        return;
      end
      if (r.rsp_status == ST_MEM_ERR) begin
        err_rsp_count++;
        return;
      end
      if (owner[r.addr] != r.dom) begin
        if (r.op == REF_READ && !mem.in_history(r.addr, r.rsp_data))
          fail($sformatf("data never held by memory (isolation): %s", r.show()));
        return;
      end
      if (err_versions.exists(r.addr)) versions = err_versions[r.addr];
      case (r.op)
        REF_WRITE, REF_STASH: begin
          shadow[r.addr] = merge(shadow_line(r.addr), r.data, r.be);
          versions.push_back(shadow[r.addr]);
          err_versions[r.addr] = versions;
        end
        REF_READ: begin
          err_read_checks++;
          if (!mem.wr_err.exists(r.addr)) begin
            if (r.rsp_data !== shadow_line(r.addr))
              fail($sformatf("data mismatch: %s\n  seen     %0128h\n  expected %0128h", r.show(),
                             r.rsp_data, shadow_line(r.addr)));
          end else begin
            found = mem.in_history(r.addr, r.rsp_data);
            foreach (versions[i]) if (versions[i] == r.rsp_data) found = 1;
            if (!found)
              fail($sformatf("data neither written by the owner nor held by memory: %s",
                             r.show()));
          end
        end
        default: ;
      endcase
    endfunction

    function void check_response(ref_req r);
      if (r.exp_check == CHECK_ERR_LINE) begin
        check_err_line(r);
        return;
      end
      if (r.rsp_status !== r.exp_status) begin
        fail($sformatf("status %0d, expected %0d: %s", r.rsp_status, r.exp_status, r.show()));
        return;
      end
      if (r.exp_status != ST_OKAY) return;
      if (r.exp_check == CHECK_EXACT && r.rsp_data !== r.exp_data)
        fail($sformatf("data mismatch: %s\n  seen     %0128h\n  expected %0128h", r.show(),
                       r.rsp_data, r.exp_data));
      if (r.exp_check == CHECK_HISTORY && !mem.in_history(r.addr, r.rsp_data))
        fail($sformatf("data never held by memory (isolation): %s", r.show()));
    endfunction

    task monitor_loop();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          rsp_hold = 0;
          aw_hs_cycle.delete();
          wr_outstanding = 0;
        end else begin
          if (rsp_hold &&
              (!vif.rsp_valid || {vif.rsp_id, vif.rsp_status, vif.rsp_data, vif.rsp_last} != rsp_hold_val))
            fail("response beat changed before it was taken");
          rsp_hold = vif.rsp_valid && !vif.rsp_ready;
          rsp_hold_val = {vif.rsp_id, vif.rsp_status, vif.rsp_data, vif.rsp_last};

          if (vif.rsp_valid && inflight.exists(vif.rsp_id) && inflight[vif.rsp_id].first_valid_cycle < 0)
            inflight[vif.rsp_id].first_valid_cycle = vif.cycle;

          if (vif.adm_fire && !vif.adm_replay && inflight.exists(vif.adm_id) &&
              inflight[vif.adm_id].seq != 0)
            adm_cycle[inflight[vif.adm_id].seq] = vif.cycle;

          // First replay grant, after a wait for a write-back entry or behind
          // an older miss of the address
          if (vif.adm_fire && vif.adm_replay && inflight.exists(vif.adm_id) &&
              inflight[vif.adm_id].seq != 0 && !replay_cycle.exists(inflight[vif.adm_id].seq))
            replay_cycle[inflight[vif.adm_id].seq] = vif.cycle;

          write_trip();

          // First decision output of a granted request, as a record to the
          // trackers or as a data command
          if (vif.dec_fire) note_decision(vif.dec_id);
          if (vif.dcmd_fire) note_decision(vif.dcmd_id);

          if (vif.rsp_valid && vif.rsp_ready) on_rsp_beat();
        end
      end
    endtask

    function void write_trip();
      longint trip;
      if (vif.axi_bvalid && vif.axi_bready && aw_hs_cycle.exists(int'(vif.axi_bid))) begin
        trip = vif.cycle - aw_hs_cycle[int'(vif.axi_bid)];
        aw_hs_cycle.delete(int'(vif.axi_bid));
        wr_outstanding--;
        if (wr_trip_count == 0 || trip < wr_trip_min) wr_trip_min = trip;
        if (wr_trip_count == 0 || trip > wr_trip_max) wr_trip_max = trip;
        wr_trip_count++;
      end
      if (vif.axi_awvalid && vif.axi_awready) begin
        aw_hs_cycle[int'(vif.axi_awid)] = vif.cycle;
        wr_outstanding++;
      end
    endfunction

    function void clear_write_trips();
      wr_trip_min = 0;
      wr_trip_max = 0;
      wr_trip_count = 0;
    endfunction

    function void note_decision(id_t id);
      longint seq;
      if (!inflight.exists(id)) return;
      seq = inflight[id].seq;
      if (seq != 0 && adm_cycle.exists(seq) && !dec_cycle.exists(seq)) dec_cycle[seq] = vif.cycle;
      if (seq != 0 && adm_cycle.exists(seq)) dec_last_cycle[seq] = vif.cycle;
    endfunction

    function void on_rsp_beat();
      ref_req r;
      if (!$isunknown(vif.rsp_id) && inflight.exists(vif.rsp_id)) r = inflight[vif.rsp_id];
      if (r == null || r.seq == 0) begin
        fail($sformatf("response with unknown or unaccepted id %0d", vif.rsp_id));
        return;
      end
      if (rsp_open != null && rsp_open != r) begin
        fail($sformatf("response id %0d interleaved with open response id %0d", vif.rsp_id,
                       rsp_open.id));
      end
      if (rsp_beats_total == 0) rsp_first_cycle = vif.cycle;
      rsp_beats_total++;
      rsp_last_cycle = vif.cycle;
      if (r.rsp_seen == 0) begin
        if (addr_order[r.addr].size() == 0 || addr_order[r.addr][0] != r.seq)
          fail($sformatf("per-address order broken: %s answered before older request", r.show()));
        r.rsp_status = vif.rsp_status;
      end else if (vif.rsp_status !== r.rsp_status) begin
        fail($sformatf("status differs between beats: %s", r.show()));
      end
      if (r.rsp_seen < 2) r.rsp_data[256*r.rsp_seen+:256] = vif.rsp_data;
      r.rsp_seen++;
      if (vif.rsp_last !== (r.rsp_seen == r.exp_beats))
        fail($sformatf("last flag on beat %0d of %0d: %s", r.rsp_seen, r.exp_beats, r.show()));
      if (vif.rsp_last || r.rsp_seen >= r.exp_beats) begin
        rsp_open = null;
        check_response(r);
        r.done = 1;
        r.done_cycle = vif.cycle;
        rsp_count++;
        done_log.push_back(vif.cycle);
        if (addr_order[r.addr].size() > 0 && addr_order[r.addr][0] == r.seq)
          void'(addr_order[r.addr].pop_front());
        inflight.delete(int'(vif.rsp_id));
      end else begin
        rsp_open = r;
      end
    endfunction

    // -------------------------------------------------------------------------
    // APB master
    // -------------------------------------------------------------------------

    task apb_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                              output logic [31:0] rdata, output bit err,
                              input logic [3:0] strb = 4'hF);
      int waits;
      vif.apb_psel <= 1;
      vif.apb_penable <= 0;
      vif.apb_pwrite <= write;
      vif.apb_paddr <= addr;
      vif.apb_pwdata <= wdata;
      vif.apb_pstrb <= write ? strb : 4'h0;
      vif.apb_pprot <= 3'b000;
      @(posedge vif.clk);
      vif.apb_penable <= 1;
      waits = 0;
      @(posedge vif.clk);
      while (!vif.apb_pready && waits < 16) begin
        waits++;
        @(posedge vif.clk);
      end
      if (waits != 0) fail($sformatf("APB access to %04h took %0d wait states", addr, waits));
      rdata = vif.apb_prdata;
      err = vif.apb_pslverr;
      vif.apb_psel <= 0;
      vif.apb_penable <= 0;
    endtask

    task apb_write(logic [15:0] addr, logic [31:0] data, bit expect_err = 0);
      logic [31:0] rdata;
      bit err;
      apb_access(1, addr, data, rdata, err);
      if (err != expect_err)
        fail($sformatf("APB write %04h=%08h: PSLVERR %0d, expected %0d", addr, data, err,
                       expect_err));
    endtask

    task apb_read(logic [15:0] addr, output logic [31:0] data);
      bit err;
      apb_access(0, addr, '0, data, err);
      if (err) fail($sformatf("APB read %04h: PSLVERR", addr));
    endtask

    task apb_expect(logic [15:0] addr, logic [31:0] value, logic [31:0] mask = '1);
      logic [31:0] data;
      apb_read(addr, data);
      if ((data & mask) !== (value & mask))
        fail($sformatf("APB %04h reads %08h, expected %08h (mask %08h)", addr, data, value, mask));
    endtask

    // -------------------------------------------------------------------------
    // Key source
    // -------------------------------------------------------------------------

    task load_keys();
      logic [31:0] words[6];
      words[0] = key_skew0[31:0];
      words[1] = key_skew0[63:32];
      words[2] = key_skew1[31:0];
      words[3] = key_skew1[63:32];
      words[4] = key_gen[31:0];
      words[5] = key_gen[63:32];
      for (int i = 0; i < 6; i++) apb_write(REG_KEY_SKEW0_LO + 16'(4 * i), words[i]);
      apb_write(REG_KEY_COMMIT, 32'h1);
      model.set_keys(key_skew0, key_skew1, key_gen);
    endtask

    // -------------------------------------------------------------------------
    // Reset and bring-up
    // -------------------------------------------------------------------------

    function void clear_tb_state();
      drv_epoch++;
      drv_q.delete();
      inflight.delete();
      addr_order.delete();
      rsp_open = null;
    endfunction

    // The slice may still complete a transfer at the edge that samples reset, so the
    // testbench state is cleared one edge later.
    task assert_reset(int cycles);
      vif.rst_n <= 0;
      vif.req_valid <= 0;
      vif.apb_psel <= 0;
      vif.apb_penable <= 0;
      drv_epoch++;
      @(posedge vif.clk);
      clear_tb_state();
      repeat (cycles) @(posedge vif.clk);
      clear_tb_state();
      model.reset();
      foreach (spec_part_min[p]) begin
        spec_part_min[p] = 0;
        spec_part_max[p] = TRACKERS;
      end
      vif.rst_n <= 1;
      reset_release_cycle = vif.cycle + 1;
    endtask

    // Waits for the request port after the clear and key load
    task wait_port_ready();
      longint limit;
      limit = vif.cycle + SETS + 8 + 200;
      while (!vif.req_ready) begin
        if (vif.cycle > limit) begin
          fail("request port not ready after reset, clear and key load");
          finish_test();
        end
        @(posedge vif.clk);
      end
    endtask

    task bring_up();
      assert_reset(8);
      load_keys();
      wait_port_ready();
      apb_expect(REG_STATUS, 32'h3, 32'h3);
    endtask

    // -------------------------------------------------------------------------
    // Completion and serialized checks
    // -------------------------------------------------------------------------

    task wait_idle(longint timeout = 20000);
      longint limit;
      limit = vif.cycle + timeout;
      while (drv_q.size() != 0 || inflight.size() != 0 || !mem.quiet()) begin
        if (vif.cycle > limit) begin
          fail($sformatf("no completion in %0d cycles: %0d queued, %0d in flight", timeout,
                         drv_q.size(), inflight.size()));
          foreach (inflight[i]) $display("  in flight: %s", inflight[i].show());
          finish_test();
        end
        @(posedge vif.clk);
      end
      repeat (4) @(posedge vif.clk);
    endtask

    task wait_done(ref_req r, longint timeout = 20000);
      longint limit;
      limit = vif.cycle + timeout;
      while (!r.done) begin
        if (vif.cycle > limit) begin
          fail($sformatf("no response in %0d cycles: %s", timeout, r.show()));
          finish_test();
        end
        @(posedge vif.clk);
      end
    endtask

    // -------------------------------------------------------------------------
    // Throughput and latency figures
    // -------------------------------------------------------------------------

    // Lines per cycle between response first + skip and response first + count - skip
    function real steady_rate(int first, int count, int skip = 100);
      longint start;
      longint stop;
      if (count <= 2 * skip || done_log.size() < first + count) return 0.0;
      start = done_log[first+skip-1];
      stop = done_log[first+count-skip-1];
      if (stop <= start) return 0.0;
      return real'(count - 2 * skip) / real'(stop - start);
    endfunction

    // Opens the monitor window between two response counts of the run
    task window_between(int first, int count, int skip = 100);
      while (done_log.size() < first + skip) @(posedge vif.clk);
      vif.mon_window <= 1;
      while (done_log.size() < first + count - skip) @(posedge vif.clk);
      vif.mon_window <= 0;
    endtask

    task tracker_report();
      vif.mon_window <= 0;
      vif.mon_report <= 1;
      repeat (2) @(posedge vif.clk);
      vif.mon_report <= 0;
      @(posedge vif.clk);
    endtask

    // Cycles from admission grant to the first response beat
    function longint hit_latency(ref_req r);
      if (!adm_cycle.exists(r.seq) || r.first_valid_cycle < 0) return -1;
      return r.first_valid_cycle - adm_cycle[r.seq];
    endfunction

    function longint percentile(longint values[$], int pct);
      longint sorted[$];
      int index;
      if (values.size() == 0) return -1;
      sorted = values;
      sorted.sort();
      index = (values.size() * pct + 99) / 100 - 1;
      if (index < 0) index = 0;
      return sorted[index];
    endfunction

    function void compare_axi(ref_req r, ref_pred p);
      ref_addr_t seen_reads[$];
      int found;
      seen_reads = mem.ar_log;
      foreach (p.reads[i]) begin
        found = -1;
        foreach (seen_reads[j]) if (found < 0 && seen_reads[j] == p.reads[i]) found = j;
        if (found < 0) fail($sformatf("expected AXI read of %011h missing: %s", p.reads[i], r.show()));
        else seen_reads.delete(found);
      end
      foreach (seen_reads[j]) fail($sformatf("unexpected AXI read of %011h: %s", seen_reads[j], r.show()));

      if (mem.aw_log.size() != p.writes.size())
        fail($sformatf("%0d AXI writes, expected %0d: %s", mem.aw_log.size(), p.writes.size(),
                       r.show()));
      foreach (p.writes[i]) begin
        found = -1;
        foreach (mem.aw_log[j]) if (found < 0 && mem.aw_log[j] == p.writes[i]) found = j;
        if (found < 0) begin
          fail($sformatf("expected AXI write of %011h missing: %s", p.writes[i], r.show()));
        end else begin
          if (mem.aw_strb_log[found] != p.write_strb[i])
            fail($sformatf("write of %011h strobes %016h, expected %016h", p.writes[i],
                           mem.aw_strb_log[found], p.write_strb[i]));
          else if (merge('0, mem.aw_data_log[found], p.write_strb[i]) !=
                   merge('0, p.write_data[i], p.write_strb[i]))
            fail($sformatf("write of %011h carries wrong data", p.writes[i]));
        end
      end
    endfunction

    // Write-backs may leave the slice after the response, so a serialized request
    // completes once memory has seen every predicted transfer and stayed quiet.
    task wait_axi(ref_pred p, longint timeout = 4000);
      longint limit;
      int quiet_cycles;
      limit = vif.cycle + timeout;
      quiet_cycles = 0;
      while (quiet_cycles < 16) begin
        @(posedge vif.clk);
        if (mem.quiet() && mem.aw_log.size() >= p.writes.size() &&
            mem.ar_log.size() >= p.reads.size())
          quiet_cycles++;
        else
          quiet_cycles = 0;
        if (vif.cycle > limit) begin
          fail($sformatf("memory transfers incomplete after %0d cycles: %0d of %0d writes, %0d of %0d reads",
                         timeout, mem.aw_log.size(), p.writes.size(), mem.ar_log.size(),
                         p.reads.size()));
          return;
        end
      end
    endtask

    // One request, predicted by the model and checked at every port
    task serial(ref_req r);
      ref_pred p;
      serial_mode = 1;
      p = model.predict(r);
      r.pred = p;
      r.exp_status = p.status;
      r.exp_check = p.check_data ? CHECK_EXACT : CHECK_NONE;
      r.exp_data = p.data;
      mem.clear_logs();
      send(r);
      wait_done(r);
      wait_idle();
      wait_axi(p);
      compare_axi(r, p);
      if (debug_counters) show_counters();
    endtask

    task show_counters();
      logic [31:0] values[13];
      for (int i = 0; i < 12; i++) apb_read(REG_CNT_HITS + 16'(4 * i), values[i]);
      $display("slice counters: hits %0d misses %0d installs %0d evictions %0d writebacks %0d conflicts %0d uncached %0d errors %0d stashes %0d",
               values[0], values[1], values[2], values[3],
               values[4], values[7], values[8], values[10], values[11]);
      $display("model counters: hits %0d misses %0d installs %0d evictions %0d writebacks %0d conflicts %0d uncached %0d errors %0d stashes %0d",
               model.cnt_hits, model.cnt_misses, model.cnt_installs, model.cnt_evictions,
               model.cnt_writebacks, model.cnt_conflicts, model.cnt_uncached,
               model.cnt_mem_errors, model.cnt_stashes);
    endtask

    task serial_read(ref_addr_t addr, ref_dom_t dom);
      serial(mk(REF_READ, addr, dom));
    endtask

    task serial_write(ref_addr_t addr, ref_dom_t dom, line_t data, line_be_t be = '1);
      serial(mk(REF_WRITE, addr, dom, data, be));
    endtask

    // Memory image of the model against the memory model
    function void compare_memory();
      foreach (model.mem[a])
        if (mem.read_line(a) !== model.mem[a])
          fail($sformatf("memory at %011h differs from the model", a));
      foreach (mem.mem[a])
        if (mem.mem[a] !== model.mem_line(a))
          fail($sformatf("memory at %011h written unexpectedly", a));
    endfunction

    task check_counters();
      apb_expect(REG_CNT_INSTALLS, 32'(model.cnt_installs));
      apb_expect(REG_CNT_EVICTIONS, 32'(model.cnt_evictions));
      apb_expect(REG_CNT_WRITEBACKS, 32'(model.cnt_writebacks));
      apb_expect(REG_CNT_CONFLICTS, 32'(model.cnt_conflicts));
      apb_expect(REG_CNT_UNCACHED, 32'(model.cnt_uncached));
      apb_expect(REG_CNT_STASHES, 32'(model.cnt_stashes));
      apb_expect(REG_CNT_MEM_ERRORS, 32'(model.cnt_mem_errors));
      if (model.hitmiss_known) begin
        apb_expect(REG_CNT_HITS, 32'(model.cnt_hits));
        apb_expect(REG_CNT_MISSES, 32'(model.cnt_misses));
      end
    endtask

    // Cleans every touched pair and compares owned lines with memory
    task flush_and_compare();
      serial_mode = 0;
      foreach (touched[d, a]) send(mk(REF_CLEAN_INV, a, d));
      wait_idle(200000);
      foreach (shadow[a])
        if (mem.read_line(a) !== shadow[a])
          fail($sformatf("memory at %011h after clean-invalidate differs from domain %0d data", a,
                         owner[a]));
    endtask

    // -------------------------------------------------------------------------
    // Configuration writes mirrored into the model
    // -------------------------------------------------------------------------

    task set_mode(int usable_ways, bit tie_skew1, int reloc_attempts = 0);
      apb_write(REG_MODE, {23'd0, tie_skew1, 2'd0, 2'(reloc_attempts), 4'(usable_ways)});
      model.set_mode(usable_ways, reloc_attempts, tie_skew1);
    endtask

    task set_regions(int part, logic [15:0] bitmap);
      // Region walker: a region removed earlier can be added once its walk ends
      logic [31:0] status;
      int polls;
      if ((bitmap & ~model.part_regions[part]) != '0) begin
        polls = 0;
        apb_read(REG_STATUS, status);
        while (status[4] && polls < 100000) begin
          polls++;
          repeat (8) @(posedge vif.clk);
          apb_read(REG_STATUS, status);
        end
        if (status[4]) fail("STATUS.WALK_BUSY stays set before a region is added");
      end
      apb_write(REG_PART_REGIONS + 16'(16 * part), {16'd0, bitmap});
      model.part_regions[part] = bitmap;
    endtask

    task set_domain_part(int dom, int part);
      apb_write(REG_DOMAIN_PART + 16'(4 * dom), 32'(part));
      model.domain_part[dom] = 4'(part);
    endtask

    task set_memory(int latency, int ready_pct = 100, bit reorder = 0);
      mem.rd_latency = latency;
      mem.wr_latency = latency;
      mem.arready_pct = ready_pct;
      mem.awready_pct = ready_pct;
      mem.wready_pct = ready_pct;
      mem.rvalid_pct = ready_pct;
      mem.bvalid_pct = ready_pct;
      mem.reorder = reorder;
    endtask

    function void add_read_error(ref_addr_t a);
      mem.rd_err[a] = 1;
      model.rd_err[a] = 1;
    endfunction

    function void add_write_error(ref_addr_t a);
      mem.wr_err[a] = 1;
      model.wr_err[a] = 1;
    endfunction

    // The next count reads or writes of the line fail, in memory and the model
    function void fail_next_reads(ref_addr_t a, int unsigned count = 1);
      mem.fail_reads(a, count);
      model.rd_fail_left[a] = count;
    endfunction

    function void fail_next_writes(ref_addr_t a, int unsigned count = 1);
      mem.fail_writes(a, count);
      model.wr_fail_left[a] = count;
    endfunction

    // -------------------------------------------------------------------------
    // Address helpers
    // -------------------------------------------------------------------------

    function ref_addr_t rand_addr();
      return {$urandom, $urandom} & 42'h3FF_FFFF_FFFF;
    endfunction

    // Distinct addresses drawn from a small pool
    function ref_addr_t pool_addr(int base, int index);
      return 42'(64'h1000_0000 * (base + 1) + index * 64'h10_0003);
    endfunction

    // -------------------------------------------------------------------------
    // Tests
    // -------------------------------------------------------------------------

    `include "dbl_tests_basic.svh"
    `include "dbl_tests_random.svh"
    `include "dbl_tests_perf.svh"
    `include "dbl_tests_review.svh"
    `include "dbl_tests_tracker.svh"
    `include "dbl_tests_wbb.svh"
    `include "dbl_tests_stats.svh"
    `include "dbl_tests_conflict.svh"
    `include "dbl_tests_part.svh"
    `include "dbl_tests_refresh.svh"
    `include "dbl_tests_mixed.svh"
    `include "dbl_tests_cover.svh"
    `include "dbl_tests_miss.svh"
    `include "dbl_tests_model.svh"
    `include "dbl_tests_resv.svh"
    `include "dbl_tests_order.svh"
    `include "dbl_tests_drain.svh"
    `include "dbl_tests_stream.svh"
    `include "dbl_tests_walk_err.svh"
    `include "dbl_tests_walk_fail.svh"

    task run_test(string name);
      case (name)
        "smoke":                 test_smoke();
        "rw_basic":              test_rw_basic();
        "evict_clean":           test_evict(0);
        "evict_dirty":           test_evict(1);
        "merge":                 test_merge();
        "clean_inv":             test_clean_inv();
        "stash":                 test_stash();
        "mem_read_err":          test_mem_read_err();
        "mem_write_err":         test_mem_write_err();
        "malformed":             test_malformed();
        "registers":             test_registers();
        "perm_vectors":          test_perm_vectors();
        "backpressure":          test_backpressure();
        "reset_mid_traffic":     test_reset_mid_traffic();
        "random_serial":         test_random_serial();
        "random_concurrent":     test_random_concurrent();
        "two_domains_same_addr": test_two_domains_same_addr();
        "lat_hit":               test_lat_hit();
        "bw_hits":               test_bw_hits();
        "miss_stream":           test_miss_stream();
        "dirty_miss_stream":     test_dirty_miss_stream();
        default: begin
          bit found;
          run_review_test(name, found);
          if (!found) run_tracker_test(name, found);
          if (!found) run_wbb_test(name, found);
          if (!found) run_stats_test(name, found);
          if (!found) run_conflict_test(name, found);
          if (!found) run_part_test(name, found);
          if (!found) run_refresh_test(name, found);
          if (!found) run_mixed_test(name, found);
          if (!found) run_cover_test(name, found);
          if (!found) run_miss_test(name, found);
          if (!found) run_model_test(name, found);
          if (!found) run_resv_test(name, found);
          if (!found) run_order_test(name, found);
          if (!found) run_drain_test(name, found);
          if (!found) run_stream_test(name, found);
          if (!found) run_walk_err_test(name, found);
          if (!found) run_walk_fail_test(name, found);
          if (!found) begin
            fail($sformatf("unknown test %s", name));
            finish_test();
          end
        end
      endcase
    endtask

    // -------------------------------------------------------------------------
    // Main
    // -------------------------------------------------------------------------

    function new(virtual dbl_tb_if tb_if, mem_state mem_model);
      vif = tb_if;
      mem = mem_model;
      errors = 0;
      error_limit = 10;
      figures_missed = 0;
      next_seq = 1;
      drv_epoch = 0;
      gap_pct = 0;
      gap_max = 3;
      rsp_ready_pct = 100;
      serial_mode = 1;
      traffic_stop = 0;
      rsp_open = null;
      rsp_beats_total = 0;
      rsp_first_cycle = 0;
      rsp_last_cycle = 0;
      rsp_count = 0;
      err_rsp_count = 0;
      err_read_checks = 0;
      rsp_hold = 0;
      rsp_hold_val = '0;
      reset_cycles_seen = 0;
      reset_output_seen = 0;
      reset_release_cycle = 0;
      wr_outstanding = 0;
      clear_write_trips();
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      if (!$value$plusargs("CYCLES=%d", budget)) budget = 1000000;
      debug_counters = $test$plusargs("DEBUG_COUNTERS");
      void'($urandom(seed));

      // Keys and memory contents are fixed by the seed
      salt = mix64(64'(seed) ^ 64'h5A17_0000_0000_0000);
      key_skew0 = mix64(64'(seed) * 3 + 1);
      key_skew1 = mix64(64'(seed) * 3 + 2);
      key_gen = mix64(64'(seed) * 3 + 3);
      mem.salt = salt;
      model = new(salt);
    endfunction

    task run();
      fork
        drive_loop();
        monitor_loop();
        ready_loop();
        check_loop();
      join_none
      $display("TEST %s seed %0d sets %0d ways %0d entries %0d", test_name, seed, SETS, WAYS,
               ENTRIES);
      run_test(test_name);
      wait_idle();
      finish_test();
    endtask

  endclass

endpackage
