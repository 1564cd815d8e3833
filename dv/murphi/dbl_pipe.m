-- =============================================================================
-- dbl_pipe.m
-- Two-stage tag decision, pending list and install engine
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  REQS    : 3;
  LOCS    : 4;
  ENTRIES : 2;
  MENTS    : 2;
  TRACKERS : 1;
  PEND    : 2;
  DQ      : 4;
  SEQ_MAX : 7;
  DRAWS   : 4;
  MEM_B   : MENTS + 1;

type
  ReqId : 0..REQS-1;
  Count : 0..REQS;
  Loc   : 0..LOCS-1;
  Entry : 0..ENTRIES-1;
  Ment   : 0..MENTS-1;
  Addr  : 0..1;
  Dom   : 0..1;
  Seq   : 0..SEQ_MAX;

  Op       : enum { OP_READ, OP_WRITE };
  ReqState : enum { REQ_OFFERED, REQ_WAITING, REQ_PRIMARY, REQ_DONE };
  DecKind  : enum { DEC_ALLOC, DEC_MERGE, DEC_PRIMARY, DEC_DONE };
  CmdKind  : enum { DC_READ, DC_WRITE, DC_VICTIM, DC_MARK };
  Step     : enum { STEP_META, STEP_VTAG, STEP_TAGW };
  -- PHASE_WBB waits for a write-back entry, PHASE_OWN holds a handed one
  -- until its primary replays
  Phase    : enum { PHASE_WBB, PHASE_OWN, PHASE_WAIT, PHASE_READ, PHASE_ANSWERED };

  -- compare result of one way: invalid, occupied (claimed, busy or another
  -- line) or a hit on the operation's own line
  WayState : enum { WAY_INVALID, WAY_OCCUPIED, WAY_HIT };

  -- a held decision after a maintenance cycle: waiting for its re-read,
  -- then reloading its compare registers from that read
  Staleness: enum { CURRENT, STALE, REREAD };

  Line: record
    addr: Addr;
    dom : Dom;
  end;

  Request: record
    op   : Op;
    line : Line;
    state: ReqState;
  end;

  Tag: record
    valid: boolean;
    line : Line;
    fptr : Entry;
  end;

  Meta: record
    valid: boolean;
    dirty: boolean;
    rptr : Loc;
  end;

  Pending: record
    entry : Entry;
    loc   : Loc;
    line  : Line;
    write : boolean;
    ment  : Ment;
    seq   : Seq;
    step  : Step;
    victim: boolean;
    vdirty: boolean;
    vloc  : Loc;
    req   : ReqId;
  end;

  Command: record
    kind : CmdKind;
    entry: Entry;
    line : Line;
    seq  : Seq;
    req  : ReqId;
    fill : boolean;
  end;

  MissEntry: record
    active   : boolean;
    addr     : Addr;
    prim     : ReqId;
    install  : boolean;
    entry    : Entry;
    seq      : Seq;
    phase    : Phase;
    chain    : array[ReqId] of ReqId;
    count    : Count;
    replaying: boolean;
    bound    : boolean;
    matched  : boolean;
    matched_r: boolean;
  end;

  Decision: record
    kind     : DecKind;
    req      : ReqId;
    ment     : Ment;
    ment_valid: boolean;
    seq      : Seq;
    line     : Line;
    cmd      : boolean;
    cmd_c    : Command;
    draw     : boolean;
    wbb_wait : boolean;
    entry    : Entry;
    loc      : Loc;
  end;

  -- what a decision would do, for the comparison with serial execution
  Outcome: record
    merge: boolean;
    ment : Ment;
    hit  : boolean;
    fptr : Entry;
    free : boolean;
    loc  : Loc;
  end;

var
  req      : array[ReqId] of Request;
  arrived  : Count;
  tag      : array[Loc] of Tag;
  meta     : array[Entry] of Meta;
  content  : array[Entry] of Line;
  pend     : array[0..PEND-1] of Pending;
  pend_n   : 0..PEND;
  seq_ctr  : Seq;
  mark_seq : Seq;
  ment     : array[Ment] of MissEntry;
  dq       : array[0..DQ-1] of Command;
  dq_n     : 0..DQ;
  wbb_valid: boolean;
  wbb_addr : Addr;
  wbb_res  : boolean;
  wbb_owner: Ment;

  -- data command register of the decision
  dcmd_v   : boolean;
  dcmd     : Command;

  -- compare stage: the operation and the RAM output of its last read
  lv       : boolean;
  l_req    : ReqId;
  l_replay : boolean;
  l_own    : boolean;
  l_ment    : Ment;
  l_tag    : array[Loc] of Tag;
  l_fresh  : boolean;

  -- decision stage: compare registers, search result and candidate
  cv       : boolean;
  c_req    : ReqId;
  c_replay : boolean;
  c_own    : boolean;
  c_ment    : Ment;
  c_way    : array[Loc] of WayState;
  c_hfptr  : Entry;
  c_match  : boolean;
  c_mment   : Ment;
  c_cand   : Entry;
  c_locked : boolean;
  c_draws  : 0..DRAWS;
  c_held   : boolean;
  c_stale  : Staleness;
  c_tag    : array[Loc] of Tag;

  -- decision output register
  ov       : boolean;
  o        : Decision;

-- =============================================================================
-- Helpers
-- =============================================================================

procedure ClearLookup();
begin
  lv := false;
  undefine l_req; undefine l_replay; undefine l_own; undefine l_ment; undefine l_tag;
  undefine l_fresh;
end;

procedure ClearCompare();
begin
  cv := false;
  undefine c_req; undefine c_replay; undefine c_own; undefine c_ment; undefine c_way;
  undefine c_hfptr; undefine c_match; undefine c_mment;
  undefine c_cand; undefine c_locked; undefine c_draws;
  undefine c_held; undefine c_stale; undefine c_tag;
end;

-- Start 0 has every tag invalid. Starts 1 and 2 hold line (A0, D0) dirty in
-- entry 0 at location 1, and start 2 also holds (A1, D1) clean in entry 1 at
-- location 0.
procedure ResetAll(start: 0..2);
begin
  undefine req;
  arrived := 0;
  undefine tag;
  for l: Loc do tag[l].valid := false; endfor;
  undefine meta;
  for e: Entry do meta[e].valid := false; endfor;
  undefine content;
  if start > 0 then
    tag[1].valid := true;
    tag[1].line.addr := 0;
    tag[1].line.dom := 0;
    tag[1].fptr := 0;
    meta[0].valid := true;
    meta[0].dirty := true;
    meta[0].rptr := 1;
    content[0].addr := 0;
    content[0].dom := 0;
  endif;
  if start = 2 then
    tag[0].valid := true;
    tag[0].line.addr := 1;
    tag[0].line.dom := 1;
    tag[0].fptr := 1;
    meta[1].valid := true;
    meta[1].dirty := false;
    meta[1].rptr := 0;
    content[1].addr := 1;
    content[1].dom := 1;
  endif;
  undefine pend;
  pend_n := 0;
  seq_ctr := 0;
  mark_seq := 0;
  undefine ment;
  for t: Ment do ment[t].active := false; endfor;
  undefine dq;
  dq_n := 0;
  wbb_valid := false;
  undefine wbb_addr;
  wbb_res := false;
  undefine wbb_owner;
  dcmd_v := false;
  undefine dcmd;
  ClearLookup();
  ClearCompare();
  ov := false;
  undefine o;
end;

function Busy(e: Entry): boolean;
begin
  return exists i: 0..PEND-1 do i < pend_n & pend[i].entry = e endexists;
end;

function Claimed(l: Loc): boolean;
begin
  return exists i: 0..PEND-1 do i < pend_n & pend[i].loc = l endexists;
end;

-- miss entries already include the decision presented this cycle
function Locked(e: Entry): boolean;
begin
  return exists t: Ment do
    ment[t].active & ment[t].install & ment[t].entry = e
  endexists;
end;

function SameLine(a: Line; b: Line): boolean;
begin
  return a.addr = b.addr & a.dom = b.dom;
end;

function Search(a: Addr): boolean;
begin
  return exists t: Ment do ment[t].active & ment[t].addr = a endexists;
end;

procedure Push(c: Command);
begin
  assert dq_n < DQ "data command queue depth";
  dq[dq_n] := c;
  dq_n := dq_n + 1;
end;

procedure Respond(r: ReqId);
begin
  for q: ReqId do
    if q < r then
      assert req[q].line.addr != req[r].line.addr | req[q].state = REQ_DONE
        "responses of one address leave in request order";
    endif;
  endfor;
  assert req[r].state != REQ_DONE "one response per request";
  req[r].state := REQ_DONE;
end;

function Credits(): 0..5;
var n: 0..5;
begin
  n := 0;
  for t: Ment do
    if ment[t].active then n := n + 1; endif;
  endfor;
  if lv then
    if !l_replay then n := n + 1; endif;
  endif;
  if cv then
    if !c_replay then n := n + 1; endif;
  endif;
  if ov then
    if o.kind = DEC_ALLOC then n := n + 1; endif;
  endif;
  return n;
end;

function ReplayReady(t: Ment): boolean;
begin
  return ment[t].active & ment[t].phase = PHASE_ANSWERED & ment[t].count > 0 &
         !ment[t].replaying;
end;

procedure Answer(t: Ment);
begin
  Respond(ment[t].prim);
  ment[t].phase := PHASE_ANSWERED;
  ment[t].bound := false;
end;

function FreeTrackers(): 0..TRACKERS;
var n: 0..TRACKERS;
begin
  n := TRACKERS;
  for t: Ment do
    if ment[t].active then
      if ment[t].bound then n := n - 1; endif;
    endif;
  endfor;
  return n;
end;

function Quiet(): boolean;
begin
  return arrived = REQS & !lv & !cv & !ov & !dcmd_v & pend_n = 0 & dq_n = 0 &
         !wbb_valid & !wbb_res
       & (forall r: ReqId do req[r].state = REQ_DONE endforall)
       & (forall t: Ment do !ment[t].active endforall);
end;

-- Outcome of request r if every older operation had finished: live tags,
-- pending list and miss entries at the start of the decision cycle.
function Serial(r: ReqId; replay: boolean): Outcome;
var s: Outcome;
begin
  undefine s;
  s.merge := false;
  if !replay then
    for t: Ment do
      if ment[t].active & ment[t].addr = req[r].line.addr then
        s.merge := true;
        s.ment := t;
      endif;
    endfor;
  endif;
  s.hit := false;
  s.free := false;
  for x: Loc do
    if tag[x].valid & !Busy(tag[x].fptr) & !Claimed(x) &
       SameLine(tag[x].line, req[r].line) then
      s.hit := true;
      s.fptr := tag[x].fptr;
    endif;
    if !s.free & !tag[x].valid & !Claimed(x) then
      s.free := true;
      s.loc := x;
    endif;
  endfor;
  return s;
end;

-- Compare-stage view of one way. A way written by maintenance in this cycle
-- takes the written tag and no longer counts as claimed or busy, because its
-- pending entry retires at the end of the cycle.
function WayView(t: Tag; l: Loc; r: ReqId; skip_head: boolean; start_n: 0..PEND): WayState;
begin
  if exists i: 0..PEND-1 do
       i < start_n & !(skip_head & i = 0) & pend[i].loc = l
     endexists then
    return WAY_OCCUPIED;
  endif;
  if !t.valid then return WAY_INVALID; endif;
  if exists i: 0..PEND-1 do
       i < start_n & !(skip_head & i = 0) & pend[i].entry = t.fptr
     endexists then
    return WAY_OCCUPIED;
  endif;
  if SameLine(t.line, req[r].line) then return WAY_HIT; endif;
  return WAY_OCCUPIED;
end;

-- Compare of one operation against RAM data, with the maintenance writes of
-- this cycle already in t
procedure Compare(t: array[Loc] of Tag; r: ReqId; skip_head: boolean;
                  start_n: 0..PEND);
begin
  undefine c_hfptr;
  for x: Loc do
    c_way[x] := WayView(t[x], x, r, skip_head, start_n);
    if c_way[x] = WAY_HIT then c_hfptr := t[x].fptr; endif;
  endfor;
end;

-- =============================================================================
-- Clock
-- =============================================================================

-- One firing is one clock cycle. The request offered, the generator word and
-- the memory event are the inputs. A memory event answers the read of
-- miss entry mem_event - 1, or gives the write-back its B response (MEM_B).
-- Inputs that the cycle cannot use are held at 0.
ruleset offer: boolean; op: Op; addr: Addr; dom: Dom; draw: Entry; mem_event: 0..MEM_B do
  rule "cycle"
    !Quiet() &
    (offer | (op = OP_READ & addr = 0 & dom = 0)) &
    (draw = 0 | lv | cv) &
    (mem_event = 0 |
     (mem_event = MEM_B & wbb_valid) |
     (mem_event >= 1 & mem_event <= MENTS & ment[mem_event - 1].active &
      ment[mem_event - 1].phase = PHASE_READ))
  ==>
  var start_n: 0..PEND; maint: boolean;
      retire: boolean; fired: boolean; t: Ment; e: Entry; l: Loc;
      r: ReqId; c: Command; pn: Pending; nd: Decision; s: Outcome;
      free_l: boolean; hit: boolean; taken: boolean; read: boolean;
      pin_v: boolean; pin_t: Ment; engine_cmd: boolean; dcmd_take: boolean;
  begin
    -- search pin as driven in this cycle
    pin_v := false;
    if cv then
      if c_held & c_match then
        pin_v := true;
        pin_t := c_mment;
      endif;
    endif;

    -- data store, head of the command queue
    if dq_n > 0 then
      c := dq[0];
      switch c.kind
      case DC_READ:
        assert SameLine(content[c.entry], c.line) "read returns its own line's data";
        Respond(c.req);
      case DC_WRITE:
        if c.fill then
          content[c.entry] := c.line;
          for x: Ment do
            if ment[x].active & ment[x].prim = c.req & ment[x].phase = PHASE_WAIT then
              Answer(x);
            endif;
          endfor;
        else
          assert SameLine(content[c.entry], c.line) "write hit merges into its own line";
          Respond(c.req);
        endif;
      case DC_VICTIM:
        assert SameLine(content[c.entry], c.line) "victim read-out gets its own line";
      case DC_MARK:
        mark_seq := c.seq;
      endswitch;
      for i: 0..DQ-2 do
        if i + 1 < dq_n then dq[i] := dq[i+1]; else undefine dq[i]; endif;
      endfor;
      undefine dq[DQ-1];
      dq_n := dq_n - 1;
    endif;

    -- the engine port goes first, so the decision's command waits in a cycle
    -- in which the engine sends one
    engine_cmd := false;
    if pend_n > 0 then
      engine_cmd := pend[0].step = STEP_TAGW |
                    (pend[0].step = STEP_VTAG & !wbb_valid);
    endif;
    dcmd_take := dcmd_v & !engine_cmd;

    -- decision presented to the miss entries (made last cycle)
    if ov then
      if o.ment_valid then t := o.ment; endif;
      switch o.kind
      case DEC_ALLOC:
        assert !ment[t].active "allocation takes a free miss entry";
        ment[t].active := true;
        ment[t].bound := false;
        ment[t].addr := o.line.addr;
        ment[t].count := 0;
        ment[t].replaying := false;
        ment[t].matched := false;
        ment[t].matched_r := false;
      case DEC_PRIMARY:
        assert ment[t].active & ment[t].replaying "replay of an active miss entry";
        ment[t].replaying := false;
      case DEC_MERGE:
        assert ment[t].active & ment[t].addr = o.line.addr "merge names an active miss entry";
        ment[t].chain[ment[t].count] := o.req;
        ment[t].count := ment[t].count + 1;
      case DEC_DONE:
        if o.ment_valid then ment[t].replaying := false; endif;
      endswitch;
      if o.kind = DEC_ALLOC | o.kind = DEC_PRIMARY then
        ment[t].prim := o.req;
        ment[t].install := o.draw;
        if o.draw then
          ment[t].entry := o.entry;
          ment[t].seq := o.seq;
        else
          undefine ment[t].entry;
          ment[t].seq := seq_ctr;
        endif;
        if o.wbb_wait then
          ment[t].phase := PHASE_WBB;
        else
          ment[t].phase := PHASE_WAIT;
        endif;
      endif;
    endif;

    -- decision, from its own registers only. A stale one can only merge.
    start_n := pend_n;
    fired := false;
    undefine nd;
    if cv & (c_stale = CURRENT | (!c_replay & c_match)) then
      r := c_req;

      hit := false;
      free_l := false;
      for x: Loc do
        if c_way[x] = WAY_HIT then hit := true; endif;
        if !free_l & c_way[x] = WAY_INVALID then
          free_l := true;
          l := x;
        endif;
      endfor;

      -- result of serial execution
      s := Serial(r, c_replay);
      assert s.merge = (!c_replay & c_match) "decision sees every older miss entry change";
      if s.merge then
        assert s.ment = c_mment "decision sees every older miss entry change";
      elsif c_stale = CURRENT then
        assert s.hit = hit & (!hit | s.fptr = c_hfptr)
          "decision sees every older tag write (hit)";
        assert s.free = free_l & (!free_l | s.loc = l)
          "decision sees every older tag write (invalid way)";
      endif;

      nd.req := r;
      nd.line := req[r].line;
      nd.cmd := false;
      nd.draw := false;
      nd.wbb_wait := false;
      nd.ment_valid := true;

      if !c_replay & c_match then
        nd.kind := DEC_MERGE;
        nd.ment := c_mment;
        req[r].state := REQ_WAITING;
        fired := true;

      elsif hit & dcmd_v & !dcmd_take then
        cover "hit holds on the data command register" true;

      elsif hit then
        assert !c_own "a primary replayed with its write-back entry finds no copy";
        e := c_hfptr;
        nd.kind := DEC_DONE;
        nd.cmd := true;
        nd.cmd_c.entry := e;
        nd.cmd_c.line := req[r].line;
        nd.cmd_c.req := r;
        nd.cmd_c.fill := false;
        if req[r].op = OP_READ then
          nd.cmd_c.kind := DC_READ;
        else
          nd.cmd_c.kind := DC_WRITE;
          meta[e].dirty := true;
        endif;
        nd.ment_valid := c_replay;
        if c_replay then nd.ment := c_ment; endif;
        fired := true;

      else
        if c_replay then
          nd.kind := DEC_PRIMARY;
          nd.ment := c_ment;
        else
          nd.kind := DEC_ALLOC;
          for x: Ment do
            if !ment[x].active then nd.ment := x; endif;
          endfor;
          assert !isundefined(nd.ment) "credit guarantees a miss entry";
        endif;

        if !free_l | c_draws = DRAWS then
          -- conflict or four locked draws: uncached
          cover "miss goes uncached after four locked draws" free_l;
          if c_own then
            wbb_res := false;
            undefine wbb_owner;
          endif;
          req[r].state := REQ_PRIMARY;
          fired := true;
        elsif !c_own & (wbb_valid | wbb_res) then
          -- no write-back entry to reserve: the miss keeps its entry and
          -- waits without drawing
          cover "install waits for a write-back entry" true;
          nd.wbb_wait := true;
          undefine c_cand;
          undefine c_locked;
          req[r].state := REQ_PRIMARY;
          fired := true;
        elsif pend_n = PEND then
          -- a blocked candidate is not taken
        elsif c_locked then
          -- take the word, hold, and register the next one
          cover "locked candidate redrawn" true;
          c_draws := c_draws + 1;
          c_cand := draw;
          c_locked := Locked(draw);
        else
          assert !Locked(c_cand) & !Busy(c_cand) "two installs draw one entry";
          assert !tag[l].valid & !Claimed(l) "two installs claim one location";
          assert seq_ctr < SEQ_MAX "seq range";
          if c_own then
            assert wbb_res & wbb_owner = nd.ment "a replayed primary installs with its handed entry";
          else
            wbb_res := true;
            wbb_owner := nd.ment;
          endif;
          seq_ctr := seq_ctr + 1;
          nd.draw := true;
          nd.entry := c_cand;
          nd.loc := l;
          nd.seq := seq_ctr;
          pend[pend_n].entry := c_cand;
          pend[pend_n].loc := l;
          pend[pend_n].line := req[r].line;
          pend[pend_n].write := req[r].op = OP_WRITE;
          pend[pend_n].ment := nd.ment;
          pend[pend_n].req := r;
          pend[pend_n].seq := seq_ctr;
          pend[pend_n].step := STEP_META;
          pend_n := pend_n + 1;
          req[r].state := REQ_PRIMARY;
          fired := true;
        endif;
      endif;
    endif;

    -- install engine on the pending head as it stood at the start of the cycle
    maint := false;
    retire := false;
    if start_n > 0 then
      pn := pend[0];
      e := pn.entry;
      switch pn.step
      case STEP_META:
        pn.victim := meta[e].valid;
        if meta[e].valid then
          pn.vdirty := meta[e].dirty;
          pn.vloc := meta[e].rptr;
          if meta[e].dirty then pn.step := STEP_VTAG; else pn.step := STEP_TAGW; endif;
        else
          pn.step := STEP_TAGW;
        endif;
        assert wbb_res & wbb_owner = pn.ment "an install holds its write-back entry";
        if pn.step = STEP_TAGW then
          -- a clean or free victim gives the entry back
          wbb_res := false;
          undefine wbb_owner;
        endif;
      case STEP_VTAG:
        -- victim tag read for its address, then the write-back entry
        if !wbb_valid then
          cover "dirty victim tag read" true;
          maint := true;
          assert tag[pn.vloc].valid & tag[pn.vloc].fptr = e "victim tag found by RPTR";
          assert wbb_res & wbb_owner = pn.ment "a dirty victim fills its reserved entry";
          wbb_res := false;
          undefine wbb_owner;
          wbb_valid := true;
          wbb_addr := tag[pn.vloc].line.addr;
          undefine c;
          c.kind := DC_VICTIM;
          c.entry := e;
          c.line := tag[pn.vloc].line;
          Push(c);
          pn.step := STEP_TAGW;
        endif;
      case STEP_TAGW:
        maint := true;
        retire := true;
        if pn.victim then
          undefine tag[pn.vloc];
          tag[pn.vloc].valid := false;
        endif;
        tag[pn.loc].valid := true;
        tag[pn.loc].line := pn.line;
        tag[pn.loc].fptr := e;
        meta[e].valid := true;
        meta[e].dirty := pn.write;
        meta[e].rptr := pn.loc;
        if pn.write then
          undefine c;
          c.kind := DC_WRITE;
          c.entry := e;
          c.line := pn.line;
          c.req := pn.req;
          c.fill := true;
          Push(c);
        endif;
        undefine c;
        c.kind := DC_MARK;
        c.seq := pn.seq;
        Push(c);
      endswitch;
      if !retire then pend[0] := pn; endif;
    endif;

    -- A held decision reloads from its re-read, with this cycle's writes. In
    -- any other maintenance cycle it becomes stale.
    if cv & !fired then
      if c_stale = REREAD then
        cover "stale decision reloaded" true;
        if retire then
          c_tag[pn.loc] := tag[pn.loc];
          if pn.victim then c_tag[pn.vloc] := tag[pn.vloc]; endif;
        endif;
        Compare(c_tag, c_req, retire, start_n);
        if c_match | exists x: Loc do c_way[x] = WAY_HIT endexists then
          -- a reload that turns a miss into a hit drops the candidate
          undefine c_cand;
          undefine c_locked;
        endif;
        c_stale := CURRENT;
        undefine c_tag;
      elsif c_stale = CURRENT & maint then
        cover "held decision becomes stale" true;
        c_stale := STALE;
      endif;
      c_held := true;
    endif;

    -- decision port of the data store, after the engine port
    assert engine_cmd = maint "engine port use";
    if dcmd_take then
      Push(dcmd);
      dcmd_v := false;
      undefine dcmd;
    endif;
    if fired & nd.cmd then
      dcmd_v := true;
      dcmd := nd.cmd_c;
    endif;
    ov := fired;
    if fired then
      o := nd;
      undefine o.cmd_c;
    else
      undefine o;
    endif;
    if fired then ClearCompare(); endif;

    -- compare stage: search every cycle, move on with RAM data of last cycle
    for x: Ment do
      if ment[x].active then
        ment[x].matched_r := ment[x].matched;
        ment[x].matched := false;
      endif;
    endfor;
    if lv then
      for x: Ment do
        if ment[x].active & ment[x].addr = req[l_req].line.addr &
           !(l_replay & x = l_ment) then
          ment[x].matched := true;
        endif;
      endfor;
    endif;
    cover "decision fires in a maintenance cycle" fired & maint;
    if lv & !cv & l_fresh then
      cover "maintenance write forwarded into the compare stage" retire;
      if retire then
        l_tag[pn.loc] := tag[pn.loc];
        if pn.victim then l_tag[pn.vloc] := tag[pn.vloc]; endif;
      endif;
      cv := true;
      c_req := l_req;
      c_replay := l_replay;
      c_own := l_own;
      if l_replay then c_ment := l_ment; endif;
      Compare(l_tag, l_req, retire, start_n);
      c_match := false;
      for x: Ment do
        if ment[x].active & ment[x].addr = req[l_req].line.addr &
           !(l_replay & x = l_ment) then
          c_match := true;
          c_mment := x;
        endif;
      endfor;
      c_draws := 0;
      c_cand := draw;
      c_locked := Locked(draw);
      c_held := false;
      c_stale := CURRENT;

      -- the decision of this cycle
      if fired then
        if (nd.kind = DEC_ALLOC | nd.kind = DEC_PRIMARY) & !c_replay &
           nd.line.addr = req[c_req].line.addr then
          cover "merge by forwarding" !c_match;
          c_match := true;
          c_mment := nd.ment;
        endif;
        if nd.draw then
          cover "claimed way forwarded" c_way[nd.loc] = WAY_INVALID;
          cover "hit on a drawn entry forwarded" c_way[nd.loc] != WAY_HIT &
            exists x: Loc do c_way[x] = WAY_HIT & c_hfptr = nd.entry endexists;
          c_way[nd.loc] := WAY_OCCUPIED;
          for x: Loc do
            if c_way[x] = WAY_HIT & c_hfptr = nd.entry then
              c_way[x] := WAY_OCCUPIED;
            endif;
          endfor;
          cover "candidate locked by forwarding" c_cand = nd.entry & !c_locked;
          if c_cand = nd.entry then c_locked := true; endif;
        endif;
      endif;

      if !(exists x: Loc do c_way[x] = WAY_HIT endexists) then undefine c_hfptr; endif;
      if c_match | exists x: Loc do c_way[x] = WAY_HIT endexists then
        undefine c_cand;
        undefine c_locked;
      endif;
      if !c_match then undefine c_mment; endif;
      ClearLookup();
    endif;
    if lv then l_fresh := false; endif;

    -- oldest pending entry leaves after its last tag write
    if retire then
      for i: 0..PEND-1 do
        if i + 1 < pend_n then pend[i] := pend[i+1]; else undefine pend[i]; endif;
      endfor;
      pend_n := pend_n - 1;
    endif;

    -- RAM read, none in a maintenance cycle: a stale decision first, then a
    -- held compare-stage operation, then a new lookup
    read := false;
    if !maint & cv then
      if c_stale = STALE then
        c_tag := tag;
        c_stale := REREAD;
        read := true;
      endif;
    endif;
    if !maint & !read & lv then
      l_tag := tag;
      l_fresh := true;
      read := true;
    endif;
    if !maint & !read then
      taken := false;
      for x: Ment do
        if !taken & ment[x].active & ment[x].phase = PHASE_OWN & !ment[x].replaying then
          taken := true;
          lv := true;
          l_req := ment[x].prim;
          l_replay := true;
          l_own := true;
          l_ment := x;
          ment[x].replaying := true;
        endif;
      endfor;
      for x: Ment do
        if !taken & ReplayReady(x) then
          taken := true;
          lv := true;
          l_req := ment[x].chain[0];
          l_replay := true;
          l_own := false;
          l_ment := x;
          ment[x].replaying := true;
          for i: 0..REQS-2 do
            if i + 1 < ment[x].count then
              ment[x].chain[i] := ment[x].chain[i+1];
            else
              undefine ment[x].chain[i];
            endif;
          endfor;
          undefine ment[x].chain[REQS-1];
          ment[x].count := ment[x].count - 1;
        endif;
      endfor;
      if !taken & offer & arrived < REQS & Credits() < MENTS then
        req[arrived].op := op;
        req[arrived].line.addr := addr;
        req[arrived].line.dom := dom;
        req[arrived].state := REQ_OFFERED;
        lv := true;
        l_req := arrived;
        l_replay := false;
        l_own := false;
        undefine l_ment;
        arrived := arrived + 1;
      endif;
      if lv then
        l_tag := tag;
        l_fresh := true;
      endif;
    endif;

    -- memory
    for x: Ment do
      if ment[x].active & ment[x].phase = PHASE_READ & mem_event = x + 1 then
        if ment[x].install then
          assert !(exists i: 0..DQ-1 do
                     i < dq_n & dq[i].kind = DC_VICTIM & dq[i].entry = ment[x].entry
                   endexists) "fill after the victim read-out";
          content[ment[x].entry] := req[ment[x].prim].line;
        endif;
        Answer(x);
      endif;
    endfor;
    if wbb_valid & mem_event = MEM_B then
      wbb_valid := false;
      undefine wbb_addr;
    endif;

    -- a free write-back entry goes to the oldest waiting miss entry
    if !wbb_valid & !wbb_res then
      taken := false;
      for q: ReqId do
        for x: Ment do
          if !taken & ment[x].active & ment[x].phase = PHASE_WBB & ment[x].prim = q then
            cover "write-back entry handed to a waiting miss" true;
            taken := true;
            wbb_res := true;
            wbb_owner := x;
            ment[x].phase := PHASE_OWN;
          endif;
        endfor;
      endfor;
    endif;

    -- memory actions and retirement. A read binds a tracker as its AR issues.
    for x: Ment do
      if ment[x].active & ment[x].phase = PHASE_WAIT &
         !(ment[x].install & req[ment[x].prim].op = OP_WRITE) &
         mark_seq >= ment[x].seq & !(wbb_valid & wbb_addr = ment[x].addr) then
        if FreeTrackers() > 0 then
          ment[x].bound := true;
          ment[x].phase := PHASE_READ;
        else
          cover "read waits for a tracker" true;
        endif;
      endif;
      if ment[x].active & ment[x].phase = PHASE_ANSWERED & ment[x].count = 0 &
         !ment[x].replaying & !ment[x].matched & !ment[x].matched_r &
         !(pin_v & pin_t = x) then
        undefine ment[x];
        ment[x].active := false;
      endif;
    endfor;
  end;
endruleset;

ruleset start: 0..2 do
  rule "restart"
    Quiet()
  ==>
  begin
    ResetAll(start);
  end;

  startstate
  begin
    ResetAll(start);
  end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "an entry belongs to at most one valid tag"
  forall x: Loc do forall y: Loc do
    x = y | !tag[x].valid | !tag[y].valid | tag[x].fptr != tag[y].fptr
  endforall endforall;

invariant "two pending installs never share an entry or a location"
  forall i: 0..PEND-1 do forall j: 0..PEND-1 do
    i = j | i >= pend_n | j >= pend_n |
    (pend[i].entry != pend[j].entry & pend[i].loc != pend[j].loc)
  endforall endforall;

invariant "one miss entry per address"
  forall x: Ment do forall y: Ment do
    x = y | !ment[x].active | !ment[y].active | ment[x].addr != ment[y].addr
  endforall endforall;

invariant "one hit per compare"
  !cv | forall x: Loc do forall y: Loc do
    x = y | c_way[x] != WAY_HIT | c_way[y] != WAY_HIT
  endforall endforall;

liveness "every request is answered" Quiet();
