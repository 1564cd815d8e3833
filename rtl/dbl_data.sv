// =============================================================================
// dbl_data.sv
// Banked data store and response path
// =============================================================================

module dbl_data
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Commands from the decision stage
    input  logic  i_dec_valid,
    output logic  o_dec_ready,
    input  dcmd_t i_dec_cmd,

    // Commands from the install engine
    input  logic  i_rep_valid,
    output logic  o_rep_ready,
    input  dcmd_t i_rep_cmd,

    // Commands from the trackers
    input  logic  i_trk_valid,
    output logic  o_trk_ready,
    input  dcmd_t i_trk_cmd,

    // Memory read beats
    input  logic   i_rbeat_valid,
    output logic   o_rbeat_ready,
    input  rbeat_t i_rbeat,

    // Pool data
    output logic                   o_pool_rd_en,
    output slot_t                  o_pool_rd_slot,
    input  beat_t [LINE_BEATS-1:0] i_pool_rd_data,
    input  be_t   [LINE_BEATS-1:0] i_pool_rd_be,

    // Write-back buffer data
    output logic    o_wbb_wr_valid,
    output wbb_wr_t o_wbb_wr,

    // Install resolution marks
    output logic o_mark_valid,
    output seq_t o_mark_seq,

    // Answer counts for the read order
    output rsp_cnt_t o_rsp_queued,
    output rsp_cnt_t o_rsp_placed,

    // Slots of internal operations
    input logic [POOL_SLOTS-1:0] i_slot_internal,

    // Upstream response channel
    output logic    o_rsp_valid,
    input  logic    i_rsp_ready,
    output id_t     o_rsp_id,
    output status_e o_rsp_status,
    output beat_t   o_rsp_data,
    output logic    o_rsp_last,

    // Response completion to admission
    output logic      o_rsp_done_valid,
    output rsp_done_t o_rsp_done
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------

  localparam int unsigned WORDS = ENTRIES / BANKS;
  localparam int unsigned WORD_W = FPTR_W - BANK_W;
  localparam int unsigned CMDQ_DEPTH = 4;
  localparam int unsigned STAGE_DEPTH = 4;
  localparam int unsigned STAGE_CNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned CMDQ_CNT_W = $clog2(CMDQ_DEPTH + 1);
  localparam int unsigned HOLD_W = 1 + BEAT_W;
  localparam int unsigned PORTS = 3;
  localparam int unsigned ANSWER_SPAN = PORTS + CMDQ_DEPTH + STAGE_DEPTH;

  typedef beat_t [LINE_BEATS-1:0] line_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [WORD_W-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Command intake
  // ---------------------------------------------------------------------------

  // One command is taken per cycle, the oldest first. A command that was
  // already waiting when another port's command arrived is older than it.
  // Commands that arrive together go install engine, tracker, decision. An
  // empty queue lets the incoming command issue in the cycle it arrives.
  logic                   in_valid;
  dcmd_t                  in_cmd;
  logic                   q_push;
  logic                   q_pop;
  logic                   q_full;
  logic                   q_empty;
  // The queue depth is read only through o_full.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [CMDQ_CNT_W-1:0] q_count;
  /* verilator lint_on UNUSEDSIGNAL */
  dcmd_t                  q_head;
  logic                   head_valid;
  dcmd_t                  head;
  logic                   issue;

  // A tracker answer can follow a hit of the same address closely, so a
  // decision command that was waiting before the tracker command arrived
  // goes first. Responses of one address then leave in request order. The
  // same rule against the install engine keeps a hit that was decided before
  // an install from reading or writing the entry after the install does. A
  // waiting tracker command also goes before a later install command, so
  // the answer counts below see every port in arrival order.
  logic                   dec_older_r;
  logic                   dec_before_rep_r;
  logic                   trk_before_rep_r;
  logic                   dec_first;
  logic                   rep_first;

  assign dec_first = i_dec_valid && dec_older_r;
  assign rep_first = i_rep_valid && !(i_dec_valid && dec_before_rep_r)
                  && !(i_trk_valid && trk_before_rep_r);

  always_comb begin
    in_valid = i_rep_valid || i_trk_valid || i_dec_valid;
    if (rep_first) begin
      in_cmd = i_rep_cmd;
    end else if (i_trk_valid && !dec_first) begin
      in_cmd = i_trk_cmd;
    end else begin
      in_cmd = i_dec_cmd;
    end
  end

  assign o_rep_ready = !q_full && rep_first;
  assign o_trk_ready = !q_full && !rep_first && !dec_first;
  assign o_dec_ready = !q_full && !rep_first && (!i_trk_valid || dec_first);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_older_r      <= 1'b0;
      dec_before_rep_r <= 1'b0;
      trk_before_rep_r <= 1'b0;
    end else begin
      dec_older_r <= i_dec_valid && !o_dec_ready && (dec_older_r || !i_trk_valid || o_trk_ready);
      dec_before_rep_r <= i_dec_valid && !o_dec_ready
                       && (dec_before_rep_r || !i_rep_valid || o_rep_ready);
      trk_before_rep_r <= i_trk_valid && !o_trk_ready
                       && (trk_before_rep_r || !i_rep_valid || o_rep_ready);
    end
  end

  assign head_valid = q_empty ? in_valid : 1'b1;
  assign head       = q_empty ? in_cmd : q_head;
  assign q_push     = in_valid && !q_full && !(q_empty && issue);
  assign q_pop      = !q_empty && issue;

  dbl_fifo #(
      .WIDTH($bits(dcmd_t)),
      .DEPTH(CMDQ_DEPTH)
  ) u_cmdq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (q_push),
      .i_data (in_cmd),
      .o_full (q_full),
      .i_pop  (q_pop),
      .o_data (q_head),
      .o_empty(q_empty),
      .o_count(q_count)
  );

  // ---------------------------------------------------------------------------
  // Answer counts
  // ---------------------------------------------------------------------------

  // A command on a port is taken before any command that arrives after it,
  // so the answers taken so far plus those presented now are the first ones
  // in command order. A read answered from memory waits for that many to be
  // placed. Internal answers are never placed and are not counted.
  function automatic logic answers(input dcmd_kind_e kind, input logic respond,
                                   input logic internal);
    return ((kind == DC_READ) || (kind == DC_RESPOND) || ((kind == DC_WRITE) && respond))
        && !internal;
  endfunction

  rsp_cnt_t             answer_taken_r;
  rsp_cnt_t             answer_queued_r;
  logic     [PORTS-1:0] answer_presented;
  logic                 answer_take;

  assign answer_presented = {
    i_rep_valid && answers(i_rep_cmd.kind, i_rep_cmd.respond, i_slot_internal[i_rep_cmd.slot]),
    i_trk_valid && answers(i_trk_cmd.kind, i_trk_cmd.respond, i_slot_internal[i_trk_cmd.slot]),
    i_dec_valid && answers(i_dec_cmd.kind, i_dec_cmd.respond, i_slot_internal[i_dec_cmd.slot])
  };
  assign answer_take = |(answer_presented & {o_rep_ready, o_trk_ready, o_dec_ready});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_taken_r  <= '0;
      answer_queued_r <= '0;
    end else begin
      answer_taken_r  <= answer_taken_r + rsp_cnt_t'(answer_take);
      answer_queued_r <= answer_taken_r + rsp_cnt_t'(answer_presented[0])
                       + rsp_cnt_t'(answer_presented[1]) + rsp_cnt_t'(answer_presented[2]);
    end
  end

  assign o_rsp_queued = answer_queued_r;

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  logic  s1_valid_r;
  dcmd_t s1_cmd_r;
  logic  s2_valid_r;
  // Stage 2 keeps the whole command, though marks read seq in stage 1.
  /* verilator lint_off UNUSEDSIGNAL */
  dcmd_t s2_cmd_r;
  /* verilator lint_on UNUSEDSIGNAL */
  bank_t s2_bank;
  logic  s1_write;
  logic  s1_rsp;
  logic  s1_wbb;
  logic  s2_write;
  logic  s2_rsp;
  logic  s2_wbb;

  assign s2_bank = s2_cmd_r.fptr[BANK_W-1:0];
  assign s1_write = s1_valid_r && (s1_cmd_r.kind == DC_WRITE);
  assign s2_write = s2_valid_r && (s2_cmd_r.kind == DC_WRITE);
  assign s1_rsp   = s1_valid_r && ((s1_cmd_r.kind == DC_READ) || (s1_cmd_r.kind == DC_RESPOND)
                 || ((s1_cmd_r.kind == DC_WRITE) && s1_cmd_r.respond));
  assign s2_rsp   = s2_valid_r && ((s2_cmd_r.kind == DC_READ) || (s2_cmd_r.kind == DC_RESPOND)
                 || ((s2_cmd_r.kind == DC_WRITE) && s2_cmd_r.respond));
  assign s1_wbb = s1_valid_r && ((s1_cmd_r.kind == DC_VICTIM) || (s1_cmd_r.kind == DC_POOL_TO_WB));
  assign s2_wbb = s2_valid_r && ((s2_cmd_r.kind == DC_VICTIM) || (s2_cmd_r.kind == DC_POOL_TO_WB));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_cmd_r <= head;
    s2_cmd_r <= s1_cmd_r;
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // Every read and write-back command reads its bank in the issue cycle. A
  // write also reads, because the command does not say whether the line is
  // full, and writes the merged line two cycles later from stage 2. A fill
  // beat owns its bank in the cycle it is taken.
  bank_t                   head_bank;
  word_t                   head_word;
  logic                    head_reads;
  logic                    head_rsp;
  logic                    head_wbb;
  logic                    bank_ok;
  logic                    rsp_ok;
  logic                    wbb_ok;
  logic  [STAGE_CNT_W-1:0] stage_count;
  logic  [      BANKS-1:0] s2_wr_bank;
  logic  [      BANKS-1:0] fill_bank;
  bank_t                   rb_bank;
  word_t                   rb_word;

  assign head_bank = head.fptr[BANK_W-1:0];
  assign head_word = head.fptr[FPTR_W-1:BANK_W];
  assign head_reads = (head.kind == DC_READ) || (head.kind == DC_WRITE) || (head.kind == DC_VICTIM);
  assign head_rsp   = (head.kind == DC_READ) || (head.kind == DC_RESPOND)
                   || ((head.kind == DC_WRITE) && head.respond);
  assign head_wbb = (head.kind == DC_VICTIM) || (head.kind == DC_POOL_TO_WB);

  assign rb_bank = i_rbeat.fptr[BANK_W-1:0];
  assign rb_word = i_rbeat.fptr[FPTR_W-1:BANK_W];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      s2_wr_bank[b] = s2_write && (s2_bank == bank_t'(b));
      fill_bank[b]  = i_rbeat_valid && i_rbeat.fill && (rb_bank == bank_t'(b));
    end
  end

  // A write in stage 1 has read its entry but not yet written it back, so a
  // later command on the same entry waits one cycle.
  assign bank_ok = !s2_wr_bank[head_bank] && !fill_bank[head_bank]
                && !(s1_write && (s1_cmd_r.fptr == head.fptr));
  assign rsp_ok  = ({1'b0, stage_count} + (STAGE_CNT_W + 1)'(s1_rsp)
                 + (STAGE_CNT_W + 1)'(s2_rsp)) < (STAGE_CNT_W + 1)'(STAGE_DEPTH);
  assign wbb_ok = !s1_wbb;

  assign issue   = head_valid && (!head_reads || bank_ok) && (!head_rsp || rsp_ok)
                && (!head_wbb || wbb_ok);

  assign o_pool_rd_en = issue && ((head.kind == DC_WRITE) || (head.kind == DC_POOL_TO_WB));
  assign o_pool_rd_slot = head.slot;

  // ---------------------------------------------------------------------------
  // Memory read beats
  // ---------------------------------------------------------------------------

  logic rb_take;
  logic rb_fill_wr;

  assign o_rbeat_ready = !(i_rbeat.fill && s2_wr_bank[rb_bank]);
  assign rb_take       = i_rbeat_valid && o_rbeat_ready;
  assign rb_fill_wr    = rb_take && i_rbeat.fill && !i_rbeat.err;

  // ---------------------------------------------------------------------------
  // Data banks
  // ---------------------------------------------------------------------------

  line_t                  ram_rdata   [BANKS];
  line_t                  bank_line_r [BANKS];
  line_t                  pool_data_r;
  be_t   [LINE_BEATS-1:0] pool_be_r;
  line_t                  s2_line;
  line_t                  merged;

  always_comb begin
    s2_line = bank_line_r[s2_bank];
    for (int h = 0; h < LINE_BEATS; h++) begin
      for (int k = 0; k < BE_W; k++) begin
        merged[h][8*k+:8] = pool_be_r[h][k] ? pool_data_r[h][8*k+:8] : s2_line[h][8*k+:8];
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic cmd_rd;
    logic s1_rd_r;

    assign cmd_rd = issue && head_reads && (head_bank == bank_t'(b));

    for (genvar h = 0; h < LINE_BEATS; h++) begin : g_half
      logic  fill_wr;
      logic  en;
      logic  we;
      word_t addr;
      beat_t wdata;

      assign fill_wr = rb_fill_wr && (rb_bank == bank_t'(b)) && (i_rbeat.beat == 1'(h));
      assign en = cmd_rd || fill_wr || s2_wr_bank[b];
      assign we = fill_wr || s2_wr_bank[b];
      assign addr    = s2_wr_bank[b] ? s2_cmd_r.fptr[FPTR_W-1:BANK_W]
                     : (fill_wr ? rb_word : head_word);
      assign wdata = s2_wr_bank[b] ? merged[h] : i_rbeat.data;

      dbl_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(BEAT_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (en),
          .i_we   (we),
          .i_addr (addr),
          .i_wdata(wdata),
          .o_rdata(ram_rdata[b][h])
      );

`ifndef SYNTHESIS
      a_port_exclusive :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
          {cmd_rd, fill_wr, s2_wr_bank[b]}
      ));
`endif
    end

    // Each bank output is registered before the bank select.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s1_rd_r <= 1'b0;
      end else begin
        s1_rd_r <= cmd_rd;
      end
    end

    always_ff @(posedge i_clk) begin
      if (s1_rd_r) begin
        bank_line_r[b] <= ram_rdata[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && ((s1_cmd_r.kind == DC_WRITE) || (s1_cmd_r.kind == DC_POOL_TO_WB))) begin
      pool_data_r <= i_pool_rd_data;
      pool_be_r   <= i_pool_rd_be;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back buffer writes
  // ---------------------------------------------------------------------------

  logic    wbb_valid_r;
  wbb_wr_t wbb_r;
  logic    wbb_next_valid_r;
  wbb_wr_t wbb_next_r;
  wbb_wr_t wbb_first;
  wbb_wr_t wbb_second;

  always_comb begin
    wbb_first.wbb   = s2_cmd_r.wbb;
    wbb_first.beat  = 1'b0;
    wbb_second.wbb  = s2_cmd_r.wbb;
    wbb_second.beat = 1'b1;
    if (s2_cmd_r.kind == DC_VICTIM) begin
      wbb_first.data  = s2_line[0];
      wbb_first.strb  = '1;
      wbb_second.data = s2_line[1];
      wbb_second.strb = '1;
    end else begin
      wbb_first.data  = pool_data_r[0];
      wbb_first.strb  = pool_be_r[0];
      wbb_second.data = pool_data_r[1];
      wbb_second.strb = pool_be_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbb_valid_r      <= 1'b0;
      wbb_next_valid_r <= 1'b0;
    end else begin
      wbb_valid_r      <= s2_wbb || wbb_next_valid_r;
      wbb_next_valid_r <= s2_wbb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_wbb) begin
      wbb_r      <= wbb_first;
      wbb_next_r <= wbb_second;
    end else if (wbb_next_valid_r) begin
      wbb_r <= wbb_next_r;
    end
  end

  assign o_wbb_wr_valid = wbb_valid_r;
  assign o_wbb_wr       = wbb_r;

  // ---------------------------------------------------------------------------
  // Marks
  // ---------------------------------------------------------------------------

  // The last data RAM access of an earlier command is in the cycle the mark
  // spends in stage 1, so the mark is reported from the next cycle.
  logic mark_valid_r;
  seq_t mark_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
    end else begin
      mark_valid_r <= s1_valid_r && (s1_cmd_r.kind == DC_MARK);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && (s1_cmd_r.kind == DC_MARK)) begin
      mark_seq_r <= s1_cmd_r.seq;
    end
  end

  assign o_mark_valid = mark_valid_r;
  assign o_mark_seq   = mark_seq_r;

  // ---------------------------------------------------------------------------
  // Command results
  // ---------------------------------------------------------------------------

  logic    cmd_rsp_valid;
  status_e cmd_rsp_status;
  logic    cmd_rsp_two;
  line_t   cmd_rsp_data;

  always_comb begin
    cmd_rsp_valid  = s2_rsp;
    cmd_rsp_status = RSP_OKAY;
    cmd_rsp_two    = 1'b0;
    cmd_rsp_data   = '0;
    if (s2_cmd_r.kind == DC_READ) begin
      cmd_rsp_two  = 1'b1;
      cmd_rsp_data = s2_line;
    end else if (s2_cmd_r.kind == DC_RESPOND) begin
      cmd_rsp_status = s2_cmd_r.status;
      cmd_rsp_two    = (s2_cmd_r.op == OP_READ);
    end
  end

  // ---------------------------------------------------------------------------
  // Forwarded beats
  // ---------------------------------------------------------------------------

  // Beat 0 of a forwarded response waits in the hold RAM, indexed by tracker,
  // and is read back when beat 1 arrives so the two leave together.
  logic                 hold_wr;
  logic                 hold_rd;
  logic    [HOLD_W-1:0] hold_rdata;
  logic                 fwd1_valid_r;
  beat_t                fwd1_data_r;
  logic                 fwd1_err_r;
  id_t                  fwd1_id_r;
  slot_t                fwd1_slot_r;
  status_e              fwd_status;
  line_t                fwd_data;

  assign hold_wr = rb_take && i_rbeat.forward && !i_rbeat.beat;
  assign hold_rd = rb_take && i_rbeat.forward && i_rbeat.beat;

  dbl_ram_2p #(
      .DEPTH(TRACKERS),
      .WIDTH(HOLD_W)
  ) u_hold (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (hold_wr),
      .i_wr_addr(i_rbeat.trk),
      .i_wr_data({i_rbeat.err, i_rbeat.data}),
      .i_rd_en  (hold_rd),
      .i_rd_addr(i_rbeat.trk),
      .o_rd_data(hold_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd1_valid_r <= 1'b0;
    end else begin
      fwd1_valid_r <= hold_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_rd) begin
      fwd1_data_r <= i_rbeat.data;
      fwd1_err_r  <= i_rbeat.err;
      fwd1_id_r   <= i_rbeat.id;
      fwd1_slot_r <= i_rbeat.slot;
    end
  end

  assign fwd_status = (hold_rdata[HOLD_W-1] || fwd1_err_r) ? RSP_MEM_ERR : RSP_OKAY;
  assign fwd_data   = {fwd1_data_r, hold_rdata[BEAT_W-1:0]};

  // ---------------------------------------------------------------------------
  // Response buffer
  // ---------------------------------------------------------------------------

  dbl_data_rsp #(
      .STAGE_DEPTH(STAGE_DEPTH)
  ) u_rsp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_valid     (cmd_rsp_valid),
      .i_cmd_id        (s2_cmd_r.id),
      .i_cmd_status    (cmd_rsp_status),
      .i_cmd_slot      (s2_cmd_r.slot),
      .i_cmd_two       (cmd_rsp_two),
      .i_cmd_data      (cmd_rsp_data),
      .o_cmd_count     (stage_count),
      .o_cmd_placed    (o_rsp_placed),
      .i_fwd_valid     (fwd1_valid_r),
      .i_fwd_id        (fwd1_id_r),
      .i_fwd_status    (fwd_status),
      .i_fwd_slot      (fwd1_slot_r),
      .i_fwd_data      (fwd_data),
      .i_slot_internal (i_slot_internal),
      .o_rsp_valid     (o_rsp_valid),
      .i_rsp_ready     (i_rsp_ready),
      .o_rsp_id        (o_rsp_id),
      .o_rsp_status    (o_rsp_status),
      .o_rsp_data      (o_rsp_data),
      .o_rsp_last      (o_rsp_last),
      .o_rsp_done_valid(o_rsp_done_valid),
      .o_rsp_done      (o_rsp_done)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic  [TRACKERS-1:0] fwd_open_r;
  logic  [TRACKERS-1:0] fill_open_r;
  fptr_t                fill_fptr_r   [TRACKERS];
  logic                 in_take;
  logic                 in_entry;
  logic                 head_entry;
  logic  [TRACKERS-1:0] in_fill_hit;
  logic  [TRACKERS-1:0] head_fill_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_open_r <= '0;
    end else if (rb_take && i_rbeat.forward) begin
      fwd_open_r[i_rbeat.trk] <= !i_rbeat.beat;
    end
  end

  // Fills with the first beat written and the second still to come
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_open_r <= '0;
    end else if (rb_take) begin
      fill_open_r[i_rbeat.trk] <= rb_fill_wr && !i_rbeat.beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rb_fill_wr && !i_rbeat.beat) begin
      fill_fptr_r[i_rbeat.trk] <= i_rbeat.fptr;
    end
  end

  assign in_take = in_valid && !q_full;
  assign in_entry   = (in_cmd.kind == DC_READ) || (in_cmd.kind == DC_WRITE)
                   || (in_cmd.kind == DC_VICTIM);
  assign head_entry = issue && head_reads;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      in_fill_hit[t]   = fill_open_r[t] && (fill_fptr_r[t] == in_cmd.fptr);
      head_fill_hit[t] = fill_open_r[t] && (fill_fptr_r[t] == head.fptr);
    end
  end

  a_rep_hold :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_rep_valid && !o_rep_ready |=> i_rep_valid && $stable(
      i_rep_cmd
  ));

  a_trk_hold :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_trk_valid && !o_trk_ready |=> i_trk_valid && $stable(
      i_trk_cmd
  ));

  a_dec_hold :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && !o_dec_ready |=> i_dec_valid && $stable(
      i_dec_cmd
  ));

  a_rbeat_hold :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_rbeat_valid && !o_rbeat_ready |=> i_rbeat_valid && $stable(
      i_rbeat
  ));

  a_forward_order :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    rb_take && i_rbeat.forward |-> (i_rbeat.beat == fwd_open_r[i_rbeat.trk])
  );

  a_wbb_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s2_wbb && wbb_next_valid_r));

  a_cmd_fill_open :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (in_take && in_entry |-> (in_fill_hit == '0)) and (head_entry |-> (head_fill_hit == '0))
  );

  a_answer_span :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (answer_queued_r - o_rsp_placed) <= rsp_cnt_t'(ANSWER_SPAN)
  );

  a_cmdq_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(q_push && q_full));

  a_fill_pending :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    rb_fill_wr |-> !(s1_valid_r && (s1_cmd_r.fptr == i_rbeat.fptr) && ((s1_cmd_r.kind == DC_READ)
      || (s1_cmd_r.kind == DC_WRITE) || (s1_cmd_r.kind == DC_VICTIM)))
      && !(s2_write && (s2_cmd_r.fptr == i_rbeat.fptr))
      && !(!q_empty && head_reads && (q_head.fptr == i_rbeat.fptr))
  );
`endif

endmodule
