-- =============================================================================
-- dbl_pipe.m
-- Tag pipeline, pending list and install engine by cycle
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  REQS    : 3;
  LOCS    : 4;
  ENTRIES : 2;
  TRKS    : 2;
  PEND    : 2;
  DQ      : 4;
  SEQ_MAX : 7;
  DRAWS   : 4;

  -- false reproduces case P1 of doc/models.rst
  SNAP_FORWARD: true;

type
  ReqId : 0..REQS-1;
  Count : 0..REQS;
  Loc   : 0..LOCS-1;
  Entry : 0..ENTRIES-1;
  Trk   : 0..TRKS-1;
  Addr  : 0..1;
  Dom   : 0..1;
  Seq   : 0..SEQ_MAX;

  Op       : enum { OP_READ, OP_WRITE };
  ReqState : enum { REQ_OFFERED, REQ_WAITING, REQ_PRIMARY, REQ_DONE };
  DecKind  : enum { DEC_ALLOC, DEC_MERGE, DEC_PRIMARY, DEC_DONE };
  CmdKind  : enum { DC_READ, DC_WRITE, DC_VICTIM, DC_MARK };
  Step     : enum { STEP_META, STEP_VTAG, STEP_TAGW };
  Phase    : enum { PHASE_WAIT, PHASE_READ, PHASE_ANSWERED };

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
    trk   : Trk;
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

  Tracker: record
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
    matched  : boolean;
    matched_r: boolean;
  end;

  Decision: record
    kind     : DecKind;
    req      : ReqId;
    trk      : Trk;
    trk_valid: boolean;
    seq      : Seq;
    line     : Line;
    cmd      : boolean;
    cmd_c    : Command;
    draw     : boolean;
    entry    : Entry;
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
  trk      : array[Trk] of Tracker;
  dq       : array[0..DQ-1] of Command;
  dq_n     : 0..DQ;
  wbb_valid: boolean;
  wbb_addr : Addr;

  -- decision stage
  dv       : boolean;
  d_req    : ReqId;
  d_replay : boolean;
  d_trk    : Trk;
  d_snap   : array[Loc] of Tag;
  d_match  : boolean;
  d_mtrk   : Trk;
  d_draws  : 0..DRAWS;

  -- decision output register
  ov       : boolean;
  o        : Decision;

-- =============================================================================
-- Helpers
-- =============================================================================

procedure ResetAll();
begin
  undefine req;
  arrived := 0;
  undefine tag;
  for l: Loc do tag[l].valid := false; endfor;
  undefine meta;
  for e: Entry do meta[e].valid := false; endfor;
  undefine content;
  undefine pend;
  pend_n := 0;
  seq_ctr := 0;
  mark_seq := 0;
  undefine trk;
  for t: Trk do trk[t].active := false; endfor;
  undefine dq;
  dq_n := 0;
  wbb_valid := false;
  undefine wbb_addr;
  dv := false;
  undefine d_req; undefine d_replay; undefine d_trk; undefine d_snap;
  undefine d_match; undefine d_mtrk; undefine d_draws;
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

-- trackers already include the decision presented this cycle
function Locked(e: Entry): boolean;
begin
  return exists t: Trk do
    trk[t].active & trk[t].install & trk[t].entry = e
  endexists;
end;

function SameLine(a: Line; b: Line): boolean;
begin
  return a.addr = b.addr & a.dom = b.dom;
end;

-- What a decision sees at one location: 0 invalid, 1 claimed, 2 busy, 3 line.
-- The same view built from the RAM now is the reference for rule 2.
function View(t: Tag; l: Loc): 0..3;
begin
  if Claimed(l) then return 1; endif;
  if !t.valid then return 0; endif;
  if Busy(t.fptr) then return 2; endif;
  return 3;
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

function Search(a: Addr): boolean;
begin
  return exists t: Trk do trk[t].active & trk[t].addr = a endexists;
end;

function Credits(): 0..4;
var n: 0..4;
begin
  n := 0;
  for t: Trk do
    if trk[t].active then n := n + 1; endif;
  endfor;
  if dv then
    if !d_replay then n := n + 1; endif;
  endif;
  if ov then
    if o.kind = DEC_ALLOC then n := n + 1; endif;
  endif;
  return n;
end;

function ReplayReady(t: Trk): boolean;
begin
  return trk[t].active & trk[t].phase = PHASE_ANSWERED & trk[t].count > 0 &
         !trk[t].replaying;
end;

-- a waiter takes its place in the pipeline, the primary is answered
procedure Answer(t: Trk);
begin
  Respond(trk[t].prim);
  trk[t].phase := PHASE_ANSWERED;
end;

function Quiet(): boolean;
begin
  return arrived = REQS & !dv & !ov & pend_n = 0 & dq_n = 0 & !wbb_valid
       & (forall r: ReqId do req[r].state = REQ_DONE endforall)
       & (forall t: Trk do !trk[t].active endforall);
end;

-- =============================================================================
-- Clock
-- =============================================================================

-- One firing is one clock cycle. The request offered, the generator draw
-- and the memory event are the inputs. A memory event answers the read of
-- tracker mem_event - 1, or gives the write-back its B response (value 3).
ruleset offer: boolean; op: Op; addr: Addr; dom: Dom; draw: Entry; mem_event: 0..3 do
  rule "cycle"
    -- one set of request fields stands for "nothing offered"
    !Quiet() & (offer | (op = OP_READ & addr = 0 & dom = 0))
  ==>
  var prev_v: boolean; prev: Decision; start_n: 0..PEND; maint: boolean;
      retire: boolean; fired: boolean; t: Trk; e: Entry; l: Loc;
      free_l: boolean; hit: boolean; hit_l: Loc; r: ReqId; a: Addr;
      c: Command; pn: Pending; nd: Decision; merge: boolean; m_trk: Trk;
      taken: boolean;
  begin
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
          for x: Trk do
            if trk[x].active & trk[x].prim = c.req & trk[x].phase = PHASE_WAIT then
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

    -- decision presented to the trackers (made last cycle)
    prev_v := ov;
    if ov then
      prev := o;
      if o.trk_valid then t := o.trk; endif;
      switch o.kind
      case DEC_ALLOC:
        assert !trk[t].active "allocation takes a free tracker";
        trk[t].active := true;
        trk[t].addr := o.line.addr;
        trk[t].count := 0;
        trk[t].replaying := false;
        trk[t].matched := false;
        trk[t].matched_r := false;
      case DEC_PRIMARY:
        assert trk[t].active & trk[t].replaying "replay of an active tracker";
        trk[t].replaying := false;
      case DEC_MERGE:
        assert trk[t].active & trk[t].addr = o.line.addr "merge names an active tracker";
        trk[t].chain[trk[t].count] := o.req;
        trk[t].count := trk[t].count + 1;
      case DEC_DONE:
        if o.trk_valid then trk[t].replaying := false; endif;
      endswitch;
      if o.kind = DEC_ALLOC | o.kind = DEC_PRIMARY then
        trk[t].prim := o.req;
        trk[t].install := o.draw;
        if o.draw then
          trk[t].entry := o.entry;
          trk[t].seq := o.seq;
        else
          undefine trk[t].entry;
          trk[t].seq := seq_ctr;
        endif;
        trk[t].phase := PHASE_WAIT;
      endif;
    endif;

    -- decision stage
    start_n := pend_n;
    fired := false;
    undefine nd;
    if dv then
      r := d_req;
      a := req[r].line.addr;

      -- rule 2: the view used is the view of the RAM and trackers now
      for x: Loc do
        assert View(d_snap[x], x) = View(tag[x], x) &
               (View(tag[x], x) != 3 |
                SameLine(d_snap[x].line, tag[x].line) & d_snap[x].fptr = tag[x].fptr)
          "decision sees every older tag write";
      endfor;

      -- own previous decision covers the search that could not see it
      merge := false;
      if !d_replay then
        if d_match then
          merge := true;
          m_trk := d_mtrk;
        endif;
        if prev_v then
          if (prev.kind = DEC_ALLOC | prev.kind = DEC_PRIMARY) & prev.line.addr = a then
            merge := true;
            m_trk := prev.trk;
          endif;
        endif;
        assert merge = Search(a) "decision sees every older tracker change";
      endif;

      hit := false;
      for x: Loc do
        if d_snap[x].valid & !Busy(d_snap[x].fptr) & !Claimed(x) &
           SameLine(d_snap[x].line, req[r].line) then
          hit := true;
          hit_l := x;
        endif;
      endfor;

      free_l := false;
      for x: Loc do
        if !free_l & !d_snap[x].valid & !Claimed(x) then
          free_l := true;
          l := x;
        endif;
      endfor;

      nd.req := r;
      nd.line := req[r].line;
      nd.cmd := false;
      nd.draw := false;
      nd.trk_valid := true;

      if merge then
        nd.kind := DEC_MERGE;
        nd.trk := m_trk;
        req[r].state := REQ_WAITING;
        fired := true;

      elsif hit then
        e := d_snap[hit_l].fptr;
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
        nd.trk_valid := d_replay;
        if d_replay then nd.trk := d_trk; endif;
        fired := true;

      else
        if d_replay then
          nd.kind := DEC_PRIMARY;
          nd.trk := d_trk;
        else
          nd.kind := DEC_ALLOC;
          for x: Trk do
            if !trk[x].active then nd.trk := x; endif;
          endfor;
          assert !isundefined(nd.trk) "credit guarantees a tracker";
        endif;

        if !free_l | d_draws = DRAWS then
          -- conflict or four locked draws: uncached
          req[r].state := REQ_PRIMARY;
          fired := true;
        elsif Locked(draw) then
          d_draws := d_draws + 1;
        elsif pend_n < PEND then
          assert !Busy(draw) "two installs draw one entry";
          assert !tag[l].valid & !Claimed(l) "two installs claim one location";
          assert seq_ctr < SEQ_MAX "seq range";
          seq_ctr := seq_ctr + 1;
          nd.draw := true;
          nd.entry := draw;
          nd.seq := seq_ctr;
          pend[pend_n].entry := draw;
          pend[pend_n].loc := l;
          pend[pend_n].line := req[r].line;
          pend[pend_n].write := req[r].op = OP_WRITE;
          pend[pend_n].trk := nd.trk;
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
      case STEP_VTAG:
        -- victim tag read for its address, then the write-back entry
        if !wbb_valid then
          maint := true;
          assert tag[pn.vloc].valid & tag[pn.vloc].fptr = e "victim tag found by RPTR";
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

        -- A stalled decision cannot re-read in this cycle, so the writes go
        -- into its copy of the sets. Without this it misses them (case P1).
        if SNAP_FORWARD & dv & !fired then
          d_snap[pn.loc] := tag[pn.loc];
          if pn.victim then d_snap[pn.vloc] := tag[pn.vloc]; endif;
        endif;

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

    -- decision port of the data store, after the engine port
    if prev_v then
      if prev.cmd then Push(prev.cmd_c); endif;
    endif;
    ov := fired;
    if fired then o := nd; else undefine o; endif;

    -- oldest pending entry leaves after its last tag write
    if retire then
      for i: 0..PEND-2 do
        if i + 1 < pend_n then pend[i] := pend[i+1]; else undefine pend[i]; endif;
      endfor;
      undefine pend[PEND-1];
      pend_n := pend_n - 1;
    endif;

    -- lookup: RAM read and tracker search, none in a maintenance cycle
    if fired then
      dv := false;
      undefine d_req; undefine d_replay; undefine d_trk; undefine d_snap;
      undefine d_match; undefine d_mtrk; undefine d_draws;
    endif;
    if !maint then
      taken := false;
      if !dv then
        for x: Trk do
          if !taken & ReplayReady(x) then
            taken := true;
            dv := true;
            d_req := trk[x].chain[0];
            d_replay := true;
            d_trk := x;
            trk[x].replaying := true;
            for i: 0..REQS-2 do
              if i + 1 < trk[x].count then
                trk[x].chain[i] := trk[x].chain[i+1];
              else
                undefine trk[x].chain[i];
              endif;
            endfor;
            undefine trk[x].chain[REQS-1];
            trk[x].count := trk[x].count - 1;
          endif;
        endfor;
        if !taken & offer & arrived < REQS & Credits() < TRKS then
          req[arrived].op := op;
          req[arrived].line.addr := addr;
          req[arrived].line.dom := dom;
          req[arrived].state := REQ_OFFERED;
          dv := true;
          d_req := arrived;
          d_replay := false;
          undefine d_trk;
          d_draws := 0;
          arrived := arrived + 1;
        endif;
        if dv & d_replay then d_draws := 0; endif;
      endif;
      if dv then
        d_snap := tag;
        d_match := false;
        undefine d_mtrk;
        for x: Trk do
          if trk[x].active & trk[x].addr = req[d_req].line.addr &
             !(d_replay & x = d_trk) then
            d_match := true;
            d_mtrk := x;
          endif;
        endfor;
      endif;
    endif;

    -- retirement needs two cycles without a search match
    for x: Trk do
      if trk[x].active then
        trk[x].matched_r := trk[x].matched;
        trk[x].matched := !maint & dv & trk[x].addr = req[d_req].line.addr &
                          !(d_replay & x = d_trk);
      endif;
    endfor;

    -- memory
    for x: Trk do
      if trk[x].active & trk[x].phase = PHASE_READ & mem_event = x + 1 then
        if trk[x].install then
          assert !(exists i: 0..DQ-1 do
                     i < dq_n & dq[i].kind = DC_VICTIM & dq[i].entry = trk[x].entry
                   endexists) "fill after the victim read-out";
          content[trk[x].entry] := req[trk[x].prim].line;
        endif;
        Answer(x);
      endif;
    endfor;
    if wbb_valid & mem_event = 3 then
      wbb_valid := false;
      undefine wbb_addr;
    endif;

    -- tracker memory actions and retirement
    for x: Trk do
      if trk[x].active & trk[x].phase = PHASE_WAIT &
         !(trk[x].install & req[trk[x].prim].op = OP_WRITE) &
         mark_seq >= trk[x].seq & !(wbb_valid & wbb_addr = trk[x].addr) then
        trk[x].phase := PHASE_READ;
      endif;
      if trk[x].active & trk[x].phase = PHASE_ANSWERED & trk[x].count = 0 &
         !trk[x].replaying & !trk[x].matched & !trk[x].matched_r &
         !(ov & o.trk_valid & o.trk = x) then
        undefine trk[x];
        trk[x].active := false;
      endif;
    endfor;
  end;
endruleset;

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
  forall x: Loc do forall y: Loc do
    x = y | !tag[x].valid | !tag[y].valid | tag[x].fptr != tag[y].fptr
  endforall endforall;

invariant "two pending installs never share an entry or a location"
  forall i: 0..PEND-1 do forall j: 0..PEND-1 do
    i = j | i >= pend_n | j >= pend_n |
    (pend[i].entry != pend[j].entry & pend[i].loc != pend[j].loc)
  endforall endforall;

invariant "one tracker per address"
  forall x: Trk do forall y: Trk do
    x = y | !trk[x].active | !trk[y].active | trk[x].addr != trk[y].addr
  endforall endforall;

liveness "every request is answered" Quiet();
