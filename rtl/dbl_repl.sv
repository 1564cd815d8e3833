// =============================================================================
// dbl_repl.sv
// Generator, victim draw, metadata and install engine
// =============================================================================

module dbl_repl
  import dbl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // Victim draw service
  input  part_t                            i_draw_part,
  input  logic                             i_draw_take,
  output logic                             o_draw_valid,
  output fptr_t                            o_draw_fptr,
  output logic                             o_draw_tie,
  output logic                             o_draw_empty,
  output logic                             o_draw_locked,
  output logic                             o_draw_next_valid,
  output fptr_t                            o_draw_next_fptr,
  output logic                             o_draw_next_tie,
  output logic                             o_draw_next_locked,
  output logic [15:0]                      o_draw_scale,

  // Configuration and keys
  input  bitmap_t [PARTITIONS-1:0]         i_part_bitmap,
  input  key_t                             i_gen_key,
  input  logic                             i_gen_reseed,

  // Entries held by trackers
  input  logic [MISS_ENTRIES-1:0]              i_lock_valid,
  input  fptr_t [MISS_ENTRIES-1:0]             i_lock_fptr,

  // Commands from the decision stage
  input  logic                             i_rcmd_valid,
  output logic                             o_rcmd_ready,
  input  rcmd_t                            i_rcmd,

  // Entry release from the trackers
  input  logic                             i_rel_valid,
  output logic                             o_rel_ready,
  input  fptr_t                            i_rel_fptr,
  output logic                             o_rel_done,

  // Region walker lookup, answered in request order
  input  logic                             i_walk_rd_valid,
  output logic                             o_walk_rd_ready,
  input  fptr_t                            i_walk_rd_fptr,
  output logic                             o_walk_rsp_valid,
  output logic                             o_walk_rsp_line,
  output addr_t                            o_walk_rsp_addr,
  output dom_t                             o_walk_rsp_dom,

  // Relocation move and hold
  input  logic                             i_hold,
  output logic                             o_quiet,
  input  logic                             i_move_valid,
  output logic                             o_move_ready,
  input  fptr_t                            i_move_fptr,
  input  rptr_t                            i_move_from,
  input  rptr_t                            i_move_to,
  input  addr_t                            i_move_addr,
  input  dom_t                             i_move_dom,
  output logic                             o_move_done,

  // Tag maintenance
  output maint_op_t [1:0]                  o_maint,
  input  logic                             i_maint_ready,
  input  tag_t                             i_maint_rdata,
  output logic                             o_maint_retire,

  // Victims resolved, in command order
  output logic                             o_resolved_valid,
  output seq_t                             o_resolved_seq,

  // Write-back buffer allocation
  output logic                             o_wbb_alloc_valid,
  input  logic                             i_wbb_alloc_ready,
  input  wbb_t                             i_wbb_alloc_idx,
  output addr_t                            o_wbb_alloc_addr,
  output logic                             o_wbb_alloc_owned,
  output ent_t                             o_wbb_alloc_trk,

  // Data store commands
  output logic                             o_dcmd_valid,
  input  logic                             i_dcmd_ready,
  output dcmd_t                            o_dcmd,

  // Conflict counters
  input  logic                             i_conflict_valid,
  input  dom_t                             i_conflict_dom,
  input  logic                             i_conflict_clear,
  output logic [CNT_W-1:0]                 o_conflict_count,
  input  logic                             i_dom_cnt_rd_valid,
  input  dom_t                             i_dom_cnt_rd_dom,
  output logic                             o_dom_cnt_rsp_valid,
  output logic [CNT_W-1:0]                 o_dom_cnt_rsp_data,

  // Status and events
  output logic                             o_clear_done,
  output events_t                          o_events
);

  // ---------------------------------------------------------------------------
  // Local parameters and types
  // ---------------------------------------------------------------------------


  localparam int unsigned META_BANKS = 4;
  localparam int unsigned META_LANES = 4;
  localparam int unsigned META_BANK_W = $clog2(META_BANKS);
  localparam int unsigned META_LANE_W = $clog2(META_LANES);
  localparam int unsigned BANK_DEPTH = ENTRIES / (META_BANKS * META_LANES);
  localparam int unsigned BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;

  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned CMD_W = $bits(rcmd_t);
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam int unsigned DCMD_DEPTH = 4;
  localparam int unsigned DCMD_W = $bits(dcmd_t);
  localparam int unsigned DCMD_COUNT_W = $clog2(DCMD_DEPTH + 1);

  localparam logic [BANK_ADDR_W-1:0] CLEAR_LAST_ROW = BANK_ADDR_W'(BANK_DEPTH - 1);

  // Work left for the command in the execute stage
  typedef struct packed {
    logic tag_read;
    logic alloc;
    logic tag_victim;
    logic tag_new;
    logic data_write;
    logic mark;
    logic meta_clear;
    logic meta_move;
    logic release_done;
    logic walk_rsp;
  } jobs_t;

  // Sources of the issue stage
  typedef enum logic [1:0] {
    SRC_CMD     = 2'd0,
    SRC_RELEASE = 2'd1,
    SRC_WALK    = 2'd2
  } src_e;

  // Walker lookup or relocation move riding on a release-shaped command
  typedef struct packed {
    logic  walk;
    logic  move;
    rptr_t from;
  } extra_t;

  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [META_BANK_W-1:0] bank_t;
  typedef logic [META_LANE_W-1:0] lane_t;
  typedef meta_t [META_LANES-1:0] word_t;

  // Entry bits from the bottom: bank, lane in the word, row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(input fptr_t fptr);
    return fptr[META_BANK_W-1:0];
  endfunction

  function automatic lane_t lane_of(input fptr_t fptr);
    return fptr[META_BANK_W+:META_LANE_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The entry is widened by one bit so that the shift also works at the
  // formal size, where every bank holds a single word at row zero.
  function automatic bank_addr_t row_of(input fptr_t fptr);
    logic [FPTR_W:0] wide;
    wide = {1'b0, fptr};
    return BANK_ADDR_W'(wide >> (META_BANK_W + META_LANE_W));
  endfunction

  function automatic logic same_word(input fptr_t a, input fptr_t b);
    return (bank_of(a) == bank_of(b)) && (row_of(a) == row_of(b));
  endfunction


  // ---------------------------------------------------------------------------
  // Generator and victim draw
  // ---------------------------------------------------------------------------

  dbl_repl_draw u_draw (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_draw_part  (i_draw_part),
      .i_draw_take  (i_draw_take),
      .o_draw_valid (o_draw_valid),
      .o_draw_fptr  (o_draw_fptr),
      .o_draw_tie   (o_draw_tie),
      .o_draw_empty (o_draw_empty),
      .o_draw_locked(o_draw_locked),
      .o_draw_next_valid (o_draw_next_valid),
      .o_draw_next_fptr  (o_draw_next_fptr),
      .o_draw_next_tie   (o_draw_next_tie),
      .o_draw_next_locked(o_draw_next_locked),
      .o_draw_scale (o_draw_scale),
      .i_part_bitmap(i_part_bitmap),
      .i_gen_key    (i_gen_key),
      .i_gen_reseed (i_gen_reseed),
      .i_lock_valid (i_lock_valid),
      .i_lock_fptr  (i_lock_fptr)
  );

  // ---------------------------------------------------------------------------
  // Metadata banks and clear
  // ---------------------------------------------------------------------------

  logic                        clear_active_r;
  logic                        clear_active_nxt;
  logic                        clear_done_r;
  logic                        clear_done_nxt;
  bank_addr_t                  clear_row_r;
  bank_addr_t                  clear_row_nxt;

  logic                        meta_write;
  fptr_t                       meta_write_fptr;
  meta_t                       meta_write_data;
  word_t                       meta_write_word;
  logic                        meta_read;
  fptr_t                       meta_read_fptr;

  logic       [META_BANKS-1:0] bank_wr_en;
  bank_addr_t                  bank_wr_addr;
  word_t                       bank_wr_data;
  logic       [META_BANKS-1:0] bank_rd_en;
  bank_addr_t                  bank_rd_addr;
  word_t                       bank_rd_data     [META_BANKS];

  always_comb begin
    clear_active_nxt = clear_active_r;
    clear_done_nxt   = clear_done_r;
    clear_row_nxt    = clear_row_r;
    if (clear_active_r) begin
      clear_row_nxt = clear_row_r + 1'b1;
      if (clear_row_r == CLEAR_LAST_ROW) begin
        clear_active_nxt = 1'b0;
        clear_done_nxt   = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_active_r <= 1'b1;
      clear_done_r   <= 1'b0;
      clear_row_r    <= '0;
    end else begin
      clear_active_r <= clear_active_nxt;
      clear_done_r   <= clear_done_nxt;
      clear_row_r    <= clear_row_nxt;
    end
  end

  assign o_clear_done = clear_done_r;

  // Bank ports
  // Each bank reads and writes in the same cycle. A word holds four entries,
  // so every write puts back the whole word the command read, and the issue
  // logic holds back a read of the word being written in that cycle.
  always_comb begin
    bank_wr_addr = row_of(meta_write_fptr);
    bank_wr_data = meta_write_word;
    bank_rd_addr = row_of(meta_read_fptr);
    for (int b = 0; b < META_BANKS; b++) begin
      bank_wr_en[b] = meta_write && (bank_of(meta_write_fptr) == bank_t'(b));
      bank_rd_en[b] = meta_read && (bank_of(meta_read_fptr) == bank_t'(b));
    end

    if (clear_active_r) begin
      bank_wr_en   = '1;
      bank_wr_addr = clear_row_r;
      bank_wr_data = '0;
    end

    // Keep the banks idle in reset, where the control state is still random
    if (!i_rst_n) begin
      bank_wr_en = '0;
      bank_rd_en = '0;
    end
  end

  for (genvar b = 0; b < META_BANKS; b++) begin : g_bank
    dbl_ram_2p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(word_t))
    ) u_meta (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_en[b]),
        .i_wr_addr(bank_wr_addr),
        .i_wr_data(bank_wr_data),
        .i_rd_en  (bank_rd_en[b]),
        .i_rd_addr(bank_rd_addr),
        .o_rd_data(bank_rd_data[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Conflict counters
  // ---------------------------------------------------------------------------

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
  // Command queue and issue
  // ---------------------------------------------------------------------------

  logic                    cmd_full;
  logic                    cmd_empty;
  logic                    cmd_pop;
  logic  [      CMD_W-1:0] cmd_head_bits;
  rcmd_t                   cmd_head;
  logic  [CMD_COUNT_W-1:0] cmd_count;
  rcmd_t                   release_cmd;
  rcmd_t                   walk_cmd;
  rcmd_t                   move_cmd;

  logic  [            2:0] src_req;
  src_e                    src_pick;
  src_e                    last_src_r;
  src_e                    last_src_nxt;
  logic                    issue_valid;
  logic                    issue_release;
  logic                    issue_walk;
  logic                    issue_move;
  logic                    issue_fire;
  logic                    issue_conflict;
  rcmd_t                   issue_cmd;
  extra_t                  issue_extra;

  logic                    read_valid_r;
  logic                    read_valid_nxt;
  logic                    read_fwd_r;
  logic                    read_fwd_nxt;
  logic                    read_hit_write;
  rcmd_t                   read_cmd_r;
  rcmd_t                   read_cmd_nxt;
  extra_t                  read_extra_r;
  extra_t                  read_extra_nxt;
  word_t                   read_word_fwd;
  meta_t                   read_meta_fwd;
  logic                    read_move;
  bank_t                   read_bank;

  logic                    exec_valid_r;
  logic                    exec_done;

  dbl_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_rcmd_valid && o_rcmd_ready),
      .i_data (i_rcmd),
      .o_full (cmd_full),
      .i_pop  (cmd_pop),
      .o_data (cmd_head_bits),
      .o_empty(cmd_empty),
      .o_count(cmd_count)
  );

  assign cmd_head     = rcmd_t'(cmd_head_bits);
  assign o_rcmd_ready = !cmd_full;

  always_comb begin
    release_cmd      = '0;
    release_cmd.kind = RC_RELEASE;
    release_cmd.fptr = i_rel_fptr;

    walk_cmd         = '0;
    walk_cmd.kind    = RC_RELEASE;
    walk_cmd.fptr    = i_walk_rd_fptr;

    move_cmd         = '0;
    move_cmd.kind    = RC_RELEASE;
    move_cmd.fptr    = i_move_fptr;
    move_cmd.rptr    = i_move_to;
    move_cmd.addr    = i_move_addr;
    move_cmd.dom     = i_move_dom;
  end

  // Decision commands, releases and walker lookups take turns. A relocation
  // move waits for the commands ahead of it, and the hold keeps releases and
  // lookups off the tags while the relocation reads them.
  assign src_req[SRC_CMD]     = !cmd_empty;
  assign src_req[SRC_RELEASE] = i_rel_valid && !i_hold;
  assign src_req[SRC_WALK]    = i_walk_rd_valid && !i_hold;

  always_comb begin
    case (last_src_r)
      SRC_CMD: begin
        src_pick = src_req[SRC_RELEASE] ? SRC_RELEASE : (src_req[SRC_WALK] ? SRC_WALK : SRC_CMD);
      end
      SRC_RELEASE: begin
        src_pick = src_req[SRC_WALK] ? SRC_WALK : (src_req[SRC_CMD] ? SRC_CMD : SRC_RELEASE);
      end
      default: begin
        src_pick = src_req[SRC_CMD] ? SRC_CMD : (src_req[SRC_RELEASE] ? SRC_RELEASE : SRC_WALK);
      end
    endcase
  end

  assign issue_move    = i_move_valid && cmd_empty;
  assign issue_valid   = clear_done_r && ((|src_req) || issue_move);
  assign issue_release = !issue_move && (src_pick == SRC_RELEASE);
  assign issue_walk    = !issue_move && (src_pick == SRC_WALK);

  always_comb begin
    issue_cmd   = cmd_head;
    issue_extra = '0;
    if (issue_move) begin
      issue_cmd        = move_cmd;
      issue_extra.move = 1'b1;
      issue_extra.from = i_move_from;
    end else if (issue_release) begin
      issue_cmd = release_cmd;
    end else if (issue_walk) begin
      issue_cmd        = walk_cmd;
      issue_extra.walk = 1'b1;
    end
  end

  assign read_move = read_valid_r && (!exec_valid_r || exec_done);
  assign issue_conflict = meta_write && same_word(meta_write_fptr, issue_cmd.fptr);
  assign issue_fire = issue_valid && (!read_valid_r || read_move) && !issue_conflict;

  assign cmd_pop = issue_fire && !issue_move && (src_pick == SRC_CMD);
  assign o_rel_ready = issue_fire && issue_release;
  assign o_walk_rd_ready = issue_fire && issue_walk;
  assign o_move_ready = issue_fire && issue_move;
  assign meta_read = issue_fire;
  assign meta_read_fptr = issue_cmd.fptr;

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------

  // The stage keeps no copy of its word. The bank output holds it, because
  // no other read is issued until the stage moves on. After a write of the
  // same word, the word comes from the execute stage instead, whose write
  // inputs stay in place until this command moves there.
  assign read_bank      = bank_of(read_cmd_r.fptr);
  assign read_hit_write = meta_write && same_word(meta_write_fptr, read_cmd_r.fptr);
  assign read_word_fwd  = (read_fwd_r || read_hit_write) ? meta_write_word
                        : bank_rd_data[read_bank];
  assign read_meta_fwd  = read_word_fwd[lane_of(read_cmd_r.fptr)];

  always_comb begin
    read_valid_nxt   = read_valid_r;
    read_fwd_nxt     = read_fwd_r || (read_valid_r && read_hit_write);
    read_cmd_nxt     = read_cmd_r;
    read_extra_nxt   = read_extra_r;
    last_src_nxt     = last_src_r;
    if (read_move) begin
      read_valid_nxt = 1'b0;
      read_fwd_nxt   = 1'b0;
    end
    if (issue_fire) begin
      read_valid_nxt   = 1'b1;
      read_fwd_nxt     = 1'b0;
      read_cmd_nxt     = issue_cmd;
      read_extra_nxt   = issue_extra;
      if (!issue_move) last_src_nxt = src_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r   <= 1'b0;
      read_fwd_r     <= 1'b0;
      read_extra_r   <= '0;
      last_src_r     <= SRC_CMD;
    end else begin
      read_valid_r   <= read_valid_nxt;
      read_fwd_r     <= read_fwd_nxt;
      read_extra_r   <= read_extra_nxt;
      last_src_r     <= last_src_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    read_cmd_r <= read_cmd_nxt;
  end

  // ---------------------------------------------------------------------------
  // Execute stage
  // ---------------------------------------------------------------------------

  logic                         exec_valid_nxt;
  logic                         exec_first_r;
  logic                         exec_first_nxt;
  // The write flag and the victim state are consumed when the jobs are loaded.
  /* verilator lint_off UNUSEDSIGNAL */
  rcmd_t                        exec_cmd_r;
  meta_t                        exec_meta_r;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t                        exec_word_r;
  logic                         meta_clear_now;
  logic                         meta_move_now;
  jobs_t                        exec_jobs_r;
  jobs_t                        exec_jobs_nxt;
  jobs_t                        exec_jobs_left;
  jobs_t                        exec_work_left;
  jobs_t                        load_jobs;
  logic                         exec_retire;
  logic                         exec_retired_r;
  logic                         exec_retired_nxt;
  addr_t                        exec_addr_r;
  addr_t                        exec_addr_nxt;
  logic                         exec_addr_ok_r;
  logic                         exec_addr_ok_nxt;
  logic                         exec_evict;
  logic                         rdata_due_r;
  // Only the address of a read tag is used, the rest is checked below.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                         victim_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  maint_op_t [             1:0] maint_r;
  maint_op_t [             1:0] maint_nxt;
  logic                         maint_retire_r;
  logic                         maint_retire_nxt;
  logic                         maint_busy;
  logic                         maint_free;
  logic                         maint_load;
  tag_t                         new_tag;

  logic                         dcmd_push;
  dcmd_t                        dcmd_push_data;
  logic                         dq_full;
  logic                         dq_empty;
  logic                         dq_push;
  logic                         dq_pop;
  logic      [      DCMD_W-1:0] dq_head_bits;
  logic      [DCMD_COUNT_W-1:0] dq_count;
  logic                         out_valid_r;
  logic                         out_valid_nxt;
  dcmd_t                        out_r;
  dcmd_t                        out_nxt;
  logic                         out_load;

  logic                         wbb_fire;
  logic                         rel_done_r;
  logic                         rel_done_nxt;
  logic                         move_done_r;
  logic                         move_done_nxt;
  logic                         move_match;
  logic                         exec_walk_r;
  logic                         exec_move_r;
  logic                         walk_answer;
  logic                         walk_rsp_valid_r;
  logic                         walk_rsp_line_r;
  addr_t                        walk_rsp_addr_r;
  dom_t                         walk_rsp_dom_r;
  events_t                      events_r;
  events_t                      events_nxt;

  // Jobs of the command entering the stage, from its metadata
  always_comb begin
    load_jobs = '0;
    case (read_cmd_r.kind)
      RC_INSTALL: begin
        load_jobs.tag_read   = read_meta_fwd.valid && read_meta_fwd.dirty;
        load_jobs.alloc      = read_meta_fwd.valid && read_meta_fwd.dirty;
        load_jobs.tag_victim = read_meta_fwd.valid;
        load_jobs.tag_new    = 1'b1;
        load_jobs.data_write = read_cmd_r.write;
        load_jobs.mark       = 1'b1;
      end
      RC_INVALIDATE: begin
        load_jobs.alloc   = read_meta_fwd.valid && read_meta_fwd.dirty;
        load_jobs.tag_new = 1'b1;
        load_jobs.mark    = 1'b1;
      end
      RC_RELEASE: begin
        load_jobs.tag_victim   = read_meta_fwd.valid;
        load_jobs.meta_clear   = read_meta_fwd.valid;
        load_jobs.release_done = 1'b1;
      end
      default: begin
      end
    endcase

    // A move is dropped when a release took the entry after the pick
    if (read_extra_r.walk) begin
      load_jobs          = '0;
      load_jobs.tag_read = read_meta_fwd.valid;
      load_jobs.walk_rsp = 1'b1;
    end else if (read_extra_r.move) begin
      load_jobs            = '0;
      load_jobs.tag_victim = move_match;
      load_jobs.tag_new    = move_match;
      load_jobs.meta_move  = move_match;
    end
  end

  assign move_match = read_meta_fwd.valid && (read_meta_fwd.rptr == read_extra_r.from);

  // Metadata write in the first cycle of every command
  // A release of a valid entry clears it only in the cycle its tag write is
  // taken by the port. A lookup would otherwise hit a tag that is neither busy
  // nor pointed back at by its entry.
  assign meta_clear_now  = exec_valid_r && exec_jobs_r.meta_clear && !exec_jobs_r.tag_victim
                         && maint_r[0].valid && i_maint_ready;
  // A move rewrites the reverse pointer in the cycle the port takes both of
  // its tag writes. The old tag would otherwise stay valid for a cycle under
  // an entry that already points at the new way.
  assign meta_move_now   = exec_valid_r && exec_jobs_r.meta_move && !exec_jobs_r.tag_victim
                         && !exec_jobs_r.tag_new && maint_r[0].valid && maint_r[1].valid
                         && i_maint_ready;
  assign meta_write      = (exec_valid_r && exec_first_r && !exec_jobs_r.meta_clear
                            && !exec_jobs_r.meta_move && !exec_walk_r)
                         || meta_clear_now || meta_move_now;
  assign meta_write_fptr = exec_cmd_r.fptr;

  always_comb begin
    meta_write_data = '0;
    if (exec_move_r) begin
      meta_write_data = exec_meta_r;
      if (exec_jobs_r.meta_move) meta_write_data.rptr = exec_cmd_r.rptr;
    end else case (exec_cmd_r.kind)
      RC_INSTALL: begin
        meta_write_data.valid = 1'b1;
        meta_write_data.dirty = exec_cmd_r.dirty;
        meta_write_data.rptr  = exec_cmd_r.rptr;
      end
      RC_SET_DIRTY: begin
        meta_write_data.valid = 1'b1;
        meta_write_data.dirty = 1'b1;
        meta_write_data.rptr  = exec_cmd_r.rptr;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    meta_write_word                           = exec_word_r;
    meta_write_word[lane_of(meta_write_fptr)] = meta_write_data;
  end

  // Tag maintenance
  assign maint_busy  = maint_r[0].valid || maint_r[1].valid;
  assign maint_free  = !maint_busy || i_maint_ready;
  assign exec_retire = (exec_cmd_r.kind == RC_INSTALL) || (exec_cmd_r.kind == RC_INVALIDATE);

  always_comb begin
    new_tag = '0;
    if ((exec_cmd_r.kind == RC_INSTALL) || exec_move_r) begin
      new_tag.valid = 1'b1;
      new_tag.dom   = exec_cmd_r.dom;
      new_tag.addr  = exec_cmd_r.addr;
      new_tag.fptr  = exec_cmd_r.fptr;
    end
  end

  // A dirty victim's tag is read first, and the tag writes wait until its WBB
  // entry is taken, so a later miss on the victim's address finds the entry.
  always_comb begin
    maint_nxt        = maint_r;
    maint_retire_nxt = maint_retire_r;
    exec_jobs_left   = exec_jobs_r;
    maint_load       = 1'b0;

    if (maint_free) begin
      maint_nxt        = '0;
      maint_retire_nxt = 1'b0;
    end

    if (exec_valid_r && maint_free) begin
      if (exec_jobs_r.tag_read) begin
        maint_load              = 1'b1;
        maint_nxt[0].valid      = 1'b1;
        maint_nxt[0].loc        = exec_meta_r.rptr;
        exec_jobs_left.tag_read = 1'b0;
      end else if (!exec_jobs_r.alloc) begin
        if (exec_jobs_r.tag_victim) begin
          maint_load                = 1'b1;
          maint_nxt[0].valid        = 1'b1;
          maint_nxt[0].write        = 1'b1;
          maint_nxt[0].loc          = exec_meta_r.rptr;
          exec_jobs_left.tag_victim = 1'b0;
          if (exec_jobs_r.tag_new &&
              ({exec_meta_r.rptr.skew, exec_meta_r.rptr.way}
               != {exec_cmd_r.rptr.skew, exec_cmd_r.rptr.way})) begin
            maint_nxt[1].valid     = 1'b1;
            maint_nxt[1].write     = 1'b1;
            maint_nxt[1].loc       = exec_cmd_r.rptr;
            maint_nxt[1].wdata     = new_tag;
            exec_jobs_left.tag_new = 1'b0;
          end
        end else if (exec_jobs_r.tag_new) begin
          maint_load             = 1'b1;
          maint_nxt[0].valid     = 1'b1;
          maint_nxt[0].write     = 1'b1;
          maint_nxt[0].loc       = exec_cmd_r.rptr;
          maint_nxt[0].wdata     = new_tag;
          exec_jobs_left.tag_new = 1'b0;
        end
        maint_retire_nxt = maint_load && exec_retire && !exec_jobs_left.tag_victim
                         && !exec_jobs_left.tag_new;
      end
    end
  end

  // Data commands in the order VICTIM, WRITE, MARK, one per cycle
  assign o_wbb_alloc_valid = exec_valid_r && exec_jobs_r.alloc && exec_addr_ok_r && !dq_full;
  assign o_wbb_alloc_addr  = exec_addr_r;
  assign o_wbb_alloc_owned = (exec_cmd_r.kind == RC_INVALIDATE);
  assign o_wbb_alloc_trk   = exec_cmd_r.ent;
  assign wbb_fire          = o_wbb_alloc_valid && i_wbb_alloc_ready;

  always_comb begin
    dcmd_push           = 1'b0;
    dcmd_push_data      = '0;
    dcmd_push_data.fptr = exec_cmd_r.fptr;

    if (exec_valid_r && !dq_full) begin
      if (exec_jobs_r.alloc) begin
        if (wbb_fire) begin
          dcmd_push           = 1'b1;
          dcmd_push_data.kind = DC_VICTIM;
          dcmd_push_data.wbb  = i_wbb_alloc_idx;
        end
      end else if (exec_jobs_r.data_write) begin
        dcmd_push              = 1'b1;
        dcmd_push_data.kind    = DC_WRITE;
        dcmd_push_data.slot    = exec_cmd_r.slot;
        dcmd_push_data.id      = exec_cmd_r.id;
        dcmd_push_data.op      = exec_cmd_r.op;
        dcmd_push_data.respond = 1'b1;
      end else if (exec_jobs_r.mark && !exec_jobs_left.tag_victim && !exec_jobs_left.tag_new) begin
        dcmd_push           = 1'b1;
        dcmd_push_data.kind = DC_MARK;
        dcmd_push_data.seq  = exec_cmd_r.seq;
      end
    end
  end

  assign victim_tag = i_maint_rdata;

  // Walker answer, from the tag read when the entry holds a line
  assign walk_answer = exec_valid_r && exec_jobs_r.walk_rsp && !exec_jobs_r.tag_read
                     && (!exec_meta_r.valid || rdata_due_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_rsp_valid_r <= 1'b0;
    end else begin
      walk_rsp_valid_r <= walk_answer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_answer) begin
      walk_rsp_line_r <= exec_meta_r.valid;
      walk_rsp_addr_r <= exec_meta_r.valid ? victim_tag.addr : '0;
      walk_rsp_dom_r  <= exec_meta_r.valid ? victim_tag.dom : '0;
    end
  end

  assign o_walk_rsp_valid = walk_rsp_valid_r;
  assign o_walk_rsp_line  = walk_rsp_line_r;
  assign o_walk_rsp_addr  = walk_rsp_addr_r;
  assign o_walk_rsp_dom   = walk_rsp_dom_r;

  // Stage state
  always_comb begin
    exec_jobs_nxt    = exec_jobs_left;
    exec_retired_nxt = exec_retired_r || (maint_load && maint_retire_nxt);
    exec_addr_nxt    = exec_addr_r;
    exec_addr_ok_nxt = exec_addr_ok_r || rdata_due_r;

    if (rdata_due_r) begin
      exec_addr_nxt = victim_tag.addr;
    end
    if (wbb_fire) begin
      exec_jobs_nxt.alloc = 1'b0;
    end
    if (dcmd_push && (dcmd_push_data.kind == DC_WRITE)) begin
      exec_jobs_nxt.data_write = 1'b0;
    end
    if (dcmd_push && (dcmd_push_data.kind == DC_MARK)) begin
      exec_jobs_nxt.mark = 1'b0;
    end
    if (meta_clear_now) begin
      exec_jobs_nxt.meta_clear = 1'b0;
    end
    if (meta_move_now) begin
      exec_jobs_nxt.meta_move = 1'b0;
    end
    if (walk_answer) begin
      exec_jobs_nxt.walk_rsp = 1'b0;
    end
  end

  // The release flag only marks the command for its done pulse.
  always_comb begin
    exec_work_left              = exec_jobs_nxt;
    exec_work_left.release_done = 1'b0;
  end

  assign exec_done = exec_valid_r && (exec_work_left == '0);

  always_comb begin
    exec_valid_nxt = exec_valid_r && !exec_done;
    exec_first_nxt = 1'b0;
    if (read_move) begin
      exec_valid_nxt = 1'b1;
      exec_first_nxt = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Victim resolution
  // ---------------------------------------------------------------------------

  // A clean or invalid victim is resolved once its metadata is read, ahead of
  // the tag writes, and a dirty one when its WBB entry is taken. The read stage
  // reports only behind a resolved execute stage, so reports stay in order.
  logic read_resolved_r;
  logic read_resolved_nxt;
  logic exec_resolved_r;
  logic exec_resolved_nxt;
  logic read_needs;
  logic read_clean;
  logic read_resolve;
  logic exec_resolve;
  logic resolved_valid_r;
  seq_t resolved_seq_r;

  assign read_needs   = (read_cmd_r.kind == RC_INSTALL) || (read_cmd_r.kind == RC_INVALIDATE);
  assign read_clean   = !(read_meta_fwd.valid && read_meta_fwd.dirty);
  assign exec_resolve = exec_valid_r && !exec_resolved_r && (!exec_jobs_r.alloc || wbb_fire);
  assign read_resolve = read_valid_r && read_needs && !read_resolved_r && read_clean
                     && (!exec_valid_r || exec_resolved_r);

  always_comb begin
    read_resolved_nxt = read_resolved_r || read_resolve;
    exec_resolved_nxt = exec_resolved_r || exec_resolve;
    if (read_move) begin
      exec_resolved_nxt = !read_needs || read_resolved_r || read_resolve;
      read_resolved_nxt = 1'b0;
    end
    if (issue_fire) begin
      read_resolved_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_resolved_r  <= 1'b0;
      exec_resolved_r  <= 1'b1;
      resolved_valid_r <= 1'b0;
    end else begin
      read_resolved_r  <= read_resolved_nxt;
      exec_resolved_r  <= exec_resolved_nxt;
      resolved_valid_r <= exec_resolve || read_resolve;
    end
  end

  always_ff @(posedge i_clk) begin
    resolved_seq_r <= exec_resolve ? exec_cmd_r.seq : read_cmd_r.seq;
  end

  assign o_resolved_valid = resolved_valid_r;
  assign o_resolved_seq   = resolved_seq_r;

  assign exec_evict   = read_move && (read_cmd_r.kind == RC_INSTALL) && read_meta_fwd.valid;
  assign rel_done_nxt = exec_done && exec_jobs_r.release_done;
  assign move_done_nxt = exec_done && exec_move_r;

  always_comb begin
    events_nxt              = '0;
    events_nxt.global_evict = exec_evict;
    events_nxt.writeback    = wbb_fire;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_valid_r   <= 1'b0;
      exec_first_r   <= 1'b0;
      exec_walk_r    <= 1'b0;
      exec_move_r    <= 1'b0;
      exec_jobs_r    <= '0;
      exec_retired_r <= 1'b0;
      exec_addr_ok_r <= 1'b0;
      rdata_due_r    <= 1'b0;
      maint_r        <= '0;
      maint_retire_r <= 1'b0;
      rel_done_r     <= 1'b0;
      move_done_r    <= 1'b0;
      events_r       <= '0;
    end else begin
      exec_valid_r   <= exec_valid_nxt;
      exec_first_r   <= exec_first_nxt;
      if (read_move) begin
        exec_walk_r <= read_extra_r.walk;
        exec_move_r <= read_extra_r.move;
      end
      exec_jobs_r    <= read_move ? load_jobs : exec_jobs_nxt;
      exec_retired_r <= read_move ? 1'b0 : exec_retired_nxt;
      exec_addr_ok_r <= read_move ? (read_cmd_r.kind == RC_INVALIDATE) : exec_addr_ok_nxt;
      rdata_due_r    <= maint_r[0].valid && !maint_r[0].write && i_maint_ready;
      maint_r        <= maint_nxt;
      maint_retire_r <= maint_retire_nxt;
      rel_done_r     <= rel_done_nxt;
      move_done_r    <= move_done_nxt;
      events_r       <= events_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_move) begin
      exec_cmd_r  <= read_cmd_r;
      exec_meta_r <= read_meta_fwd;
      exec_word_r <= read_word_fwd;
      exec_addr_r <= read_cmd_r.addr;
    end else begin
      exec_addr_r <= exec_addr_nxt;
    end
  end

  // Retire only counts in a cycle the port takes the writes, so it is gated
  // with the ready it would otherwise repeat under.
  assign o_maint        = maint_r;
  assign o_maint_retire = maint_retire_r && i_maint_ready;
  assign o_rel_done     = rel_done_r;
  assign o_move_done    = move_done_r;
  assign o_quiet        = cmd_empty && !read_valid_r && !exec_valid_r && !maint_busy;
  assign o_events       = events_r;

  // ---------------------------------------------------------------------------
  // Data command queue and output register
  // ---------------------------------------------------------------------------

  // An empty queue passes a command straight to the output register.
  assign out_load       = !out_valid_r || i_dcmd_ready;
  assign dq_pop         = out_load && !dq_empty;
  assign dq_push        = dcmd_push && !(out_load && dq_empty);

  dbl_fifo #(
      .WIDTH(DCMD_W),
      .DEPTH(DCMD_DEPTH)
  ) u_dcmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dq_push),
      .i_data (dcmd_push_data),
      .o_full (dq_full),
      .i_pop  (dq_pop),
      .o_data (dq_head_bits),
      .o_empty(dq_empty),
      .o_count(dq_count)
  );

  always_comb begin
    out_valid_nxt = out_valid_r;
    out_nxt       = out_r;
    if (out_load) begin
      out_valid_nxt = !dq_empty || dcmd_push;
      out_nxt       = dq_empty ? dcmd_push_data : dcmd_t'(dq_head_bits);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
  end

  assign o_dcmd_valid = out_valid_r;
  assign o_dcmd       = out_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_victim_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rdata_due_r |-> victim_tag.valid && (victim_tag.fptr == exec_cmd_r.fptr))
  else $error("dbl_repl: victim tag does not point back at its entry");

  a_dcmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dcmd_valid && !i_dcmd_ready |=> o_dcmd_valid && $stable(
      o_dcmd
  ))
  else $error("dbl_repl: data command dropped or changed while stalled");

  a_wbb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wbb_alloc_valid && !i_wbb_alloc_ready |=> o_wbb_alloc_valid
    && $stable(
      {o_wbb_alloc_addr, o_wbb_alloc_owned, o_wbb_alloc_trk}
  ))
  else $error("dbl_repl: WBB request dropped or changed while stalled");

  a_maint_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_busy && !i_maint_ready |=> $stable(
      o_maint
  ) && $stable(
      maint_retire_r
  ))
  else $error("dbl_repl: maintenance op changed while stalled");

  a_maint_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_maint[0].valid && o_maint[1].valid |->
    ({o_maint[0].loc.skew, o_maint[0].loc.way} != {o_maint[1].loc.skew, o_maint[1].loc.way}))
  else $error("dbl_repl: two maintenance ops on one RAM");

  a_maint_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint[1].valid |-> o_maint[0].valid)
  else $error("dbl_repl: maintenance op 1 without op 0");

  a_retire_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    maint_retire_r |-> (o_maint[0].valid && o_maint[0].write))
  else $error("dbl_repl: retire without a tag write");

  a_retire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    maint_load && maint_retire_nxt |-> !exec_retired_r)
  else $error("dbl_repl: second retire for one command");

  a_retire_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_done && exec_retire |-> exec_retired_nxt)
  else $error("dbl_repl: install or invalidate finished without a retire");

  a_rcmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rcmd_valid && !o_rcmd_ready |=> i_rcmd_valid && $stable(
      i_rcmd
  ))
  else $error("dbl_repl: command dropped or changed while stalled");

  a_rel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rel_valid && !o_rel_ready |=> i_rel_valid && $stable(
      i_rel_fptr
  ))
  else $error("dbl_repl: release dropped or changed while stalled");



  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_pop |-> !cmd_empty && (cmd_count != '0))
  else $error("dbl_repl: command queue underflow");

  a_dcmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dq_push |-> !dq_full && (dq_count != DCMD_COUNT_W'(DCMD_DEPTH)))
  else $error("dbl_repl: data command queue overflow");

  a_word_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    meta_read && meta_write |-> !same_word(meta_read_fptr, meta_write_fptr))
  else $error("dbl_repl: metadata read and write of one word");

  a_read_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_valid_r && read_fwd_r |-> exec_valid_r && same_word(meta_write_fptr, read_cmd_r.fptr))
  else $error("dbl_repl: forwarded word without its writer in the execute stage");

  a_meta_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (meta_clear_now || meta_move_now) |-> !exec_first_r)
  else $error("dbl_repl: two metadata writes for one command");

  a_move_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    meta_write && exec_move_r && exec_jobs_r.meta_move |->
    o_maint[0].valid && o_maint[0].write && !o_maint[0].wdata.valid && i_maint_ready
    && (o_maint[0].loc == exec_meta_r.rptr) && o_maint[1].valid && o_maint[1].write
    && o_maint[1].wdata.valid && (o_maint[1].loc == exec_cmd_r.rptr))
  else $error("dbl_repl: moved entry repointed apart from its tag writes");

  a_release_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    meta_write && (exec_cmd_r.kind == RC_RELEASE) && !exec_move_r && exec_meta_r.valid |->
    o_maint[0].valid && o_maint[0].write && !o_maint[0].wdata.valid && i_maint_ready
    && (o_maint[0].loc == exec_meta_r.rptr))
  else $error("dbl_repl: released entry cleared before its tag write");

  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_conflict_valid |-> !event_wait_r || count_rd_event)
  else $error("dbl_repl: conflict event while the last one waits for its increment");

  a_walk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_rd_valid && !o_walk_rd_ready |=> i_walk_rd_valid && $stable(
      i_walk_rd_fptr
  ))
  else $error("dbl_repl: walker lookup dropped or changed while stalled");

  a_move_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_move_valid && !o_move_ready |=> i_move_valid && $stable(
      {i_move_fptr, i_move_from, i_move_to, i_move_addr, i_move_dom}
  ))
  else $error("dbl_repl: relocation move dropped or changed while stalled");

  a_move_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_move_valid |-> i_hold)
  else $error("dbl_repl: relocation move without the hold");

  a_move_skew :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_move_valid |-> (i_move_from.skew != i_move_to.skew))
  else $error("dbl_repl: relocation move within one skew");

  seq_t resolved_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resolved_last_r <= '0;
    end else if (o_resolved_valid) begin
      resolved_last_r <= o_resolved_seq;
    end
  end

  a_resolved_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resolved_valid |-> (o_resolved_seq == resolved_last_r + 1'b1))
  else $error("dbl_repl: victim resolved out of command order");

  a_resolved_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_resolve |-> read_needs && !exec_resolve)
  else $error("dbl_repl: resolution of a command without a victim");

  a_clear_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_active_r |-> !meta_read && !exec_valid_r)
  else $error("dbl_repl: command issued during the metadata clear");
`endif

endmodule
