// =============================================================================
// tag_cases.svh
// Model cases P1 and P2 against serial execution
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------

localparam int unsigned CASE_XFPTR = 1960;
localparam int unsigned CASE_FRESH = 1961;
localparam int unsigned CASE_FILL = 1980;
localparam int unsigned CASE_FILL_ADDR = 'h2D000;
localparam int unsigned CASE_H = 'h2B000;
localparam int unsigned CASE_GAPS = 4;
localparam int unsigned CASE_ANSWERS = 12;
localparam int unsigned CASE_OFFSETS = 14;
localparam int unsigned CASE_WINDOW = 14;
localparam int unsigned CASE_LATE = 6;

// Stalls that hold the decision of Y in case P1
localparam int HOLD_LOCK = 0;
localparam int HOLD_DRAW = 1;
localparam int HOLD_PEND = 2;
localparam int HOLD_RCMD = 3;
localparam int HOLD_DCMD = 4;
localparam int HOLDS = 5;

rptr_t case_fill_loc[$];

// Reach: Z merged, Z hit, X retired while Y held, Y held through the write of P1
int    case_reach   [4];

// -----------------------------------------------------------------------------
// Run frame shared by both cases
// -----------------------------------------------------------------------------

task automatic case_start(input string label, input int y_skew, input int y_way);
  pair_label = label;
  run_errors = 0;
  pair_sync_pend();
  engine_all();
  free_trackers();
  draw_clear();
  draw_empty = 1'b0;
  pair_build(LAY_BALANCED, -1, 0, y_skew, y_way);
endtask

// Reference state taken here, so every later lookup and write belongs to the run
task automatic case_arm();
  ref_snapshot_saved = ref_snapshot();
  clear_seen();
  foreach (pair_counts[i]) pair_counts[i] = 0;
  pair_events.delete();
  pair_accept.delete();
  pair_ops.delete();
  pair_extra_pins = '0;
  pair_on         = 1'b1;
endtask

task automatic case_finish(input string label);
  pair_settle();
  pair_on = 1'b0;
  if (run_errors != 0) begin
    case_error_runs++;
    case_fails = {case_fails, " ", label};
  end
  pair_check(label);
  want(search_pin == '0, {label, ": pins left after the run"});
  want(pair_retire_req == '0, {label, ": retirement never allowed"});

  // Model sync and cleanup
  foreach (seen_rcmd[i]) begin
    if (seen_rcmd[i].kind == RC_INSTALL || seen_rcmd[i].kind == RC_INVALIDATE)
      model_seq = seen_rcmd[i].seq;
  end
  pair_retire_req = '0;
  rcmd_ready_pct  = 100;
  dcmd_ready_pct  = 100;
  pair_sync_pend();
  engine_all();
  foreach (case_fill_loc[i])
    clear_tag(case_fill_loc[i].skew, case_fill_loc[i].set, case_fill_loc[i].way);
  case_fill_loc.delete();
  free_trackers();
  draw_clear();
  draw_empty = 1'b0;
endtask

function automatic req_t case_req(input op_e op, input int addr, input int dom, input int slot);
  req_t r;
  r      = pair_req(op, addr, dom);
  r.slot = slot_t'(slot);
  r.id   = id_t'('h50 + slot);
  return r;
endfunction

task automatic case_wait_dec(input int count);
  int cycles;
  cycles = 0;
  while (seen_dec.size() < count && cycles < TIMEOUT) begin
    step();
    cycles++;
  end
  if (seen_dec.size() < count) pair_error("decision never presented");
endtask

task automatic case_summary(input string name);
  $display("cases %s: %0d runs, %0d differ from serial, %0d with other errors", name, case_runs,
           case_errors, case_error_runs);
  if (name == "p2")
    $display("  Z merged in %0d runs and hit in %0d, X retired while Y held in %0d", case_reach[0],
             case_reach[1], case_reach[2]);
  else $display("  Y held through the write in %0d runs", case_reach[3]);
  foreach (case_reach[i]) case_reach[i] = 0;
  if (case_errors + case_error_runs != 0) $display("  failing runs:%s", case_fails);
  case_runs       = 0;
  case_errors     = 0;
  case_error_runs = 0;
  case_fails      = "";
endtask

// -----------------------------------------------------------------------------
// Case P2: merge into a forwarded tracker that retires
// -----------------------------------------------------------------------------

// Read X installs entry CASE_XFPTR. Y's first three candidates are that entry, locked, so Y
// holds while X is answered and its tracker is asked to retire. Z reads X's line.
task automatic p2_run(input int gap, input int answer, input bit late);
  string label;
  req_t  x;
  req_t  y;
  req_t  z;
  int    x_trk;
  bit    found;
  if (late) label = $sformatf("p2/g%0d/a%0d/late", gap, answer);
  else label = $sformatf("p2/g%0d/a%0d/queued", gap, answer);
  case_start(label, -1, 0);
  stub_trackers = 3;

  x = case_req(OP_READ, PAIR_X, 1, 12);
  y = case_req(OP_READ, PAIR_Y, 1, 13);
  z = case_req(OP_READ, PAIR_X, 1, 14);

  // The locked words stay locked after X retires, so Y's draws do not depend on that timing
  pair_draws.delete();
  pair_draws.push_back('{fptr: fptr_t'(CASE_XFPTR), tie: 1'b0, locked: 1'b0});
  for (int i = 0; i < 3; i++) pair_draws.push_back('{fptr: fptr_t'(CASE_XFPTR), tie: 1'b0, locked: 1'b1});
  for (int i = 0; i < 3; i++) pair_draws.push_back('{fptr: fptr_t'(CASE_FRESH + i), tie: 1'b1, locked: 1'b0});
  add_draw(pair_draws[0].fptr, pair_draws[0].tie, pair_draws[0].locked);
  if (!late)
    for (int i = 1; i < pair_draws.size(); i++)
      add_draw(pair_draws[i].fptr, pair_draws[i].tie, pair_draws[i].locked);

  case_arm();
  pair_list = '{x, y, z};
  x_trk     = 0;
  fork
    begin
      offer(x, set_t'(PAIR_SET0), set_t'(PAIR_SET1));
      offer(y, set_t'(PAIR_SET0), set_t'(PAIR_SET1));
      pair_steps(gap);
      offer(z, set_t'(PAIR_SET0), set_t'(PAIR_SET1));
    end

    // Answer of X: its tag written, then its tracker asked to retire
    begin
      int cycles;
      case_wait_dec(1);
      if (seen_dec.size() != 0) x_trk = seen_dec[0].ent;
      pair_steps(answer);
      cycles = 0;
      while (engine_q.size() == 0 && cycles < TIMEOUT) begin
        step();
        cycles++;
      end
      pair_sync_pend();
      if (engine_q.size() == 0) begin
        pair_error("no install command for X");
      end else begin
        engine_one();
        pair_retire_req[x_trk] = 1'b1;
      end
    end

    begin
      if (late) begin
        case_wait_dec(1);
        pair_steps(CASE_LATE);
        for (int i = 1; i < pair_draws.size(); i++)
          add_draw(pair_draws[i].fptr, pair_draws[i].tie, pair_draws[i].locked);
      end
    end
  join

  // Z hits X's entry or merges into X's tracker
  pair_settle();
  found = 1'b0;
  foreach (seen_dec[i])
    if (seen_dec[i].slot == z.slot && seen_dec[i].kind == DEC_MERGE && seen_dec[i].ent == x_trk)
      found = 1'b1;
  foreach (seen_dcmd[i])
    if (seen_dcmd[i].slot == z.slot && seen_dcmd[i].kind == DC_READ &&
        seen_dcmd[i].fptr == CASE_XFPTR)
      found = 1'b1;
  if (!found) pair_error("Z neither hits X's line nor merges into X's tracker");
  foreach (seen_dec[i]) if (seen_dec[i].slot == z.slot && seen_dec[i].kind == DEC_MERGE) case_reach[0]++;
  foreach (seen_dcmd[i]) if (seen_dcmd[i].slot == z.slot) case_reach[1]++;
  foreach (pair_events[i]) begin
    if (pair_events[i].trk_retire && pair_ops.size() == 3 && pair_ops[1].entered >= 0 &&
        pair_ops[1].entered <= pair_events[i].cycle && pair_events[i].cycle < pair_ops[1].decided)
      case_reach[2]++;
  end
  case_finish(label);
  stub_trackers = MISS_ENTRIES;
endtask

// -----------------------------------------------------------------------------
// Case P1: held decision and a maintenance write of its set
// -----------------------------------------------------------------------------

function automatic string hold_text(input int hold);
  case (hold)
    HOLD_LOCK: return "lock";
    HOLD_DRAW: return "draw";
    HOLD_PEND: return "pend";
    HOLD_RCMD: return "rcmd";
    default:   return "dcmd";
  endcase
endfunction

// An earlier install S claims a way of the sets, and its tag write and retirement are the
// maintenance cycle, placed at the given offset from the acceptance of X. Read X installs,
// the middle operation keeps the decision stage busy for a cycle, then Y looks up the sets.
task automatic p1_run(input int hold, input bit seed_line, input int gap, input int offset);
  string label;
  req_t  x;
  req_t  mid;
  req_t  y;
  label = $sformatf("p1/%s/%s/g%0d/o%0d", hold_text(hold), seed_line ? "s" : "y", gap, offset);

  // A Y line that hits keeps the data command stall in use when Y is not S's line
  if (hold == HOLD_DCMD && !seed_line) case_start(label, 0, 1);
  else case_start(label, -1, 0);
  pair_seed_install();

  // Six more pending installs in other sets, so that X fills the list
  if (hold == HOLD_PEND) begin
    for (int i = 0; i < int'(PEND_DEPTH) - 2; i++) begin
      add_draw(CASE_FILL + i, 0, 0);
      lookup(pair_req(OP_READ, CASE_FILL_ADDR + i, 4), set_t'(80 + i), set_t'(100 + i),
             "pending filler");
      case_fill_loc.push_back(last.rcmd.rptr);
    end
    free_trackers();
  end

  x   = case_req(OP_READ, PAIR_X, 1, 12);
  mid = (hold == HOLD_DCMD) ? case_req(OP_READ, CASE_H, 200, 13) :
      case_req(OP_READ, PAIR_X, 2, 13);
  y   = seed_line ? case_req(OP_READ, PAIR_Z, 3, 14) : case_req(OP_READ, PAIR_Y, 1, 14);

  pair_draws.delete();
  pair_draws.push_back('{fptr: fptr_t'(CASE_XFPTR), tie: 1'b0, locked: 1'b0});
  if (hold == HOLD_LOCK) pair_draws.push_back('{fptr: fptr_t'(CASE_XFPTR), tie: 1'b1, locked: 1'b0});
  for (int i = 0; i < 3; i++) pair_draws.push_back('{fptr: fptr_t'(CASE_FRESH + i), tie: 1'b0, locked: 1'b0});
  add_draw(pair_draws[0].fptr, pair_draws[0].tie, pair_draws[0].locked);
  if (hold != HOLD_DRAW)
    for (int i = 1; i < pair_draws.size(); i++)
      add_draw(pair_draws[i].fptr, pair_draws[i].tie, pair_draws[i].locked);

  case_arm();
  pair_list = '{x, mid, y};
  if (hold == HOLD_RCMD || hold == HOLD_DCMD) begin
    rcmd_ready_pct = (hold == HOLD_RCMD) ? 0 : 100;
    dcmd_ready_pct = (hold == HOLD_DCMD) ? 0 : 100;
    pair_release   = CASE_WINDOW;
  end
  fork
    begin
      offer(x, set_t'(PAIR_SET0), set_t'(PAIR_SET1));
      offer(mid, set_t'(PAIR_SET0), set_t'(PAIR_SET1));
      pair_steps(gap);
      offer(y, set_t'(PAIR_SET0), set_t'(PAIR_SET1));
    end

    // Tag write and retirement of S
    begin
      int cycles;
      cycles = 0;
      while (pair_accept.size() == 0 && cycles < TIMEOUT) begin
        step();
        cycles++;
      end
      pair_steps(offset - 1);
      pair_sync_pend();
      engine_one();
    end

    begin
      if (hold == HOLD_DRAW) begin
        case_wait_dec(1);
        pair_steps(CASE_LATE);
        for (int i = 1; i < pair_draws.size(); i++)
          add_draw(pair_draws[i].fptr, pair_draws[i].tie, pair_draws[i].locked);
      end
    end
  join
  pair_settle();
  foreach (pair_events[i]) begin
    if (!pair_events[i].trk_retire && pair_ops.size() == 3 && pair_ops[2].entered >= 0 &&
        pair_ops[2].entered <= pair_events[i].cycle && pair_events[i].cycle + 1 < pair_ops[2].decided)
      case_reach[3]++;
  end
  case_finish(label);
endtask

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------

task automatic test_cases();
  int errors_before;
  pair_runs       = 0;
  pair_errors     = 0;
  pair_mismatches = 0;
  pair_reports    = 0;
  pair_pin_errors = 0;
  pair_pin_needed = 0;
  pair_pin_acted  = 0;
  pair_pin_check  = $test$plusargs("tag_pin");
`ifdef DBL_TAG_PIN
  pair_pin_check = 1'b1;
`endif
  foreach (case_reach[i]) case_reach[i] = 0;
  case_runs       = 0;
  case_errors     = 0;
  case_error_runs = 0;
  case_fails      = "";
  stub_lock_on    = 1'b1;
  ready_manual    = 1'b0;
  usable_ways     = WAYS;
  tie_skew1       = 1'b0;
  engine_all();
  free_trackers();

  for (int gap = 0; gap < CASE_GAPS; gap++)
  for (int answer = 0; answer < CASE_ANSWERS; answer++)
  for (int late = 0; late < 2; late++) p2_run(gap, answer, late);
  case_summary("p2");

  for (int hold = 0; hold < HOLDS; hold++) begin
    for (int seed_line = 0; seed_line < 2; seed_line++)
    for (int gap = 0; gap < CASE_GAPS; gap++)
    for (int offset = 1; offset <= CASE_OFFSETS; offset++) p1_run(hold, seed_line, gap, offset);
    case_summary({"p1 ", hold_text(hold)});
  end

  stub_lock_on = 1'b0;
  $display("tag cases: %0d runs, %0d differ from serial, %0d pin errors, %0d other errors",
           pair_runs, pair_mismatches, pair_pin_errors,
           pair_errors - pair_mismatches - pair_pin_errors);
  $display("tag cases: pin needed in %0d cycles, kept a tracker in %0d", pair_pin_needed,
           pair_pin_acted);
  errors += pair_errors;
endtask
