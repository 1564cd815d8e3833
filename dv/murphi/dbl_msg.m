-- =============================================================================
-- dbl_msg.m
-- Miss entries, replay and memory ordering by message
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  REQS     : 3;
  WALKS    : 1;
  TAG_SLOTS: 3;
  PIPE     : 2;
  TRACKERS : 1;
  SEQ_MAX  : 8;
  POISON   : REQS + 1;
  WARM     : REQS + 2;

type
  Addr   : scalarset(2);
  Dom    : scalarset(2);
  Entry  : scalarset(2);
  Slot   : scalarset(TAG_SLOTS);
  Ment   : scalarset(2);
  Wbb    : scalarset(2);
  ReqId  : 0..REQS-1;
  Count  : 0..REQS;
  Value  : 0..WARM;
  Seq    : 0..SEQ_MAX;
  WalkId : 0..WALKS-1;
  Marks  : array[WalkId] of boolean;

  Op       : enum { OP_READ, OP_WRITE_FULL, OP_WRITE_PART, OP_CLEAN_INV };
  ReqState : enum { REQ_QUEUED, REQ_WAITING, REQ_PRIMARY, REQ_DONE };
  MentKind : enum { KIND_INSTALL, KIND_UNCACHED, KIND_INV_HIT, KIND_INV_MISS };
  MentPhase: enum { PHASE_WBB, PHASE_WAIT, PHASE_READ, PHASE_WRITE, PHASE_ANSWERED };
  CmdKind  : enum { CMD_INSTALL, CMD_INVALIDATE };
  WbbState : enum { WBB_RESERVED, WBB_READY, WBB_WRITING };

  -- doomed: waited in a chain when its miss entry failed, or joined it after
  Request: record
    op    : Op;
    addr  : Addr;
    dom   : Dom;
    state : ReqState;
    walker: boolean;
    walk  : WalkId;
    doomed: boolean;
  end;

  -- walk: the copy a walker operation was issued for
  Tag: record
    valid: boolean;
    addr : Addr;
    dom  : Dom;
    fptr : Entry;
    walk : Marks;
  end;

  Meta: record
    valid: boolean;
    dirty: boolean;
    rptr : Slot;
  end;

  -- own: the primary itself, replayed once a write-back entry is handed to it
  PipeItem: record
    req   : ReqId;
    replay: boolean;
    own   : boolean;
    ment  : Ment;
    gen   : boolean;
  end;

  MissEntry: record
    active : boolean;
    addr   : Addr;
    prim   : ReqId;
    kind   : MentKind;
    phase  : MentPhase;
    bound  : boolean;
    entry  : Entry;
    wres   : Wbb;
    seq    : Seq;
    owns_wb: boolean;
    fail   : boolean;
    err    : boolean;
    gen    : boolean;
    chain  : array[ReqId] of ReqId;
    count  : Count;
    issued : Count;
  end;

  Command: record
    kind    : CmdKind;
    ment    : Ment;
    wres    : Wbb;
    seq     : Seq;
    slot    : Slot;
    entry   : Entry;
    addr    : Addr;
    dom     : Dom;
    write   : boolean;
    value   : Value;
    resolved: boolean;
    victim  : boolean;
    vdirty  : boolean;
    vaddr   : Addr;
    vdom    : Dom;
    vvalue  : Value;
    vwalk   : Marks;
    before  : array[Ment] of boolean;
  end;

  WbbEntry: record
    valid  : boolean;
    state  : WbbState;
    addr   : Addr;
    dom    : Dom;
    value  : Value;
    walk   : Marks;
    before : array[Ment] of boolean;
    owned  : boolean;
    owner  : Ment;
    older  : array[Wbb] of boolean;
  end;

var
  req      : array[ReqId] of Request;
  warm     : boolean;
  arrived  : Count;
  walks    : 0..WALKS;
  pipe     : array[0..PIPE-1] of PipeItem;
  pipe_n   : 0..PIPE;
  tag      : array[Slot] of Tag;
  claimed  : array[Slot] of boolean;
  meta     : array[Entry] of Meta;
  data     : array[Entry] of Value;
  busy     : array[Entry] of boolean;
  ment     : array[Ment] of MissEntry;
  eng      : array[0..1] of Command;
  eng_n    : 0..2;
  seq_ctr  : Seq;
  mark_seq : Seq;
  wbb      : array[Wbb] of WbbEntry;
  mem      : array[Addr] of Value;
  copy     : array[Addr] of array[Dom] of Value;

-- =============================================================================
-- Helpers
-- =============================================================================

procedure ResetAll();
begin
  undefine req;
  arrived := 0;
  walks := 0;
  undefine pipe;
  pipe_n := 0;
  undefine tag;
  for s: Slot do tag[s].valid := false; claimed[s] := false; endfor;
  undefine meta;
  undefine data;
  for e: Entry do meta[e].valid := false; busy[e] := false; endfor;
  undefine ment;
  for t: Ment do ment[t].active := false; endfor;
  undefine eng;
  eng_n := 0;
  seq_ctr := 0;
  mark_seq := 0;
  undefine wbb;
  for w: Wbb do wbb[w].valid := false; endfor;
  undefine copy;
  for a: Addr do mem[a] := 0; endfor;
end;

function NoMarks(): Marks;
var m: Marks;
begin
  for k: WalkId do m[k] := false; endfor;
  return m;
end;

function Version(r: ReqId): Value;
begin
  return r + 1;
end;

function Locked(e: Entry): boolean;
begin
  return exists t: Ment do
    ment[t].active & !isundefined(ment[t].entry) & ment[t].entry = e
  endexists;
end;

function AnyLocked(): boolean;
begin
  return exists e: Entry do Locked(e) endexists;
end;

function Hit(a: Addr; d: Dom): boolean;
begin
  return exists s: Slot do
    tag[s].valid & tag[s].addr = a & tag[s].dom = d & !busy[tag[s].fptr]
  endexists;
end;

function FreeSlot(): boolean;
begin
  return exists s: Slot do !tag[s].valid & !claimed[s] endexists;
end;

function WbbHolds(a: Addr): boolean;
begin
  return exists w: Wbb do
    wbb[w].valid & wbb[w].state != WBB_RESERVED & wbb[w].addr = a
  endexists;
end;

function WbbFreeExists(): boolean;
begin
  return exists w: Wbb do !wbb[w].valid endexists;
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

function Reserved(t: Ment): boolean;
begin
  return !isundefined(ment[t].wres);
end;

function ReplayInPipe(t: Ment): boolean;
begin
  return exists i: 0..PIPE-1 do
    i < pipe_n & pipe[i].replay & pipe[i].ment = t
  endexists;
end;

function Credits(): 0..4;
var n: 0..4;
begin
  n := 0;
  for t: Ment do
    if ment[t].active then n := n + 1; endif;
  endfor;
  for i: 0..PIPE-1 do
    if i < pipe_n then
      if !pipe[i].replay then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function Filled(): boolean;
begin
  return exists s: Slot do
    tag[s].valid & !busy[tag[s].fptr] & !isundefined(copy[tag[s].addr][tag[s].dom])
  endexists;
end;

-- A warm sequence ends without its walker operation when no copy is left.
function Quiet(): boolean;
begin
  return (arrived = REQS | warm & arrived = REQS - WALKS & walks = 0 & !Filled())
       & pipe_n = 0 & eng_n = 0
       & (forall r: ReqId do r >= arrived | req[r].state = REQ_DONE endforall)
       & (forall t: Ment do !ment[t].active endforall)
       & (forall w: Wbb do !wbb[w].valid endforall);
end;

-- a write-back still owed to memory that miss entry t must see
function OwesTo(t: Ment; a: Addr; any_dom: boolean; d: Dom): boolean;
begin
  return (exists w: Wbb do
            wbb[w].valid & wbb[w].state != WBB_RESERVED & wbb[w].before[t] & wbb[w].addr = a &
            (any_dom | wbb[w].dom = d)
          endexists)
       | (exists i: 0..1 do
            i < eng_n & eng[i].before[t] & eng[i].vaddr = a &
            (any_dom | eng[i].vdom = d)
          endexists);
end;

-- Port requests answer in order per address, OKAY or MEM_ERR. A walker
-- operation completes without a response once the requests ahead of it have.
procedure Respond(r: ReqId; good: boolean);
var k: WalkId;
begin
  for q: ReqId do
    if q < r then
      assert req[q].walker | req[q].addr != req[r].addr | req[q].state = REQ_DONE
        "responses of one address leave in request order";
    endif;
  endfor;
  assert req[r].state != REQ_DONE "one response per request";
  if req[r].walker then
    k := req[r].walk;
    assert (forall s: Slot do !tag[s].valid | !tag[s].walk[k] endforall) &
           (forall w: Wbb do
              !wbb[w].valid | wbb[w].state = WBB_RESERVED | !wbb[w].walk[k]
            endforall)
      "a walker operation leaves its copy invalid and in memory";
  else
    assert !good | !req[r].doomed "a request behind a failed access is answered MEM_ERR";
  endif;
  req[r].state := REQ_DONE;
end;

-- every request waiting in the chain fails with the miss entry
procedure Doom(t: Ment);
begin
  for i: ReqId do
    if i < ment[t].count then req[ment[t].chain[i]].doomed := true; endif;
  endfor;
end;

procedure PipePop();
begin
  for i: 0..PIPE-2 do
    if i + 1 < pipe_n then pipe[i] := pipe[i+1]; else undefine pipe[i]; endif;
  endfor;
  undefine pipe[PIPE-1];
  pipe_n := pipe_n - 1;
end;

procedure ChainPop(t: Ment);
begin
  for i: 0..REQS-2 do
    if i + 1 < ment[t].count then
      ment[t].chain[i] := ment[t].chain[i+1];
    else
      undefine ment[t].chain[i];
    endif;
  endfor;
  undefine ment[t].chain[REQS-1];
  ment[t].count := ment[t].count - 1;
  ment[t].issued := ment[t].issued - 1;
end;

procedure EngPush();
begin
  assert eng_n < 2 "install engine queue depth";
  eng_n := eng_n + 1;
end;

procedure NextSeq();
begin
  assert seq_ctr < SEQ_MAX "seq range";
  seq_ctr := seq_ctr + 1;
end;

procedure WbbTake(w: Wbb; a: Addr; d: Dom; v: Value; walk: Marks; owned: boolean; owner: Ment);
begin
  assert wbb[w].valid & wbb[w].state = WBB_RESERVED "a write-back fills its reservation";
  for x: Wbb do
    wbb[w].older[x] := wbb[x].valid & wbb[x].state != WBB_RESERVED;
  endfor;
  wbb[w].valid := true;
  wbb[w].state := WBB_READY;
  wbb[w].addr := a;
  wbb[w].dom := d;
  wbb[w].value := v;
  wbb[w].walk := walk;
  for x: Ment do wbb[w].before[x] := false; endfor;
  wbb[w].owned := owned;
  if owned then wbb[w].owner := owner; else undefine wbb[w].owner; endif;
end;

procedure WbbFree(w: Wbb);
begin
  undefine wbb[w];
  wbb[w].valid := false;
  for x: Wbb do
    if wbb[x].valid & wbb[x].state != WBB_RESERVED then wbb[x].older[w] := false; endif;
  endfor;
end;

procedure WbbReserve(t: Ment; w: Wbb);
begin
  assert !wbb[w].valid "a reservation takes a free entry";
  wbb[w].valid := true;
  wbb[w].state := WBB_RESERVED;
  ment[t].wres := w;
end;

procedure WbbGiveBack(t: Ment);
begin
  WbbFree(ment[t].wres);
  undefine ment[t].wres;
end;

-- ghost: every write-back of the address already owed must land before t reads
procedure Owe(t: Ment; a: Addr);
begin
  for w: Wbb do
    if wbb[w].valid & wbb[w].state != WBB_RESERVED then
      wbb[w].before[t] := wbb[w].addr = a;
    endif;
  endfor;
  for i: 0..1 do
    if i < eng_n then
      eng[i].before[t] := eng[i].victim & eng[i].vdirty & eng[i].vaddr = a;
    endif;
  endfor;
end;

procedure Forget(t: Ment);
begin
  for w: Wbb do
    if wbb[w].valid & wbb[w].state != WBB_RESERVED then wbb[w].before[t] := false; endif;
  endfor;
  for i: 0..1 do
    if i < eng_n then eng[i].before[t] := false; endif;
  endfor;
end;

-- new primary of a miss entry, kind and memory action set by the caller
procedure MakePrimary(t: Ment; r: ReqId; a: Addr);
begin
  if !ment[t].active then
    ment[t].count := 0;
    ment[t].issued := 0;
    ment[t].gen := false;
    ment[t].err := false;
    undefine ment[t].wres;
  endif;
  ment[t].active := true;
  ment[t].addr := a;
  ment[t].prim := r;
  ment[t].phase := PHASE_WAIT;
  ment[t].bound := false;
  undefine ment[t].kind;
  undefine ment[t].entry;
  ment[t].seq := seq_ctr;
  ment[t].owns_wb := false;
  ment[t].fail := false;
  Forget(t);
  req[r].state := REQ_PRIMARY;
end;

procedure NewCommand(k: CmdKind; t: Ment; e: Entry; a: Addr; d: Dom);
begin
  NextSeq();
  ment[t].seq := seq_ctr;
  eng[eng_n].kind := k;
  eng[eng_n].ment := t;
  eng[eng_n].seq := seq_ctr;
  eng[eng_n].entry := e;
  eng[eng_n].addr := a;
  eng[eng_n].dom := d;
  eng[eng_n].resolved := false;
  eng[eng_n].wres := ment[t].wres;
  eng[eng_n].victim := meta[e].valid;
  for x: Ment do eng[eng_n].before[x] := false; endfor;
  if meta[e].valid then
    busy[e] := true;
    eng[eng_n].vdirty := meta[e].dirty;
    eng[eng_n].vaddr := tag[meta[e].rptr].addr;
    eng[eng_n].vdom := tag[meta[e].rptr].dom;
    eng[eng_n].vvalue := copy[tag[meta[e].rptr].addr][tag[meta[e].rptr].dom];
    eng[eng_n].vwalk := tag[meta[e].rptr].walk;
    undefine copy[tag[meta[e].rptr].addr][tag[meta[e].rptr].dom];
  endif;
  EngPush();
end;

-- =============================================================================
-- Decision
-- =============================================================================

-- A decision that will write a line to memory (install, Clean-Invalidate
-- hit, uncached write) reserves a write-back entry first. Without a free one
-- the request becomes the primary of its miss entry and waits, and it is
-- decided again when an entry is handed to it.
function NeedsWbb(r: ReqId; install: boolean): boolean;
begin
  if Hit(req[r].addr, req[r].dom) then return req[r].op = OP_CLEAN_INV; endif;
  return req[r].op != OP_CLEAN_INV & (install | req[r].op != OP_READ);
end;

procedure Decide(r: ReqId; t: Ment; install: boolean; s: Slot; e: Entry; w: Wbb);
var a: Addr; d: Dom; f: Entry; hs: Slot; needs: boolean;
begin
  a := req[r].addr;
  d := req[r].dom;
  needs := NeedsWbb(r, install);

  if needs & !(ment[t].active & Reserved(t)) & !WbbFreeExists() then
    MakePrimary(t, r, a);
    ment[t].phase := PHASE_WBB;

  elsif Hit(a, d) then
    for x: Slot do
      if tag[x].valid & tag[x].addr = a & tag[x].dom = d & !busy[tag[x].fptr] then
        hs := x;
      endif;
    endfor;
    f := tag[hs].fptr;
    assert meta[f].valid & meta[f].rptr = hs "hit tag and metadata agree";

    switch req[r].op
    case OP_READ:
      assert data[f] = copy[a][d] "read hit returns the domain's copy";
      Respond(r, true);
    case OP_WRITE_FULL, OP_WRITE_PART:
      data[f] := Version(r);
      copy[a][d] := Version(r);
      meta[f].dirty := true;
      Respond(r, true);
    case OP_CLEAN_INV:
      MakePrimary(t, r, a);
      if !Reserved(t) then WbbReserve(t, w); endif;
      ment[t].kind := KIND_INV_HIT;
      ment[t].entry := f;
      NewCommand(CMD_INVALIDATE, t, f, a, d);
      undefine ment[t].wres;
      Owe(t, a);
    endswitch;
    if req[r].op != OP_CLEAN_INV & ment[t].active then
      if ment[t].prim = r then
        -- the primary's own replay hit
        if Reserved(t) then WbbGiveBack(t); endif;
        ment[t].phase := PHASE_ANSWERED;
      endif;
    endif;

  elsif req[r].op = OP_CLEAN_INV then
    MakePrimary(t, r, a);
    ment[t].kind := KIND_INV_MISS;
    Owe(t, a);

  elsif install then
    MakePrimary(t, r, a);
    if !Reserved(t) then WbbReserve(t, w); endif;
    ment[t].kind := KIND_INSTALL;
    ment[t].entry := e;
    claimed[s] := true;
    NewCommand(CMD_INSTALL, t, e, a, d);
    undefine ment[t].wres;
    eng[eng_n-1].slot := s;
    eng[eng_n-1].write := req[r].op = OP_WRITE_FULL;
    if req[r].op = OP_WRITE_FULL then
      eng[eng_n-1].value := Version(r);
    endif;
    Owe(t, a);

  else
    MakePrimary(t, r, a);
    ment[t].kind := KIND_UNCACHED;
    if needs & !Reserved(t) then WbbReserve(t, w); endif;
    if !needs & Reserved(t) then WbbGiveBack(t); endif;
    Owe(t, a);
  endif;
end;

-- new requests and replays share the decision stage in arrival order
ruleset op: Op; a: Addr; d: Dom do
  rule "arrive"
    arrived < REQS & (!warm | arrived - walks < REQS - WALKS) & pipe_n < PIPE & Credits() < 2
  ==>
  begin
    req[arrived].op := op;
    req[arrived].addr := a;
    req[arrived].dom := d;
    req[arrived].state := REQ_QUEUED;
    req[arrived].walker := false;
    req[arrived].doomed := false;
    pipe[pipe_n].req := arrived;
    pipe[pipe_n].replay := false;
    pipe[pipe_n].own := false;
    pipe_n := pipe_n + 1;
    arrived := arrived + 1;
  end;
endruleset;

-- The walker cleans and invalidates a filled copy at any time. It takes a
-- request of the sequence and a miss entry credit like a port request.
ruleset s: Slot do
  rule "walker issues"
    arrived < REQS & walks < WALKS & pipe_n < PIPE & Credits() < 2 &
    tag[s].valid & !busy[tag[s].fptr] & !isundefined(copy[tag[s].addr][tag[s].dom])
  ==>
  begin
    req[arrived].op := OP_CLEAN_INV;
    req[arrived].addr := tag[s].addr;
    req[arrived].dom := tag[s].dom;
    req[arrived].state := REQ_QUEUED;
    req[arrived].walker := true;
    req[arrived].walk := walks;
    req[arrived].doomed := false;
    tag[s].walk[walks] := true;
    pipe[pipe_n].req := arrived;
    pipe[pipe_n].replay := false;
    pipe[pipe_n].own := false;
    pipe_n := pipe_n + 1;
    arrived := arrived + 1;
    walks := walks + 1;
  end;
endruleset;

ruleset t: Ment do
  rule "issue replay"
    ment[t].active & ment[t].phase = PHASE_ANSWERED &
    ment[t].issued < ment[t].count & pipe_n < PIPE
  ==>
  begin
    pipe[pipe_n].req := ment[t].chain[ment[t].issued];
    pipe[pipe_n].replay := true;
    pipe[pipe_n].own := false;
    pipe[pipe_n].ment := t;
    pipe[pipe_n].gen := ment[t].gen;
    pipe_n := pipe_n + 1;
    ment[t].issued := ment[t].issued + 1;
  end;
endruleset;

-- The slot, entry and write-back entry stand for the free way, the generator
-- draw and the reserved entry. Uncached service is offered whenever a conflict
-- or four locked draws can occur.
ruleset t: Ment; s: Slot; e: Entry; install: boolean; w: Wbb do
  rule "decide"
    pipe_n > 0
  ==>
  var r: ReqId; a: Addr; replay: boolean; own: boolean; misses: boolean; ok: boolean;
      stale: boolean; walk_err: boolean;
  begin
    r := pipe[0].req;
    replay := pipe[0].replay;
    own := pipe[0].own;
    a := req[r].addr;

    -- choice filter
    misses := req[r].op != OP_CLEAN_INV & !Hit(a, req[r].dom);
    if !misses then
      ok := install;
    elsif install then
      ok := !tag[s].valid & !claimed[s] & !Locked(e);
    else
      ok := !FreeSlot() | AnyLocked();
    endif;
    if replay then
      ok := ok & t = pipe[0].ment;
    else
      ok := ok & !ment[t].active;
    endif;
    if ok & NeedsWbb(r, install) & !(own & Reserved(t)) & WbbFreeExists() then
      ok := !wbb[w].valid;
    endif;

    if ok then
      if replay & !own then
        stale := pipe[0].gen != ment[t].gen;
      endif;
      PipePop();

      if !replay then
        if exists m: Ment do ment[m].active & ment[m].addr = a endexists then
          -- address-only merge
          for m: Ment do
            if ment[m].active & ment[m].addr = a then
              ment[m].chain[ment[m].count] := r;
              ment[m].count := ment[m].count + 1;
              if ment[m].err then req[r].doomed := true; endif;
            endif;
          endfor;
          req[r].state := REQ_WAITING;
        else
          Decide(r, t, install, s, e, w);
        endif;

      elsif own then
        -- the primary decided again with its write-back entry
        assert ment[t].prim = r & Reserved(t) "a handed entry replays its primary";
        Decide(r, t, install, s, e, w);

      elsif stale then
        -- squashed, stays in the chain

      else
        assert ment[t].chain[0] = r "replay in chain order";
        ChainPop(t);
        if ment[t].err & !req[r].walker then
          cover "port request behind a walker primary answered MEM_ERR"
            req[ment[t].prim].walker & req[ment[t].prim].doomed;
          Respond(r, false);
        else
          -- A walker replay ignores the chain's error and is decided by
          -- lookup. The error stays with the entry for the waiters behind it.
          walk_err := ment[t].err;
          if !(Hit(a, req[r].dom) & req[r].op != OP_CLEAN_INV) then
            -- new primary of the same miss entry, later replays squash (R3)
            ment[t].gen := !ment[t].gen;
            ment[t].issued := 0;
          endif;
          Decide(r, t, install, s, e, w);
          cover "walker replay behind an error hits"
            walk_err & ment[t].phase != PHASE_WBB & ment[t].kind = KIND_INV_HIT;
          cover "walker replay behind an error misses"
            walk_err & ment[t].phase != PHASE_WBB & ment[t].kind = KIND_INV_MISS;
        endif;
      endif;
    endif;
  end;
endruleset;

-- a freed write-back entry goes to a waiting primary, which replays
ruleset t: Ment; w: Wbb do
  rule "write-back entry handed"
    ment[t].active & ment[t].phase = PHASE_WBB & !Reserved(t) & !wbb[w].valid &
    pipe_n < PIPE
  ==>
  begin
    WbbReserve(t, w);
    pipe[pipe_n].req := ment[t].prim;
    pipe[pipe_n].replay := true;
    pipe[pipe_n].own := true;
    pipe[pipe_n].ment := t;
    pipe[pipe_n].gen := ment[t].gen;
    pipe_n := pipe_n + 1;
  end;
endruleset;

-- =============================================================================
-- Install engine
-- =============================================================================

-- the victim's metadata read, and its address and data into the reserved
-- write-back entry, which a clean victim gives back
rule "engine resolve victim"
  eng_n > 0 & !eng[0].resolved
==>
var e: Entry; s: Slot; w: Wbb;
begin
  e := eng[0].entry;
  w := eng[0].wres;
  if eng[0].kind = CMD_INSTALL then
    if eng[0].victim then
      assert meta[e].valid & busy[e] "victim still busy at metadata read";
      assert meta[e].dirty = eng[0].vdirty "victim dirty bit stable";
    else
      assert !meta[e].valid "drawn entry still free";
    endif;
    if eng[0].victim & meta[e].dirty then
      s := meta[e].rptr;
      assert tag[s].addr = eng[0].vaddr & tag[s].dom = eng[0].vdom "victim tag";
      assert data[e] = eng[0].vvalue "victim data is its line's last write";
      WbbTake(w, tag[s].addr, tag[s].dom, data[e], eng[0].vwalk, false, eng[0].ment);
      wbb[w].before := eng[0].before;
    else
      WbbFree(w);
    endif;
  else
    assert meta[e].valid & busy[e] "invalidated line still present";
    if meta[e].dirty then
      assert data[e] = eng[0].vvalue "invalidated data is its line's last write";
      WbbTake(w, eng[0].addr, eng[0].dom, data[e], eng[0].vwalk, true, eng[0].ment);
      ment[eng[0].ment].owns_wb := true;
    else
      WbbFree(w);
    endif;
  endif;
  undefine eng[0].wres;
  eng[0].resolved := true;
end;

rule "engine write tags and mark"
  eng_n > 0 & eng[0].resolved
==>
var e: Entry; s: Slot; t: Ment;
begin
  e := eng[0].entry;
  t := eng[0].ment;
  if eng[0].kind = CMD_INSTALL then
    if meta[e].valid then
      undefine tag[meta[e].rptr];
      tag[meta[e].rptr].valid := false;
    endif;
    s := eng[0].slot;
    claimed[s] := false;
    tag[s].valid := true;
    tag[s].addr := eng[0].addr;
    tag[s].dom := eng[0].dom;
    tag[s].fptr := e;
    for k: WalkId do tag[s].walk[k] := false; endfor;
    busy[e] := false;
    meta[e].valid := true;
    meta[e].dirty := eng[0].write;
    meta[e].rptr := s;
    if eng[0].write then
      data[e] := eng[0].value;
      copy[eng[0].addr][eng[0].dom] := eng[0].value;
      Respond(ment[t].prim, true);
      ment[t].phase := PHASE_ANSWERED;
    else
      undefine data[e];
    endif;
  else
    undefine tag[meta[e].rptr];
    tag[meta[e].rptr].valid := false;
    undefine meta[e];
    meta[e].valid := false;
    undefine data[e];
    busy[e] := false;
  endif;
  mark_seq := eng[0].seq;
  if eng_n > 1 then eng[0] := eng[1]; else undefine eng[0]; endif;
  undefine eng[1];
  eng_n := eng_n - 1;
end;

-- =============================================================================
-- Memory actions
-- =============================================================================

-- read or partial write that installed, uncached access, clean-invalidate miss
function WaitsOnMemory(t: Ment): boolean;
begin
  return ment[t].active & ment[t].phase = PHASE_WAIT & ment[t].kind != KIND_INV_HIT &
         !(ment[t].kind = KIND_INSTALL & req[ment[t].prim].op = OP_WRITE_FULL);
end;

-- memory read error, or a write-back it waited on failed
procedure FailPrimary(t: Ment);
var e: Entry;
begin
  if ment[t].kind = KIND_INSTALL then
    e := ment[t].entry;
    assert meta[e].valid "released entry is installed";
    undefine copy[tag[meta[e].rptr].addr][tag[meta[e].rptr].dom];
    undefine tag[meta[e].rptr];
    tag[meta[e].rptr].valid := false;
    undefine meta[e];
    meta[e].valid := false;
    undefine data[e];
  endif;
  undefine ment[t].entry;
  Respond(ment[t].prim, false);
  ment[t].err := true;
  Doom(t);
  ment[t].phase := PHASE_ANSWERED;
end;

-- A read binds a tracker (its ARID) as its AR issues and frees it with the
-- R data, so misses can wait for a tracker while they hold their entries.
function IssuesRead(t: Ment): boolean;
begin
  return !ment[t].fail &
         (ment[t].kind = KIND_INSTALL |
          ment[t].kind = KIND_UNCACHED & req[ment[t].prim].op = OP_READ);
end;

ruleset t: Ment do
  rule "miss entry acts on memory"
    WaitsOnMemory(t) & mark_seq >= ment[t].seq & !WbbHolds(ment[t].addr) &
    (!IssuesRead(t) | FreeTrackers() > 0)
  ==>
  var r: ReqId; a: Addr;
  begin
    r := ment[t].prim;
    a := ment[t].addr;
    if ment[t].fail then
      if Reserved(t) then WbbGiveBack(t); endif;
      FailPrimary(t);
    elsif ment[t].kind = KIND_INV_MISS then
      assert !OwesTo(t, a, false, req[r].dom) "memory holds the domain's data after clean-invalidate";
      Respond(r, true);
      ment[t].phase := PHASE_ANSWERED;
    elsif ment[t].kind = KIND_UNCACHED & req[r].op != OP_READ then
      WbbTake(ment[t].wres, a, req[r].dom, Version(r), NoMarks(), true, t);
      undefine ment[t].wres;
      ment[t].owns_wb := true;
      ment[t].phase := PHASE_WRITE;
    else
      ment[t].bound := true;
      ment[t].phase := PHASE_READ;
    endif;
  end;
endruleset;

ruleset t: Ment do
  rule "clean-invalidate hit answers"
    ment[t].active & ment[t].phase = PHASE_WAIT & ment[t].kind = KIND_INV_HIT &
    mark_seq >= ment[t].seq & !ment[t].owns_wb
  ==>
  begin
    assert ment[t].fail | !OwesTo(t, ment[t].addr, false, req[ment[t].prim].dom)
      "memory holds the domain's data after clean-invalidate";
    Respond(ment[t].prim, !ment[t].fail);
    undefine ment[t].entry;
    ment[t].phase := PHASE_ANSWERED;
  end;
endruleset;

-- =============================================================================
-- Memory
-- =============================================================================

ruleset t: Ment; good: boolean do
  rule "memory read response"
    ment[t].active & ment[t].phase = PHASE_READ
  ==>
  var r: ReqId; a: Addr; d: Dom;
  begin
    r := ment[t].prim;
    a := ment[t].addr;
    d := req[r].dom;
    ment[t].bound := false;
    if !good then
      FailPrimary(t);
    else
      assert !OwesTo(t, a, true, d) "memory read sees every earlier write-back";
      if ment[t].kind = KIND_INSTALL then
        data[ment[t].entry] := mem[a];
        copy[a][d] := mem[a];
      endif;
      if req[r].op = OP_READ then
        Respond(r, true);
      else
        -- partial write replays ahead of its waiters to merge its bytes
        for i: 0..REQS-2 do
          if REQS - 1 - i <= ment[t].count then
            ment[t].chain[REQS-1-i] := ment[t].chain[REQS-2-i];
          endif;
        endfor;
        ment[t].chain[0] := r;
        ment[t].count := ment[t].count + 1;
        req[r].state := REQ_WAITING;
      endif;
      ment[t].phase := PHASE_ANSWERED;
    endif;
  end;
endruleset;

ruleset w: Wbb do
  rule "write address"
    wbb[w].valid & wbb[w].state = WBB_READY &
    !(exists x: Wbb do
        wbb[w].older[x] & wbb[x].valid & wbb[x].state != WBB_RESERVED &
        wbb[x].addr = wbb[w].addr
      endexists)
  ==>
  begin
    wbb[w].state := WBB_WRITING;
  end;
endruleset;

ruleset w: Wbb; good: boolean do
  rule "memory write response"
    wbb[w].valid & wbb[w].state = WBB_WRITING
  ==>
  var a: Addr; t: Ment;
  begin
    a := wbb[w].addr;
    if good then
      mem[a] := wbb[w].value;
    else
      mem[a] := POISON;
      for x: Ment do
        if WaitsOnMemory(x) & ment[x].addr = a then
          ment[x].fail := true;
        endif;
      endfor;
    endif;
    if wbb[w].owned then
      t := wbb[w].owner;
      assert ment[t].active & ment[t].owns_wb "write owner waits";
      ment[t].owns_wb := false;
      ment[t].fail := !good;
      if !good then
        ment[t].err := true;
        Doom(t);
      endif;
      if ment[t].kind = KIND_UNCACHED then
        Respond(ment[t].prim, good);
        ment[t].phase := PHASE_ANSWERED;
      endif;
    endif;
    WbbFree(w);
  end;
endruleset;

-- =============================================================================
-- Retirement and restart
-- =============================================================================

ruleset t: Ment do
  rule "miss entry retires"
    ment[t].active & ment[t].phase = PHASE_ANSWERED & ment[t].count = 0 &
    req[ment[t].prim].state = REQ_DONE & !ReplayInPipe(t)
  ==>
  begin
    Forget(t);
    undefine ment[t];
    ment[t].active := false;
  end;
endruleset;

-- The warm start holds one dirty line and keeps one of its three requests
-- for a walker operation, so that a failed access, a walker operation and a
-- port request can share one chain.
procedure Start(hot: boolean; a: Addr; d: Dom; e: Entry; s: Slot);
begin
  ResetAll();
  warm := hot;
  if warm then
    tag[s].valid := true;
    tag[s].addr := a;
    tag[s].dom := d;
    tag[s].fptr := e;
    for k: WalkId do tag[s].walk[k] := false; endfor;
    meta[e].valid := true;
    meta[e].dirty := true;
    meta[e].rptr := s;
    data[e] := WARM;
    copy[a][d] := WARM;
  endif;
end;

-- A finished sequence starts again, so that its end is not taken for a deadlock.
ruleset hot: boolean; a: Addr; d: Dom; e: Entry; s: Slot do
  rule "restart"
    Quiet()
  ==>
  begin
    Start(hot, a, d, e, s);
  end;

  startstate
  begin
    Start(hot, a, d, e, s);
  end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "an entry belongs to at most one valid tag"
  forall x: Slot do forall y: Slot do
    x = y | !tag[x].valid | !tag[y].valid | tag[x].fptr != tag[y].fptr
  endforall endforall;

invariant "one usable tag per address and domain"
  forall x: Slot do forall y: Slot do
    x = y | !tag[x].valid | !tag[y].valid | busy[tag[x].fptr] | busy[tag[y].fptr] |
    tag[x].addr != tag[y].addr | tag[x].dom != tag[y].dom
  endforall endforall;

invariant "valid tag and metadata point at each other"
  forall x: Slot do
    !tag[x].valid | (meta[tag[x].fptr].valid & meta[tag[x].fptr].rptr = x)
  endforall;

invariant "a reserved write-back entry belongs to one waiting user"
  forall w: Wbb do
    !wbb[w].valid | wbb[w].state != WBB_RESERVED |
    (exists t: Ment do ment[t].active & !isundefined(ment[t].wres) & ment[t].wres = w endexists) |
    (exists i: 0..1 do i < eng_n & !isundefined(eng[i].wres) & eng[i].wres = w endexists)
  endforall;

invariant "trackers bound to reads only"
  forall t: Ment do
    !ment[t].active | !ment[t].bound | ment[t].phase = PHASE_READ
  endforall;

invariant "one AXI write per address"
  forall x: Wbb do forall y: Wbb do
    x = y | !wbb[x].valid | !wbb[y].valid | wbb[x].state != WBB_WRITING |
    wbb[y].state != WBB_WRITING | wbb[x].addr != wbb[y].addr
  endforall endforall;

invariant "one miss entry per address"
  forall x: Ment do forall y: Ment do
    x = y | !ment[x].active | !ment[y].active | ment[x].addr != ment[y].addr
  endforall endforall;

liveness "every request is answered" Quiet();
