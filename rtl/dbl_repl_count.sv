// =============================================================================
// dbl_repl_count.sv
// Global and per-domain conflict-event counters
// =============================================================================

module dbl_repl_count
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Events and clear
  input  logic                             i_conflict_valid,
  input  dom_t                             i_conflict_dom,
  input  logic                             i_conflict_clear,
  output logic [CNT_W-1:0]                 o_conflict_count,

  // Register read of one domain's count
  input  logic                             i_dom_cnt_rd_valid,
  input  dom_t                             i_dom_cnt_rd_dom,
  output logic                             o_dom_cnt_rsp_valid,
  output logic [CNT_W-1:0]                 o_dom_cnt_rsp_data
);

  typedef logic [CNT_W-1:0] count_t;

  logic        [DOMAINS-1:0]   count_valid_r;
  logic                        count_known_r;
  count_t                      conflict_count_r;
  logic                        event_wait_r;
  dom_t                        event_dom_r;
  logic                        count_rd_en;
  dom_t                        count_rd_dom;
  logic                        count_rd_event;
  logic                        count_rd_valid_r;
  logic                        count_rd_event_r;
  dom_t                        count_rd_dom_r;
  logic                        count_fwd_r;
  count_t                      count_fwd_data_r;
  count_t                      count_rd_data;
  count_t                      count_now;
  logic                        count_wr_en;
  dom_t                        count_wr_dom;
  count_t                      count_wr_data;
  logic                        count_rsp_valid_r;
  count_t                      count_rsp_data_r;

  // Global count since the last key swap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      conflict_count_r <= '0;
    end else if (i_conflict_clear) begin
      conflict_count_r <= '0;
    end else if (i_conflict_valid) begin
      conflict_count_r <= conflict_count_r + 1'b1;
    end
  end

  assign o_conflict_count = conflict_count_r;

  // Per-domain counts. A word counts only once its valid bit is set, and
  // reset clears the 256 bits, so the RAM needs no clear cycles of its own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= '0;
    end else if (count_wr_en) begin
      count_valid_r[count_wr_dom] <= 1'b1;
    end
  end

  // A register read goes ahead of an increment, which waits one cycle in its
  // register. Conflict events are several cycles apart, so one register is
  // enough.
  assign count_rd_event = !i_dom_cnt_rd_valid && event_wait_r;
  assign count_rd_en    = i_dom_cnt_rd_valid || event_wait_r;
  assign count_rd_dom   = i_dom_cnt_rd_valid ? i_dom_cnt_rd_dom : event_dom_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_wait_r     <= 1'b0;
      count_rd_valid_r <= 1'b0;
      count_rd_event_r <= 1'b0;
      count_fwd_r      <= 1'b0;
    end else begin
      event_wait_r     <= i_conflict_valid || (event_wait_r && !count_rd_event);
      count_rd_valid_r <= count_rd_en;
      count_rd_event_r <= count_rd_event;
      count_fwd_r      <= count_wr_en && count_rd_en && (count_wr_dom == count_rd_dom);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_conflict_valid) event_dom_r <= i_conflict_dom;
    if (count_rd_en) begin
      count_rd_dom_r <= count_rd_dom;
      count_known_r  <= count_valid_r[count_rd_dom];
    end
    count_fwd_data_r <= count_wr_data;
  end

  // A write in the cycle of the read is taken from its data, because the
  // RAM returns the old word then.
  assign count_now = count_fwd_r ? count_fwd_data_r : (count_known_r ? count_rd_data : '0);

  always_comb begin
    count_wr_en   = count_rd_valid_r && count_rd_event_r;
    count_wr_dom  = count_rd_dom_r;
    count_wr_data = count_now + 1'b1;
    if (!i_rst_n) count_wr_en = 1'b0;
  end

  dbl_ram_2p #(
      .DEPTH(DOMAINS),
      .WIDTH(CNT_W)
  ) u_dom_count (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (count_wr_en),
      .i_wr_addr(count_wr_dom),
      .i_wr_data(count_wr_data),
      .i_rd_en  (count_rd_en && i_rst_n),
      .i_rd_addr(count_rd_dom),
      .o_rd_data(count_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_rsp_valid_r <= 1'b0;
    end else begin
      count_rsp_valid_r <= count_rd_valid_r && !count_rd_event_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (count_rd_valid_r && !count_rd_event_r) begin
      count_rsp_data_r <= count_now;
    end
  end

  assign o_dom_cnt_rsp_valid = count_rsp_valid_r;
  assign o_dom_cnt_rsp_data  = count_rsp_data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_conflict_valid |-> !event_wait_r || count_rd_event)
  else $error("dbl_repl_count: conflict event while the last one waits for its increment");
`endif

endmodule
