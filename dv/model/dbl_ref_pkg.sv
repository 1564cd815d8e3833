// =============================================================================
// dbl_ref_pkg.sv
// Transaction-level reference model of the slice
// =============================================================================

package dbl_ref_pkg;

  import dbl_pkg::SETS;
  import dbl_pkg::WAYS;
  import dbl_pkg::ENTRIES;
  import dbl_pkg::TRACKERS;
  import dbl_pkg::PARTITIONS;
  import dbl_pkg::DOMAINS;
  import dbl_pkg::REGIONS;

  // ---------------------------------------------------------------------------
  // Geometry and types
  // ---------------------------------------------------------------------------

  localparam int unsigned REF_SET_W    = $clog2(SETS);
  localparam int unsigned REF_FPTR_W   = $clog2(ENTRIES);
  localparam int unsigned REF_OFFSET_W = REF_FPTR_W - 4;

  typedef logic [41:0]  ref_addr_t;
  typedef logic [7:0]   ref_dom_t;
  typedef logic [63:0]  ref_key_t;
  typedef logic [511:0] line_t;
  typedef logic [63:0]  line_be_t;

  typedef enum int {
    REF_READ      = 0,
    REF_WRITE     = 1,
    REF_CLEAN_INV = 2,
    REF_STASH     = 3
  } ref_op_e;

  localparam logic [1:0] ST_OKAY    = 2'd0;
  localparam logic [1:0] ST_MEM_ERR = 2'd1;
  localparam logic [1:0] ST_REQ_ERR = 2'd2;

  // How a response's data is checked
  localparam int CHECK_NONE    = 0;
  localparam int CHECK_EXACT   = 1;
  localparam int CHECK_HISTORY = 2;
  localparam int CHECK_ERR_LINE = 3;

  // Request beats and response beats per opcode
  function automatic int req_beats(int op);
    return (op == REF_WRITE || op == REF_STASH) ? 2 : 1;
  endfunction

  function automatic int rsp_beats(int op);
    return (op == REF_READ) ? 2 : 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Index function
  // ---------------------------------------------------------------------------

  localparam logic [41:0] RC [6] = '{
    42'h2B7E151628A,
    42'h0ED2A6ABF71,
    42'h158809CF4F3,
    42'h243F6A8885A,
    42'h308D313198A,
    42'h2E0370734A4
  };

  localparam logic [2:0] SBOX [8] = '{3'd1, 3'd0, 3'd3, 3'd4, 3'd2, 3'd6, 3'd7, 3'd5};

  function automatic logic [41:0] rotl42(logic [41:0] v, int unsigned n);
    int unsigned s;
    s = n % 42;
    if (s == 0) return v;
    return (v << s) | (v >> (42 - s));
  endfunction

  // The high key word enters the even rounds only
  function automatic logic [41:0] round_key(ref_key_t k, logic [41:0] ts, int r);
    logic [41:0] kh;
    logic [41:0] rk;
    kh = {k[63:42], k[63:44]};
    rk = rotl42(k[41:0], 7 * r) ^ rotl42(ts, 5 * r) ^ RC[r];
    if (r % 2 == 0) rk = rk ^ rotl42(kh, 13 * r);
    return rk;
  endfunction

  function automatic logic [41:0] perm(ref_key_t k, logic [7:0] t, logic [41:0] x);
    logic [41:0] ts;
    logic [41:0] y;
    ts = {t[1:0], t, t, t, t, t};
    y  = x;
    for (int r = 0; r < 6; r++) begin
      y = y ^ round_key(k, ts, r);
      for (int j = 0; j < 14; j++) y[3*j+:3] = SBOX[y[3*j+:3]];
      y = y ^ rotl42(y, 7) ^ rotl42(y, 19);
    end
    return y;
  endfunction

  // Rotations whose sum inverts y ^ rotl(y, 7) ^ rotl(y, 19)
  localparam int LINV_ROT [21] = '{
    2, 5, 6, 9, 11, 12, 14, 15, 16, 18, 19, 22, 23, 24, 26, 28, 29, 34, 36, 37, 38
  };

  localparam logic [2:0] SBOX_INV [8] = '{3'd1, 3'd0, 3'd4, 3'd2, 3'd3, 3'd7, 3'd5, 3'd6};

  // Inverse of perm, used to make addresses that index chosen sets
  function automatic logic [41:0] perm_inv(ref_key_t k, logic [7:0] t, logic [41:0] y);
    logic [41:0] ts;
    logic [41:0] x;
    ts = {t[1:0], t, t, t, t, t};
    for (int r = 5; r >= 0; r--) begin
      x = '0;
      foreach (LINV_ROT[i]) x = x ^ rotl42(y, LINV_ROT[i]);
      for (int j = 0; j < 14; j++) x[3*j+:3] = SBOX_INV[x[3*j+:3]];
      y = x ^ round_key(k, ts, r);
    end
    return y;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory contents before any write
  // ---------------------------------------------------------------------------

  function automatic logic [63:0] mix64(logic [63:0] z);
    z = z + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic line_t mem_init(ref_addr_t addr, logic [63:0] salt);
    line_t line;
    for (int w = 0; w < 8; w++) line[64*w+:64] = mix64({19'd0, addr, 3'(w)} ^ salt);
    return line;
  endfunction

  function automatic line_t merge(line_t old_line, line_t data, line_be_t be);
    line_t line;
    line = old_line;
    for (int b = 0; b < 64; b++) if (be[b]) line[8*b+:8] = data[8*b+:8];
    return line;
  endfunction

  // ---------------------------------------------------------------------------
  // Request and prediction records
  // ---------------------------------------------------------------------------

  class ref_pred;
    logic [1:0] status;
    int         beats;
    line_t      data;
    bit         check_data;
    bit         hit;
    bit         install;
    bit         uncached;
    bit         conflict;
    bit         evicted;
    bit         conflict_evict;
    bit         relocated;
    int         reloc_tries;
    int         outputs;
    ref_addr_t  victim_addr;
    ref_dom_t   victim_dom;
    ref_addr_t  reloc_addr;
    ref_dom_t   reloc_dom;
    int         reloc_skew;
    int         reloc_set;
    int         reloc_way;
    int         skew;
    int         set;
    int         way;
    int         entry;
    ref_addr_t  reads[$];
    ref_addr_t  writes[$];
    line_t      write_data[$];
    line_be_t   write_strb[$];

    function new();
      status = ST_OKAY;
      beats = 1;
      data = '0;
      check_data = 0;
      hit = 0;
      install = 0;
      uncached = 0;
      conflict = 0;
      evicted = 0;
      conflict_evict = 0;
      relocated = 0;
      reloc_tries = 0;
      outputs = 0;
      victim_addr = '0;
      victim_dom = '0;
      reloc_addr = '0;
      reloc_dom = '0;
      reloc_skew = -1;
      reloc_set = -1;
      reloc_way = -1;
      skew = -1;
      set = -1;
      way = -1;
      entry = -1;
    endfunction
  endclass

  class ref_req;
    int        op;
    ref_addr_t addr;
    ref_dom_t  dom;
    logic [7:0] id;
    line_t     data;
    line_be_t  be;
    int        beats;
    bit        malformed;
    // Filled in by the testbench
    longint    accept_cycle;
    longint    seq;
    int        rsp_seen;
    longint    first_valid_cycle;
    longint    done_cycle;
    bit        done;
    // Expected response
    logic [1:0] exp_status;
    int        exp_beats;
    line_t     exp_data;
    int        exp_check;
    line_t     rsp_data;
    logic [1:0] rsp_status;
    ref_pred   pred;

    function new();
      op = REF_READ;
      addr = '0;
      dom = '0;
      id = '0;
      data = '0;
      be = '0;
      beats = 1;
      malformed = 0;
      accept_cycle = 0;
      seq = 0;
      rsp_seen = 0;
      first_valid_cycle = -1;
      done_cycle = -1;
      done = 0;
      exp_status = ST_OKAY;
      exp_beats = 1;
      exp_data = '0;
      exp_check = CHECK_NONE;
      rsp_data = '0;
      rsp_status = '0;
      pred = null;
    endfunction

    function bit full_line();
      return be == '1;
    endfunction

    function string show();
      return $sformatf("op=%0d addr=%011h dom=%0d id=%0d beats=%0d be=%016h", op, addr, dom, id,
                       beats, be);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Slice model
  // ---------------------------------------------------------------------------

  class ref_model;

    // Configuration
    ref_key_t   key_skew[2];
    ref_key_t   key_gen;
    longint     gen_count;
    int         usable_ways;
    int         reloc_attempts;
    bit         tie_skew1;
    logic [15:0] part_regions[PARTITIONS];
    logic [3:0] domain_part[DOMAINS];

    // Tags
    bit         tag_valid[2][SETS][WAYS];
    ref_dom_t   tag_dom[2][SETS][WAYS];
    ref_addr_t  tag_addr[2][SETS][WAYS];
    int         tag_fptr[2][SETS][WAYS];

    // Data entries
    bit         ent_valid[ENTRIES];
    bit         ent_dirty[ENTRIES];
    bit         ent_held[ENTRIES];
    int         ent_skew[ENTRIES];
    int         ent_set[ENTRIES];
    int         ent_way[ENTRIES];
    line_t      ent_data[ENTRIES];

    // Memory image and injected errors
    logic [63:0] salt;
    line_t      mem[ref_addr_t];
    bit         rd_err[ref_addr_t];
    bit         wr_err[ref_addr_t];
    int unsigned rd_fail_left[ref_addr_t];
    int unsigned wr_fail_left[ref_addr_t];

    // Counters
    longint     cnt_hits;
    longint     cnt_misses;
    longint     cnt_installs;
    longint     cnt_evictions;
    longint     cnt_writebacks;
    longint     cnt_conflicts;
    longint     cnt_uncached;
    longint     cnt_stashes;
    longint     cnt_mem_errors;
    longint     cnt_reloc_attempts;
    longint     cnt_reloc_success;
    longint     cnt_dom_conflicts[DOMAINS];
    bit         hitmiss_known;

    function new(logic [63:0] mem_salt);
      salt = mem_salt;
      usable_ways = WAYS;
      reloc_attempts = 0;
      tie_skew1 = 0;
      for (int p = 0; p < PARTITIONS; p++) part_regions[p] = (p == 0) ? 16'hFFFF : 16'h0000;
      for (int d = 0; d < DOMAINS; d++) domain_part[d] = '0;
      key_skew[0] = '0;
      key_skew[1] = '0;
      key_gen = '0;
      reset();
    endfunction

    // Reset and RAM clear: configuration returns to its reset values, memory stays
    function void reset();
      usable_ways = WAYS;
      reloc_attempts = 0;
      tie_skew1 = 0;
      for (int p = 0; p < PARTITIONS; p++) part_regions[p] = (p == 0) ? 16'hFFFF : 16'h0000;
      for (int d = 0; d < DOMAINS; d++) domain_part[d] = '0;
      gen_count = 0;
      for (int s = 0; s < 2; s++)
        for (int i = 0; i < SETS; i++)
          for (int w = 0; w < WAYS; w++) tag_valid[s][i][w] = 0;
      for (int e = 0; e < ENTRIES; e++) begin
        ent_valid[e] = 0;
        ent_dirty[e] = 0;
        ent_held[e]  = 0;
      end
      for (int d = 0; d < DOMAINS; d++) cnt_dom_conflicts[d] = 0;
      cnt_reloc_attempts = 0;
      cnt_reloc_success = 0;
      cnt_hits = 0;
      cnt_misses = 0;
      cnt_installs = 0;
      cnt_evictions = 0;
      cnt_writebacks = 0;
      cnt_conflicts = 0;
      cnt_uncached = 0;
      cnt_stashes = 0;
      cnt_mem_errors = 0;
      hitmiss_known = 1;
    endfunction

    function void set_keys(ref_key_t k0, ref_key_t k1, ref_key_t kg);
      key_skew[0] = k0;
      key_skew[1] = k1;
      key_gen = kg;
    endfunction

    // Key refresh: every valid entry cleaned and invalidated in entry order, then
    // the committed keys made active. The caller counts refreshes.
    function void refresh(ref_key_t k0, ref_key_t k1, ref_key_t kg, ref_pred p);
      for (int e = 0; e < ENTRIES; e++) begin
        if (!ent_valid[e]) continue;
        if (ent_dirty[e]) begin
          cnt_writebacks++;
          void'(mem_write(p, tag_addr[ent_skew[e]][ent_set[e]][ent_way[e]], ent_data[e], '1));
        end
        remove_entry(e);
      end
      set_keys(k0, k1, kg);
      gen_count = 0;
      cnt_conflicts = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Placement helpers
    // -------------------------------------------------------------------------

    function int set_index(int skew, ref_dom_t dom, ref_addr_t addr);
      logic [41:0] y;
      y = perm(key_skew[skew], dom, addr);
      return int'(y & 42'(SETS - 1));
    endfunction

    function logic [41:0] gen_next();
      logic [41:0] g;
      g = perm(key_gen, 8'd0, 42'(gen_count));
      gen_count++;
      return g;
    endfunction

    function int draw_entry(logic [41:0] g, logic [15:0] bitmap);
      int n;
      int k;
      int region;
      int seen;
      int offset;
      n = $countones(bitmap);
      k = int'((longint'(g[16:1]) * n) >> 16);
      region = -1;
      seen = 0;
      for (int r = 0; r < 16; r++) begin
        if (bitmap[r]) begin
          if (seen == k && region < 0) region = r;
          seen++;
        end
      end
      offset = (REF_OFFSET_W == 0) ? 0 : int'((g >> 17) & ((42'd1 << REF_OFFSET_W) - 1));
      return region * (1 << REF_OFFSET_W) + offset;
    endfunction

    function bit lookup(ref_dom_t dom, ref_addr_t addr, output int skew, output int set,
                        output int way);
      for (int s = 0; s < 2; s++) begin
        int i;
        i = set_index(s, dom, addr);
        for (int w = 0; w < WAYS; w++) begin
          if (tag_valid[s][i][w] && tag_dom[s][i][w] == dom && tag_addr[s][i][w] == addr) begin
            skew = s;
            set = i;
            way = w;
            return 1;
          end
        end
      end
      skew = -1;
      set = -1;
      way = -1;
      return 0;
    endfunction

    function int count_invalid(int skew, int set);
      int c;
      c = 0;
      for (int w = 0; w < usable_ways; w++) if (!tag_valid[skew][set][w]) c++;
      return c;
    endfunction

    function int lowest_invalid(int skew, int set);
      for (int w = 0; w < usable_ways; w++) if (!tag_valid[skew][set][w]) return w;
      return -1;
    endfunction

    // Start way of an install, from the index output above the set bits
    function int start_way(int skew, ref_dom_t dom, ref_addr_t addr);
      logic [41:0] y;
      y = perm(key_skew[skew], dom, addr);
      return int'((longint'(y[REF_SET_W+7:REF_SET_W]) * usable_ways) >> 8);
    endfunction

    // First invalid usable way at or above the start way, else the lowest one
    function int install_way(int skew, ref_dom_t dom, ref_addr_t addr);
      int set;
      set = set_index(skew, dom, addr);
      for (int w = start_way(skew, dom, addr); w < usable_ways; w++)
        if (!tag_valid[skew][set][w]) return w;
      return lowest_invalid(skew, set);
    endfunction

    // MODE write, effective from the next decision
    function void set_mode(int usable, int attempts, bit skew1);
      usable_ways = usable;
      reloc_attempts = attempts;
      tie_skew1 = skew1;
    endfunction

    // Data entry held by a miss entry, as the testbench sees it
    function void hold_entry(int e, bit held);
      ent_held[e] = held;
    endfunction

    // Line address of the domain whose set in the skew is the given one
    function ref_addr_t addr_for_set(int skew, ref_dom_t dom, int set);
      logic [41:0] y;
      y = {$urandom, $urandom};
      y[REF_SET_W-1:0] = REF_SET_W'(set);
      return perm_inv(key_skew[skew], dom, y);
    endfunction

    function int pick_index(logic [41:0] g, int n);
      return int'((longint'(g[16:1]) * n) >> 16);
    endfunction

    function bit entry_in_regions(int e, logic [15:0] bitmap);
      return bitmap[e>>REF_OFFSET_W];
    endfunction

    // Candidate tags of a conflict, skew 0 ways first, then skew 1
    function void conflict_candidates(int set0, int set1, bit conflict_kind,
                                      logic [15:0] bitmap, output int cand_skew[$],
                                      output int cand_way[$]);
      int i;
      int e;
      cand_skew.delete();
      cand_way.delete();
      for (int s = 0; s < 2; s++) begin
        i = (s == 0) ? set0 : set1;
        for (int w = 0; w < usable_ways; w++) begin
          if (!tag_valid[s][i][w]) continue;
          e = tag_fptr[s][i][w];
          if (conflict_kind && (ent_held[e] || !entry_in_regions(e, bitmap))) continue;
          cand_skew.push_back(s);
          cand_way.push_back(w);
        end
      end
    endfunction

    function line_t mem_line(ref_addr_t addr);
      if (mem.exists(addr)) return mem[addr];
      return mem_init(addr, salt);
    endfunction

    // Injected errors of the next access, consumed as memory answers it
    function bit read_fails(ref_addr_t addr);
      if (rd_err.exists(addr)) return 1;
      if (!rd_fail_left.exists(addr)) return 0;
      if (rd_fail_left[addr] <= 1) rd_fail_left.delete(addr);
      else rd_fail_left[addr] = rd_fail_left[addr] - 1;
      return 1;
    endfunction

    function bit write_fails(ref_addr_t addr);
      if (wr_err.exists(addr)) return 1;
      if (!wr_fail_left.exists(addr)) return 0;
      if (wr_fail_left[addr] <= 1) wr_fail_left.delete(addr);
      else wr_fail_left[addr] = wr_fail_left[addr] - 1;
      return 1;
    endfunction

    // Write to memory as the slave commits it
    function bit mem_write(ref_pred p, ref_addr_t addr, line_t data, line_be_t strb);
      p.writes.push_back(addr);
      p.write_data.push_back(data);
      p.write_strb.push_back(strb);
      if (write_fails(addr)) begin
        cnt_mem_errors++;
        return 0;
      end
      mem[addr] = merge(mem_line(addr), data, strb);
      return 1;
    endfunction

    function void remove_entry(int e);
      tag_valid[ent_skew[e]][ent_set[e]][ent_way[e]] = 0;
      ent_valid[e] = 0;
      ent_dirty[e] = 0;
    endfunction

    // Region walk: valid entries in ascending order, dirty lines written back
    function void walk_region(int region, ref_pred p);
      int e;
      for (int k = 0; k < (1 << REF_OFFSET_W); k++) begin
        e = region * (1 << REF_OFFSET_W) + k;
        if (!ent_valid[e]) continue;
        if (ent_dirty[e]) begin
          cnt_writebacks++;
          void'(mem_write(p, tag_addr[ent_skew[e]][ent_set[e]][ent_way[e]], ent_data[e], '1));
        end
        remove_entry(e);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Serialized prediction
    // -------------------------------------------------------------------------

    // Applies one request to the model and returns what the ports must show.
    // The request must start after every earlier one has completed at the ports.
    function ref_pred predict(ref_req r);
      ref_pred p;
      int s;
      int i;
      int w;
      int e;
      p = new();
      p.beats = rsp_beats(r.op);

      // Counted as neither a hit nor a miss
      if (r.malformed) begin
        p.status = ST_REQ_ERR;
        return p;
      end

      if (r.op == REF_STASH) cnt_stashes++;

      if (r.op == REF_CLEAN_INV) begin
        if (lookup(r.dom, r.addr, s, i, w)) begin
          p.hit = 1;
          cnt_hits++;
          e = tag_fptr[s][i][w];
          if (ent_dirty[e]) begin
            cnt_writebacks++;
            if (!mem_write(p, r.addr, ent_data[e], '1)) p.status = ST_MEM_ERR;
          end
          remove_entry(e);
        end else begin
          cnt_misses++;
        end
        return p;
      end

      if (lookup(r.dom, r.addr, s, i, w)) begin
        p.hit = 1;
        cnt_hits++;
        e = tag_fptr[s][i][w];
        p.skew = s;
        p.set = i;
        p.way = w;
        p.entry = e;
        if (r.op == REF_READ) begin
          p.data = ent_data[e];
          p.check_data = 1;
        end else begin
          ent_data[e]  = merge(ent_data[e], r.data, r.be);
          ent_dirty[e] = 1;
        end
        return p;
      end

      cnt_misses++;
      miss(r, p);
      return p;
    endfunction

    function void miss(ref_req r, ref_pred p);
      logic [15:0] bitmap;
      int set0;
      int set1;
      int c0;
      int c1;
      int skew;
      int way;
      int e;
      int draws;
      logic [41:0] g;
      int cand_skew[$];
      int cand_way[$];
      int k;

      bitmap = part_regions[domain_part[r.dom]];
      if (bitmap == 0) begin
        uncached(r, p);
        return;
      end

      set0 = set_index(0, r.dom, r.addr);
      set1 = set_index(1, r.dom, r.addr);
      c0 = count_invalid(0, set0);
      c1 = count_invalid(1, set1);
      skew = -1;
      way = -1;

      // Conflict: relocation, then the conflict choice or uncached service
      if (c0 == 0 && c1 == 0) begin
        p.conflict = 1;
        if (relocate(p, set0, set1)) begin
          skew = p.reloc_skew;
          way = p.reloc_way;
        end else begin
          cnt_conflicts++;
          cnt_dom_conflicts[r.dom]++;
          conflict_candidates(set0, set1, 1, bitmap, cand_skew, cand_way);
          if (cand_skew.size() == 0) begin
            uncached(r, p);
            return;
          end
          g = gen_next();
          p.outputs++;
          k = pick_index(g, cand_skew.size());
          skew = cand_skew[k];
          way = cand_way[k];
          p.set = (skew == 0) ? set0 : set1;
          e = tag_fptr[skew][p.set][way];
          p.conflict_evict = 1;
          p.install = 1;
          p.skew = skew;
          p.way = way;
          p.entry = e;
          cnt_installs++;
          evict(p, e);
          fill(r, p, skew, p.set, way, e);
          return;
        end
      end

      // Install output: tie-break bit and first draw, then redraws of held entries
      g = gen_next();
      p.outputs++;
      if (skew < 0) begin
        if (c0 > c1) skew = 0;
        else if (c1 > c0) skew = 1;
        else skew = tie_skew1 ? 1 : int'(g[0]);
        way = install_way(skew, r.dom, r.addr);
      end
      e = draw_entry(g, bitmap);
      draws = 1;
      while (ent_held[e] && draws < 4) begin
        g = gen_next();
        p.outputs++;
        e = draw_entry(g, bitmap);
        draws++;
      end
      if (ent_held[e]) begin
        uncached(r, p);
        return;
      end

      p.install = 1;
      p.skew = skew;
      p.set = (skew == 0) ? set0 : set1;
      p.way = way;
      p.entry = e;
      cnt_installs++;
      evict(p, e);
      fill(r, p, skew, p.set, way, e);
    endfunction

    // Relocation attempts; on success the vacated way is in reloc_skew, reloc_set, reloc_way
    function bit relocate(ref_pred p, int set0, int set1);
      int cand_skew[$];
      int cand_way[$];
      logic [41:0] g;
      int k;
      int s;
      int i;
      int w;
      int j;
      int t;
      int e;
      for (int attempt = 0; attempt < reloc_attempts; attempt++) begin
        conflict_candidates(set0, set1, 0, '0, cand_skew, cand_way);
        if (cand_skew.size() == 0) return 0;
        g = gen_next();
        p.outputs++;
        p.reloc_tries++;
        cnt_reloc_attempts++;
        k = pick_index(g, cand_skew.size());
        s = cand_skew[k];
        w = cand_way[k];
        i = (s == 0) ? set0 : set1;
        j = set_index(1 - s, tag_dom[s][i][w], tag_addr[s][i][w]);
        t = lowest_invalid(1 - s, j);
        if (t < 0) continue;

        // Tag moves with its reverse pointer
        e = tag_fptr[s][i][w];
        tag_valid[1-s][j][t] = 1;
        tag_dom[1-s][j][t]   = tag_dom[s][i][w];
        tag_addr[1-s][j][t]  = tag_addr[s][i][w];
        tag_fptr[1-s][j][t]  = e;
        tag_valid[s][i][w]   = 0;
        ent_skew[e] = 1 - s;
        ent_set[e]  = j;
        ent_way[e]  = t;
        cnt_reloc_success++;
        p.relocated  = 1;
        p.reloc_addr = tag_addr[s][i][w];
        p.reloc_dom  = tag_dom[s][i][w];
        p.reloc_skew = s;
        p.reloc_set  = i;
        p.reloc_way  = w;
        return 1;
      end
      return 0;
    endfunction

    // Line held in an entry leaves, written back when dirty
    function void evict(ref_pred p, int e);
      if (!ent_valid[e]) return;
      p.evicted = 1;
      p.victim_addr = tag_addr[ent_skew[e]][ent_set[e]][ent_way[e]];
      p.victim_dom = tag_dom[ent_skew[e]][ent_set[e]][ent_way[e]];
      cnt_evictions++;
      if (ent_dirty[e]) begin
        cnt_writebacks++;
        void'(mem_write(p, p.victim_addr, ent_data[e], '1));
      end
      remove_entry(e);
    endfunction

    // Memory read when needed, then the tag and entry are written
    function void fill(ref_req r, ref_pred p, int skew, int set, int way, int e);
      bit need_read;
      line_t line;
      need_read = (r.op == REF_READ) || !r.full_line();
      line = '0;
      if (need_read) begin
        p.reads.push_back(r.addr);
        if (read_fails(r.addr)) begin
          cnt_mem_errors++;
          p.status = ST_MEM_ERR;
          return;
        end
        line = mem_line(r.addr);
      end
      if (r.op == REF_READ) begin
        p.data = line;
        p.check_data = 1;
      end else begin
        line = merge(line, r.data, r.be);
      end

      tag_valid[skew][set][way] = 1;
      tag_dom[skew][set][way]   = r.dom;
      tag_addr[skew][set][way]  = r.addr;
      tag_fptr[skew][set][way]  = e;
      ent_valid[e] = 1;
      ent_dirty[e] = (r.op != REF_READ);
      ent_skew[e]  = skew;
      ent_set[e]   = set;
      ent_way[e]   = way;
      ent_data[e]  = line;
    endfunction

    function void uncached(ref_req r, ref_pred p);
      p.uncached = 1;
      cnt_uncached++;
      if (r.op == REF_READ) begin
        p.reads.push_back(r.addr);
        if (read_fails(r.addr)) begin
          cnt_mem_errors++;
          p.status = ST_MEM_ERR;
          return;
        end
        p.data = mem_line(r.addr);
        p.check_data = 1;
      end else begin
        if (!mem_write(p, r.addr, r.data, r.be)) p.status = ST_MEM_ERR;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Queries
    // -------------------------------------------------------------------------

    function bit holds(ref_dom_t dom, ref_addr_t addr);
      int s;
      int i;
      int w;
      return lookup(dom, addr, s, i, w);
    endfunction

    function bit holds_dirty(ref_dom_t dom, ref_addr_t addr);
      int s;
      int i;
      int w;
      if (!lookup(dom, addr, s, i, w)) return 0;
      return ent_dirty[tag_fptr[s][i][w]];
    endfunction

    function int valid_entries();
      int c;
      c = 0;
      for (int e = 0; e < ENTRIES; e++) if (ent_valid[e]) c++;
      return c;
    endfunction

    function int dirty_entries();
      int c;
      c = 0;
      for (int e = 0; e < ENTRIES; e++) if (ent_valid[e] && ent_dirty[e]) c++;
      return c;
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // Memory model state shared with the testbench
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [4:0] id;
    ref_addr_t  addr;
    line_t      data;
    line_be_t   strb;
    longint     due;
    longint     hold;
    bit         err;
    int         beat;
  } burst_t;

  // Hold a response until the testbench releases it
  localparam longint HOLD_UNTIL_RELEASE = -1;
  localparam longint HOLD_FOREVER_DUE   = 64'h7FFF_FFFF_FFFF_FFFF;

  class mem_state;

    // Settings
    int unsigned rd_latency;
    int unsigned wr_latency;
    int unsigned jitter;
    int unsigned arready_pct;
    int unsigned awready_pct;
    int unsigned wready_pct;
    int unsigned rvalid_pct;
    int unsigned bvalid_pct;
    bit          reorder;
    bit          interleave;
    int unsigned rready_low_limit;
    logic [63:0] salt;

    // Error injection by line address
    bit          rd_err[ref_addr_t];
    bit          wr_err[ref_addr_t];
    int unsigned rd_fail_left[ref_addr_t];
    int unsigned wr_fail_left[ref_addr_t];

    // Extra response delay for the next access of a line address
    longint      rd_hold[ref_addr_t];
    longint      wr_hold[ref_addr_t];

    // Contents, committed versions and logs
    line_t       mem[ref_addr_t];
    line_t       history[ref_addr_t][$];
    longint      b_cycle[ref_addr_t];
    ref_addr_t   ar_log[$];
    ref_addr_t   aw_log[$];
    line_t       aw_data_log[$];
    line_be_t    aw_strb_log[$];
    bit          ar_err_log[$];
    bit          aw_err_log[$];

    // Transfers in flight
    burst_t      reads[$];
    burst_t      aw_queue[$];
    burst_t      w_queue[$];
    burst_t      writes[$];
    int          wr_out[ref_addr_t];
    bit          rd_id_busy[32];
    bit          wr_id_busy[32];
    int          w_beats;

    longint      cycle;
    int          errors;
    int          ar_count;
    int          aw_count;

    function new(logic [63:0] mem_salt);
      salt = mem_salt;
      rd_latency = 60;
      wr_latency = 60;
      jitter = 0;
      arready_pct = 100;
      awready_pct = 100;
      wready_pct = 100;
      rvalid_pct = 100;
      bvalid_pct = 100;
      reorder = 0;
      interleave = 0;
      rready_low_limit = 8;
      cycle = 0;
      errors = 0;
      ar_count = 0;
      aw_count = 0;
      abandon();
    endfunction

    // Drops every transfer in flight; contents stay
    function void abandon();
      reads.delete();
      aw_queue.delete();
      w_queue.delete();
      writes.delete();
      wr_out.delete();
      for (int i = 0; i < 32; i++) begin
        rd_id_busy[i] = 0;
        wr_id_busy[i] = 0;
      end
      w_beats = 0;
    endfunction

    function line_t read_line(ref_addr_t addr);
      if (mem.exists(addr)) return mem[addr];
      return mem_init(addr, salt);
    endfunction

    function void fail(string msg);
      errors++;
      $display("ERROR %0t axi_mem cycle %0d: %s", $time, cycle, msg);
    endfunction

    function bit quiet();
      return reads.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
             writes.size() == 0 && w_beats == 0;
    endfunction

    function bit write_pending(ref_addr_t addr);
      return wr_out.exists(addr) && wr_out[addr] > 0;
    endfunction

    function void clear_logs();
      ar_log.delete();
      aw_log.delete();
      aw_data_log.delete();
      aw_strb_log.delete();
      ar_err_log.delete();
      aw_err_log.delete();
    endfunction

    // -------------------------------------------------------------------------
    // Faults and held responses for single accesses
    // -------------------------------------------------------------------------

    // The next count reads or writes of the line are answered SLVERR. A failed
    // write leaves memory unchanged.
    function void fail_reads(ref_addr_t addr, int unsigned count = 1);
      rd_fail_left[addr] = count;
    endfunction

    function void fail_writes(ref_addr_t addr, int unsigned count = 1);
      wr_fail_left[addr] = count;
    endfunction

    // The R beats or the B of the next access of the line come the given
    // number of cycles after they would, or at release_line() for HOLD_UNTIL_RELEASE.
    // A held B keeps the write outstanding, so its line stays unchanged.
    function void hold_read(ref_addr_t addr, longint cycles);
      rd_hold[addr] = cycles;
    endfunction

    function void hold_write(ref_addr_t addr, longint cycles);
      wr_hold[addr] = cycles;
    endfunction

    // Makes every held response of the line due now
    function void release_line(ref_addr_t addr);
      foreach (reads[i])
        if (reads[i].addr == addr && reads[i].hold != 0) begin
          reads[i].hold = 0;
          reads[i].due = cycle;
        end
      foreach (aw_queue[i]) if (aw_queue[i].addr == addr) aw_queue[i].hold = 0;
      foreach (writes[i])
        if (writes[i].addr == addr && writes[i].hold != 0) begin
          writes[i].hold = 0;
          writes[i].due = cycle;
        end
    endfunction

    // A response of the line is held now
    function bit held(ref_addr_t addr);
      foreach (reads[i]) if (reads[i].addr == addr && reads[i].hold != 0) return 1;
      foreach (aw_queue[i]) if (aw_queue[i].addr == addr && aw_queue[i].hold != 0) return 1;
      foreach (writes[i]) if (writes[i].addr == addr && writes[i].hold != 0) return 1;
      return 0;
    endfunction

    // Fault and hold of one access, consumed as it is taken
    function bit take_fault(ref bit sticky[ref_addr_t], ref int unsigned left[ref_addr_t],
                            input ref_addr_t addr);
      bit err;
      err = sticky.exists(addr);
      if (left.exists(addr)) begin
        err = 1;
        if (left[addr] <= 1) left.delete(addr);
        else left[addr] = left[addr] - 1;
      end
      return err;
    endfunction

    function longint take_hold(ref longint pending[ref_addr_t], input ref_addr_t addr);
      longint cycles;
      cycles = 0;
      if (pending.exists(addr)) begin
        cycles = pending[addr];
        pending.delete(addr);
      end
      return cycles;
    endfunction

    // Due cycle of a response with its hold applied
    function longint due_after(longint normal, longint hold);
      if (hold == HOLD_UNTIL_RELEASE) return HOLD_FOREVER_DUE;
      return normal + hold;
    endfunction

    // Slave commits a write when it sends the write response
    function void commit(ref_addr_t addr, line_t data, line_be_t strb);
      line_t versions[$];
      mem[addr] = merge(read_line(addr), data, strb);
      if (history.exists(addr)) versions = history[addr];
      versions.push_back(mem[addr]);
      history[addr] = versions;
    endfunction

    function bit in_history(ref_addr_t addr, line_t line);
      line_t versions[$];
      if (line == mem_init(addr, salt)) return 1;
      if (!history.exists(addr)) return 0;
      versions = history[addr];
      foreach (versions[i]) if (versions[i] == line) return 1;
      return 0;
    endfunction

  endclass

endpackage
