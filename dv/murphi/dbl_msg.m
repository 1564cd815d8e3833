-- =============================================================================
-- dbl_msg.m
-- Slice trackers, replay and memory ordering by message
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  REQS     : 3;
  TAG_SLOTS: 3;
  PIPE     : 2;
  SEQ_MAX  : 8;
  POISON   : REQS + 1;

type
  Addr   : scalarset(2);
  Dom    : scalarset(2);
  Entry  : scalarset(2);
  Slot   : scalarset(TAG_SLOTS);
  Trk    : scalarset(2);
  Wbb    : scalarset(2);
  ReqId  : 0..REQS-1;
  Count  : 0..REQS;
  Value  : 0..POISON;
  Seq    : 0..SEQ_MAX;

  Op       : enum { OP_READ, OP_WRITE_FULL, OP_WRITE_PART, OP_CLEAN_INV };
  ReqState : enum { REQ_QUEUED, REQ_WAITING, REQ_PRIMARY, REQ_DONE };
  TrkKind  : enum { KIND_INSTALL, KIND_UNCACHED, KIND_INV_HIT, KIND_INV_MISS };
  TrkPhase : enum { PHASE_WAIT, PHASE_READ, PHASE_WRITE, PHASE_ANSWERED };
  CmdKind  : enum { CMD_INSTALL, CMD_INVALIDATE };
  WbbState : enum { WBB_READY, WBB_WRITING };

  Request: record
    op   : Op;
    addr : Addr;
    dom  : Dom;
    state: ReqState;
  end;

  Tag: record
    valid: boolean;
    addr : Addr;
    dom  : Dom;
    fptr : Entry;
  end;

  Meta: record
    valid: boolean;
    dirty: boolean;
    rptr : Slot;
  end;

  PipeItem: record
    req   : ReqId;
    replay: boolean;
    trk   : Trk;
    gen   : boolean;
  end;

  Tracker: record
    active : boolean;
    addr   : Addr;
    prim   : ReqId;
    kind   : TrkKind;
    phase  : TrkPhase;
    entry  : Entry;
    seq    : Seq;
    owns_wb: boolean;
    err    : boolean;
    gen    : boolean;
    chain  : array[ReqId] of ReqId;
    count  : Count;
    issued : Count;
  end;

  Command: record
    kind    : CmdKind;
    trk     : Trk;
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
    before  : array[Trk] of boolean;
  end;

  WbbEntry: record
    valid  : boolean;
    state  : WbbState;
    addr   : Addr;
    dom    : Dom;
    value  : Value;
    before : array[Trk] of boolean;
    owned  : boolean;
    owner  : Trk;
    older  : array[Wbb] of boolean;
  end;

var
  req      : array[ReqId] of Request;
  arrived  : Count;
  pipe     : array[0..PIPE-1] of PipeItem;
  pipe_n   : 0..PIPE;
  tag      : array[Slot] of Tag;
  claimed  : array[Slot] of boolean;
  meta     : array[Entry] of Meta;
  data     : array[Entry] of Value;
  busy     : array[Entry] of boolean;
  trk      : array[Trk] of Tracker;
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
  undefine pipe;
  pipe_n := 0;
  undefine tag;
  for s: Slot do tag[s].valid := false; claimed[s] := false; endfor;
  undefine meta;
  undefine data;
  for e: Entry do meta[e].valid := false; busy[e] := false; endfor;
  undefine trk;
  for t: Trk do trk[t].active := false; endfor;
  undefine eng;
  eng_n := 0;
  seq_ctr := 0;
  mark_seq := 0;
  undefine wbb;
  for w: Wbb do wbb[w].valid := false; endfor;
  undefine copy;
  for a: Addr do mem[a] := 0; endfor;
end;

function Version(r: ReqId): Value;
begin
  return r + 1;
end;

function Locked(e: Entry): boolean;
begin
  return exists t: Trk do
    trk[t].active & !isundefined(trk[t].entry) & trk[t].entry = e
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
  return exists w: Wbb do wbb[w].valid & wbb[w].addr = a endexists;
end;

function ReplayInPipe(t: Trk): boolean;
begin
  return exists i: 0..PIPE-1 do
    i < pipe_n & pipe[i].replay & pipe[i].trk = t
  endexists;
end;

function Credits(): 0..4;
var n: 0..4;
begin
  n := 0;
  for t: Trk do
    if trk[t].active then n := n + 1; endif;
  endfor;
  for i: 0..PIPE-1 do
    if i < pipe_n then
      if !pipe[i].replay then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function Quiet(): boolean;
begin
  return arrived = REQS & pipe_n = 0 & eng_n = 0
       & (forall r: ReqId do req[r].state = REQ_DONE endforall)
       & (forall t: Trk do !trk[t].active endforall)
       & (forall w: Wbb do !wbb[w].valid endforall);
end;

-- a write-back still owed to memory that tracker t must see
function OwesTo(t: Trk; a: Addr; any_dom: boolean; d: Dom): boolean;
begin
  return (exists w: Wbb do
            wbb[w].valid & wbb[w].before[t] & wbb[w].addr = a &
            (any_dom | wbb[w].dom = d)
          endexists)
       | (exists i: 0..1 do
            i < eng_n & eng[i].before[t] & eng[i].vaddr = a &
            (any_dom | eng[i].vdom = d)
          endexists);
end;

-- response port
procedure Respond(r: ReqId);
begin
  for q: ReqId do
    if q < r then
      assert req[q].addr != req[r].addr | req[q].state = REQ_DONE
        "responses of one address leave in request order";
    endif;
  endfor;
  assert req[r].state != REQ_DONE "one response per request";
  req[r].state := REQ_DONE;
end;

procedure PipePop();
begin
  for i: 0..PIPE-2 do
    if i + 1 < pipe_n then pipe[i] := pipe[i+1]; else undefine pipe[i]; endif;
  endfor;
  undefine pipe[PIPE-1];
  pipe_n := pipe_n - 1;
end;

procedure ChainPop(t: Trk);
begin
  for i: 0..REQS-2 do
    if i + 1 < trk[t].count then
      trk[t].chain[i] := trk[t].chain[i+1];
    else
      undefine trk[t].chain[i];
    endif;
  endfor;
  undefine trk[t].chain[REQS-1];
  trk[t].count := trk[t].count - 1;
  trk[t].issued := trk[t].issued - 1;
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

procedure WbbTake(w: Wbb; a: Addr; d: Dom; v: Value; owned: boolean; owner: Trk);
begin
  for x: Wbb do wbb[w].older[x] := wbb[x].valid; endfor;
  wbb[w].valid := true;
  wbb[w].state := WBB_READY;
  wbb[w].addr := a;
  wbb[w].dom := d;
  wbb[w].value := v;
  for x: Trk do wbb[w].before[x] := false; endfor;
  wbb[w].owned := owned;
  if owned then wbb[w].owner := owner; else undefine wbb[w].owner; endif;
end;

procedure WbbFree(w: Wbb);
begin
  undefine wbb[w];
  wbb[w].valid := false;
  for x: Wbb do
    if wbb[x].valid then wbb[x].older[w] := false; endif;
  endfor;
end;

-- ghost: every write-back of the address already owed must land before t reads
procedure Owe(t: Trk; a: Addr);
begin
  for w: Wbb do
    if wbb[w].valid then
      wbb[w].before[t] := wbb[w].addr = a;
    endif;
  endfor;
  for i: 0..1 do
    if i < eng_n then
      eng[i].before[t] := eng[i].victim & eng[i].vdirty & eng[i].vaddr = a;
    endif;
  endfor;
end;

procedure Forget(t: Trk);
begin
  for w: Wbb do
    if wbb[w].valid then wbb[w].before[t] := false; endif;
  endfor;
  for i: 0..1 do
    if i < eng_n then eng[i].before[t] := false; endif;
  endfor;
end;

-- new primary of a tracker, kind and memory action set by the caller
procedure MakePrimary(t: Trk; r: ReqId; a: Addr);
begin
  if !trk[t].active then
    trk[t].count := 0;
    trk[t].issued := 0;
    trk[t].gen := false;
  endif;
  trk[t].active := true;
  trk[t].addr := a;
  trk[t].prim := r;
  trk[t].phase := PHASE_WAIT;
  undefine trk[t].kind;
  undefine trk[t].entry;
  trk[t].seq := seq_ctr;
  trk[t].owns_wb := false;
  trk[t].err := false;
  Forget(t);
  req[r].state := REQ_PRIMARY;
end;

procedure NewCommand(k: CmdKind; t: Trk; e: Entry; a: Addr; d: Dom);
begin
  NextSeq();
  trk[t].seq := seq_ctr;
  eng[eng_n].kind := k;
  eng[eng_n].trk := t;
  eng[eng_n].seq := seq_ctr;
  eng[eng_n].entry := e;
  eng[eng_n].addr := a;
  eng[eng_n].dom := d;
  eng[eng_n].resolved := false;
  eng[eng_n].victim := meta[e].valid;
  for x: Trk do eng[eng_n].before[x] := false; endfor;
  if meta[e].valid then
    busy[e] := true;
    eng[eng_n].vdirty := meta[e].dirty;
    eng[eng_n].vaddr := tag[meta[e].rptr].addr;
    eng[eng_n].vdom := tag[meta[e].rptr].dom;
    eng[eng_n].vvalue := copy[tag[meta[e].rptr].addr][tag[meta[e].rptr].dom];
    undefine copy[tag[meta[e].rptr].addr][tag[meta[e].rptr].dom];
  endif;
  EngPush();
end;

-- =============================================================================
-- Decision
-- =============================================================================

procedure Decide(r: ReqId; t: Trk; install: boolean; s: Slot; e: Entry);
var a: Addr; d: Dom; f: Entry; hs: Slot;
begin
  a := req[r].addr;
  d := req[r].dom;

  if Hit(a, d) then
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
      Respond(r);
    case OP_WRITE_FULL, OP_WRITE_PART:
      data[f] := Version(r);
      copy[a][d] := Version(r);
      meta[f].dirty := true;
      Respond(r);
    case OP_CLEAN_INV:
      MakePrimary(t, r, a);
      trk[t].kind := KIND_INV_HIT;
      trk[t].entry := f;
      NewCommand(CMD_INVALIDATE, t, f, a, d);
      Owe(t, a);
    endswitch;

  elsif req[r].op = OP_CLEAN_INV then
    MakePrimary(t, r, a);
    trk[t].kind := KIND_INV_MISS;
    Owe(t, a);

  elsif install then
    MakePrimary(t, r, a);
    trk[t].kind := KIND_INSTALL;
    trk[t].entry := e;
    claimed[s] := true;
    NewCommand(CMD_INSTALL, t, e, a, d);
    eng[eng_n-1].slot := s;
    eng[eng_n-1].write := req[r].op = OP_WRITE_FULL;
    if req[r].op = OP_WRITE_FULL then
      eng[eng_n-1].value := Version(r);
    endif;
    Owe(t, a);

  else
    MakePrimary(t, r, a);
    trk[t].kind := KIND_UNCACHED;
    Owe(t, a);
  endif;
end;

-- new requests and replays share the decision stage in arrival order
ruleset op: Op; a: Addr; d: Dom do
  rule "arrive"
    arrived < REQS & pipe_n < PIPE & Credits() < 2
  ==>
  begin
    req[arrived].op := op;
    req[arrived].addr := a;
    req[arrived].dom := d;
    req[arrived].state := REQ_QUEUED;
    pipe[pipe_n].req := arrived;
    pipe[pipe_n].replay := false;
    pipe_n := pipe_n + 1;
    arrived := arrived + 1;
  end;
endruleset;

ruleset t: Trk do
  rule "issue replay"
    trk[t].active & trk[t].phase = PHASE_ANSWERED &
    trk[t].issued < trk[t].count & pipe_n < PIPE
  ==>
  begin
    pipe[pipe_n].req := trk[t].chain[trk[t].issued];
    pipe[pipe_n].replay := true;
    pipe[pipe_n].trk := t;
    pipe[pipe_n].gen := trk[t].gen;
    pipe_n := pipe_n + 1;
    trk[t].issued := trk[t].issued + 1;
  end;
endruleset;

-- The slot and entry stand for the free way and the generator draw. Uncached
-- service is offered whenever a conflict or four locked draws can occur.
ruleset t: Trk; s: Slot; e: Entry; install: boolean do
  rule "decide"
    pipe_n > 0
  ==>
  var r: ReqId; a: Addr; replay: boolean; misses: boolean; ok: boolean;
      stale: boolean;
  begin
    r := pipe[0].req;
    replay := pipe[0].replay;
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
      ok := ok & t = pipe[0].trk;
    else
      ok := ok & !trk[t].active;
    endif;

    if ok then
      if replay then
        stale := pipe[0].gen != trk[t].gen;
      endif;
      PipePop();

      if !replay then
        if exists m: Trk do trk[m].active & trk[m].addr = a endexists then
          -- address-only merge
          for m: Trk do
            if trk[m].active & trk[m].addr = a then
              trk[m].chain[trk[m].count] := r;
              trk[m].count := trk[m].count + 1;
            endif;
          endfor;
          req[r].state := REQ_WAITING;
        else
          Decide(r, t, install, s, e);
        endif;

      elsif stale then
        -- squashed, stays in the chain

      else
        assert trk[t].chain[0] = r "replay in chain order";
        ChainPop(t);
        if trk[t].err then
          Respond(r);
        else
          if !(Hit(a, req[r].dom) & req[r].op != OP_CLEAN_INV) then
            -- new primary of the same tracker, later replays squash (R3)
            trk[t].gen := !trk[t].gen;
            trk[t].issued := 0;
          endif;
          Decide(r, t, install, s, e);
        endif;
      endif;
    endif;
  end;
endruleset;

-- =============================================================================
-- Install engine
-- =============================================================================

ruleset w: Wbb do
  rule "engine resolve victim"
    eng_n > 0 & !eng[0].resolved &
    (!wbb[w].valid | !(eng[0].victim & eng[0].vdirty | eng[0].kind = CMD_INVALIDATE & meta[eng[0].entry].dirty))
  ==>
  var e: Entry; s: Slot;
  begin
    e := eng[0].entry;
    if eng[0].kind = CMD_INSTALL then
      if eng[0].victim then
        assert meta[e].valid & busy[e] "victim still busy at metadata read";
        assert meta[e].dirty = eng[0].vdirty "victim dirty bit stable";
        if meta[e].dirty then
          s := meta[e].rptr;
          assert tag[s].addr = eng[0].vaddr & tag[s].dom = eng[0].vdom "victim tag";
          assert data[e] = eng[0].vvalue "victim data is its line's last write";
          WbbTake(w, tag[s].addr, tag[s].dom, data[e], false, eng[0].trk);
          wbb[w].before := eng[0].before;
        endif;
      else
        assert !meta[e].valid "drawn entry still free";
      endif;
    else
      assert meta[e].valid & busy[e] "invalidated line still present";
      if meta[e].dirty then
        assert data[e] = eng[0].vvalue "invalidated data is its line's last write";
        WbbTake(w, eng[0].addr, eng[0].dom, data[e], true, eng[0].trk);
        trk[eng[0].trk].owns_wb := true;
      endif;
    endif;
    eng[0].resolved := true;
  end;
endruleset;

rule "engine write tags and mark"
  eng_n > 0 & eng[0].resolved
==>
var e: Entry; s: Slot; t: Trk;
begin
  e := eng[0].entry;
  t := eng[0].trk;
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
    busy[e] := false;
    meta[e].valid := true;
    meta[e].dirty := eng[0].write;
    meta[e].rptr := s;
    if eng[0].write then
      data[e] := eng[0].value;
      copy[eng[0].addr][eng[0].dom] := eng[0].value;
      Respond(trk[t].prim);
      trk[t].phase := PHASE_ANSWERED;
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
-- Tracker memory actions
-- =============================================================================

-- read or partial write that installed, uncached access, clean-invalidate miss
function WaitsOnMemory(t: Trk): boolean;
begin
  return trk[t].active & trk[t].phase = PHASE_WAIT & trk[t].kind != KIND_INV_HIT &
         !(trk[t].kind = KIND_INSTALL & req[trk[t].prim].op = OP_WRITE_FULL);
end;

-- memory read error, or a write-back it waited on failed
procedure FailPrimary(t: Trk);
var e: Entry;
begin
  if trk[t].kind = KIND_INSTALL then
    e := trk[t].entry;
    assert meta[e].valid "released entry is installed";
    undefine copy[tag[meta[e].rptr].addr][tag[meta[e].rptr].dom];
    undefine tag[meta[e].rptr];
    tag[meta[e].rptr].valid := false;
    undefine meta[e];
    meta[e].valid := false;
    undefine data[e];
  endif;
  undefine trk[t].entry;
  Respond(trk[t].prim);
  trk[t].err := true;
  trk[t].phase := PHASE_ANSWERED;
end;

ruleset t: Trk; w: Wbb do
  rule "tracker acts on memory"
    WaitsOnMemory(t) & mark_seq >= trk[t].seq & !WbbHolds(trk[t].addr) &
    (trk[t].kind != KIND_UNCACHED | req[trk[t].prim].op = OP_READ | !wbb[w].valid)
  ==>
  var r: ReqId; a: Addr;
  begin
    r := trk[t].prim;
    a := trk[t].addr;
    if trk[t].err then
      FailPrimary(t);
    elsif trk[t].kind = KIND_INV_MISS then
      assert !OwesTo(t, a, false, req[r].dom) "memory holds the domain's data after clean-invalidate";
      Respond(r);
      trk[t].phase := PHASE_ANSWERED;
    elsif trk[t].kind = KIND_UNCACHED & req[r].op != OP_READ then
      WbbTake(w, a, req[r].dom, Version(r), true, t);
      trk[t].owns_wb := true;
      trk[t].phase := PHASE_WRITE;
    else
      trk[t].phase := PHASE_READ;
    endif;
  end;
endruleset;

ruleset t: Trk do
  rule "clean-invalidate hit answers"
    trk[t].active & trk[t].kind = KIND_INV_HIT & trk[t].phase = PHASE_WAIT &
    mark_seq >= trk[t].seq & !trk[t].owns_wb
  ==>
  begin
    assert trk[t].err | !OwesTo(t, trk[t].addr, false, req[trk[t].prim].dom)
      "memory holds the domain's data after clean-invalidate";
    Respond(trk[t].prim);
    undefine trk[t].entry;
    trk[t].phase := PHASE_ANSWERED;
  end;
endruleset;

-- =============================================================================
-- Memory
-- =============================================================================

ruleset t: Trk; good: boolean do
  rule "memory read response"
    trk[t].active & trk[t].phase = PHASE_READ
  ==>
  var r: ReqId; a: Addr; d: Dom;
  begin
    r := trk[t].prim;
    a := trk[t].addr;
    d := req[r].dom;
    if !good then
      FailPrimary(t);
    else
      assert !OwesTo(t, a, true, d) "memory read sees every earlier write-back";
      if trk[t].kind = KIND_INSTALL then
        data[trk[t].entry] := mem[a];
        copy[a][d] := mem[a];
      endif;
      if req[r].op = OP_READ then
        Respond(r);
      else
        -- partial write replays ahead of its waiters to merge its bytes
        for i: 0..REQS-2 do
          if REQS - 1 - i <= trk[t].count then
            trk[t].chain[REQS-1-i] := trk[t].chain[REQS-2-i];
          endif;
        endfor;
        trk[t].chain[0] := r;
        trk[t].count := trk[t].count + 1;
        req[r].state := REQ_WAITING;
      endif;
      trk[t].phase := PHASE_ANSWERED;
    endif;
  end;
endruleset;

ruleset w: Wbb do
  rule "write address"
    wbb[w].valid & wbb[w].state = WBB_READY &
    !(exists x: Wbb do
        wbb[w].older[x] & wbb[x].valid & wbb[x].addr = wbb[w].addr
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
  var a: Addr; t: Trk;
  begin
    a := wbb[w].addr;
    if good then
      mem[a] := wbb[w].value;
    else
      mem[a] := POISON;
      for x: Trk do
        if WaitsOnMemory(x) & trk[x].addr = a then
          trk[x].err := true;
        endif;
      endfor;
    endif;
    if wbb[w].owned then
      t := wbb[w].owner;
      assert trk[t].active & trk[t].owns_wb "write owner waits";
      trk[t].owns_wb := false;
      trk[t].err := !good;
      if trk[t].kind = KIND_UNCACHED then
        Respond(trk[t].prim);
        trk[t].phase := PHASE_ANSWERED;
      endif;
    endif;
    WbbFree(w);
  end;
endruleset;

-- =============================================================================
-- Retirement and restart
-- =============================================================================

ruleset t: Trk do
  rule "tracker retires"
    trk[t].active & trk[t].phase = PHASE_ANSWERED & trk[t].count = 0 &
    req[trk[t].prim].state = REQ_DONE & !ReplayInPipe(t)
  ==>
  begin
    Forget(t);
    undefine trk[t];
    trk[t].active := false;
  end;
endruleset;

-- A finished sequence starts again, so that its end is not taken for a deadlock.
rule "restart"
  Quiet()
==>
begin
  ResetAll();
end;

startstate
begin
  ResetAll();
end;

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

invariant "one AXI write per address"
  forall x: Wbb do forall y: Wbb do
    x = y | !wbb[x].valid | !wbb[y].valid | wbb[x].state != WBB_WRITING |
    wbb[y].state != WBB_WRITING | wbb[x].addr != wbb[y].addr
  endforall endforall;

invariant "one tracker per address"
  forall x: Trk do forall y: Trk do
    x = y | !trk[x].active | !trk[y].active | trk[x].addr != trk[y].addr
  endforall endforall;

liveness "every request is answered" Quiet();
