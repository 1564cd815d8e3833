// =============================================================================
// dbl_tests_review.svh
// Directed tests for the design review findings
// =============================================================================

// -----------------------------------------------------------------------------
// Review test state
// -----------------------------------------------------------------------------

ref_req      review_batch[$];
bit          review_keys_committed;
longint      review_first_ready;
longint      review_last_clear_low;

localparam logic [15:0] REG_PART_MIN = 16'h0108;
localparam logic [15:0] REG_PART_MAX = 16'h010C;

// Cycles allowed from acceptance to the memory read of a request that
// redraws four times and is served uncached
localparam int LOCKED_AR_BOUND = 64;

// Generator outputs one request can consume: three relocation attempts and
// four draws
localparam int DRAW_LOOKAHEAD = 7;

// -----------------------------------------------------------------------------
// Model queries
// -----------------------------------------------------------------------------

function int next_draw_entry(ref_dom_t dom);
  logic [41:0] g;
  g = perm(model.key_gen, 8'd0, 42'(model.gen_count));
  return model.draw_entry(g, model.part_regions[model.domain_part[dom]]);
endfunction

function ref_addr_t entry_addr(int e);
  return model.tag_addr[model.ent_skew[e]][model.ent_set[e]][model.ent_way[e]];
endfunction

function ref_dom_t entry_dom(int e);
  return model.tag_dom[model.ent_skew[e]][model.ent_set[e]][model.ent_way[e]];
endfunction

function bit sets_full(ref_model m, ref_dom_t dom, ref_addr_t a);
  return m.count_invalid(0, m.set_index(0, dom, a)) == 0 &&
         m.count_invalid(1, m.set_index(1, dom, a)) == 0;
endfunction

// Fresh line that the domain does not hold and can install
function ref_addr_t fresh_addr(ref_dom_t dom);
  ref_addr_t a;
  do a = rand_addr(); while (model.holds(dom, a) || sets_full(model, dom, a));
  return a;
endfunction

// Line whose two candidate sets for the domain are the given ones
function ref_addr_t same_sets_addr(ref_dom_t dom, int set0, int set1);
  ref_addr_t a;
  do a = rand_addr();
  while (model.set_index(0, dom, a) != set0 || model.set_index(1, dom, a) != set1 ||
         model.holds(dom, a));
  return a;
endfunction

// Install choice from the invalid counts: 2 for a conflict, 3 for a tie
function int skew_choice(int count0, int count1);
  if (count0 == 0 && count1 == 0) return 2;
  if (count0 > count1) return 0;
  if (count1 > count0) return 1;
  return 3;
endfunction

// A way freed by an eviction earlier in the batch is busy, not invalid, until
// its invalidation is written. The miss must choose the same skew, or be a
// conflict, whether or not those ways count.
function bit choice_stable(ref_model m, ref_dom_t dom, ref_addr_t a, int busy_skew[$],
                           int busy_set[$]);
  int count[2];
  int fewer[2];
  for (int s = 0; s < 2; s++) begin
    count[s] = m.count_invalid(s, m.set_index(s, dom, a));
    fewer[s] = count[s];
    foreach (busy_skew[b])
      if (busy_skew[b] == s && busy_set[b] == m.set_index(s, dom, a) && fewer[s] > 0) fewer[s]--;
  end
  return skew_choice(count[0], count[1]) == skew_choice(fewer[0], fewer[1]);
endfunction

// The tag goes to the first invalid way at or above its start way, and a busy
// way is neither valid nor invalid (section 5.3). In the set the miss chooses,
// a busy way must not be the install way of the serialized model, or the slice
// takes another one while the old tag waits for its invalidation.
function bit way_stable(ref_model m, ref_dom_t dom, ref_addr_t a, int busy_skew[$],
                        int busy_set[$], int busy_way[$]);
  int choice;
  choice = skew_choice(m.count_invalid(0, m.set_index(0, dom, a)),
                       m.count_invalid(1, m.set_index(1, dom, a)));
  foreach (busy_skew[b])
    if ((choice == busy_skew[b] || choice == 3) &&
        m.set_index(busy_skew[b], dom, a) == busy_set[b] &&
        m.install_way(busy_skew[b], dom, a) == busy_way[b])
      return 0;
  return 1;
endfunction

// An install in the batch may find its drawn entry held by an older install or
// Clean-Invalidate of the same batch, or see a way that an older eviction has
// not yet written invalid. The slice then redraws, or chooses another skew or
// way, than the serialized model, so such batches are avoided. With
// clean_inv_busy the way of a Clean-Invalidate hit counts as busy too, for
// batches whose later misses can be decided before the line is removed.
function bit batch_may_lock(ref_req q[$], bit clean_inv_busy = 0);
  ref_model copy;
  ref_pred p;
  int held[$];
  int busy_skew[$];
  int busy_set[$];
  int busy_way[$];
  int s;
  int i;
  int w;
  int e;
  int draw_entries[$];
  bit draw_valid[$];
  int draw_skew[$];
  int draw_set[$];
  int draw_way[$];
  copy = new model;
  foreach (q[k]) begin
    if (q[k].op == REF_CLEAN_INV && copy.lookup(q[k].dom, q[k].addr, s, i, w)) begin
      held.push_back(copy.tag_fptr[s][i][w]);
      if (clean_inv_busy) begin
        busy_skew.push_back(s);
        busy_set.push_back(i);
        busy_way.push_back(w);
      end
    end
    if (q[k].op != REF_CLEAN_INV && !copy.holds(q[k].dom, q[k].addr) &&
        (!choice_stable(copy, q[k].dom, q[k].addr, busy_skew, busy_set) ||
         !way_stable(copy, q[k].dom, q[k].addr, busy_skew, busy_set, busy_way)))
      return 1;

    // Places of the lines that the next draws would evict, since relocation
    // attempts and redraws come before or after the install's own draw
    draw_valid.delete();
    draw_skew.delete();
    draw_set.delete();
    draw_way.delete();
    draw_entries.delete();
    for (int j = 0; j < DRAW_LOOKAHEAD && copy.part_regions[copy.domain_part[q[k].dom]] != 0; j++) begin
      e = copy.draw_entry(perm(copy.key_gen, 8'd0, 42'(copy.gen_count + j)),
                          copy.part_regions[copy.domain_part[q[k].dom]]);
      draw_entries.push_back(e);
      draw_valid.push_back(copy.ent_valid[e]);
      draw_skew.push_back(copy.ent_skew[e]);
      draw_set.push_back(copy.ent_set[e]);
      draw_way.push_back(copy.ent_way[e]);
    end
    p = copy.predict(q[k]);
    if (p.install) begin
      foreach (held[h]) if (held[h] == p.entry) return 1;
      held.push_back(p.entry);

      // A conflict choice writes the new tag over the old one, so only a
      // drawn victim leaves a busy way
      if (p.evicted && !p.conflict_evict) begin
        e = -1;
        foreach (draw_entries[j]) if (e < 0 && draw_entries[j] == p.entry) e = j;
        if (e < 0) return 1;
        if (draw_valid[e]) begin
          busy_skew.push_back(draw_skew[e]);
          busy_set.push_back(draw_set[e]);
          busy_way.push_back(draw_way[e]);
        end
      end
    end
  end
  return 0;
endfunction

// A line evicted by the first request of the batch and installed again by a
// later one sees its old way as busy or as invalid, depending on timing.
// The skew choice must be the same either way for the model to hold.
function bit reinstall_safe(ref_req q[$], ref_dom_t dom, ref_addr_t a, int home_skew);
  ref_model copy;
  int home;
  int other;
  copy = new model;
  void'(copy.predict(q[0]));
  home = copy.count_invalid(home_skew, copy.set_index(home_skew, dom, a));
  other = copy.count_invalid(1 - home_skew, copy.set_index(1 - home_skew, dom, a));
  return (home - 1 > other) || (home < other);
endfunction

// -----------------------------------------------------------------------------
// Batches predicted in request order
// -----------------------------------------------------------------------------

task issue(ref_req r);
  ref_pred p;
  p = model.predict(r);
  r.pred = p;
  r.exp_status = p.status;
  r.exp_check = p.check_data ? CHECK_EXACT : CHECK_NONE;
  r.exp_data = p.data;
  review_batch.push_back(r);
  send(r);
endtask

// Write-backs may reach memory after the response of the request that chose
// the victim, so the check waits for the predicted number of writes.
task settle_writes(int expected, longint timeout = 5000);
  longint limit;
  wait_idle();
  limit = vif.cycle + timeout;
  while (mem.aw_log.size() < expected && vif.cycle < limit) @(posedge vif.clk);
  wait_idle();
endtask

task check_serial(ref_req r);
  start_batch();
  issue(r);
  wait_done(r);
  settle_writes(r.pred.writes.size());
  compare_batch_axi();
endtask

task check_read(ref_addr_t addr, ref_dom_t dom);
  check_serial(mk(REF_READ, addr, dom));
endtask

task check_write(ref_addr_t addr, ref_dom_t dom, line_t data, line_be_t be = '1);
  check_serial(mk(REF_WRITE, addr, dom, data, be));
endtask

// Sends a request whose expectation the caller has already set
task issue_expected(ref_req r);
  review_batch.push_back(r);
  send(r);
endtask

function void start_batch();
  // A request that waits behind an older miss of its address counts as a miss,
  // and the serialized model cannot tell which requests of a batch waited.
  model.hitmiss_known = 0;
  serial_mode = 1;
  review_batch.delete();
  mem.clear_logs();
endfunction

// Requests accepted with the given number of idle cycles between them
task issue_spaced(ref_req q[$], int spacing);
  start_batch();
  foreach (q[i]) begin
    if (i > 0 && spacing > 0) begin
      while (drv_q.size() != 0) @(negedge vif.clk);
      repeat (spacing - 1) @(negedge vif.clk);
    end
    issue(q[i]);
  end
endtask

// Every predicted read and write matched once, writes of one line in order
function void compare_batch_axi();
  ref_addr_t reads[$];
  bit used[int];
  int found;
  foreach (review_batch[i]) begin
    ref_pred p;
    p = review_batch[i].pred;
    if (p == null) continue;
    foreach (p.reads[j]) reads.push_back(p.reads[j]);
    foreach (p.writes[j]) begin
      found = -1;
      foreach (mem.aw_log[k])
        if (found < 0 && !used.exists(k) && mem.aw_log[k] == p.writes[j]) found = k;
      if (found < 0) begin
        fail($sformatf("expected memory write of %011h missing: %s", p.writes[j],
                       review_batch[i].show()));
        continue;
      end
      used[found] = 1;
      if (mem.aw_strb_log[found] != p.write_strb[j])
        fail($sformatf("write of %011h strobes %016h, expected %016h", p.writes[j],
                       mem.aw_strb_log[found], p.write_strb[j]));
      else if (merge('0, mem.aw_data_log[found], p.write_strb[j]) !=
               merge('0, p.write_data[j], p.write_strb[j]))
        fail($sformatf("write of %011h carries wrong data", p.writes[j]));
    end
  end
  foreach (mem.aw_log[k])
    if (!used.exists(k)) fail($sformatf("unexpected memory write of %011h", mem.aw_log[k]));
  foreach (mem.ar_log[k]) begin
    found = -1;
    foreach (reads[j]) if (found < 0 && reads[j] == mem.ar_log[k]) found = j;
    if (found < 0) fail($sformatf("unexpected memory read of %011h", mem.ar_log[k]));
    else reads.delete(found);
  end
  foreach (reads[j]) fail($sformatf("expected memory read of %011h missing", reads[j]));
endfunction

task finish_batch(longint timeout = 40000);
  int writes;
  writes = 0;
  foreach (review_batch[i])
    if (review_batch[i].pred != null) writes += review_batch[i].pred.writes.size();
  wait_idle(timeout);
  settle_writes(writes);
  compare_batch_axi();
  compare_memory();
endtask

function void show_spacing();
  string s;
  s = "accepted at";
  foreach (review_batch[i]) s = {s, $sformatf(" %0d", review_batch[i].accept_cycle)};
  $display("%s", s);
endfunction

// -----------------------------------------------------------------------------
// Victim selection
// -----------------------------------------------------------------------------

task fill_one(ref_dom_t dom);
  check_write(fresh_addr(dom), dom, rand_line());
endtask

// Installs lines of the domain until the next draw of the installing domain
// lands on a valid line of the victim domain
task find_victim(ref_dom_t victim_dom, ref_dom_t install_dom, bit dirty,
                 output ref_addr_t victim, output ref_addr_t installer);
  int e;
  for (int n = 0; n < 400; n++) begin
    e = next_draw_entry(install_dom);
    if (model.ent_valid[e] && (!dirty || model.ent_dirty[e]) && entry_dom(e) == victim_dom) begin
      victim = entry_addr(e);
      installer = fresh_addr(install_dom);
      return;
    end
    fill_one(victim_dom);
  end
  fail("no victim found for the next draw");
  finish_test();
endtask

// Tags of the set other than the given line, in the model
function int set_lines(int skew, int set, ref_addr_t a, ref_dom_t dom);
  int n;
  n = 0;
  for (int w = 0; w < model.usable_ways; w++)
    if (model.tag_valid[skew][set][w] &&
        !(model.tag_addr[skew][set][w] == a && model.tag_dom[skew][set][w] == dom))
      n++;
  return n;
endfunction

// Clean-Invalidates, which consume no generator output, empty the victim's
// set in its other skew, so a reinstall of the victim after its eviction goes
// there while its home set keeps another line. The busy way of the victim then
// decides neither the skew nor the way.
task steer_reinstall(ref_dom_t dom, ref_addr_t victim);
  int s;
  int i;
  int j;
  ref_addr_t lines[$];
  ref_dom_t doms[$];
  if (!model.lookup(dom, victim, s, i, j)) return;
  j = model.set_index(1 - s, dom, victim);
  for (int w = 0; w < model.usable_ways; w++) begin
    if (!model.tag_valid[1-s][j][w]) continue;
    lines.push_back(model.tag_addr[1-s][j][w]);
    doms.push_back(model.tag_dom[1-s][j][w]);
  end
  foreach (lines[k]) check_serial(mk(REF_CLEAN_INV, lines[k], doms[k]));
endtask

// Full-line write of a line of the domain that lands beside the line of entry
// e in its home set, from the next generator output
function bit partner_addr(ref_dom_t dom, int e, output ref_addr_t a);
  ref_model copy;
  ref_pred p;
  int s;
  int i;
  int j;
  int e0;
  int occupied[$];
  s = model.ent_skew[e];
  i = model.ent_set[e];
  e0 = next_draw_entry(dom);
  if (e0 == e) return 0;

  // Sets of the other skew that hold lines, so the tie-break or the counts
  // take the partner to the home set
  for (int k = 0; k < ENTRIES; k++)
    if (model.ent_valid[k] && model.ent_skew[k] == 1 - s) occupied.push_back(model.ent_set[k]);
  if (occupied.size() == 0) return 0;
  for (int n = 0; n < 24; n++) begin
    j = occupied[$urandom_range(occupied.size() - 1)];
    a = (s == 0) ? pair_addr(dom, i, j) : pair_addr(dom, j, i);
    copy = new model;
    p = copy.predict(mk(REF_WRITE, a, dom, '0));
    if (p.install && !p.conflict && p.skew == s && p.set == i && copy.ent_valid[e] &&
        copy.ent_skew[e] == s && copy.ent_set[e] == i)
      return 1;
  end
  return 0;
endfunction

// Victim for a batch that evicts it and then reinstalls it. The next draw of
// the domain lands on a dirty line of it whose home set holds another line,
// either found so or made so by a partner write from the output before.
// Random victims at full size sit alone at way 0 of their home set, where a
// reinstall in that set is never stable, so the search steers instead.
task find_steered_victim(ref_dom_t dom, output ref_addr_t victim, output ref_addr_t installer);
  int e;
  int e1;
  ref_addr_t partner;
  for (int n = 0; n < 800; n++) begin
    e = next_draw_entry(dom);
    if (model.ent_valid[e] && model.ent_dirty[e] && entry_dom(e) == dom &&
        set_lines(model.ent_skew[e], model.ent_set[e], entry_addr(e), dom) > 0) begin
      victim = entry_addr(e);
      steer_reinstall(dom, victim);
      installer = fresh_addr(dom);
      return;
    end
    e1 = model.draw_entry(perm(model.key_gen, 8'd0, 42'(model.gen_count + 1)),
                          model.part_regions[model.domain_part[dom]]);
    if (model.ent_valid[e1] && model.ent_dirty[e1] && entry_dom(e1) == dom &&
        partner_addr(dom, e1, partner)) begin
      check_write(partner, dom, rand_line());
      if (next_draw_entry(dom) != e1 || !model.ent_valid[e1]) continue;
      victim = entry_addr(e1);
      steer_reinstall(dom, victim);
      installer = fresh_addr(dom);
      return;
    end
    fill_one(dom);
  end
  fail("no victim whose home set holds another line");
  finish_test();
endtask

// -----------------------------------------------------------------------------
// R1: victim drawn while a read and a partial write of it follow
// -----------------------------------------------------------------------------

task test_r1_victim_spacing();
  ref_dom_t dom;
  ref_addr_t victim;
  ref_addr_t installer;
  ref_req q[$];
  int e;
  bit ok;
  bring_up();
  set_memory(60);
  dom = 8'd1;
  for (int order = 0; order < 2; order++) begin
    for (int spacing = 0; spacing <= 4; spacing++) begin
      ok = 0;
      for (int tries = 0; tries < 200 && !ok; tries++) begin
        find_steered_victim(dom, victim, installer);
        e = next_draw_entry(dom);
        q.delete();
        q.push_back(mk(REF_WRITE, installer, dom, rand_line()));
        if (order == 0) begin
          q.push_back(mk(REF_READ, victim, dom));
          q.push_back(mk(REF_WRITE, victim, dom, rand_line(), rand_partial_be()));
        end else begin
          q.push_back(mk(REF_WRITE, victim, dom, rand_line(), rand_partial_be()));
          q.push_back(mk(REF_READ, victim, dom));
        end
        ok = !batch_may_lock(q) && reinstall_safe(q, dom, victim, model.ent_skew[e]);
        if (!ok) fill_one(dom);
      end
      if (!ok) begin
        fail("no usable victim for the spacing run");
        finish_test();
      end

      issue_spaced(q, spacing);
      if (!review_batch[0].pred.evicted || review_batch[0].pred.writes.size() != 1 ||
          review_batch[0].pred.writes[0] != victim)
        fail($sformatf("model does not evict %011h with the installing write", victim));
      finish_batch();
      show_spacing();

      check_read(victim, dom);
      check_read(installer, dom);
    end
  end
  check_counters();
endtask

function line_be_t rand_partial_be();
  line_be_t be;
  do be = {$urandom, $urandom}; while (be == '1 || be == '0);
  return be;
endfunction

// -----------------------------------------------------------------------------
// R3: waiters that miss on replay
// -----------------------------------------------------------------------------

// Runs the batch back to back, adding installs until no draw can be locked
task run_unlocked(ref_req q[$], ref_dom_t filler_dom);
  for (int n = 0; n < 100 && batch_may_lock(q); n++) fill_one(filler_dom);
  if (batch_may_lock(q)) fail("batch draws stay locked");
  issue_spaced(q, 0);
  finish_batch();
endtask

function void expect_reads(ref_addr_t a, int expected);
  if (count_reads(a) != expected)
    fail($sformatf("%0d memory reads of %011h, expected %0d", count_reads(a), a, expected));
endfunction

function int count_reads(ref_addr_t a);
  int c;
  c = 0;
  foreach (mem.ar_log[i]) if (mem.ar_log[i] == a) c++;
  return c;
endfunction

task test_r3_replay_miss();
  ref_addr_t x;
  ref_req q[$];
  bring_up();
  set_memory(80);
  set_regions(0, 16'h0FFF);
  set_regions(1, 16'hF000);
  set_domain_part(2, 1);
  set_domain_part(9, 3);

  // Clean-Invalidate and a read merged behind a read miss
  x = fresh_addr(8'd1);
  q = '{mk(REF_READ, x, 8'd1), mk(REF_CLEAN_INV, x, 8'd1), mk(REF_READ, x, 8'd1)};
  run_unlocked(q, 8'd0);
  expect_reads(x, 2);

  // The same with a partial write, so the second read sees written-back data
  x = fresh_addr(8'd1);
  q = '{mk(REF_READ, x, 8'd1), mk(REF_WRITE, x, 8'd1, rand_line(), rand_partial_be()),
        mk(REF_CLEAN_INV, x, 8'd1), mk(REF_READ, x, 8'd1), mk(REF_READ, x, 8'd1)};
  run_unlocked(q, 8'd0);

  // Uncached partition: every request misses again on replay
  x = rand_addr();
  q = '{mk(REF_READ, x, 8'd9), mk(REF_READ, x, 8'd9)};
  run_unlocked(q, 8'd0);
  expect_reads(x, 2);
  q = '{mk(REF_READ, x, 8'd9), mk(REF_WRITE, x, 8'd9, rand_line(), rand_partial_be()),
        mk(REF_READ, x, 8'd9), mk(REF_STASH, x, 8'd9, rand_line(), rand_partial_be()),
        mk(REF_READ, x, 8'd9)};
  run_unlocked(q, 8'd0);

  // Second domain merges, replays, misses and becomes the primary
  x = fresh_addr(8'd1);
  q = '{mk(REF_READ, x, 8'd1), mk(REF_READ, x, 8'd2), mk(REF_READ, x, 8'd1),
        mk(REF_READ, x, 8'd2)};
  run_unlocked(q, 8'd0);
  expect_reads(x, 2);

  // Three domains, one of them uncached, with a write in the middle
  x = fresh_addr(8'd1);
  q = '{mk(REF_READ, x, 8'd2), mk(REF_READ, x, 8'd9), mk(REF_READ, x, 8'd1),
        mk(REF_WRITE, x, 8'd1, rand_line(), rand_partial_be()), mk(REF_READ, x, 8'd2),
        mk(REF_READ, x, 8'd1), mk(REF_CLEAN_INV, x, 8'd1), mk(REF_READ, x, 8'd9)};
  run_unlocked(q, 8'd0);

  check_read(x, 8'd1);
  check_counters();
endtask

// -----------------------------------------------------------------------------
// R4: response room held by merged reads
// -----------------------------------------------------------------------------

task test_r4_room_backpressure();
  ref_addr_t x;
  ref_addr_t lines[$];
  ref_addr_t pool[$];
  ref_req q[$];
  int merged;
  int accepted;
  bring_up();
  set_memory(60);

  // More merged reads than the room holds, with the response port closed
  merged = RSP_ROOM / 2 + 24;
  x = fresh_addr(8'd1);
  for (int i = 0; i < 6; i++) lines.push_back(fresh_addr(8'd1));
  q.push_back(mk(REF_READ, x, 8'd1));
  for (int i = 0; i < merged; i++) begin
    q.push_back(mk(REF_READ, x, 8'd1));
    if (i % 8 == 3) q.push_back(mk(REF_READ, lines[(i / 8) % 6], 8'd1));
  end
  for (int n = 0; n < 100 && batch_may_lock(q); n++) fill_one(8'd0);
  rsp_ready_pct = 0;
  start_batch();
  foreach (q[i]) issue(q[i]);
  repeat (1500) @(posedge vif.clk);
  accepted = 0;
  foreach (q[i]) if (q[i].seq != 0) accepted++;
  $display("%0d of %0d requests accepted with the response port closed", accepted, q.size());
  rsp_ready_pct = 100;
  finish_batch(100000);
  expect_reads(x, 1);

  // Same again with the port opening for short bursts
  q.delete();
  x = fresh_addr(8'd1);
  for (int i = 0; i < merged; i++) q.push_back(mk(REF_READ, x, 8'd1));
  for (int n = 0; n < 100 && batch_may_lock(q); n++) fill_one(8'd0);
  start_batch();
  foreach (q[i]) issue(q[i]);
  fork
    begin
      while (inflight.size() != 0) begin
        rsp_ready_pct = 0;
        repeat ($urandom_range(400, 100)) @(posedge vif.clk);
        rsp_ready_pct = 100;
        repeat ($urandom_range(6, 1)) @(posedge vif.clk);
      end
      rsp_ready_pct = 100;
    end
  join_none
  finish_batch(200000);
  check_counters();

  // Random traffic under long response backpressure
  setup_partitions();
  sync_model_memory();
  serial_mode = 0;
  set_memory(60, 70, 1);
  mem.jitter = 20;
  build_pool(pool, (ENTRIES < 64) ? 2 * ENTRIES : 96);
  traffic_stop = 0;
  fork
    begin
      while (!traffic_stop) begin
        rsp_ready_pct = 0;
        repeat ($urandom_range(1200, 200)) @(posedge vif.clk);
        rsp_ready_pct = $urandom_range(100, 20);
        repeat ($urandom_range(200, 20)) @(posedge vif.clk);
      end
      rsp_ready_pct = 100;
    end
  join_none
  random_traffic(pool, 1500, 4);
  traffic_stop = 1;
  wait_idle(400000);
  flush_and_compare();
endtask

// -----------------------------------------------------------------------------
// S1: Clean-Invalidate of a line just drawn as a victim
// -----------------------------------------------------------------------------

task test_s1_clean_inv_victim();
  ref_dom_t owner_dom;
  ref_dom_t install_dom;
  ref_addr_t victim;
  ref_addr_t installer;
  ref_req q[$];
  ref_req ci;
  line_t dirty_line;
  int e;
  int writes;
  longint limit;
  bring_up();
  owner_dom = 8'd1;
  install_dom = 8'd2;
  for (int round = 0; round < 2; round++) begin
    for (int spacing = 0; spacing <= 4; spacing++) begin
      set_memory(40);
      find_victim(owner_dom, install_dom, 1, victim, installer);
      e = next_draw_entry(install_dom);
      dirty_line = model.ent_data[e];
      if (round == 1) begin
        mem.wr_latency = 250;
        mem.awready_pct = 30;
      end
      q = '{mk(REF_WRITE, installer, install_dom, rand_line()),
            mk(REF_CLEAN_INV, victim, owner_dom)};
      issue_spaced(q, spacing);
      ci = review_batch[1];
      limit = vif.cycle + 20000;
      while (!ci.done && vif.cycle < limit) @(negedge vif.clk);
      if (mem.read_line(victim) !== dirty_line)
        fail($sformatf("memory at %011h not written back when its clean-invalidate was answered",
                       victim));
      if (mem.write_pending(victim))
        fail($sformatf("write of %011h outstanding at the clean-invalidate response", victim));
      finish_batch();
      show_spacing();
      writes = 0;
      foreach (mem.aw_log[i]) if (mem.aw_log[i] == victim) writes++;
      if (writes != 1) fail($sformatf("%0d writes of %011h, expected 1", writes, victim));
      if (mem.read_line(victim) !== dirty_line)
        fail($sformatf("memory at %011h changed after the clean-invalidate", victim));
      check_read(victim, owner_dom);
    end
  end
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Conflict served uncached (formal size)
// -----------------------------------------------------------------------------

task test_conflict_uncached();
  ref_dom_t dom;
  ref_addr_t a;
  ref_addr_t held[$];
  ref_req r;
  ref_req q[$];
  int set0;
  int set1;
  int n;
  bring_up();
  dom = 8'd2;
  a = rand_addr();
  set0 = model.set_index(0, dom, a);
  set1 = model.set_index(1, dom, a);

  // The sets fill in partition 0, then the domain moves to partition 1, whose
  // one region holds none of its lines, so a conflict has no candidate
  set_regions(0, 16'h7FFF);
  set_regions(1, 16'h8000);

  // Fill both candidate sets
  n = 0;
  while (!sets_full(model, dom, a) && n < 200) begin
    ref_addr_t b;
    b = same_sets_addr(dom, set0, set1);
    check_write(b, dom, rand_line(), (n % 3 == 0) ? rand_partial_be() : '1);
    held.push_back(b);
    n++;
  end
  if (!sets_full(model, dom, a)) begin
    fail("candidate sets never filled");
    finish_test();
  end
  set_domain_part(dom, 1);

  // Read, partial write, read, stash and full write, all uncached
  r = mk(REF_READ, a, dom);
  check_serial(r);
  if (!r.pred.conflict || !r.pred.uncached) fail("model did not predict a conflict");
  r = mk(REF_WRITE, a, dom, rand_line(), rand_partial_be());
  check_serial(r);
  if (!r.pred.conflict || r.pred.writes.size() != 1)
    fail("model did not predict an uncached write");
  check_read(a, dom);
  check_serial(mk(REF_STASH, a, dom, rand_line(), rand_partial_be()));
  check_write(a, dom, rand_line());
  check_read(a, dom);
  check_serial(mk(REF_CLEAN_INV, a, dom));

  // Lines in the full sets still hit
  foreach (held[i]) if (model.holds(dom, held[i])) check_read(held[i], dom);

  // Back to back
  q = '{mk(REF_READ, a, dom), mk(REF_WRITE, a, dom, rand_line(), rand_partial_be()),
        mk(REF_READ, a, dom), mk(REF_READ, a, dom)};
  issue_spaced(q, 0);
  finish_batch();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// R7: four locked draws in a one-region partition (formal size)
// -----------------------------------------------------------------------------

// Expectation of a request whose four draws are all locked
task issue_locked(ref_req r);
  ref_pred p;
  p = new();
  p.beats = rsp_beats(r.op);
  if (r.op == REF_STASH) model.cnt_stashes++;
  model.cnt_misses++;
  model.gen_count += 4;
  model.uncached(r, p);
  r.pred = p;
  r.exp_status = p.status;
  r.exp_check = p.check_data ? CHECK_EXACT : CHECK_NONE;
  r.exp_data = p.data;
  issue_expected(r);
endtask

task test_locked_redraw();
  ref_dom_t dom;
  ref_addr_t x;
  ref_addr_t y;
  ref_addr_t z;
  ref_req rx;
  ref_req ry;
  ref_req rz;
  int region;
  int busy_skew[$];
  int busy_set[$];
  longint limit;
  bring_up();
  region = $urandom_range(15);
  dom = 8'd4;
  set_regions(0, 16'hFFFF & ~(16'h1 << region));
  set_regions(5, 16'h1 << region);
  set_domain_part(dom, 5);

  // Dirty lines in partition 0 make later victims visible
  for (int i = 0; i < 40; i++) fill_one(8'd0);

  for (int round = 0; round < 3; round++) begin
    x = fresh_addr(dom);
    busy_skew.delete();
    busy_set.delete();
    if (model.ent_valid[region]) begin
      busy_skew.push_back(model.ent_skew[region]);
      busy_set.push_back(model.ent_set[region]);
    end
    mem.rd_latency = 400;
    start_batch();
    rx = mk(REF_READ, x, dom);
    issue(rx);
    if (!rx.pred.install || rx.pred.entry != region) fail("model did not install into the region");
    do y = fresh_addr(dom); while (!choice_stable(model, dom, y, busy_skew, busy_set));
    for (int s = 0; s < 2; s++) begin
      busy_skew.push_back(s);
      busy_set.push_back(model.set_index(s, dom, y));
    end
    do z = fresh_addr(dom); while (!choice_stable(model, dom, z, busy_skew, busy_set));
    ry = mk(REF_READ, y, dom);
    issue_locked(ry);
    rz = mk(REF_WRITE, z, dom, rand_line(), rand_partial_be());
    issue_locked(rz);

    // The redrawn read reaches memory while the first miss still holds the entry
    while (ry.seq == 0) @(negedge vif.clk);
    limit = vif.cycle + LOCKED_AR_BOUND;
    while (count_reads(y) == 0 && vif.cycle < limit) @(negedge vif.clk);
    if (count_reads(y) == 0)
      fail($sformatf("no memory read of the locked request within %0d cycles", LOCKED_AR_BOUND));
    if (rx.done) fail("first miss completed before the locked request was decided");
    finish_batch();
    mem.rd_latency = 60;

    check_read(x, dom);
    check_read(y, dom);
    check_read(z, dom);

    // Generator position shows in the victims of partition 0
    for (int i = 0; i < 12; i++) fill_one(8'd0);
  end
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Usable ways lowered at run time (layout size)
// -----------------------------------------------------------------------------

task test_usable_ways_runtime();
  ref_dom_t dom;
  ref_addr_t a;
  ref_addr_t upper[$];
  ref_addr_t lower[$];
  ref_addr_t b;
  ref_req r;
  int set0;
  int set1;
  int usable;
  int n;
  int freed_way;
  bring_up();
  if (WAYS < 9) begin
    $display("usable ways cannot be lowered in this build");
    return;
  end
  usable = 8;
  dom = 8'd1;
  a = rand_addr();
  set0 = model.set_index(0, dom, a);
  set1 = model.set_index(1, dom, a);

  // Fill all ways of both candidate sets
  n = 0;
  while (!sets_full(model, dom, a) && n < 200) begin
    check_write(same_sets_addr(dom, set0, set1), dom, rand_line());
    n++;
  end
  if (!sets_full(model, dom, a)) begin
    fail("candidate sets never filled");
    finish_test();
  end
  for (int s = 0; s < 2; s++) begin
    for (int w = 0; w < WAYS; w++) begin
      b = model.tag_addr[s][s == 0 ? set0 : set1][w];
      if (w >= usable) upper.push_back(b);
      else lower.push_back(b);
    end
  end

  // Illegal values change nothing
  apb_write(REG_MODE, 32'(usable - 1), 1);
  apb_write(REG_MODE, 32'(WAYS + 1), 1);
  apb_expect(REG_MODE, 32'(WAYS), 32'h1FF);
  set_mode(usable, 0);
  apb_expect(REG_MODE, 32'(usable), 32'h1FF);

  // Lines above the usable count keep hitting
  foreach (upper[i]) begin
    r = mk(REF_READ, upper[i], dom);
    check_serial(r);
    if (!r.pred.hit) fail("upper-way line not predicted to hit");
  end
  check_write(upper[0], dom, rand_line(), rand_partial_be());
  check_read(upper[0], dom);

  // Usable ways full: a new line is a conflict
  r = mk(REF_READ, same_sets_addr(dom, set0, set1), dom);
  check_serial(r);
  if (!r.pred.conflict) fail("model did not predict a conflict with usable ways full");

  // A freed upper way is not used
  check_serial(mk(REF_CLEAN_INV, model.tag_addr[0][set0][WAYS - 1], dom));
  r = mk(REF_WRITE, same_sets_addr(dom, set0, set1), dom, rand_line());
  check_serial(r);
  if (!r.pred.conflict) fail("model installed into a way above the usable count");

  // A freed lower way is used
  freed_way = $urandom_range(usable - 1);
  check_serial(mk(REF_CLEAN_INV, model.tag_addr[1][set1][freed_way], dom));
  r = mk(REF_WRITE, same_sets_addr(dom, set0, set1), dom, rand_line(), rand_partial_be());
  check_serial(r);
  if (!r.pred.install || r.pred.skew != 1 || r.pred.way != freed_way)
    fail("model did not install into the freed usable way");
  b = r.addr;
  check_read(b, dom);

  // Raised again, the free upper way takes the next install
  set_mode(WAYS, 0);
  r = mk(REF_READ, same_sets_addr(dom, set0, set1), dom);
  check_serial(r);
  if (!r.pred.install || r.pred.skew != 0 || r.pred.way != WAYS - 1)
    fail("model did not install into the upper way after raising the count");
  check_read(r.addr, dom);
  foreach (lower[i]) if (model.holds(dom, lower[i])) check_read(lower[i], dom);
  compare_memory();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Reset: port closed until clear and key commit (S3, R5)
// -----------------------------------------------------------------------------

task watch_ready();
  review_first_ready = -1;
  while (review_first_ready < 0) begin
    @(posedge vif.clk);
    if (vif.rst_n && vif.req_ready) begin
      review_first_ready = vif.cycle;
      if (!review_keys_committed) fail("request port ready before a key set was committed");
    end
  end
endtask

// Polls STATUS until the clear has ended, remembering the last cycle it had not
task poll_clear(longint deadline);
  logic [31:0] status;
  bit err;
  longint sampled;
  status = '0;
  while (!status[0]) begin
    apb_access(0, REG_STATUS, '0, status, err);
    sampled = vif.cycle;
    if (err) fail("STATUS read returned PSLVERR");
    if (!status[0]) review_last_clear_low = sampled;
    if (!status[0] && sampled > deadline) begin
      fail($sformatf("RAM clear not done %0d cycles after reset", SETS + 8));
      return;
    end
  end
endtask

// Read held on the port through the clear and key load
task first_ready_read(ref_addr_t a);
  ref_req r;
  r = mk(REF_READ, a, 8'd1);
  start_batch();
  issue(r);
  wait_done(r, SETS + 4000);
  finish_batch();
  if (r.accept_cycle != review_first_ready)
    fail($sformatf("held request accepted in cycle %0d, port first ready in cycle %0d",
                   r.accept_cycle, review_first_ready));
  check_read(a, 8'd1);
endtask

task reset_in_traffic();
  ref_addr_t pool[$];
  serial_mode = 0;
  set_memory(60, 80, 1);
  rsp_ready_pct = 70;
  build_pool(pool, 64);
  traffic_stop = 0;
  fork
    random_traffic(pool, 100000, 4);
  join_none
  repeat ($urandom_range(2500, 400)) @(posedge vif.clk);
  traffic_stop = 1;
  @(posedge vif.clk);
  if (inflight.size() == 0 && mem.quiet()) fail("nothing in flight when reset was asserted");
  assert_reset($urandom_range(5, 1));
  sync_model_memory();
  set_memory(60);
  rsp_ready_pct = 100;
endtask

task test_reset_first_cycle();
  longint deadline;
  bring_up();

  // Keys committed late: the port stays closed after the clear
  reset_in_traffic();
  review_keys_committed = 0;
  review_last_clear_low = -1;
  deadline = reset_release_cycle + SETS + 8 + 4;
  apb_expect(REG_ID, ID_VALUE);
  apb_expect(REG_STATUS, 32'h0, 32'h2);
  fork
    watch_ready();
    begin
      poll_clear(deadline);
      repeat (40) @(posedge vif.clk);
      apb_expect(REG_STATUS, 32'h1, 32'h3);
      load_keys();
      review_keys_committed = 1;
    end
  join_none
  first_ready_read(fresh_addr(8'd1));
  if (review_first_ready >= 0 && review_first_ready <= review_last_clear_low)
    fail("request port ready before the RAM clear ended");
  apb_expect(REG_STATUS, 32'h3, 32'h3);

  // Keys committed at once: the clear alone keeps the port closed
  reset_in_traffic();
  review_keys_committed = 0;
  review_last_clear_low = -1;
  deadline = reset_release_cycle + SETS + 8 + 4;
  fork
    watch_ready();
    begin
      load_keys();
      review_keys_committed = 1;
      poll_clear(deadline);
    end
  join_none
  first_ready_read(fresh_addr(8'd1));
  if (review_first_ready >= 0 && review_first_ready <= review_last_clear_low)
    fail("request port ready before the RAM clear ended");
  compare_memory();
endtask

// -----------------------------------------------------------------------------
// S2, R6: sum of partition minimums
// -----------------------------------------------------------------------------

task part_min(int part, int value, bit expect_err = 0);
  apb_write(REG_PART_MIN + 16'(16 * part), 32'(value), expect_err);
  if (!expect_err) spec_part_min[part] = value;
endtask

task expect_mins(int values[PARTITIONS]);
  for (int p = 0; p < PARTITIONS; p++)
    apb_expect(REG_PART_MIN + 16'(16 * p), 32'(values[p]), 32'h3F);
endtask

task test_partition_min_limit();
  int mins[PARTITIONS];
  int last;
  ref_addr_t pool[$];
  bring_up();
  last = TRACKERS - 1;
  foreach (mins[p]) mins[p] = 0;

  // Limit reached by one partition
  part_min(0, last);
  mins[0] = last;
  part_min(1, 1, 1);
  part_min(15, 1, 1);
  part_min(0, TRACKERS, 1);
  expect_mins(mins);

  // Limit reached by three partitions
  part_min(0, 1);
  part_min(1, last - 2);
  part_min(2, 1);
  mins[0] = 1;
  mins[1] = last - 2;
  mins[2] = 1;
  part_min(3, 1, 1);
  part_min(1, last - 1, 1);
  part_min(2, 2, 1);
  part_min(7, 63, 1);
  expect_mins(mins);

  // Minimum above the partition maximum
  foreach (mins[p]) begin
    part_min(p, 0);
    mins[p] = 0;
  end
  apb_write(REG_PART_MAX + 16'(16 * 4), 32'd1);
  part_min(4, 2, 1);
  part_min(4, 1);
  mins[4] = 1;
  expect_mins(mins);
  part_min(4, 0);
  apb_write(REG_PART_MAX + 16'(16 * 4), 32'(TRACKERS));

  // Minimums raised and refused during traffic
  setup_partitions();
  serial_mode = 0;
  set_memory(60, 80, 1);
  build_pool(pool, (ENTRIES < 64) ? 2 * ENTRIES : 96);
  traffic_stop = 0;
  fork
    random_traffic(pool, 1200, 4);
    apb_min_changes(last);
  join
  wait_idle(400000);
  flush_and_compare();
endtask

task apb_min_changes(int last);
  for (int i = 0; i < 12; i++) begin
    repeat ($urandom_range(200, 20)) @(posedge vif.clk);
    case (i % 4)
      0: begin
        part_min(0, 0);
        part_min(1, last);
        part_min(0, 1, 1);
      end
      1: begin
        part_min(1, 0);
        part_min(0, last);
        part_min(2, 1, 1);
      end
      2: begin
        part_min(0, 1);
        part_min(2, 1);
        part_min(1, last - 1, 1);
      end
      default: begin
        part_min(0, 0);
        part_min(2, 0);
        part_min(1, 0);
      end
    endcase
  end
endtask

// -----------------------------------------------------------------------------
// Dirty victim read again before its write-back completes
// -----------------------------------------------------------------------------

task watch_reread(ref_addr_t victim, ref_req reread, output longint ar_cycle,
                  output longint b_cycle);
  int history0;
  history0 = mem.history.exists(victim) ? mem.history[victim].size() : 0;
  ar_cycle = -1;
  b_cycle = -1;
  while (!reread.done) begin
    @(negedge vif.clk);
    if (b_cycle < 0 && mem.history.exists(victim) && mem.history[victim].size() > history0)
      b_cycle = vif.cycle;
    if (ar_cycle < 0 && count_reads(victim) > 0) begin
      ar_cycle = vif.cycle;
      if (b_cycle < 0)
        fail($sformatf("memory read of %011h issued before the write response of its write-back",
                       victim));
    end
  end
endtask

task test_dirty_victim_reread();
  ref_dom_t dom;
  ref_addr_t victim;
  ref_addr_t installer;
  ref_req q[$];
  ref_req reread;
  longint ar_cycle;
  longint b_cycle;
  bit ok;
  int e;
  bring_up();
  dom = 8'd3;
  for (int round = 0; round < 2; round++) begin
    for (int spacing = 0; spacing <= 3; spacing++) begin
      ok = 0;
      set_memory(40);
      for (int tries = 0; tries < 200 && !ok; tries++) begin
        find_steered_victim(dom, victim, installer);
        e = next_draw_entry(dom);
        if (round == 0)
          q = '{mk(REF_WRITE, installer, dom, rand_line()), mk(REF_READ, victim, dom)};
        else q = '{mk(REF_READ, installer, dom), mk(REF_READ, victim, dom)};
        ok = !batch_may_lock(q) && reinstall_safe(q, dom, victim, model.ent_skew[e]);
        if (!ok) fill_one(dom);
      end
      if (!ok) begin
        fail("no usable victim for the re-read run");
        finish_test();
      end

      // Slow write responses hold the write-back outstanding
      mem.wr_latency = 300;
      mem.rd_latency = 30;
      issue_spaced(q, spacing);
      reread = review_batch[1];
      watch_reread(victim, reread, ar_cycle, b_cycle);
      if (b_cycle >= 0 && reread.accept_cycle >= b_cycle)
        fail("stimulus: write-back completed before the re-read was accepted");
      finish_batch();
      show_spacing();
      $display("write response at %0d, memory read at %0d", b_cycle, ar_cycle);
    end
  end
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Victim being read in the data pipeline
// -----------------------------------------------------------------------------

task test_victim_in_read_pipe();
  ref_dom_t dom;
  ref_dom_t install_dom;
  ref_addr_t victim;
  ref_addr_t installer;
  ref_req q[$];
  bring_up();
  set_memory(40);
  dom = 8'd1;
  for (int round = 0; round < 12; round++) begin
    install_dom = (round % 3 == 2) ? 8'd2 : dom;
    find_victim(dom, install_dom, round % 4 != 3, victim, installer);
    case (round % 3)
      0: q = '{mk(REF_READ, victim, dom), mk(REF_WRITE, installer, install_dom, rand_line())};
      1: q = '{mk(REF_READ, victim, dom), mk(REF_READ, installer, install_dom)};
      default: q = '{mk(REF_READ, victim, dom),
                     mk(REF_WRITE, installer, install_dom, rand_line(), rand_partial_be())};
    endcase
    issue_spaced(q, round / 6);
    if (!review_batch[0].pred.hit || !review_batch[1].pred.evicted)
      fail("model did not predict a hit followed by its eviction");
    finish_batch();
    show_spacing();
    check_read(victim, dom);
  end
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------

task automatic run_review_test(string name, output bit found);
  found = 1;
  case (name)
    "r1_victim_spacing":    test_r1_victim_spacing();
    "r3_replay_miss":       test_r3_replay_miss();
    "r4_room_backpressure": test_r4_room_backpressure();
    "s1_clean_inv_victim":  test_s1_clean_inv_victim();
    "conflict_uncached":    test_conflict_uncached();
    "locked_redraw":        test_locked_redraw();
    "usable_ways_runtime":  test_usable_ways_runtime();
    "reset_first_cycle":    test_reset_first_cycle();
    "partition_min_limit":  test_partition_min_limit();
    "dirty_victim_reread":  test_dirty_victim_reread();
    "victim_in_read_pipe":  test_victim_in_read_pipe();
    default:                found = 0;
  endcase
endtask
