// =============================================================================
// dbl_csr.sv
// APB4 registers, tables and counters
// =============================================================================

module dbl_csr
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pready,
    output logic                    o_apb_pslverr,

    // Tables and modes
    output part_t   [   DOMAINS-1:0]          o_dom_part,
    output bitmap_t [PARTITIONS-1:0]          o_part_bitmap,
    output logic    [PARTITIONS-1:0][    3:0] o_part_weight,
    // Partition quota, read by admission and by AR issue
    output logic    [PARTITIONS-1:0][TRK_W:0] o_part_min,
    output logic    [PARTITIONS-1:0][TRK_W:0] o_part_max,
    output waycnt_t                           o_usable_ways,
    output logic    [           1:0]          o_reloc_attempts,
    output logic                              o_tie_skew1,
    output logic    [     CNT_W-1:0]          o_conflict_threshold,

    // Key loading
    output logic        o_key_wr,
    output logic [ 2:0] o_key_word,
    output logic [31:0] o_key_data,
    output logic        o_key_commit,
    input  logic        i_keys_valid,
    input  logic        i_shadow_committed,

    // Refresh
    output logic o_refresh_cmd,
    input  logic i_refresh_busy,
    input  logic i_key_request,
    input  logic i_walk_all,
    output logic o_walk_busy,

    // Conflict counters
    input  logic [CNT_W-1:0] i_conflict_count,
    output logic             o_dom_cnt_rd_valid,
    output dom_t             o_dom_cnt_rd_dom,
    input  logic             i_dom_cnt_rsp_valid,
    input  logic [CNT_W-1:0] i_dom_cnt_rsp_data,

    // Region walker
    input  logic  [  MISS_ENTRIES-1:0] i_fill_valid,
    input  fptr_t [  MISS_ENTRIES-1:0] i_fill_fptr,
    output logic                   o_walk_rd_valid,
    input  logic                   i_walk_rd_ready,
    output fptr_t                  o_walk_rd_fptr,
    input  logic                   i_walk_rsp_valid,
    input  logic                   i_walk_rsp_line,
    input  addr_t                  i_walk_rsp_addr,
    input  dom_t                   i_walk_rsp_dom,
    output logic                   o_walk_op_valid,
    input  logic                   i_walk_op_ready,
    output addr_t                  o_walk_op_addr,
    output dom_t                   o_walk_op_dom,
    input  logic                   i_walk_op_done,
    output logic  [PARTITIONS-1:0] o_part_hold,

    // Status, errors and events
    input  logic    i_clear_done,
    input  events_t i_events,
    input  logic    i_rd_err,
    input  logic    i_wr_err,
    input  addr_t   i_wr_err_addr,
    input  logic    i_malformed,
    output logic    o_irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_MODE = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_THRESHOLD = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMAND = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_LO = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_HI = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_KEY_FIRST = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_KEY_LAST = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] ADDR_KEY_COMMIT = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] ADDR_PART_FIRST = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] ADDR_PART_LAST = 16'h01FC;
  localparam logic [APB_ADDR_W-1:0] ADDR_DOM_FIRST = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] ADDR_DOM_LAST = 16'h07FC;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_FIRST = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_LAST = 16'h082C;
  localparam logic [APB_ADDR_W-1:0] ADDR_DOM_CNT_FIRST = 16'h0C00;
  localparam logic [APB_ADDR_W-1:0] ADDR_DOM_CNT_LAST = 16'h0FFC;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4442_4C01;

  localparam int unsigned COUNTERS = 12;
  localparam int unsigned CNT_IDX_W = $clog2(COUNTERS);
  localparam int unsigned IRQ_CAUSES = 4;
  localparam int unsigned SUM_W = 8;

  // Interrupt causes
  localparam int unsigned IRQ_MEM_READ_ERR = 0;
  localparam int unsigned IRQ_MEM_WRITE_ERR = 1;
  localparam int unsigned IRQ_MALFORMED = 2;
  localparam int unsigned IRQ_KEY_REQUEST = 3;

  // Counter read in place of its event count
  localparam int unsigned CNT_IDX_CONFLICTS = 7;

  // Partition register offsets
  localparam logic [1:0] PART_REG_REGIONS = 2'd0;
  localparam logic [1:0] PART_REG_WEIGHT = 2'd1;
  localparam logic [1:0] PART_REG_MIN = 2'd2;
  localparam logic [1:0] PART_REG_MAX = 2'd3;

  localparam int unsigned USABLE_MIN = (WAYS < 8) ? WAYS : 8;

  localparam logic [APB_DATA_W-1:0] CONFIG_VALUE = {
    8'(TRACKERS), 3'b000, 5'(FPTR_W), 4'b0000, 4'(WAYS), 3'b000, 5'(SET_W)
  };

  typedef logic [TRK_W:0] quota_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic                                pready_r;
  logic                                cnt_wait_r;
  logic    [APB_DATA_W-1:0]            prdata_r;
  logic    [APB_DATA_W-1:0]            prdata_nxt;
  logic                                pslverr_r;
  logic                                pslverr_nxt;

  part_t   [   DOMAINS-1:0]            dom_part_r;
  bitmap_t [PARTITIONS-1:0]            part_bitmap_r;
  logic    [PARTITIONS-1:0][      3:0] part_weight_r;
  quota_t  [PARTITIONS-1:0]            part_min_r;
  quota_t  [PARTITIONS-1:0]            part_max_r;
  logic    [     SUM_W-1:0]            min_sum_r;
  logic    [     SUM_W-1:0]            min_sum_nxt;

  waycnt_t                             usable_ways_r;
  logic    [           1:0]            reloc_attempts_r;
  logic                                tie_skew1_r;
  logic    [     CNT_W-1:0]            threshold_r;

  logic    [IRQ_CAUSES-1:0]            irq_status_r;
  logic    [IRQ_CAUSES-1:0]            irq_status_nxt;
  logic    [IRQ_CAUSES-1:0]            irq_enable_r;
  logic    [IRQ_CAUSES-1:0]            irq_enable_nxt;
  logic    [IRQ_CAUSES-1:0]            irq_set;
  logic    [IRQ_CAUSES-1:0]            irq_clear;
  logic                                irq_r;
  addr_t                               err_addr_r;

  logic    [  COUNTERS-1:0]            event_bits;
  logic    [  COUNTERS-1:0][CNT_W-1:0] count_r;

  logic                                key_wr_r;
  logic    [           2:0]            key_word_r;
  logic    [          31:0]            key_data_r;
  logic                                key_commit_r;
  logic                                refresh_cmd_r;
  logic                                refresh_busy;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  logic    [APB_ADDR_W-1:0]            addr;
  logic                                setup;
  logic                                write_now;
  logic                                in_keys;
  logic                                in_parts;
  logic                                in_doms;
  logic                                in_counters;
  logic                                in_dom_cnt;
  logic                                dom_cnt_read;
  part_t                               part_sel;
  logic    [           1:0]            part_reg;
  dom_t                                dom_sel;
  logic    [ CNT_IDX_W-1:0]            cnt_sel;
  logic    [           2:0]            key_sel;

  assign addr        = {i_apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign setup       = i_apb_psel && !i_apb_penable;
  assign write_now   = i_apb_psel && i_apb_penable && pready_r && i_apb_pwrite && !pslverr_r;

  assign in_keys     = (addr >= ADDR_KEY_FIRST) && (addr <= ADDR_KEY_LAST);
  assign in_parts    = (addr >= ADDR_PART_FIRST) && (addr <= ADDR_PART_LAST);
  assign in_doms     = (addr >= ADDR_DOM_FIRST) && (addr <= ADDR_DOM_LAST);
  assign in_counters = (addr >= ADDR_CNT_FIRST) && (addr <= ADDR_CNT_LAST);
  assign in_dom_cnt  = (addr >= ADDR_DOM_CNT_FIRST) && (addr <= ADDR_DOM_CNT_LAST);

  assign part_sel    = addr[4+:PART_W];
  assign part_reg    = addr[3:2];
  assign dom_sel     = addr[2+:DOM_W];
  assign cnt_sel     = addr[2+:CNT_IDX_W];
  assign key_sel     = addr[4:2];

  // ---------------------------------------------------------------------------
  // Write checks
  // ---------------------------------------------------------------------------

  bitmap_t                             other_bitmaps;
  logic    [     SUM_W-1:0]            new_min;
  logic    [     SUM_W-1:0]            new_max;
  logic    [     SUM_W-1:0]            sum_with_new;
  logic    [     SUM_W-1:0]            new_ways;
  logic    [PARTITIONS-1:0][SUM_W-1:0] min_others;
  logic    [PARTITIONS-1:0][SUM_W-1:0] min_room;
  logic                                mode_ok;
  logic                                part_ok;
  bitmap_t                             walk_regions;
  bitmap_t                             regions_added;
  logic                                walk_busy;

  always_comb begin
    other_bitmaps = '0;
    for (int p = 0; p < PARTITIONS; p++) begin
      if (part_t'(p) != part_sel) other_bitmaps |= part_bitmap_r[p];
    end
  end

  assign new_min  = SUM_W'(i_apb_pwdata[5:0]);
  assign new_max  = SUM_W'(i_apb_pwdata[5:0]);
  assign new_ways = SUM_W'(i_apb_pwdata[3:0]);

  // Per-partition sums come from registers alone, so the address only selects
  // them and the written value meets one compare. min_sum_r is the sum of all
  // minimums and stays at or below TRACKERS - 1, so neither term wraps.
  always_comb begin
    for (int p = 0; p < PARTITIONS; p++) begin
      min_others[p] = min_sum_r - SUM_W'(part_min_r[p]);
      min_room[p]   = SUM_W'(TRACKERS - 1) - min_others[p];
    end
  end

  assign sum_with_new = min_others[part_sel] + new_min;

  assign mode_ok      = (new_ways >= SUM_W'(USABLE_MIN)) && (new_ways <= SUM_W'(WAYS));

  // A region waiting for the walker or being walked cannot be given away
  assign regions_added = i_apb_pwdata[REGIONS-1:0] & ~part_bitmap_r[part_sel];

  always_comb begin
    unique case (part_reg)
      PART_REG_REGIONS:
      part_ok = ((i_apb_pwdata[REGIONS-1:0] & other_bitmaps) == '0) &&
                ((regions_added & walk_regions) == '0);
      PART_REG_WEIGHT: part_ok = i_apb_pwdata[3:0] != 4'd0;
      PART_REG_MIN:
      part_ok = (new_min <= SUM_W'(part_max_r[part_sel])) && (new_min <= min_room[part_sel]);
      PART_REG_MAX:
      part_ok = (new_max != '0) && (new_max <= SUM_W'(TRACKERS)) &&
                (new_max >= SUM_W'(part_min_r[part_sel]));
    endcase
  end

  // ---------------------------------------------------------------------------
  // Read data and response, captured in the setup phase
  // ---------------------------------------------------------------------------

  // Read data and PSLVERR are computed in the setup cycle and registered, so
  // the wide read mux and the table checks have a full cycle of their own.
  always_comb begin
    prdata_nxt  = '0;
    pslverr_nxt = 1'b0;

    if (in_keys) begin
      pslverr_nxt = 1'b0;
    end else if (in_parts) begin
      unique case (part_reg)
        PART_REG_REGIONS: prdata_nxt = APB_DATA_W'(part_bitmap_r[part_sel]);
        PART_REG_WEIGHT:  prdata_nxt = APB_DATA_W'(part_weight_r[part_sel]);
        PART_REG_MIN:     prdata_nxt = APB_DATA_W'(part_min_r[part_sel]);
        PART_REG_MAX:     prdata_nxt = APB_DATA_W'(part_max_r[part_sel]);
      endcase
      pslverr_nxt = i_apb_pwrite && !part_ok;
    end else if (in_doms) begin
      prdata_nxt = APB_DATA_W'(dom_part_r[dom_sel]);
    end else if (in_counters) begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (cnt_sel == CNT_IDX_W'(c)) prdata_nxt = count_r[c];
      end
      if (cnt_sel == CNT_IDX_W'(CNT_IDX_CONFLICTS)) prdata_nxt = i_conflict_count;
      pslverr_nxt = i_apb_pwrite;
    end else if (in_dom_cnt) begin
      pslverr_nxt = i_apb_pwrite;
    end else begin
      case (addr)
        ADDR_ID: begin
          prdata_nxt  = ID_VALUE;
          pslverr_nxt = i_apb_pwrite;
        end
        ADDR_CONFIG: begin
          prdata_nxt  = CONFIG_VALUE;
          pslverr_nxt = i_apb_pwrite;
        end
        ADDR_MODE: begin
          prdata_nxt  = {23'd0, tie_skew1_r, 2'd0, reloc_attempts_r, 4'(usable_ways_r)};
          pslverr_nxt = i_apb_pwrite && !mode_ok;
        end
        ADDR_THRESHOLD: begin
          prdata_nxt = threshold_r;
        end
        ADDR_STATUS: begin
          prdata_nxt = {
            27'd0, walk_busy, refresh_busy, i_shadow_committed, i_keys_valid, i_clear_done
          };
          pslverr_nxt = i_apb_pwrite;
        end
        ADDR_COMMAND: begin
          pslverr_nxt = i_apb_pwrite && (i_apb_pwdata[APB_DATA_W-1:1] != '0);
        end
        ADDR_IRQ_STATUS: begin
          prdata_nxt = APB_DATA_W'(irq_status_r);
        end
        ADDR_IRQ_ENABLE: begin
          prdata_nxt = APB_DATA_W'(irq_enable_r);
        end
        ADDR_ERR_ADDR_LO: begin
          prdata_nxt  = err_addr_r[31:0];
          pslverr_nxt = i_apb_pwrite;
        end
        ADDR_ERR_ADDR_HI: begin
          prdata_nxt  = APB_DATA_W'(err_addr_r[ADDR_W-1:32]);
          pslverr_nxt = i_apb_pwrite;
        end
        ADDR_KEY_COMMIT: begin
          pslverr_nxt = 1'b0;
        end
        default: begin
          pslverr_nxt = 1'b1;
        end
      endcase
    end

    if (i_apb_pwrite && (i_apb_pstrb != 4'hF)) pslverr_nxt = 1'b1;
    if (i_apb_pwrite) prdata_nxt = '0;
  end

  // ---------------------------------------------------------------------------
  // Wait states of the per-domain counters
  // ---------------------------------------------------------------------------

  // The counter is asked for in the setup cycle. PREADY drops for the access
  // phase and rises in the cycle after the answer, one wait state per cycle
  // the replacement unit takes.
  assign dom_cnt_read       = setup && in_dom_cnt && !i_apb_pwrite;
  assign o_dom_cnt_rd_valid = dom_cnt_read;
  assign o_dom_cnt_rd_dom   = addr[2+:DOM_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r   <= 1'b0;
      cnt_wait_r <= 1'b0;
      pslverr_r  <= 1'b0;
    end else begin
      if (dom_cnt_read) begin
        pready_r   <= 1'b0;
        cnt_wait_r <= 1'b1;
      end else if (cnt_wait_r) begin
        pready_r   <= i_dom_cnt_rsp_valid;
        cnt_wait_r <= !i_dom_cnt_rsp_valid;
      end else begin
        pready_r <= 1'b1;
      end
      if (setup) pslverr_r <= pslverr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) prdata_r <= prdata_nxt;
    else if (cnt_wait_r && i_dom_cnt_rsp_valid) prdata_r <= i_dom_cnt_rsp_data;
  end

  // ---------------------------------------------------------------------------
  // Modes and tables
  // ---------------------------------------------------------------------------

  assign min_sum_nxt = sum_with_new;

  // ---------------------------------------------------------------------------
  // Region walker
  // ---------------------------------------------------------------------------

  logic    remove_valid;
  bitmap_t remove_regions;

  assign remove_valid   = write_now && in_parts && (part_reg == PART_REG_REGIONS);
  assign remove_regions = part_bitmap_r[part_sel] & ~i_apb_pwdata[REGIONS-1:0];

  dbl_csr_walk u_walk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear_done    (i_clear_done),
      .i_remove_valid  (remove_valid),
      .i_remove_regions(remove_regions),
      .i_remove_part   (part_sel),
      .i_walk_all      (i_walk_all),
      .i_fill_valid    (i_fill_valid),
      .i_fill_fptr     (i_fill_fptr),
      .o_walk_rd_valid (o_walk_rd_valid),
      .i_walk_rd_ready (i_walk_rd_ready),
      .o_walk_rd_fptr  (o_walk_rd_fptr),
      .i_walk_rsp_valid(i_walk_rsp_valid),
      .i_walk_rsp_line (i_walk_rsp_line),
      .i_walk_rsp_addr (i_walk_rsp_addr),
      .i_walk_rsp_dom  (i_walk_rsp_dom),
      .o_walk_op_valid (o_walk_op_valid),
      .i_walk_op_ready (i_walk_op_ready),
      .o_walk_op_addr  (o_walk_op_addr),
      .o_walk_op_dom   (o_walk_op_dom),
      .i_walk_op_done  (i_walk_op_done),
      .o_part_hold     (o_part_hold),
      .o_walk_regions  (walk_regions),
      .o_walk_busy     (walk_busy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      usable_ways_r    <= waycnt_t'(WAYS);
      reloc_attempts_r <= '0;
      tie_skew1_r      <= 1'b0;
      threshold_r      <= '0;
      dom_part_r       <= '0;
      min_sum_r        <= '0;
      for (int p = 0; p < PARTITIONS; p++) begin
        part_bitmap_r[p] <= (p == 0) ? '1 : '0;
        part_weight_r[p] <= 4'd1;
        part_min_r[p]    <= '0;
        part_max_r[p]    <= quota_t'(TRACKERS);
      end
    end else if (write_now) begin
      if (addr == ADDR_MODE) begin
        usable_ways_r    <= waycnt_t'(i_apb_pwdata[3:0]);
        reloc_attempts_r <= i_apb_pwdata[5:4];
        tie_skew1_r      <= i_apb_pwdata[8];
      end
      if (addr == ADDR_THRESHOLD) threshold_r <= i_apb_pwdata;
      if (in_doms) dom_part_r[dom_sel] <= i_apb_pwdata[PART_W-1:0];
      if (in_parts) begin
        unique case (part_reg)
          PART_REG_REGIONS: part_bitmap_r[part_sel] <= i_apb_pwdata[REGIONS-1:0];
          PART_REG_WEIGHT:  part_weight_r[part_sel] <= i_apb_pwdata[3:0];
          PART_REG_MIN: begin
            part_min_r[part_sel] <= quota_t'(i_apb_pwdata[5:0]);
            min_sum_r            <= min_sum_nxt;
          end
          PART_REG_MAX:     part_max_r[part_sel] <= quota_t'(i_apb_pwdata[5:0]);
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Key words and commit
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_wr_r      <= 1'b0;
      key_commit_r  <= 1'b0;
      refresh_cmd_r <= 1'b0;
    end else begin
      key_wr_r      <= write_now && in_keys;
      key_commit_r  <= write_now && (addr == ADDR_KEY_COMMIT) && i_apb_pwdata[0];
      refresh_cmd_r <= write_now && (addr == ADDR_COMMAND) && i_apb_pwdata[0];
    end
  end

  // The sequencer leaves idle one cycle after the command pulse, and a STATUS
  // read can be set up in that cycle. The pulse itself shows the refresh busy.
  assign refresh_busy = i_refresh_busy || refresh_cmd_r;

  always_ff @(posedge i_clk) begin
    if (write_now && in_keys) begin
      key_word_r <= key_sel;
      key_data_r <= i_apb_pwdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  always_comb begin
    irq_set                    = '0;
    irq_set[IRQ_MEM_READ_ERR]  = i_rd_err;
    irq_set[IRQ_MEM_WRITE_ERR] = i_wr_err;
    irq_set[IRQ_MALFORMED]     = i_malformed;
    irq_set[IRQ_KEY_REQUEST]   = i_key_request;

    irq_clear                  = '0;
    if (write_now && (addr == ADDR_IRQ_STATUS)) irq_clear = i_apb_pwdata[IRQ_CAUSES-1:0];

    irq_enable_nxt = irq_enable_r;
    if (write_now && (addr == ADDR_IRQ_ENABLE)) irq_enable_nxt = i_apb_pwdata[IRQ_CAUSES-1:0];

    // A cause that arrives in the cycle it is cleared stays set
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
      err_addr_r   <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
      if (i_wr_err && (!irq_status_r[IRQ_MEM_WRITE_ERR] || irq_clear[IRQ_MEM_WRITE_ERR])) begin
        err_addr_r <= i_wr_err_addr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------

  assign event_bits = {
    i_events.stash,
    i_events.mem_error,
    i_events.refresh,
    i_events.uncached,
    i_events.conflict,
    i_events.reloc_success,
    i_events.reloc_attempt,
    i_events.writeback,
    i_events.global_evict,
    i_events.install,
    i_events.miss,
    i_events.hit
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (event_bits[c]) count_r[c] <= count_r[c] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // Protection bits carry no meaning here
  logic unused_pprot;
  assign unused_pprot         = ^i_apb_pprot;

  assign o_apb_prdata         = prdata_r;
  assign o_apb_pready         = pready_r;
  assign o_apb_pslverr        = pslverr_r;

  assign o_dom_part           = dom_part_r;
  assign o_part_bitmap        = part_bitmap_r;
  assign o_part_weight        = part_weight_r;
  assign o_part_min           = part_min_r;
  assign o_part_max           = part_max_r;
  assign o_usable_ways        = usable_ways_r;
  assign o_reloc_attempts     = reloc_attempts_r;
  assign o_tie_skew1          = tie_skew1_r;
  assign o_conflict_threshold = threshold_r;

  assign o_key_wr             = key_wr_r;
  assign o_key_word           = key_word_r;
  assign o_key_data           = key_data_r;
  assign o_key_commit         = key_commit_r;
  assign o_refresh_cmd        = refresh_cmd_r;
  assign o_walk_busy          = walk_busy;

  assign o_irq                = irq_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Access phase follows a setup phase or a wait state of the same transfer
  a_apb_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && i_apb_penable |-> $past(
      i_apb_psel
  ) && (!$past(
      i_apb_penable
  ) || !$past(
      o_apb_pready
  )));

  a_apb_wait_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && i_apb_penable && !o_apb_pready |=> i_apb_psel && i_apb_penable && $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ));

  a_apb_access_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable);

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && !i_apb_penable |=> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && (!i_apb_pwrite || ($stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ))));

  // Only a per-domain counter read waits, and for at most four cycles
  a_apb_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !o_apb_pready |-> cnt_wait_r);

  a_apb_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dom_cnt_read |=> ##[0:3] (cnt_wait_r && i_dom_cnt_rsp_valid));

  a_cnt_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dom_cnt_rsp_valid |-> cnt_wait_r);

  a_min_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) min_sum_r <= SUM_W'(TRACKERS - 1));

  a_min_le_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    part_min_r[part_sel] <= part_max_r[part_sel]);

  // Every maximum stays within the trackers, so admission's entry limit of
  // MAX plus the spare miss entries never passes MISS_ENTRIES
  logic quota_bounds_ok;

  always_comb begin
    quota_bounds_ok = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) begin
      quota_bounds_ok &= (part_max_r[p] != '0) && (part_max_r[p] <= quota_t'(TRACKERS)) &&
                         (part_min_r[p] <= part_max_r[p]);
    end
  end

  a_quota_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quota_bounds_ok);

  a_key_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_key_wr |-> o_key_word <= 3'd5);
`endif

endmodule
