// =============================================================================
// tb_dbl_csr.sv
// Unit testbench of the register block
// =============================================================================

`timescale 1ns / 1ps

module tb;
  import dbl_pkg::*;

  // ---------------------------------------------------------------------------
  // Build figures
  // ---------------------------------------------------------------------------

`ifdef DBL_CFG_FORMAL
  localparam int unsigned EXP_SETS_LOG2 = 2;
  localparam int unsigned EXP_WAYS = 3;
  localparam int unsigned EXP_ENTRIES_LOG2 = 4;
  localparam int unsigned EXP_TRACKERS = 4;
`elsif DBL_CFG_LAYOUT
  localparam int unsigned EXP_SETS_LOG2 = 7;
  localparam int unsigned EXP_WAYS = 12;
  localparam int unsigned EXP_ENTRIES_LOG2 = 11;
  localparam int unsigned EXP_TRACKERS = 32;
`else
  localparam int unsigned EXP_SETS_LOG2 = 11;
  localparam int unsigned EXP_WAYS = 12;
  localparam int unsigned EXP_ENTRIES_LOG2 = 15;
  localparam int unsigned EXP_TRACKERS = 32;
`endif

  localparam int unsigned EXP_USABLE_MIN = (EXP_WAYS < 8) ? EXP_WAYS : 8;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                              clk;
  logic                              rst_n;
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic    [APB_ADDR_W-1:0]          paddr;
  logic    [APB_DATA_W-1:0]          pwdata;
  logic    [           3:0]          pstrb;
  logic    [APB_DATA_W-1:0]          prdata;
  logic                              pready;
  logic                              pslverr;
  part_t   [   DOMAINS-1:0]          dom_part;
  bitmap_t [PARTITIONS-1:0]          part_bitmap;
  logic    [PARTITIONS-1:0][    3:0] part_weight;
  logic    [PARTITIONS-1:0][TRK_W:0] part_min;
  logic    [PARTITIONS-1:0][TRK_W:0] part_max;
  waycnt_t                           usable_ways;
  logic    [           1:0]          reloc_attempts;
  logic                              tie_skew1;
  logic    [     CNT_W-1:0]          conflict_threshold;
  logic                              key_wr;
  logic    [           2:0]          key_word;
  logic    [          31:0]          key_data;
  logic                              key_commit;
  logic                              keys_valid;
  logic                              shadow_committed;
  logic                              clear_done;
  events_t                           events;
  logic                              rd_err;
  logic                              wr_err;
  addr_t                             wr_err_addr;
  logic                              malformed;
  logic                              irq;
  logic                              refresh_cmd;
  logic                              refresh_busy;
  logic                              key_request;
  logic                              walk_all;
  logic                              walk_busy;
  logic    [     CNT_W-1:0]          conflict_count;
  logic                              dom_cnt_rd_valid;
  dom_t                              dom_cnt_rd_dom;
  logic                              dom_cnt_rsp_valid;
  logic    [     CNT_W-1:0]          dom_cnt_rsp_data;
  logic    [MISS_ENTRIES-1:0]        fill_valid;
  fptr_t   [MISS_ENTRIES-1:0]        fill_fptr;
  logic                              walk_rd_valid;
  logic                              walk_rd_ready;
  fptr_t                             walk_rd_fptr;
  logic                              walk_rsp_valid;
  logic                              walk_rsp_line;
  addr_t                             walk_rsp_addr;
  dom_t                              walk_rsp_dom;
  logic                              walk_op_valid;
  logic                              walk_op_ready;
  addr_t                             walk_op_addr;
  dom_t                              walk_op_dom;
  logic                              walk_op_done;
  logic    [PARTITIONS-1:0]          part_hold;

  dbl_csr u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_apb_psel          (psel),
      .i_apb_penable       (penable),
      .i_apb_pwrite        (pwrite),
      .i_apb_paddr         (paddr),
      .i_apb_pwdata        (pwdata),
      .i_apb_pstrb         (pstrb),
      .i_apb_pprot         (3'b000),
      .o_apb_prdata        (prdata),
      .o_apb_pready        (pready),
      .o_apb_pslverr       (pslverr),
      .o_dom_part          (dom_part),
      .o_part_bitmap       (part_bitmap),
      .o_part_weight       (part_weight),
      .o_part_min          (part_min),
      .o_part_max          (part_max),
      .o_usable_ways       (usable_ways),
      .o_reloc_attempts    (reloc_attempts),
      .o_tie_skew1         (tie_skew1),
      .o_conflict_threshold(conflict_threshold),
      .o_key_wr            (key_wr),
      .o_key_word          (key_word),
      .o_key_data          (key_data),
      .o_key_commit        (key_commit),
      .i_keys_valid        (keys_valid),
      .i_shadow_committed  (shadow_committed),
      .o_refresh_cmd       (refresh_cmd),
      .i_refresh_busy      (refresh_busy),
      .i_key_request       (key_request),
      .i_walk_all          (walk_all),
      .o_walk_busy         (walk_busy),
      .i_conflict_count    (conflict_count),
      .o_dom_cnt_rd_valid  (dom_cnt_rd_valid),
      .o_dom_cnt_rd_dom    (dom_cnt_rd_dom),
      .i_dom_cnt_rsp_valid (dom_cnt_rsp_valid),
      .i_dom_cnt_rsp_data  (dom_cnt_rsp_data),
      .i_fill_valid        (fill_valid),
      .i_fill_fptr         (fill_fptr),
      .o_walk_rd_valid     (walk_rd_valid),
      .i_walk_rd_ready     (walk_rd_ready),
      .o_walk_rd_fptr      (walk_rd_fptr),
      .i_walk_rsp_valid    (walk_rsp_valid),
      .i_walk_rsp_line     (walk_rsp_line),
      .i_walk_rsp_addr     (walk_rsp_addr),
      .i_walk_rsp_dom      (walk_rsp_dom),
      .o_walk_op_valid     (walk_op_valid),
      .i_walk_op_ready     (walk_op_ready),
      .o_walk_op_addr      (walk_op_addr),
      .o_walk_op_dom       (walk_op_dom),
      .i_walk_op_done      (walk_op_done),
      .o_part_hold         (part_hold),
      .i_clear_done        (clear_done),
      .i_events            (events),
      .i_rd_err            (rd_err),
      .i_wr_err            (wr_err),
      .i_wr_err_addr       (wr_err_addr),
      .i_malformed         (malformed),
      .o_irq               (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Replacement unit stand-in
  // ---------------------------------------------------------------------------

  localparam int unsigned REGION_ENTRIES = ENTRIES / REGIONS;

  bit              ent_valid    [ENTRIES];
  addr_t           ent_addr     [ENTRIES];
  dom_t            ent_dom      [ENTRIES];
  int unsigned     rd_ready_pct;
  int unsigned     op_ready_pct;
  int unsigned     op_delay_max;
  fptr_t           lookup_fptr  [$];
  longint unsigned lookup_due   [$];
  fptr_t           lookups_seen [$];
  logic [CNT_W-1:0] m_dom_cnt   [DOMAINS];
  int unsigned     cnt_delay;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Lookups are answered in order, one to three cycles after the request
  always @(posedge clk) begin
    longint unsigned due;
    if (!rst_n) begin
      lookup_fptr.delete();
      lookup_due.delete();
      walk_rsp_valid <= 1'b0;
      walk_rd_ready  <= 1'b0;
    end else begin
      walk_rsp_valid <= 1'b0;
      if (lookup_due.size() != 0 && lookup_due[0] <= cycle) begin
        walk_rsp_valid <= 1'b1;
        walk_rsp_line  <= ent_valid[lookup_fptr[0]];
        walk_rsp_addr  <= ent_addr[lookup_fptr[0]];
        walk_rsp_dom   <= ent_dom[lookup_fptr[0]];
        void'(lookup_fptr.pop_front());
        void'(lookup_due.pop_front());
      end
      if (walk_rd_valid && walk_rd_ready) begin
        due = cycle + longint'($urandom_range(0, 2));
        if (lookup_due.size() != 0 && lookup_due[$] > due) due = lookup_due[$];
        lookup_fptr.push_back(walk_rd_fptr);
        lookup_due.push_back(due);
        lookups_seen.push_back(walk_rd_fptr);
      end
      walk_rd_ready <= $urandom_range(1, 100) <= rd_ready_pct;
    end
  end

  // Counter reads are answered one to four cycles later
  int unsigned cnt_wait;
  dom_t        cnt_dom;

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_wait          <= 0;
      dom_cnt_rsp_valid <= 1'b0;
    end else begin
      dom_cnt_rsp_valid <= 1'b0;
      if (dom_cnt_rd_valid && cnt_delay == 1) begin
        dom_cnt_rsp_valid <= 1'b1;
        dom_cnt_rsp_data  <= m_dom_cnt[dom_cnt_rd_dom];
      end else if (dom_cnt_rd_valid) begin
        cnt_wait <= cnt_delay - 1;
        cnt_dom  <= dom_cnt_rd_dom;
      end else if (cnt_wait > 1) begin
        cnt_wait <= cnt_wait - 1;
      end else if (cnt_wait == 1) begin
        cnt_wait          <= 0;
        dom_cnt_rsp_valid <= 1'b1;
        dom_cnt_rsp_data  <= m_dom_cnt[cnt_dom];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admission stand-in
  // ---------------------------------------------------------------------------

  addr_t           ops_addr  [$];
  dom_t            ops_dom   [$];
  longint unsigned ops_due   [$];
  int unsigned     ops_taken;
  int unsigned     ops_done;

  // Every taken operation completes after a random delay, one a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      ops_due.delete();
      walk_op_ready <= 1'b0;
      walk_op_done  <= 1'b0;
    end else begin
      walk_op_done <= 1'b0;
      foreach (ops_due[i]) begin
        if (ops_due[i] <= cycle) begin
          ops_due.delete(i);
          walk_op_done <= 1'b1;
          ops_done++;
          break;
        end
      end
      if (walk_op_valid && walk_op_ready) begin
        ops_addr.push_back(walk_op_addr);
        ops_dom.push_back(walk_op_dom);
        ops_due.push_back(cycle + longint'($urandom_range(1, op_delay_max)));
        ops_taken++;
      end
      walk_op_ready <= $urandom_range(1, 100) <= op_ready_pct;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  int unsigned     m_dom_part   [   DOMAINS];
  int unsigned     m_bitmap     [PARTITIONS];
  int unsigned     m_weight     [PARTITIONS];
  int unsigned     m_min        [PARTITIONS];
  int unsigned     m_max        [PARTITIONS];
  int unsigned     m_usable;
  int unsigned     m_reloc;
  int unsigned     m_tie;
  int unsigned     m_threshold;
  int unsigned     m_irq_status;
  int unsigned     m_irq_enable;
  longint unsigned m_err_addr;
  int unsigned     m_count      [        12];
  int unsigned     m_status_in;
  int unsigned     m_walk_pending;
  int unsigned     last_waits;

  int              errors;
  int              checks;

  task automatic model_reset();
    for (int d = 0; d < DOMAINS; d++) m_dom_part[d] = 0;
    for (int p = 0; p < PARTITIONS; p++) begin
      m_bitmap[p] = (p == 0) ? 32'hFFFF : 0;
      m_weight[p] = 1;
      m_min[p]    = 0;
      m_max[p]    = EXP_TRACKERS;
    end
    m_usable     = EXP_WAYS;
    m_reloc      = 0;
    m_tie        = 0;
    m_threshold  = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_err_addr   = 0;
    for (int c = 0; c < 12; c++) m_count[c] = 0;
    m_walk_pending = 0;
  endtask

  function automatic bit mapped(int unsigned addr);
    if (addr <= 32'h24) return 1;
    if (addr >= 32'h40 && addr <= 32'h58) return 1;
    if (addr >= 32'h100 && addr <= 32'h1FC) return 1;
    if (addr >= 32'h400 && addr <= 32'h7FC) return 1;
    if (addr >= 32'h800 && addr <= 32'h82C) return 1;
    if (addr >= 32'hC00 && addr <= 32'hFFC) return 1;
    return 0;
  endfunction

  function automatic bit read_only(int unsigned addr);
    if (addr == 32'h00 || addr == 32'h04 || addr == 32'h10) return 1;
    if (addr == 32'h20 || addr == 32'h24) return 1;
    if (addr >= 32'h800 && addr <= 32'h82C) return 1;
    if (addr >= 32'hC00 && addr <= 32'hFFC) return 1;
    return 0;
  endfunction

  function automatic bit value_legal(int unsigned addr, int unsigned data);
    int unsigned p;
    int unsigned value;
    int unsigned sum;
    if (addr == 32'h08) begin
      value = data & 32'hF;
      return value >= EXP_USABLE_MIN && value <= EXP_WAYS;
    end
    if (addr == 32'h14) return (data & 32'hFFFF_FFFE) == 0;
    if (addr >= 32'h100 && addr <= 32'h1FC) begin
      p = (addr - 32'h100) / 16;
      case ((addr - 32'h100) % 16)
        0: begin
          for (int q = 0; q < PARTITIONS; q++) begin
            if (q != p && (m_bitmap[q] & data & 32'hFFFF) != 0) return 0;
          end
          return (data & ~m_bitmap[p] & m_walk_pending) == 0;
        end
        4: return (data & 32'hF) != 0;
        8: begin
          value = data & 32'h3F;
          sum   = value;
          for (int q = 0; q < PARTITIONS; q++) if (q != p) sum += m_min[q];
          return value <= m_max[p] && sum <= EXP_TRACKERS - 1;
        end
        default: begin
          value = data & 32'h3F;
          return value >= 1 && value <= EXP_TRACKERS && value >= m_min[p];
        end
      endcase
    end
    return 1;
  endfunction

  // Expected response of a write, applied to the model when accepted
  function automatic bit model_write(int unsigned addr, int unsigned data, int unsigned strb);
    int unsigned p;
    if (!mapped(addr) || read_only(addr) || strb != 4'hF || !value_legal(addr, data)) return 1;
    if (addr == 32'h08) begin
      m_usable = data & 32'hF;
      m_reloc  = (data >> 4) & 3;
      m_tie    = (data >> 8) & 1;
    end
    if (addr == 32'h0C) m_threshold = data;
    if (addr == 32'h18) m_irq_status &= ~(data & 32'hF);
    if (addr == 32'h1C) m_irq_enable = data & 32'hF;
    if (addr >= 32'h100 && addr <= 32'h1FC) begin
      p = (addr - 32'h100) / 16;
      case ((addr - 32'h100) % 16)
        0: begin
          m_walk_pending |= m_bitmap[p] & ~data & 32'hFFFF;
          m_bitmap[p] = data & 32'hFFFF;
        end
        4:       m_weight[p] = data & 32'hF;
        8:       m_min[p] = data & 32'h3F;
        default: m_max[p] = data & 32'h3F;
      endcase
    end
    if (addr >= 32'h400 && addr <= 32'h7FC) m_dom_part[(addr-32'h400)/4] = data & 32'hF;
    return 0;
  endfunction

  function automatic int unsigned model_read(int unsigned addr);
    int unsigned p;
    case (addr)
      32'h00: return 32'h4442_4C01;
      32'h04:
      return (EXP_TRACKERS << 24) | (EXP_ENTRIES_LOG2 << 16) | (EXP_WAYS << 8) | EXP_SETS_LOG2;
      32'h08: return (m_tie << 8) | (m_reloc << 4) | m_usable;
      32'h0C: return m_threshold;
      32'h10: return m_status_in | ((m_walk_pending != 0) ? 32'h10 : 0);
      32'h18: return m_irq_status;
      32'h1C: return m_irq_enable;
      32'h20: return int'(m_err_addr[31:0]);
      32'h24: return int'(m_err_addr[41:32]);
      default: ;
    endcase
    if (addr >= 32'h100 && addr <= 32'h1FC) begin
      p = (addr - 32'h100) / 16;
      case ((addr - 32'h100) % 16)
        0:       return m_bitmap[p];
        4:       return m_weight[p];
        8:       return m_min[p];
        default: return m_max[p];
      endcase
    end
    if (addr >= 32'h400 && addr <= 32'h7FC) return m_dom_part[(addr-32'h400)/4];
    if (addr == 32'h81C) return conflict_count;
    if (addr >= 32'h800 && addr <= 32'h82C) return m_count[(addr-32'h800)/4];
    if (addr >= 32'hC00 && addr <= 32'hFFC) return m_dom_cnt[(addr-32'hC00)/4];
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL tb_dbl_csr: %s", what);
      $error("check failed");
    end
  endtask

  task automatic check_outputs(string where);
    bit ok;
    ok = 1;
    for (int d = 0; d < DOMAINS; d++) ok &= (int'(dom_part[d]) == m_dom_part[d]);
    for (int p = 0; p < PARTITIONS; p++) begin
      ok &= (int'(part_bitmap[p]) == m_bitmap[p]);
      ok &= (int'(part_weight[p]) == m_weight[p]);
      ok &= (int'(part_min[p]) == m_min[p]);
      ok &= (int'(part_max[p]) == m_max[p]);
    end
    ok &= (int'(usable_ways) == m_usable) && (int'(reloc_attempts) == m_reloc);
    ok &= (int'(tie_skew1) == m_tie) && (conflict_threshold == m_threshold);
    check(ok, {"table outputs ", where});
    check_quota(where);
  endtask

  // Admission and AR issue rely on these bounds of the quota outputs: every
  // maximum from 1 to TRACKERS, so the entry limit stays within the miss
  // entries, and the minimums summing to at most TRACKERS - 1
  task automatic check_quota(string where);
    int sum;
    bit ok;
    sum = 0;
    ok  = 1;
    for (int p = 0; p < PARTITIONS; p++) begin
      sum += int'(part_min[p]);
      ok &= (part_max[p] >= 1) && (int'(part_max[p]) <= EXP_TRACKERS) && (part_min[p] <= part_max[p]);
    end
    ok &= sum <= EXP_TRACKERS - 1;
    check(ok, {"quota bounds ", where});
  endtask

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  task automatic apb(input bit write, input int unsigned addr, input int unsigned wdata,
                     input int unsigned strb, output int unsigned rdata, output bit err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = wdata;
    pstrb   = 4'(strb);
    @(negedge clk);
    penable    = 1'b1;
    last_waits = 0;
    while (pready !== 1'b1 && rst_n && last_waits < 20) begin
      @(negedge clk);
      last_waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_check(int unsigned addr, int unsigned data, int unsigned strb = 4'hF);
    int unsigned rdata;
    bit err;
    bit exp_err;
    if (addr >= 32'h100 && addr <= 32'h1FC && (addr % 16) == 0) wait_walk_idle();
    exp_err = model_write(addr, data, strb);
    apb(1, addr, data, strb, rdata, err);
    check(err == exp_err, $sformatf("PSLVERR %0d on write of %08x to %04x", err, data, addr));
    check(last_waits == 0 || !rst_n, $sformatf("no wait state on write to %04x", addr));
  endtask

  // Walks run only after the clear, so pending regions are known until then
  task automatic wait_walk_idle();
    int unsigned cycles;
    if (!clear_done) return;
    cycles = 0;
    while (walk_busy && cycles < 200000) begin
      @(negedge clk);
      cycles++;
    end
    check(!walk_busy, "walk ends");
    m_walk_pending = 0;
  endtask

  task automatic read_check(int unsigned addr);
    int unsigned rdata;
    bit err;
    if (addr == 32'h10) wait_walk_idle();
    cnt_delay = $urandom_range(1, 4);
    apb(0, addr, 0, 0, rdata, err);
    check(err == !mapped(addr), $sformatf("PSLVERR %0d on read of %04x", err, addr));
    if (addr >= 32'hC00 && addr <= 32'hFFC) begin
      check(last_waits == cnt_delay || !rst_n, $sformatf(
            "%0d wait states on read of %04x, expected %0d", last_waits, addr, cnt_delay));
    end else begin
      check(last_waits == 0 || !rst_n, $sformatf("no wait state on read of %04x", addr));
    end
    if (mapped(addr)) begin
      check(rdata == model_read(addr), $sformatf(
            "read %04x gave %08x, expected %08x", addr, rdata, model_read(addr)));
    end
  endtask

  task automatic read_all(string where);
    wait_walk_idle();
    for (int unsigned a = 0; a < 32'h1000; a += 4) begin
      if (mapped(a)) read_check(a);
    end
    check_outputs(where);
  endtask

  // ---------------------------------------------------------------------------
  // Key pulse monitor
  // ---------------------------------------------------------------------------

  int unsigned key_pulses;
  int unsigned last_key_word;
  int unsigned last_key_data;
  int unsigned commit_pulses;

  always @(posedge clk) begin
    if (rst_n && key_wr) begin
      key_pulses    <= key_pulses + 1;
      last_key_word <= key_word;
      last_key_data <= key_data;
    end
    if (rst_n && key_commit) commit_pulses <= commit_pulses + 1;
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_values();
    bit ready_low;
    ready_low = 1;
    rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk);
      ready_low &= (pready == 1'b0) && (irq == 1'b0);
    end
    check(ready_low, "PREADY and IRQ low in reset");
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    check_outputs("after reset");
    read_all("reset values");
  endtask

  task automatic test_read_write();
    int unsigned value;
    write_check(32'h08, 32'h0000_0100 | EXP_USABLE_MIN | (2 << 4));
    write_check(32'h08, EXP_WAYS | (3 << 4));
    write_check(32'h0C, 32'hDEAD_BEEF);
    write_check(32'h1C, 32'h0000_000F);
    write_check(32'h1C, 32'h0000_0000);
    for (int d = 0; d < DOMAINS; d++) write_check(32'h400 + 4 * d, $urandom_range(0, 15));
    // Regions removed before the clear wait for it and cannot be added
    check(!clear_done, "clear still running");
    lookups_seen.delete();
    write_check(32'h100, 32'h0000_00FF);
    for (int p = 1; p < 9; p++) write_check(32'h100 + 16 * p, 32'h80 << p);
    repeat (50) @(negedge clk);
    check(walk_busy && lookups_seen.size() == 0, "no walk before the clear");
    read_check(32'h10);
    clear_done = 1'b1;
    wait_walk_idle();
    check_lookups(16'hFF00, "walk after the clear");
    clear_done = 1'b0;

    // Regions move from partition 0 to the others, one by one
    for (int p = 1; p < 9; p++) write_check(32'h100 + 16 * p, 32'h80 << p);
    for (int p = 0; p < PARTITIONS; p++) begin
      write_check(32'h104 + 16 * p, $urandom_range(1, 15));
      value = $urandom_range(1, EXP_TRACKERS);
      write_check(32'h10C + 16 * p, value);
    end
    for (int p = 0; p < PARTITIONS; p++) write_check(32'h108 + 16 * p, p % 2);
    read_all("after writes");
  endtask

  task automatic test_errors();
    int unsigned unmapped[] = '{
        32'h28,
        32'h2C,
        32'h3C,
        32'h5C,
        32'h80,
        32'h200,
        32'h3FC,
        32'h800 - 4,
        32'h830,
        32'hBFC,
        32'h1000,
        32'hFFFC
    };
    foreach (unmapped[i]) begin
      write_check(unmapped[i], 32'h1);
      read_check(unmapped[i]);
    end

    // Read-only registers
    write_check(32'h00, 32'h1);
    write_check(32'h04, 32'h1);
    write_check(32'h10, 32'h1);
    write_check(32'h20, 32'h1);
    write_check(32'h24, 32'h1);
    for (int c = 0; c < 12; c++) write_check(32'h800 + 4 * c, 32'h1);
    write_check(32'hC00, 32'h1);
    write_check(32'hFFC, 32'h1);

    // Partial strobes on otherwise legal writes
    write_check(32'h0C, 32'h1234_5678, 4'h7);
    write_check(32'h404, 32'h3, 4'h1);
    write_check(32'h40, 32'h3, 4'hE);

    // Illegal values
    write_check(32'h08, EXP_USABLE_MIN - 1);
    write_check(32'h08, EXP_WAYS + 1);
    write_check(32'h08, 32'hF);
    write_check(32'h14, 32'h2);
    write_check(32'h14, 32'h8000_0001);
    write_check(32'h104, 32'h0);
    write_check(32'h104, 32'h10);
    write_check(32'h10C, 32'h0);
    write_check(32'h10C, EXP_TRACKERS + 1);
    write_check(32'h10C, 32'h3F);

    // Overlapping bitmaps against every other partition
    for (int p = 0; p < PARTITIONS; p++) begin
      for (int q = 0; q < PARTITIONS; q++) begin
        if (q != p && m_bitmap[q] != 0) write_check(32'h100 + 16 * p, m_bitmap[q]);
      end
    end

    // Minimum above maximum, and maximum below minimum
    write_check(32'h10C + 16 * 3, 2);
    write_check(32'h108 + 16 * 3, 3);
    write_check(32'h108 + 16 * 3, 2);
    write_check(32'h10C + 16 * 3, 1);

    // Sum of minimums up to TRACKERS - 1 and one beyond
    for (int p = 0; p < PARTITIONS; p++) write_check(32'h108 + 16 * p, 0);
    for (int p = 0; p < PARTITIONS; p++) write_check(32'h10C + 16 * p, EXP_TRACKERS);
    write_check(32'h108 + 16 * 5, EXP_TRACKERS - 1);
    write_check(32'h108 + 16 * 6, 1);
    write_check(32'h108 + 16 * 5, EXP_TRACKERS - 2);
    write_check(32'h108 + 16 * 6, 1);
    write_check(32'h108 + 16 * 7, 1);
    write_check(32'h108 + 16 * 5, 0);

    // COMMAND bit 0 alone is accepted
    write_check(32'h14, 32'h1);
    read_all("after refused writes");
  endtask

  task automatic test_random_access();
    int unsigned addr;
    int unsigned data;
    int unsigned strb;
    for (int i = 0; i < 3000; i++) begin
      case ($urandom_range(
          0, 5
      ))
        0:       addr = 32'h100 + 4 * $urandom_range(0, 63);
        1:       addr = 32'h400 + 4 * $urandom_range(0, 255);
        2:       addr = 4 * $urandom_range(0, 23);
        3:       addr = 32'h800 + 4 * $urandom_range(0, 12);
        4:       addr = 4 * $urandom_range(0, 16'h3FFF);
        default: addr = 32'h108 + 16 * $urandom_range(0, 15);
      endcase
      data = ($urandom_range(0, 3) == 0) ? $urandom() : $urandom_range(0, 40);
      if (addr >= 32'h100 && addr <= 32'h1FC && ((addr - 32'h100) % 16) == 0) begin
        data = 32'h1 << $urandom_range(0, 15);
      end
      strb = ($urandom_range(0, 15) == 0) ? $urandom_range(0, 14) : 4'hF;
      if ((addr >= 32'h40 && addr <= 32'h58) || addr == 32'h18) begin
        data = 0;
      end
      if ($urandom_range(0, 1) == 0) write_check(addr, data, strb);
      else read_check(addr);
    end
    read_all("after random access");
  endtask

  task automatic test_status();
    wait_walk_idle();
    for (int s = 0; s < 16; s++) begin
      @(negedge clk);
      clear_done       = s[0];
      keys_valid       = s[1];
      shadow_committed = s[2];
      refresh_busy     = s[3];
      m_status_in      = s;
      read_check(32'h10);
    end
    refresh_busy = 1'b0;
    m_status_in  = 7;
  endtask

  // Lookups cover every entry of the regions, regions and entries ascending
  task automatic check_lookups(int unsigned regions, string where);
    int unsigned expected;
    bit ok;
    ok = 1;
    expected = 0;
    for (int r = 0; r < REGIONS; r++) begin
      if (regions[r]) begin
        for (int e = 0; e < REGION_ENTRIES; e++) begin
          if (expected >= lookups_seen.size() ||
              lookups_seen[expected] != fptr_t'(r * REGION_ENTRIES + e)) begin
            ok = 0;
          end
          expected++;
        end
      end
    end
    check(ok && lookups_seen.size() == expected, $sformatf(
          "%s: %0d lookups, expected %0d", where, lookups_seen.size(), expected));
    lookups_seen.delete();
  endtask

  // Operations name every valid line of the regions in entry order, starting
  // with the region that was already being walked
  task automatic check_ops(int unsigned regions, string where, int unsigned first = REGIONS);
    int unsigned expected;
    int unsigned order[$];
    bit ok;
    ok = 1;
    expected = 0;
    if (first < REGIONS) order.push_back(first);
    for (int r = 0; r < REGIONS; r++) if (r != first) order.push_back(r);
    foreach (order[i]) begin
      int unsigned r;
      r = order[i];
      if (regions[r]) begin
        for (int e = r * REGION_ENTRIES; e < (r + 1) * REGION_ENTRIES; e++) begin
          if (ent_valid[e]) begin
            if (expected >= ops_addr.size() || ops_addr[expected] != ent_addr[e] ||
                ops_dom[expected] != ent_dom[e]) begin
              ok = 0;
            end
            expected++;
          end
        end
      end
    end
    check(ok && ops_addr.size() == expected, $sformatf(
          "%s: %0d operations, expected %0d", where, ops_addr.size(), expected));
    check(ops_done == ops_taken, {where, ": every operation done before the walk ends"});
    ops_addr.delete();
    ops_dom.delete();
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    lookups_seen.delete();
    ops_addr.delete();
    ops_dom.delete();
    ops_taken = 0;
    ops_done  = 0;
  endtask

  // Part hold only before the first lookup, never during a refresh walk
  int unsigned hold_in_scan;

  always @(posedge clk) begin
    if (rst_n && walk_rd_valid && part_hold != '0) hold_in_scan <= hold_in_scan + 1;
  end

  task automatic test_walker();
    int unsigned offset;
    int unsigned status;
    bit err;
    reset_dut();
    clear_done = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      ent_valid[e] = $urandom_range(0, 2) == 0;
      ent_addr[e]  = {$urandom(), $urandom()};
      ent_dom[e]   = $urandom();
    end

    // An install in flight keeps the walk and the hold on partition 0
    offset = $urandom_range(0, REGION_ENTRIES - 1);
    @(negedge clk);
    fill_valid[1] = 1'b1;
    fill_fptr[1]  = fptr_t'(5 * REGION_ENTRIES + offset);
    fill_valid[2] = 1'b1;
    fill_fptr[2]  = fptr_t'(6 * REGION_ENTRIES);
    write_check(32'h100, 32'hFFFF & ~(32'h1 << 5));
    check_outputs("region 5 removed");
    repeat (30) @(negedge clk);
    check(part_hold == PARTITIONS'(1) && walk_busy && lookups_seen.size() == 0,
          "hold while an install into the region is in flight");
    apb_write_expect(32'h100 + 16 * 2, 32'h1 << 5, 1, "add a waiting region");
    apb_write_expect(32'h100 + 16 * 2, 32'h1 << 6, 1, "add a region of partition 0");

    // The walk cannot end while the install is in flight, so STATUS is read without
    // waiting for it
    apb(0, 32'h10, 0, 0, status, err);
    check(!err && status[4], "WALK_BUSY while an install into the region is in flight");
    fill_valid[1] = 1'b0;
    wait_walk_idle();
    check(part_hold == '0, "hold released");
    check_lookups(32'h1 << 5, "region 5");
    check_ops(32'h1 << 5, "region 5");
    write_check(32'h100 + 16 * 2, 32'h1 << 5);

    // Regions removed during a walk wait and go in ascending order
    fill_fptr[2] = fptr_t'(2 * REGION_ENTRIES + REGION_ENTRIES - 1);
    apb_write_expect(32'h100, 32'hFFFF & ~(32'h1 << 5) & ~(32'h1 << 9) & ~(32'h1 << 2), 0,
                     "remove regions 2 and 9");
    repeat (10) @(negedge clk);
    apb_write_expect(32'h100, 32'hFFFF & ~(32'h1 << 5) & ~(32'h1 << 9) & ~(32'h1 << 2) &
                     ~(32'h1 << 1), 0, "remove region 1");
    apb_write_expect(32'h100 + 16 * 3, 32'h1 << 9, 1, "add a waiting region");
    apb_write_expect(32'h100 + 16 * 3, 32'h1 << 2, 1, "add the region being walked");
    fill_valid[2] = 1'b0;
    m_bitmap[0]   = 32'hFFFF & ~(32'h1 << 5) & ~(32'h1 << 9) & ~(32'h1 << 2) & ~(32'h1 << 1);
    m_walk_pending = 32'h206;
    wait_walk_idle();
    lookups_seen_order(2, 1, 9);
    check_ops(32'h206, "regions 2, 1 and 9", 2);
    ops_addr.delete();
    ops_dom.delete();
    write_check(32'h100 + 16 * 3, 32'h1 << 9);

    // A refresh walk covers all regions, owned or not, without a hold
    hold_in_scan = 0;
    @(negedge clk);
    walk_all = 1'b1;
    @(negedge clk);
    walk_all = 1'b0;
    check(walk_busy, "walk_all sets WALK_BUSY");
    m_walk_pending = 32'hFFFF;
    wait_walk_idle();
    check(hold_in_scan == 0, "no hold during lookups");
    check_lookups(32'hFFFF, "walk_all");
    check_ops(32'hFFFF, "walk_all");
    read_all("after walks");
  endtask

  task automatic apb_write_expect(int unsigned addr, int unsigned data, bit exp_err, string what);
    int unsigned rdata;
    bit err;
    apb(1, addr, data, 4'hF, rdata, err);
    check(err == exp_err, $sformatf("%s: PSLVERR %0d", what, err));
  endtask

  // Lookups of three whole regions in the given order
  task automatic lookups_seen_order(int unsigned first, int unsigned second, int unsigned third);
    int unsigned order[3];
    bit ok;
    order = '{first, second, third};
    ok = lookups_seen.size() == 3 * REGION_ENTRIES;
    for (int i = 0; i < 3 && ok; i++) begin
      for (int e = 0; e < REGION_ENTRIES; e++) begin
        if (lookups_seen[i * REGION_ENTRIES + e] != fptr_t'(order[i] * REGION_ENTRIES + e)) ok = 0;
      end
    end
    check(ok, $sformatf("regions walked in the order %0d, %0d, %0d", first, second, third));
    lookups_seen.delete();
  endtask

  task automatic test_refresh_and_counts();
    int unsigned earlier;
    // Per-domain counters, one to four wait states
    for (int d = 0; d < DOMAINS; d++) m_dom_cnt[d] = $urandom();
    for (int i = 0; i < 64; i++) read_check(32'hC00 + 4 * $urandom_range(0, DOMAINS - 1));
    read_check(32'hC00);
    read_check(32'hFFC);
    conflict_count = $urandom();
    read_check(32'h81C);

    // Refresh command pulse
    earlier = refresh_pulses;
    write_check(32'h14, 32'h1);
    repeat (2) @(negedge clk);
    check(refresh_pulses == earlier + 1, "one refresh pulse");
    write_check(32'h14, 32'h0);
    write_check(32'h14, 32'h3);
    repeat (2) @(negedge clk);
    check(refresh_pulses == earlier + 1, "no refresh pulse without bit 0 alone");
    read_check(32'h14);

    // KEY_REQUEST is set while the request is high and cleared once it drops
    @(negedge clk);
    key_request = 1'b1;
    @(posedge clk);
    m_irq_status |= 8;
    @(negedge clk);
    read_check(32'h18);
    write_check(32'h1C, 32'h8);
    check_irq("key request");
    write_check(32'h18, 32'h8);
    m_irq_status |= 8;
    read_check(32'h18);
    key_request = 1'b0;
    @(negedge clk);
    write_check(32'h18, 32'h8);
    read_check(32'h18);
    check_irq("key request cleared");
    write_check(32'h1C, 32'h0);
  endtask

  int unsigned refresh_pulses;

  always @(posedge clk) begin
    if (rst_n && refresh_cmd) refresh_pulses <= refresh_pulses + 1;
  end

  task automatic test_counters();
    for (int i = 0; i < 2000; i++) begin
      @(negedge clk);
      events = events_t'($urandom_range(0, 4095) & $urandom_range(0, 4095));
      @(posedge clk);
      if (events.hit) m_count[0]++;
      if (events.miss) m_count[1]++;
      if (events.install) m_count[2]++;
      if (events.global_evict) m_count[3]++;
      if (events.writeback) m_count[4]++;
      if (events.reloc_attempt) m_count[5]++;
      if (events.reloc_success) m_count[6]++;
      if (events.conflict) m_count[7]++;
      if (events.uncached) m_count[8]++;
      if (events.refresh) m_count[9]++;
      if (events.mem_error) m_count[10]++;
      if (events.stash) m_count[11]++;
    end
    @(negedge clk);
    events = '0;
    for (int c = 0; c < 12; c++) read_check(32'h800 + 4 * c);
  endtask

  task automatic pulse_error(int unsigned kind, longint unsigned addr);
    @(negedge clk);
    rd_err      = (kind == 0);
    wr_err      = (kind == 1);
    malformed   = (kind == 2);
    wr_err_addr = addr_t'(addr);
    @(posedge clk);
    if (kind == 1 && (m_irq_status & 2) == 0) m_err_addr = addr;
    m_irq_status |= (1 << kind);
    @(negedge clk);
    rd_err    = 1'b0;
    wr_err    = 1'b0;
    malformed = 1'b0;
  endtask

  task automatic check_irq(string where);
    repeat (2) @(negedge clk);
    check(irq == ((m_irq_status & m_irq_enable) != 0), {"IRQ level ", where});
  endtask

  task automatic test_irq();
    pulse_error(2, 0);
    read_check(32'h18);
    check_irq("malformed, disabled");
    write_check(32'h1C, 32'h4);
    check_irq("malformed, enabled");
    write_check(32'h18, 32'h0);
    read_check(32'h18);
    check_irq("no bits cleared");
    write_check(32'h18, 32'h4);
    read_check(32'h18);
    check_irq("malformed cleared");

    pulse_error(1, 42'h155_5555_5555);
    pulse_error(1, 42'h0AA_AAAA_AAAA);
    read_check(32'h20);
    read_check(32'h24);
    write_check(32'h1C, 32'h2);
    check_irq("write error");
    write_check(32'h18, 32'h2);
    check_irq("write error cleared");
    pulse_error(1, 42'h3FF_0000_1234);
    read_check(32'h18);
    read_check(32'h20);
    read_check(32'h24);

    pulse_error(0, 0);
    write_check(32'h1C, 32'hF);
    read_check(32'h18);
    check_irq("read error");
    write_check(32'h18, 32'hF);
    read_check(32'h18);
    check_irq("all cleared");
    write_check(32'h1C, 32'h0);
  endtask

  task automatic test_keys();
    int unsigned earlier;
    for (int w = 0; w < 6; w++) begin
      earlier = key_pulses;
      write_check(32'h40 + 4 * w, 32'hA5A5_0000 + w);
      repeat (2) @(negedge clk);
      check(key_pulses == earlier + 1, "one key write pulse");
      check(last_key_word == w && last_key_data == 32'hA5A5_0000 + w, "key word and data");
      read_check(32'h40 + 4 * w);
    end
    earlier = key_pulses;
    write_check(32'h44, 32'h1, 4'h3);
    repeat (2) @(negedge clk);
    check(key_pulses == earlier, "no key pulse on a refused write");

    earlier = commit_pulses;
    write_check(32'h58, 32'h0);
    repeat (2) @(negedge clk);
    check(commit_pulses == earlier, "no commit without bit 0");
    write_check(32'h58, 32'h1);
    repeat (2) @(negedge clk);
    check(commit_pulses == earlier + 1, "one commit pulse");
    read_check(32'h58);
  endtask

  task automatic test_reset_in_traffic();
    write_check(32'h0C, 32'h55);
    write_check(32'h400, 32'h7);
    fork
      begin
        int unsigned rdata;
        bit err;
        for (int i = 0; i < 20; i++) apb(1, 32'h404, i, 4'hF, rdata, err);
      end
      begin
        repeat (25) @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        check(pready == 1'b0, "PREADY low in reset");
      end
    join
    model_reset();
    rst_n = 1'b1;
    // First access in the first cycle after reset
    read_check(32'h400);
    read_check(32'h0C);
    read_all("after reset in traffic");
  endtask

  initial begin
    errors           = 0;
    checks           = 0;
    key_pulses       = 0;
    refresh_pulses   = 0;
    hold_in_scan     = 0;
    refresh_busy     = 1'b0;
    key_request      = 1'b0;
    walk_all         = 1'b0;
    conflict_count   = '0;
    fill_valid       = '0;
    fill_fptr        = '0;
    rd_ready_pct     = 70;
    op_ready_pct     = 60;
    op_delay_max     = 20;
    cnt_delay        = 1;
    cycle            = 0;
    ops_taken        = 0;
    ops_done         = 0;
    last_waits       = 0;
    for (int d = 0; d < DOMAINS; d++) m_dom_cnt[d] = $urandom();
    for (int e = 0; e < ENTRIES; e++) ent_valid[e] = 1'b0;
    commit_pulses    = 0;
    last_key_word    = 0;
    last_key_data    = 0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    keys_valid       = 1'b0;
    shadow_committed = 1'b0;
    clear_done       = 1'b0;
    events           = '0;
    rd_err           = 1'b0;
    wr_err           = 1'b0;
    wr_err_addr      = '0;
    malformed        = 1'b0;
    m_status_in      = 0;
    rst_n            = 1'b0;

    test_reset_values();
    test_read_write();
    test_errors();
    test_status();
    test_counters();
    test_irq();
    test_keys();
    test_refresh_and_counts();
    test_random_access();
    test_reset_in_traffic();
    test_walker();

    if (errors == 0 && checks > 0) begin
      $display("PASS tb_dbl_csr (%0d checks)", checks);
      $finish;
    end else begin
      $display("FAIL tb_dbl_csr (%0d of %0d checks failed)", errors, checks);
      $fatal(1);
    end
  end

  initial begin
    #400ms;
    $display("FAIL tb_dbl_csr (timeout)");
    $fatal(1);
  end

endmodule
