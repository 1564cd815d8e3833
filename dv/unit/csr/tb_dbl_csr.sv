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
  endtask

  function automatic bit mapped(int unsigned addr);
    if (addr <= 32'h24) return 1;
    if (addr >= 32'h40 && addr <= 32'h58) return 1;
    if (addr >= 32'h100 && addr <= 32'h1FC) return 1;
    if (addr >= 32'h400 && addr <= 32'h7FC) return 1;
    if (addr >= 32'h800 && addr <= 32'h82C) return 1;
    return 0;
  endfunction

  function automatic bit read_only(int unsigned addr);
    if (addr == 32'h00 || addr == 32'h04 || addr == 32'h10) return 1;
    if (addr == 32'h20 || addr == 32'h24) return 1;
    if (addr >= 32'h800 && addr <= 32'h82C) return 1;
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
          return 1;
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
        0:       m_bitmap[p] = data & 32'hFFFF;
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
      32'h10: return m_status_in;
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
    if (addr >= 32'h800 && addr <= 32'h82C) return m_count[(addr-32'h800)/4];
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
    penable = 1'b1;
    rdata   = prdata;
    err     = pslverr;
    check(pready == 1'b1 || !rst_n, "PREADY high in the access phase");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_check(int unsigned addr, int unsigned data, int unsigned strb = 4'hF);
    int unsigned rdata;
    bit err;
    bit exp_err;
    exp_err = model_write(addr, data, strb);
    apb(1, addr, data, strb, rdata, err);
    check(err == exp_err, $sformatf("PSLVERR %0d on write of %08x to %04x", err, data, addr));
  endtask

  task automatic read_check(int unsigned addr);
    int unsigned rdata;
    bit err;
    apb(0, addr, 0, 0, rdata, err);
    check(err == !mapped(addr), $sformatf("PSLVERR %0d on read of %04x", err, addr));
    if (mapped(addr)) begin
      check(rdata == model_read(addr), $sformatf(
            "read %04x gave %08x, expected %08x", addr, rdata, model_read(addr)));
    end
  endtask

  task automatic read_all(string where);
    for (int unsigned a = 0; a < 32'h0830; a += 4) begin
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
    // Regions move from partition 0 to the others, one by one
    write_check(32'h100, 32'h0000_00FF);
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
        32'hFFC,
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
    for (int s = 0; s < 8; s++) begin
      @(negedge clk);
      clear_done       = s[0];
      keys_valid       = s[1];
      shadow_committed = s[2];
      m_status_in      = s;
      read_check(32'h10);
    end
  endtask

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
    test_random_access();
    test_reset_in_traffic();

    if (errors == 0 && checks > 0) begin
      $display("PASS tb_dbl_csr (%0d checks)", checks);
      $finish;
    end else begin
      $display("FAIL tb_dbl_csr (%0d of %0d checks failed)", errors, checks);
      $fatal(1);
    end
  end

  initial begin
    #5ms;
    $display("FAIL tb_dbl_csr (timeout)");
    $fatal(1);
  end

endmodule
