// =============================================================================
// dbl_pkg.sv
// Shared configuration, types and records of the slice
// =============================================================================

package dbl_pkg;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  // The build selects one of three geometries through its file list define.
`ifdef DBL_CFG_FORMAL
  localparam int unsigned SETS        = 4;
  localparam int unsigned WAYS        = 3;
  localparam int unsigned ENTRIES     = 16;
  localparam int unsigned MISS_ENTRIES = 6;
  localparam int unsigned TRACKERS    = 4;
  localparam int unsigned WBB_ENTRIES = 2;
  localparam int unsigned POOL_SLOTS  = 8;
`elsif DBL_CFG_LAYOUT
  localparam int unsigned SETS        = 128;
  localparam int unsigned WAYS        = 12;
  localparam int unsigned ENTRIES     = 2048;
  localparam int unsigned MISS_ENTRIES = 40;
  localparam int unsigned TRACKERS    = 32;
  localparam int unsigned WBB_ENTRIES = 16;
  localparam int unsigned POOL_SLOTS  = 64;
`else
  localparam int unsigned SETS        = 2048;
  localparam int unsigned WAYS        = 12;
  localparam int unsigned ENTRIES     = 32768;
  localparam int unsigned MISS_ENTRIES = 40;
  localparam int unsigned TRACKERS    = 32;
  localparam int unsigned WBB_ENTRIES = 16;
  localparam int unsigned POOL_SLOTS  = 64;
`endif

  localparam int unsigned SKEWS       = 2;
  localparam int unsigned REGIONS     = 16;
  localparam int unsigned PARTITIONS  = 16;
  localparam int unsigned DOMAINS     = 256;
  localparam int unsigned BANKS       = 4;
  localparam int unsigned LINE_BEATS  = 2;

  // Response room in beats: two per miss entry plus the hits between the
  // decision and the port. The room stays at 96 beats, so that the 64 pool
  // slots still hold a queue for every partition while the room is in use.
  localparam int unsigned HIT_ROOM    = 16;
  localparam int unsigned RSP_ROOM    = 2 * MISS_ENTRIES + HIT_ROOM;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned ADDR_W      = 42;
  localparam int unsigned DOM_W       = 8;
  localparam int unsigned ID_W        = 8;
  localparam int unsigned BEAT_W      = 256;
  localparam int unsigned BE_W        = BEAT_W / 8;
  localparam int unsigned KEY_W       = 64;
  localparam int unsigned PART_W      = $clog2(PARTITIONS);
  localparam int unsigned REGION_W    = $clog2(REGIONS);
  localparam int unsigned SET_W       = $clog2(SETS);
  localparam int unsigned WAY_W       = $clog2(WAYS);
  localparam int unsigned FPTR_W      = $clog2(ENTRIES);
  localparam int unsigned OFFSET_W    = FPTR_W - REGION_W;
  localparam int unsigned RPTR_W      = 1 + SET_W + WAY_W;
  localparam int unsigned ENT_W       = $clog2(MISS_ENTRIES);
  localparam int unsigned TRK_W       = $clog2(TRACKERS);
  localparam int unsigned WBB_W       = $clog2(WBB_ENTRIES);
  localparam int unsigned SLOT_W      = $clog2(POOL_SLOTS);
  localparam int unsigned BANK_W      = $clog2(BANKS);
  localparam int unsigned ROOM_W      = $clog2(RSP_ROOM + 1);
  localparam int unsigned SEQ_W       = 8;
  localparam int unsigned RSP_CNT_W   = 5;
  localparam int unsigned WAYCNT_W    = $clog2(WAYS + 1);
  localparam int unsigned SPREAD_W    = 8;

  // AXI4 master
  localparam int unsigned AXI_ID_W    = 5;
  localparam int unsigned AXI_ADDR_W  = ADDR_W + 6;
  localparam int unsigned AXI_DATA_W  = BEAT_W;

  // APB4 slave
  localparam int unsigned APB_ADDR_W  = 16;
  localparam int unsigned APB_DATA_W  = 32;

  // Counters and events
  localparam int unsigned CNT_W       = 32;

  // ---------------------------------------------------------------------------
  // Scalar types
  // ---------------------------------------------------------------------------

  typedef logic [ADDR_W-1:0]     addr_t;
  typedef logic [DOM_W-1:0]      dom_t;
  typedef logic [ID_W-1:0]       id_t;
  typedef logic [BEAT_W-1:0]     beat_t;
  typedef logic [BE_W-1:0]       be_t;
  typedef logic [KEY_W-1:0]      key_t;
  typedef logic [PART_W-1:0]     part_t;
  typedef logic [REGION_W-1:0]   region_t;
  typedef logic [REGIONS-1:0]    bitmap_t;
  typedef logic [SET_W-1:0]      set_t;
  typedef logic [WAY_W-1:0]      way_t;
  typedef logic [FPTR_W-1:0]     fptr_t;
  typedef logic [ENT_W-1:0]      ent_t;
  typedef logic [TRK_W-1:0]      trk_t;
  typedef logic [WBB_W-1:0]      wbb_t;
  typedef logic [SLOT_W-1:0]     slot_t;
  typedef logic [SEQ_W-1:0]      seq_t;
  typedef logic [RSP_CNT_W-1:0]  rsp_cnt_t;
  typedef logic [WAYCNT_W-1:0]   waycnt_t;
  typedef logic [SPREAD_W-1:0]   spread_t;

  // ---------------------------------------------------------------------------
  // Opcodes and response status
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OP_READ      = 2'd0,
    OP_WRITE     = 2'd1,
    OP_CLEAN_INV = 2'd2,
    OP_STASH     = 2'd3
  } op_e;

  typedef enum logic [1:0] {
    RSP_OKAY     = 2'd0,
    RSP_MEM_ERR  = 2'd1,
    RSP_REQ_ERR  = 2'd2
  } status_e;

  localparam logic [1:0] AXI_RESP_OKAY   = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR  = 2'b01;
  localparam logic [2:0] AXI_SIZE_BEAT   = 3'd5;
  localparam logic [7:0] AXI_LEN_LINE    = 8'd1;

  // ---------------------------------------------------------------------------
  // Stored words
  // ---------------------------------------------------------------------------

  // Reverse pointer: location of a tag
  typedef struct packed {
    logic skew;
    set_t set;
    way_t way;
  } rptr_t;

  // Tag RAM word
  typedef struct packed {
    logic  valid;
    dom_t  dom;
    addr_t addr;
    fptr_t fptr;
  } tag_t;

  // Data-entry metadata word
  typedef struct packed {
    logic  valid;
    logic  dirty;
    rptr_t rptr;
  } meta_t;

  // Metadata RAM word of four entries, words spread over four banks
  localparam int unsigned META_BANKS  = 4;
  localparam int unsigned META_LANES  = 4;
  localparam int unsigned META_ROWS   = ENTRIES / (META_BANKS * META_LANES);
  localparam int unsigned META_BANK_W = $clog2(META_BANKS);
  localparam int unsigned META_LANE_W = $clog2(META_LANES);
  localparam int unsigned META_ROW_W  = (META_ROWS > 1) ? $clog2(META_ROWS) : 1;

  typedef logic [META_BANK_W-1:0] meta_bank_t;
  typedef logic [META_LANE_W-1:0] meta_lane_t;
  typedef logic [META_ROW_W-1:0]  meta_row_t;
  typedef meta_t [META_LANES-1:0] meta_word_t;

  // Entry bits from the bottom: bank, lane in the word, row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic meta_bank_t meta_bank(input fptr_t fptr);
    return fptr[META_BANK_W-1:0];
  endfunction

  function automatic meta_lane_t meta_lane(input fptr_t fptr);
    return fptr[META_BANK_W+:META_LANE_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The entry is widened by one bit so that the shift also works at the
  // formal size, where every bank holds a single word at row zero.
  function automatic meta_row_t meta_row(input fptr_t fptr);
    logic [FPTR_W:0] wide;
    wide = {1'b0, fptr};
    return META_ROW_W'(wide >> (META_BANK_W + META_LANE_W));
  endfunction

  function automatic logic meta_same_word(input fptr_t a, input fptr_t b);
    return (meta_bank(a) == meta_bank(b)) && (meta_row(a) == meta_row(b));
  endfunction

  // ---------------------------------------------------------------------------
  // Request record from admission to decision
  // ---------------------------------------------------------------------------

  typedef struct packed {
    slot_t      slot;
    op_e        op;
    addr_t      addr;
    dom_t       dom;
    id_t        id;
    part_t      part;
    logic       full;
    logic       malformed;
    logic       replay;
    ent_t       ent;
    logic [1:0] gen;
    logic       err;
    logic       wbb_held;
  } req_t;

  // ---------------------------------------------------------------------------
  // Decision record to the miss entries
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    DEC_ALLOC           = 3'd0,
    DEC_MERGE           = 3'd1,
    DEC_REPLAY_DONE     = 3'd2,
    DEC_REPLAY_PRIMARY  = 3'd3,
    DEC_REPLAY_SQUASH   = 3'd4,
    DEC_WBB_WAIT        = 3'd5,
    DEC_REPLAY_WBB_WAIT = 3'd6
  } dec_kind_e;

  typedef struct packed {
    dec_kind_e  kind;
    ent_t       ent;
    slot_t      slot;
    op_e        op;
    addr_t      addr;
    dom_t       dom;
    id_t        id;
    part_t      part;
    logic       full;
    logic       hit;
    logic       install;
    logic       uncached;
    fptr_t      fptr;
    seq_t       seq;
    logic       wbb_take;
    logic       wbb_drop;
  } dec_t;

  // ---------------------------------------------------------------------------
  // Search result from the miss entries
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic       match;
    ent_t       ent;
    logic       squash;
  } search_t;

  // ---------------------------------------------------------------------------
  // Miss-entry kinds and phases
  // ---------------------------------------------------------------------------

  // Kind of primary
  typedef enum logic [2:0] {
    K_READ_FILL = 3'd0,
    K_READ_UNC  = 3'd1,
    K_WR_FULL   = 3'd2,
    K_WR_PART   = 3'd3,
    K_WR_UNC    = 3'd4,
    K_CI_HIT    = 3'd5,
    K_CI_MISS   = 3'd6
  } ent_kind_e;

  // Entry phase
  typedef enum logic [3:0] {
    P_IDLE     = 4'd0,
    P_WAIT     = 4'd1,
    P_AR       = 4'd2,
    P_RDATA    = 4'd3,
    P_WBALLOC  = 4'd4,
    P_TOWB     = 4'd5,
    P_BWAIT    = 4'd6,
    P_RSP      = 4'd7,
    P_CMD      = 4'd8,
    P_REL      = 4'd9,
    P_RELWAIT  = 4'd10,
    P_REPLAY   = 4'd11,
    P_RESV     = 4'd12
  } ent_phase_e;

  // ---------------------------------------------------------------------------
  // Commands to the replacement unit
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RC_INSTALL    = 2'd0,
    RC_INVALIDATE = 2'd1,
    RC_SET_DIRTY  = 2'd2,
    RC_RELEASE    = 2'd3
  } rcmd_kind_e;

  typedef struct packed {
    rcmd_kind_e kind;
    seq_t       seq;
    ent_t       ent;
    fptr_t      fptr;
    rptr_t      rptr;
    addr_t      addr;
    dom_t       dom;
    logic       dirty;
    logic       write;
    slot_t      slot;
    id_t        id;
    op_e        op;
  } rcmd_t;

  // ---------------------------------------------------------------------------
  // Tag maintenance port
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic  valid;
    logic  write;
    rptr_t loc;
    tag_t  wdata;
  } maint_op_t;

  // Two operations for each of two installs, and the pending entries retired
  localparam int unsigned MAINT_OPS      = 4;
  localparam int unsigned MAINT_INSTALLS = 2;

  typedef logic [$clog2(MAINT_INSTALLS + 1)-1:0] retire_t;

  // ---------------------------------------------------------------------------
  // Commands to the data store
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    DC_READ       = 3'd0,
    DC_WRITE      = 3'd1,
    DC_VICTIM     = 3'd2,
    DC_MARK       = 3'd3,
    DC_RESPOND    = 3'd4,
    DC_POOL_TO_WB = 3'd5
  } dcmd_kind_e;

  typedef struct packed {
    dcmd_kind_e kind;
    fptr_t      fptr;
    slot_t      slot;
    id_t        id;
    op_e        op;
    status_e    status;
    wbb_t       wbb;
    seq_t       seq;
    logic       respond;
  } dcmd_t;

  // Memory read beat handed to the data store
  typedef struct packed {
    trk_t       trk;
    logic       beat;
    beat_t      data;
    logic       err;
    logic       fill;
    fptr_t      fptr;
    logic       forward;
    slot_t      slot;
    id_t        id;
  } rbeat_t;

  // Write-back buffer data write
  typedef struct packed {
    wbb_t       wbb;
    logic       beat;
    beat_t      data;
    be_t        strb;
  } wbb_wr_t;

  // Completed response beats returned to admission
  typedef struct packed {
    slot_t      slot;
    logic [1:0] beats;
  } rsp_done_t;

  // ---------------------------------------------------------------------------
  // Event pulses to the counters
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic hit;
    logic miss;
    logic install;
    logic global_evict;
    logic writeback;
    logic reloc_attempt;
    logic reloc_success;
    logic conflict;
    logic uncached;
    logic refresh;
    logic mem_error;
    logic stash;
  } events_t;

  // ---------------------------------------------------------------------------
  // Entry and tracker picks
  // ---------------------------------------------------------------------------

  // Lowest set bit
  function automatic ent_t first_ent(input logic [MISS_ENTRIES-1:0] req);
    ent_t idx;
    idx = '0;
    for (int i = MISS_ENTRIES - 1; i >= 0; i--) begin
      if (req[i]) begin
        idx = ent_t'(i);
      end
    end
    return idx;
  endfunction

  // Lowest set bit as a one-hot vector, from a prefix OR of logarithmic depth
  function automatic logic [MISS_ENTRIES-1:0] first_ent_vec(input logic [MISS_ENTRIES-1:0] req);
    logic [MISS_ENTRIES-1:0] lower;
    lower = req;
    for (int shift = 1; shift < MISS_ENTRIES; shift = shift * 2) begin
      lower = lower | (lower << shift);
    end
    return req & ~(lower << 1);
  endfunction

  // Round-robin pick after the last grant
  function automatic ent_t rr_ent(input logic [MISS_ENTRIES-1:0] req, input ent_t last);
    logic [MISS_ENTRIES-1:0] upper;
    for (int i = 0; i < MISS_ENTRIES; i++) begin
      upper[i] = req[i] && (ent_t'(i) > last);
    end
    return (|upper) ? first_ent(upper) : first_ent(req);
  endfunction

  // Lowest set bit
  function automatic trk_t first_trk(input logic [TRACKERS-1:0] req);
    trk_t idx;
    idx = '0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (req[i]) begin
        idx = trk_t'(i);
      end
    end
    return idx;
  endfunction

  // Round-robin pick after the last grant
  function automatic trk_t rr_trk(input logic [TRACKERS-1:0] req, input trk_t last);
    logic [TRACKERS-1:0] upper;
    for (int i = 0; i < TRACKERS; i++) begin
      upper[i] = req[i] && (trk_t'(i) > last);
    end
    return (|upper) ? first_trk(upper) : first_trk(req);
  endfunction

  // ---------------------------------------------------------------------------
  // Index function constants
  // ---------------------------------------------------------------------------

  localparam int unsigned PERM_ROUNDS = 6;

  localparam logic [ADDR_W-1:0] PERM_RC [PERM_ROUNDS] = '{
    42'h2B7E151628A,
    42'h0ED2A6ABF71,
    42'h158809CF4F3,
    42'h243F6A8885A,
    42'h308D313198A,
    42'h2E0370734A4
  };

  localparam logic [2:0] PERM_SBOX [8] = '{
    3'd1, 3'd0, 3'd3, 3'd4, 3'd2, 3'd6, 3'd7, 3'd5
  };

  localparam int unsigned PERM_ROT_KEY_LO = 7;
  localparam int unsigned PERM_ROT_KEY_HI = 13;
  localparam int unsigned PERM_ROT_TWEAK  = 5;
  localparam int unsigned PERM_LIN_A      = 7;
  localparam int unsigned PERM_LIN_B      = 19;

endpackage
