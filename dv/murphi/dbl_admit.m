-- =============================================================================
-- dbl_admit.m
-- Miss entries, trackers and write-back reservation by message
-- =============================================================================

-- =============================================================================
-- Sizes and rule switches
-- =============================================================================

const
  REQS  : 3;
  PIPE  : 2;
  ROOM  : 2;
  MENTS : 3;
  TRKS  : 2;
  WALKS : 1;
  INIT  : REQS + 1;

  -- partition 0 holds one tracker at most, partition 1 leaves one for it
  MIN0 : 1;
  MAX0 : 1;
  MIN1 : 0;
  MAX1 : 2;

  -- each false removes one rule, for the cases of doc/models.rst
  QUOTA_ENTRY     : true;
  QUOTA_TRACKER   : true;
  OLDEST_FIRST    : true;
  WALKER_FIRST    : true;
  ENTRY_PIN       : true;
  WBB_PIN         : true;
  WRITEBACK_ORDER : true;
  ANSWER_ORDER    : true;

type
  Addr  : scalarset(2);
  Entry : scalarset(2);
  Ment  : scalarset(MENTS);
  Wbb   : scalarset(2);
  Part  : 0..1;
  ReqId : 0..REQS-1;
  Count : 0..REQS;
  Value : 0..INIT;
  Quota : 0..MENTS;

  Op       : enum { OP_READ, OP_WRITE, OP_CLEAN_INV };
  ReqState : enum { REQ_QUEUED, REQ_PIPE, REQ_WAITING, REQ_PRIMARY, REQ_DONE };
  Kind     : enum { KIND_INSTALL, KIND_INV_HIT, KIND_INV_MISS };
  Phase    : enum { PHASE_WBB_WAIT, PHASE_WAIT, PHASE_READ, PHASE_WRITE, PHASE_ANSWERED };
  WbbState : enum { WBB_FREE, WBB_RESERVED, WBB_READY, WBB_WRITTEN };

  WbbSet: array[Wbb] of boolean;

  Request: record
    op    : Op;
    addr  : Addr;
    part  : Part;
    walker: boolean;
    state : ReqState;
    room  : boolean;
  end;

  Line: record
    valid: boolean;
    addr : Addr;
    part : Part;
    dirty: boolean;
    value: Value;
  end;

  PipeItem: record
    req    : ReqId;
    replay : boolean;
    ment   : Ment;
    match  : Ment;
    wmatch : WbbSet;
  end;

  MissEntry: record
    active  : boolean;
    part    : Part;
    walker  : boolean;
    addr    : Addr;
    prim    : ReqId;
    kind    : Kind;
    phase   : Phase;
    bound   : boolean;
    entry   : Entry;
    wres    : Wbb;
    vpending: boolean;
    vdirty  : boolean;
    vaddr   : Addr;
    vpart   : Part;
    vvalue  : Value;
    tagged  : boolean;
    fill    : Value;
    older   : array[Ment] of boolean;
    wwait   : array[Wbb] of boolean;
    owe_vic : array[Ment] of boolean;
    owe_wbb : array[Wbb] of boolean;
    chain   : array[ReqId] of ReqId;
    count   : Count;
    replay  : boolean;
  end;

  WbbEntry: record
    state: WbbState;
    addr : Addr;
    part : Part;
    value: Value;
    owned: boolean;
    owner: Ment;
    older: array[Wbb] of boolean;
  end;

var
  req     : array[ReqId] of Request;
  arrived : Count;
  walks   : 0..WALKS;
  credit  : array[Part] of Quota;
  wcredit : array[Part] of Quota;
  pipe    : array[0..PIPE-1] of PipeItem;
  pipe_n  : 0..PIPE;
  room    : 0..ROOM;
  line    : array[Entry] of Line;
  busy    : array[Entry] of boolean;
  ment    : array[Ment] of MissEntry;
  wbb     : array[Wbb] of WbbEntry;
  mem     : array[Addr] of Value;
  last_wb : array[Addr] of Value;
  copy    : array[Addr] of array[Part] of Value;

-- =============================================================================
-- Quotas
-- =============================================================================

function Version(r: ReqId): Value;
begin
  return r + 1;
end;

function MinOf(p: Part): Quota;
begin
  if p = 0 then return MIN0; else return MIN1; endif;
end;

function MaxOf(p: Part): Quota;
begin
  if p = 0 then return MAX0; else return MAX1; endif;
end;

-- miss entries held by p, credits of admitted requests included
function HeldEntries(p: Part): Quota;
var n: Quota;
begin
  n := credit[p];
  for m: Ment do
    if ment[m].active then
      if ment[m].part = p then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- entries a walker operation took, which no maximum limits
function WalkerEntries(p: Part): Quota;
var n: Quota;
begin
  n := wcredit[p];
  for m: Ment do
    if ment[m].active then
      if ment[m].part = p & ment[m].walker then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function FreeEntries(): Quota;
begin
  return MENTS - HeldEntries(0) - HeldEntries(1);
end;

function UnusedMinEntries(): Quota;
var n: Quota;
begin
  n := 0;
  for p: Part do
    if HeldEntries(p) < MinOf(p) then n := n + MinOf(p) - HeldEntries(p); endif;
  endfor;
  return n;
end;

-- the entries that trackers lack are shared above every maximum
function MayAdmit(p: Part): boolean;
begin
  if !QUOTA_ENTRY then return FreeEntries() > 0; endif;
  return FreeEntries() > 0 & HeldEntries(p) < MaxOf(p) + MENTS - TRKS &
         (HeldEntries(p) < MinOf(p) | FreeEntries() > UnusedMinEntries());
end;

function HeldTrackers(p: Part): Quota;
var n: Quota;
begin
  n := 0;
  for m: Ment do
    if ment[m].active then
      if ment[m].part = p & ment[m].bound then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function FreeTrackers(): Quota;
begin
  return TRKS - HeldTrackers(0) - HeldTrackers(1);
end;

function UnusedMinTrackers(): Quota;
var n: Quota;
begin
  n := 0;
  for p: Part do
    if HeldTrackers(p) < MinOf(p) then n := n + MinOf(p) - HeldTrackers(p); endif;
  endfor;
  return n;
end;

function MayBind(p: Part): boolean;
begin
  if !QUOTA_TRACKER then return FreeTrackers() > 0; endif;
  return FreeTrackers() > 0 & HeldTrackers(p) < MaxOf(p) &
         (HeldTrackers(p) < MinOf(p) | FreeTrackers() > UnusedMinTrackers());
end;

-- =============================================================================
-- Helpers
-- =============================================================================

function FreeWbb(): Count;
var n: Count;
begin
  n := 0;
  for w: Wbb do
    if wbb[w].state = WBB_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

-- q goes ahead of r for a freed write-back entry
function WbbAhead(q: ReqId; r: ReqId; walker_first: boolean): boolean;
begin
  if walker_first & req[q].walker != req[r].walker then return req[q].walker; endif;
  return q < r;
end;

function WbbWaitersBefore(r: ReqId; walker_first: boolean): Count;
var n: Count;
begin
  n := 0;
  for m: Ment do
    if ment[m].active then
      if ment[m].phase = PHASE_WBB_WAIT & ment[m].prim != r then
        if WbbAhead(ment[m].prim, r, walker_first) then n := n + 1; endif;
      endif;
    endif;
  endfor;
  return n;
end;

function WbbGrantable(r: ReqId): boolean;
begin
  if !OLDEST_FIRST then return FreeWbb() > 0; endif;
  return FreeWbb() > WbbWaitersBefore(r, WALKER_FIRST);
end;

function WbbHolds(a: Addr): boolean;
begin
  return exists w: Wbb do
    (wbb[w].state = WBB_READY | wbb[w].state = WBB_WRITTEN) & wbb[w].addr = a
  endexists;
end;

function Locked(e: Entry): boolean;
begin
  return exists m: Ment do
    ment[m].active & !isundefined(ment[m].entry) & ment[m].entry = e
  endexists;
end;

function LockedByOther(e: Entry; t: Ment): boolean;
begin
  return exists m: Ment do
    m != t & ment[m].active & !isundefined(ment[m].entry) & ment[m].entry = e
  endexists;
end;

function Hit(a: Addr; p: Part): boolean;
begin
  return exists e: Entry do
    line[e].valid & line[e].addr = a & line[e].part = p & !busy[e]
  endexists;
end;

-- a victim, or the line a clean-invalidate hit removes, not yet known clean
-- and not yet in the WBB
function Unresolved(u: Ment): boolean;
begin
  return ment[u].active &
         (ment[u].vpending |
          ment[u].kind = KIND_INV_HIT & (ment[u].phase = PHASE_WBB_WAIT | ment[u].phase = PHASE_WAIT));
end;

function OlderVictimPending(t: Ment): boolean;
begin
  return exists u: Ment do ment[t].older[u] endexists;
end;

-- a read that may issue its AR once a tracker is free
function ReadReady(t: Ment): boolean;
begin
  return ment[t].active & ment[t].kind = KIND_INSTALL & ment[t].phase = PHASE_WAIT &
         req[ment[t].prim].op = OP_READ &
         !OlderVictimPending(t) & !WbbHolds(ment[t].addr);
end;

function TrackerWaitersBefore(t: Ment; oldest: boolean): Count;
var n: Count;
begin
  n := 0;
  for m: Ment do
    if m != t & ReadReady(m) then
      if ment[m].prim < ment[t].prim & (!oldest | MayBind(ment[m].part)) then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function Pinned(t: Ment): boolean;
begin
  return exists i: 0..PIPE-1 do
    i < pipe_n & !isundefined(pipe[i].match) & pipe[i].match = t
  endexists;
end;

function WbbPinned(w: Wbb): boolean;
begin
  return exists i: 0..PIPE-1 do
    i < pipe_n & pipe[i].wmatch[w]
  endexists;
end;

function ReplayInPipe(t: Ment): boolean;
begin
  return exists i: 0..PIPE-1 do
    i < pipe_n & pipe[i].replay & pipe[i].ment = t
  endexists;
end;

-- a write-back that t must see before it answers from memory
function Owes(t: Ment; any_part: boolean; p: Part): boolean;
begin
  return (exists w: Wbb do
            ment[t].owe_wbb[w] & (any_part | wbb[w].part = p)
          endexists)
       | (exists u: Ment do
            ment[t].owe_vic[u] & (any_part | ment[u].vpart = p)
          endexists);
end;

-- what the head decision takes: 0 nothing, 1 a miss entry, 2 and a
-- write-back entry, 3 and a victim draw
function PrimaryNeeds(r: ReqId): 0..3;
begin
  if !WbbGrantable(r) then return 1; endif;
  if req[r].op = OP_CLEAN_INV then
    if Hit(req[r].addr, req[r].part) then return 2; else return 1; endif;
  endif;
  return 3;
end;

function HeadNeeds(): 0..3;
var r: ReqId; a: Addr; p: Part;
begin
  r := pipe[0].req;
  a := req[r].addr;
  p := req[r].part;
  if !pipe[0].replay & !isundefined(pipe[0].match) then return 0; endif;
  if req[r].op != OP_CLEAN_INV & Hit(a, p) then return 0; endif;
  return PrimaryNeeds(r);
end;

function Quiet(): boolean;
begin
  return arrived = REQS & pipe_n = 0
       & (forall r: ReqId do req[r].state = REQ_DONE endforall)
       & (forall m: Ment do !ment[m].active endforall)
       & (forall w: Wbb do wbb[w].state = WBB_FREE endforall);
end;

-- port requests answer in order per address, walker operations complete
-- without a response
procedure Respond(r: ReqId);
begin
  assert req[r].state != REQ_DONE "one response per request";
  if !req[r].walker then
    for q: ReqId do
      if q < r then
        assert req[q].walker | req[q].addr != req[r].addr | req[q].state = REQ_DONE
          "responses of one address leave in request order";
      endif;
    endfor;
    assert req[r].room "a response has its room";
    req[r].room := false;
    room := room - 1;
  endif;
  req[r].state := REQ_DONE;
end;

procedure ReturnCredit(r: ReqId);
begin
  if req[r].walker then
    wcredit[req[r].part] := wcredit[req[r].part] - 1;
  endif;
  credit[req[r].part] := credit[req[r].part] - 1;
end;

procedure PipePush(r: ReqId; replay: boolean);
begin
  assert pipe_n < PIPE "decision stage depth";
  pipe[pipe_n].req := r;
  pipe[pipe_n].replay := replay;
  undefine pipe[pipe_n].match;
  if !replay then
    for m: Ment do
      if ment[m].active & ment[m].addr = req[r].addr then pipe[pipe_n].match := m; endif;
    endfor;
  endif;
  for w: Wbb do
    pipe[pipe_n].wmatch[w] := (wbb[w].state = WBB_READY |
                               wbb[w].state = WBB_WRITTEN) & wbb[w].addr = req[r].addr;
  endfor;
  pipe_n := pipe_n + 1;
end;

procedure PipePop();
begin
  for i: 0..PIPE-2 do
    if i + 1 < pipe_n then pipe[i] := pipe[i+1]; else undefine pipe[i]; endif;
  endfor;
  undefine pipe[PIPE-1];
  pipe_n := pipe_n - 1;
end;

-- a write-back entering entry w is seen by searches on their way and by
-- every younger clean-invalidate miss of the address
procedure WbbEnter(w: Wbb; a: Addr; p: Part; v: Value; owned: boolean; owner: Ment; u: Ment);
begin
  assert wbb[w].state = WBB_RESERVED "write-back uses its reservation";
  for x: Wbb do
    wbb[w].older[x] := wbb[x].state = WBB_READY;
  endfor;
  wbb[w].state := WBB_READY;
  wbb[w].addr := a;
  wbb[w].part := p;
  wbb[w].value := v;
  wbb[w].owned := owned;
  if owned then wbb[w].owner := owner; else undefine wbb[w].owner; endif;
  for i: 0..PIPE-1 do
    if i < pipe_n then
      if req[pipe[i].req].addr = a then
        pipe[i].wmatch[w] := true;
      endif;
    endif;
  endfor;
  for m: Ment do
    if ment[m].active then
      if ment[m].kind = KIND_INV_MISS & ment[m].addr = a & !owned then
        if ment[m].older[u] then ment[m].wwait[w] := true; endif;
      endif;
      if !owned then
        if ment[m].owe_vic[u] then
          ment[m].owe_vic[u] := false;
          ment[m].owe_wbb[w] := true;
        endif;
      endif;
    endif;
  endfor;
end;

procedure WbbRelease(w: Wbb);
begin
  undefine wbb[w];
  wbb[w].state := WBB_FREE;
  for x: Wbb do
    if wbb[x].state != WBB_FREE then
      if !isundefined(wbb[x].older[w]) then wbb[x].older[w] := false; endif;
    endif;
  endfor;
end;

-- the older victims t waits for, and the write-backs its answer must see
procedure MarkOlder(t: Ment);
begin
  for u: Ment do
    ment[t].older[u] := u != t & Unresolved(u);
    ment[t].owe_vic[u] := u != t & Unresolved(u) & ment[u].vpending & ment[u].vdirty &
                          ment[u].vaddr = ment[t].addr;
  endfor;
  for w: Wbb do
    ment[t].owe_wbb[w] := (wbb[w].state = WBB_READY) & wbb[w].addr = ment[t].addr;
  endfor;
end;

-- every reservation follows the rule of a freed entry: walker operations
-- first, then the oldest waiting miss entry
procedure Reserve(t: Ment; w: Wbb);
begin
  assert wbb[w].state = WBB_FREE "reserved entry is free";
  assert FreeWbb() - 1 >= WbbWaitersBefore(ment[t].prim, true)
    "a request waiting for a write-back entry is passed only by a walker operation or an older request";
  wbb[w].state := WBB_RESERVED;
  wbb[w].owned := false;
  ment[t].wres := w;
end;

-- draw entry e, the victim goes busy until the new tag is written
procedure Install(t: Ment; e: Entry);
begin
  assert !LockedByOther(e, t) "drawn entry is not held by another miss entry";
  ment[t].entry := e;
  ment[t].phase := PHASE_WAIT;
  ment[t].tagged := false;
  MarkOlder(t);
  if line[e].valid then
    busy[e] := true;
    ment[t].vpending := true;
    ment[t].vdirty := line[e].dirty;
    ment[t].vaddr := line[e].addr;
    ment[t].vpart := line[e].part;
    ment[t].vvalue := line[e].value;
    undefine copy[line[e].addr][line[e].part];
    if line[e].dirty then last_wb[line[e].addr] := line[e].value; endif;
  else
    ment[t].vpending := false;
    WbbRelease(ment[t].wres);
    undefine ment[t].wres;
  endif;
end;

-- =============================================================================
-- Decision
-- =============================================================================

-- r becomes the primary of t, which it already holds when it is a replay
procedure Primary(r: ReqId; t: Ment; e: Entry; w: Wbb; wmatch: WbbSet);
var a: Addr; p: Part; hit: boolean; f: Entry;
begin
  a := req[r].addr;
  p := req[r].part;
  hit := Hit(a, p);
  ment[t].addr := a;
  ment[t].prim := r;
  ment[t].phase := PHASE_WAIT;
  ment[t].bound := false;
  undefine ment[t].entry;
  undefine ment[t].wres;
  ment[t].vpending := false;
  undefine ment[t].vdirty;
  undefine ment[t].vaddr;
  undefine ment[t].vpart;
  undefine ment[t].vvalue;
  undefine ment[t].tagged;
  undefine ment[t].fill;
  for x: Wbb do ment[t].wwait[x] := false; endfor;
  req[r].state := REQ_PRIMARY;

  if req[r].op = OP_CLEAN_INV & hit then
    ment[t].kind := KIND_INV_HIT;
    for x: Entry do
      if line[x].valid & line[x].addr = a & line[x].part = p & !busy[x] then f := x; endif;
    endfor;
    ment[t].entry := f;
    busy[f] := true;
    MarkOlder(t);
    if line[f].dirty then last_wb[a] := line[f].value; endif;
    if WbbGrantable(r) then
      Reserve(t, w);
    else
      ment[t].phase := PHASE_WBB_WAIT;
    endif;

  elsif req[r].op = OP_CLEAN_INV then
    ment[t].kind := KIND_INV_MISS;
    MarkOlder(t);
    for x: Wbb do
      if wmatch[x] then
        assert wbb[x].state != WBB_FREE & wbb[x].state != WBB_RESERVED & wbb[x].addr = a
          "a decision waits only on a write-back entry of its address";
        ment[t].wwait[x] := wbb[x].state != WBB_WRITTEN;
      endif;
    endfor;

  else
    ment[t].kind := KIND_INSTALL;
    if WbbGrantable(r) then
      Reserve(t, w);
      Install(t, e);
    else
      ment[t].phase := PHASE_WBB_WAIT;
      MarkOlder(t);
    endif;
  endif;
end;

ruleset op: Op; a: Addr; p: Part do
  rule "arrive"
    arrived < REQS
  ==>
  begin
    req[arrived].op := op;
    req[arrived].addr := a;
    req[arrived].part := p;
    req[arrived].walker := false;
    req[arrived].state := REQ_QUEUED;
    req[arrived].room := false;
    arrived := arrived + 1;
  end;
endruleset;

-- the walker cleans and invalidates a valid line of a removed region
ruleset e: Entry do
  rule "walker issues"
    arrived < REQS & walks < WALKS & line[e].valid & !busy[e]
  ==>
  begin
    req[arrived].op := OP_CLEAN_INV;
    req[arrived].addr := line[e].addr;
    req[arrived].part := line[e].part;
    req[arrived].walker := true;
    req[arrived].state := REQ_QUEUED;
    req[arrived].room := false;
    arrived := arrived + 1;
    walks := walks + 1;
  end;
endruleset;

-- oldest queued request of its partition takes room and a miss entry
ruleset r: ReqId do
  rule "admit"
    r < arrived & req[r].state = REQ_QUEUED & !req[r].walker & pipe_n < PIPE &
    room < ROOM & MayAdmit(req[r].part) &
    !(exists q: ReqId do
        q < r & req[q].state = REQ_QUEUED & !req[q].walker & req[q].part = req[r].part
      endexists) &
    !(exists q: ReqId do
        q < r & req[q].state = REQ_QUEUED & !req[q].walker & req[q].addr = req[r].addr
      endexists)
  ==>
  begin
    req[r].state := REQ_PIPE;
    req[r].room := true;
    room := room + 1;
    credit[req[r].part] := credit[req[r].part] + 1;
    PipePush(r, false);
  end;
endruleset;

-- a walker operation takes a miss entry under no maximum, while the free
-- entries exceed the unused minimums
ruleset r: ReqId do
  rule "walker admit"
    r < arrived & req[r].state = REQ_QUEUED & req[r].walker & pipe_n < PIPE &
    FreeEntries() > UnusedMinEntries()
  ==>
  begin
    req[r].state := REQ_PIPE;
    credit[req[r].part] := credit[req[r].part] + 1;
    wcredit[req[r].part] := wcredit[req[r].part] + 1;
    PipePush(r, false);
  end;
endruleset;

ruleset t: Ment do
  rule "issue replay"
    ment[t].active & ment[t].phase = PHASE_ANSWERED & ment[t].count > 0 &
    !ment[t].replay & pipe_n < PIPE &
    (ment[t].kind != KIND_INSTALL | ment[t].tagged & !isundefined(line[ment[t].entry].value))
  ==>
  begin
    PipePush(ment[t].chain[0], true);
    pipe[pipe_n-1].ment := t;
    ment[t].replay := true;
  end;
endruleset;

-- t, e and w stand for the free miss entry, the generator draw and the free
-- write-back entry
ruleset t: Ment; e: Entry; w: Wbb do
  rule "decide"
    pipe_n > 0 &
    (!pipe[0].replay | t = pipe[0].ment) &
    (pipe[0].replay | HeadNeeds() < 1 | !ment[t].active) &
    (HeadNeeds() < 2 | wbb[w].state = WBB_FREE) &
    (HeadNeeds() < 3 | !LockedByOther(e, t))
  ==>
  var r: ReqId; a: Addr; p: Part; m: Ment; item: PipeItem; f: Entry;
  begin
    item := pipe[0];
    r := item.req;
    a := req[r].addr;
    p := req[r].part;
    PipePop();

    if item.replay then
      assert ment[t].chain[0] = r "replay in chain order";
      for i: 0..REQS-2 do
        if i + 1 < ment[t].count then
          ment[t].chain[i] := ment[t].chain[i+1];
        else
          undefine ment[t].chain[i];
        endif;
      endfor;
      undefine ment[t].chain[REQS-1];
      ment[t].count := ment[t].count - 1;
      ment[t].replay := false;
      if req[r].op != OP_CLEAN_INV & Hit(a, p) then
        for x: Entry do
          if line[x].valid & line[x].addr = a & line[x].part = p & !busy[x] then f := x; endif;
        endfor;
        if req[r].op = OP_READ then
          assert line[f].value = copy[a][p] "read hit returns the partition's copy";
        else
          line[f].value := Version(r);
          line[f].dirty := true;
          copy[a][p] := Version(r);
        endif;
        Respond(r);
      else
        Primary(r, t, e, w, item.wmatch);
      endif;

    elsif !isundefined(item.match) then
      -- the waiter gives back its own miss entry
      m := item.match;
      assert ment[m].active & ment[m].addr = a "a merge names an active miss entry of its address";
      ment[m].chain[ment[m].count] := r;
      ment[m].count := ment[m].count + 1;
      req[r].state := REQ_WAITING;
      ReturnCredit(r);

    elsif req[r].op != OP_CLEAN_INV & Hit(a, p) then
      for x: Entry do
        if line[x].valid & line[x].addr = a & line[x].part = p & !busy[x] then f := x; endif;
      endfor;
      if req[r].op = OP_READ then
        assert line[f].value = copy[a][p] "read hit returns the partition's copy";
      else
        line[f].value := Version(r);
        line[f].dirty := true;
        copy[a][p] := Version(r);
      endif;
      ReturnCredit(r);
      Respond(r);

    else
      -- the credit taken at admission becomes the miss entry
      assert !ment[t].active "a credit guarantees a free miss entry";
      ReturnCredit(r);
      ment[t].active := true;
      ment[t].part := p;
      ment[t].walker := req[r].walker;
      ment[t].count := 0;
      ment[t].replay := false;
      Primary(r, t, e, w, item.wmatch);
      -- the new miss entry is forwarded to the search behind
      if pipe_n > 0 then
        if !pipe[0].replay & req[pipe[0].req].addr = a then
          pipe[0].match := t;
        endif;
      endif;
    endif;
  end;
endruleset;

-- =============================================================================
-- Installs and write-back reservation
-- =============================================================================

ruleset t: Ment; e: Entry; w: Wbb do
  rule "write-back entry granted"
    ment[t].active & ment[t].phase = PHASE_WBB_WAIT & wbb[w].state = WBB_FREE &
    (ment[t].kind = KIND_INV_HIT | !Locked(e)) &
    (!OLDEST_FIRST | WbbWaitersBefore(ment[t].prim, WALKER_FIRST) = 0)
  ==>
  begin
    Reserve(t, w);
    if ment[t].kind = KIND_INSTALL then
      Install(t, e);
    else
      ment[t].phase := PHASE_WAIT;
    endif;
  end;
endruleset;

-- metadata read, and for a dirty victim its address and data into the WBB
ruleset t: Ment do
  rule "resolve victim"
    ment[t].active & ment[t].vpending & (!WRITEBACK_ORDER | !OlderVictimPending(t))
  ==>
  var e: Entry;
  begin
    e := ment[t].entry;
    assert line[e].valid & busy[e] & line[e].addr = ment[t].vaddr &
           line[e].value = ment[t].vvalue "victim still in its entry";
    if ment[t].vdirty then
      WbbEnter(ment[t].wres, ment[t].vaddr, ment[t].vpart, ment[t].vvalue, false, t, t);
    else
      WbbRelease(ment[t].wres);
    endif;
    undefine ment[t].wres;
    ment[t].vpending := false;
    for x: Ment do
      if ment[x].active then
        ment[x].older[t] := false;
        ment[x].owe_vic[t] := false;
      endif;
    endfor;
  end;
endruleset;

ruleset t: Ment do
  rule "write tags"
    ment[t].active & ment[t].kind = KIND_INSTALL & ment[t].phase != PHASE_WBB_WAIT &
    !ment[t].vpending & !ment[t].tagged
  ==>
  var e: Entry; r: ReqId; a: Addr; p: Part;
  begin
    e := ment[t].entry;
    r := ment[t].prim;
    a := ment[t].addr;
    p := req[r].part;
    busy[e] := false;
    line[e].valid := true;
    line[e].addr := a;
    line[e].part := p;
    ment[t].tagged := true;
    if req[r].op = OP_WRITE then
      line[e].dirty := true;
      line[e].value := Version(r);
      copy[a][p] := Version(r);
      Respond(r);
      ment[t].phase := PHASE_ANSWERED;
    else
      line[e].dirty := false;
      if ment[t].phase = PHASE_ANSWERED then
        line[e].value := ment[t].fill;
      else
        undefine line[e].value;
      endif;
    endif;
  end;
endruleset;

-- =============================================================================
-- Clean-Invalidate
-- =============================================================================

ruleset t: Ment do
  rule "clean-invalidate hit writes"
    ment[t].active & ment[t].kind = KIND_INV_HIT & ment[t].phase = PHASE_WAIT &
    (!WRITEBACK_ORDER | !OlderVictimPending(t))
  ==>
  var e: Entry; a: Addr; p: Part;
  begin
    e := ment[t].entry;
    a := ment[t].addr;
    p := req[ment[t].prim].part;
    assert line[e].valid & busy[e] & line[e].addr = a & line[e].part = p
      "invalidated line still present";
    if line[e].dirty then
      WbbEnter(ment[t].wres, a, p, line[e].value, true, t, t);
      ment[t].phase := PHASE_WRITE;
    else
      WbbRelease(ment[t].wres);
      assert !Owes(t, false, p) "memory holds the partition's data after clean-invalidate";
      Respond(ment[t].prim);
      ment[t].phase := PHASE_ANSWERED;
    endif;
    undefine ment[t].wres;
    undefine line[e];
    line[e].valid := false;
    busy[e] := false;
    undefine copy[a][p];
    for x: Ment do
      if ment[x].active then ment[x].older[t] := false; endif;
    endfor;
  end;
endruleset;

ruleset t: Ment do
  rule "clean-invalidate miss answers"
    ment[t].active & ment[t].kind = KIND_INV_MISS & ment[t].phase = PHASE_WAIT &
    (!ANSWER_ORDER | !OlderVictimPending(t)) &
    !(exists w: Wbb do ment[t].wwait[w] endexists)
  ==>
  begin
    assert !Owes(t, false, req[ment[t].prim].part)
      "memory holds the partition's data after clean-invalidate";
    Respond(ment[t].prim);
    ment[t].phase := PHASE_ANSWERED;
  end;
endruleset;

-- =============================================================================
-- Memory
-- =============================================================================

-- the AR binds a tracker once older victims are resolved and no write-back
-- of its address is queued
ruleset t: Ment do
  rule "read address"
    ReadReady(t) & MayBind(ment[t].part) &
    (!OLDEST_FIRST | TrackerWaitersBefore(t, true) = 0)
  ==>
  var a: Addr;
  begin
    a := ment[t].addr;
    assert TrackerWaitersBefore(t, true) = 0
      "a miss entry waiting for a tracker is never passed by a younger one";
    assert !Owes(t, true, 0) "memory read sees every earlier write-back";
    ment[t].bound := true;
    ment[t].fill := mem[a];
    ment[t].phase := PHASE_READ;
  end;
endruleset;

ruleset t: Ment do
  rule "read data"
    ment[t].active & ment[t].phase = PHASE_READ
  ==>
  var r: ReqId; a: Addr; p: Part;
  begin
    r := ment[t].prim;
    a := ment[t].addr;
    p := req[r].part;
    if ment[t].tagged then line[ment[t].entry].value := ment[t].fill; endif;
    copy[a][p] := ment[t].fill;
    ment[t].bound := false;
    Respond(r);
    ment[t].phase := PHASE_ANSWERED;
  end;
endruleset;

-- write-backs of one address are written in the order they entered
ruleset w: Wbb do
  rule "memory write"
    wbb[w].state = WBB_READY &
    !(exists x: Wbb do
        wbb[w].older[x] & wbb[x].state = WBB_READY & wbb[x].addr = wbb[w].addr
      endexists)
  ==>
  var t: Ment;
  begin
    mem[wbb[w].addr] := wbb[w].value;
    for x: Ment do
      if ment[x].active then
        ment[x].wwait[w] := false;
        ment[x].owe_wbb[w] := false;
      endif;
    endfor;
    if wbb[w].owned then
      t := wbb[w].owner;
      assert ment[t].active & ment[t].phase = PHASE_WRITE "write owner waits";
      assert !Owes(t, false, req[ment[t].prim].part)
        "memory holds the partition's data after clean-invalidate";
      Respond(ment[t].prim);
      ment[t].phase := PHASE_ANSWERED;
    endif;
    if WBB_PIN & WbbPinned(w) then
      wbb[w].state := WBB_WRITTEN;
      for x: Wbb do
        if wbb[x].state != WBB_FREE then wbb[x].older[w] := false; endif;
      endfor;
    else
      WbbRelease(w);
    endif;
  end;
endruleset;

ruleset w: Wbb do
  rule "write-back entry retires"
    wbb[w].state = WBB_WRITTEN & !WbbPinned(w)
  ==>
  begin
    WbbRelease(w);
  end;
endruleset;

-- =============================================================================
-- Retirement and restart
-- =============================================================================

ruleset t: Ment do
  rule "miss entry retires"
    ment[t].active & ment[t].phase = PHASE_ANSWERED & ment[t].count = 0 &
    !ment[t].replay & !ReplayInPipe(t) & !(ENTRY_PIN & Pinned(t)) &
    (ment[t].kind != KIND_INSTALL | ment[t].tagged)
  ==>
  begin
    undefine ment[t];
    ment[t].active := false;
    for x: Ment do
      if ment[x].active then
        ment[x].older[t] := false;
        ment[x].owe_vic[t] := false;
      endif;
    endfor;
  end;
endruleset;

procedure ResetAll();
begin
  undefine req;
  arrived := 0;
  walks := 0;
  for p: Part do credit[p] := 0; wcredit[p] := 0; endfor;
  undefine pipe;
  pipe_n := 0;
  room := 0;
  undefine line;
  for e: Entry do line[e].valid := false; busy[e] := false; endfor;
  undefine ment;
  for m: Ment do ment[m].active := false; endfor;
  undefine wbb;
  for w: Wbb do wbb[w].state := WBB_FREE; endfor;
  undefine copy;
  for a: Addr do mem[a] := 0; last_wb[a] := 0; endfor;
end;

-- a dirty line, a write-back or both may be left by earlier requests
procedure Start(left: 1..3; a: Addr; p: Part);
var e: Entry; w: Wbb;
begin
  ResetAll();
  if left != 2 then
    for x: Entry do e := x; endfor;
    line[e].valid := true;
    line[e].addr := a;
    line[e].part := p;
    line[e].dirty := true;
    line[e].value := INIT;
    copy[a][p] := INIT;
  endif;
  if left != 1 then
    for x: Wbb do w := x; endfor;
    for x: Wbb do wbb[w].older[x] := false; endfor;
    wbb[w].state := WBB_READY;
    wbb[w].addr := a;
    -- a write-back of the line's own partition would predate its fill
    if left = 3 then wbb[w].part := 1 - p; else wbb[w].part := p; endif;
    wbb[w].value := INIT;
    wbb[w].owned := false;
    last_wb[a] := INIT;
  endif;
end;

-- A finished sequence starts again, so that its end is not taken for a deadlock.
-- Only the start with both a dirty line and a write-back is run, which the
-- walker and line-as-victim cases need, to keep the run within its limit.
ruleset a: Addr do
  rule "restart with a dirty line and a write-back"
    Quiet()
  ==>
  begin
    Start(3, a, 0);
  end;

  startstate
  begin
    Start(3, a, 0);
  end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "one miss entry per address"
  forall x: Ment do forall y: Ment do
    x = y | !ment[x].active | !ment[y].active | ment[x].addr != ment[y].addr
  endforall endforall;

invariant "a data entry is held by at most one miss entry"
  forall x: Ment do forall y: Ment do
    x = y | !ment[x].active | !ment[y].active |
    isundefined(ment[x].entry) | isundefined(ment[y].entry) | ment[x].entry != ment[y].entry
  endforall endforall;

invariant "a reserved write-back entry belongs to exactly one miss entry"
  forall w: Wbb do
    wbb[w].state != WBB_RESERVED |
    (exists t: Ment do ment[t].active & !isundefined(ment[t].wres) & ment[t].wres = w endexists)
  endforall &
  forall x: Ment do forall y: Ment do
    x = y | !ment[x].active | !ment[y].active |
    isundefined(ment[x].wres) | isundefined(ment[y].wres) | ment[x].wres != ment[y].wres
  endforall endforall;

invariant "one usable line per address and partition"
  forall x: Entry do forall y: Entry do
    x = y | !line[x].valid | !line[y].valid | busy[x] | busy[y] |
    line[x].addr != line[y].addr | line[x].part != line[y].part
  endforall endforall;

invariant "memory holds the last write-back once none is owed"
  forall a: Addr do
    (exists w: Wbb do
       (wbb[w].state = WBB_READY) & wbb[w].addr = a
     endexists) |
    (exists t: Ment do
       ment[t].active & ment[t].vpending & ment[t].vdirty & ment[t].vaddr = a
     endexists) |
    (exists t: Ment do
       ment[t].active & ment[t].kind = KIND_INV_HIT & ment[t].addr = a &
       (ment[t].phase = PHASE_WBB_WAIT | ment[t].phase = PHASE_WAIT)
     endexists) |
    mem[a] = last_wb[a]
  endforall;

invariant "a partition holds at most its maximum of miss entries and the spare ones"
  forall p: Part do HeldEntries(p) - WalkerEntries(p) <= MaxOf(p) + MENTS - TRKS endforall;

invariant "a partition holds at most its maximum of trackers"
  forall p: Part do HeldTrackers(p) <= MaxOf(p) endforall;

invariant "free miss entries cover every unused minimum"
  FreeEntries() >= UnusedMinEntries();

invariant "free trackers cover every unused minimum"
  FreeTrackers() >= UnusedMinTrackers();

invariant "a partition below its minimum finds a tracker free"
  forall p: Part do
    HeldTrackers(p) >= MinOf(p) | FreeTrackers() > 0 |
    !(exists t: Ment do ReadReady(t) & ment[t].part = p endexists)
  endforall;

-- Progress is left to the deadlock check: every rule but the restart moves a
-- request, a miss entry or a write-back entry on, so a run without a state
-- that has no move reaches the idle state from every state.
