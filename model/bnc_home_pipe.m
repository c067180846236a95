-- Barrage-NC home tracker and export directory bank pipeline

const
  LINES: 3;
  WAYS: 2;
  ENTRIES: 3;
  SNOOP_ENTRIES: 1;

type
  Line: scalarset(LINES);
  Way: scalarset(WAYS);
  Ent: scalarset(ENTRIES);

  -- directory state of one line, abstracted to HOME and two exported values
  Val: enum {VHome, V1, V2};

  Slot: record
    valid: boolean;
    tag: Line;
    val: Val;
  end;
  Row: array[Way] of Slot;

  -- busy mark of one HT entry, kept beside the RAM
  Mark: record
    valid: boolean;
    way: Way;
  end;

  OpKind: enum {OLook, OUpd};
  Op: record
    valid: boolean;
    kind: OpKind;
    ent: Ent;
    line: Line;
    nv: Val;
    row: Row;
    marks: array[Way] of boolean;
    wr: boolean;
  end;

  -- free, lookup to issue, lookup in the bank, answered and linked behind the
  -- line's active entry, work with the held state, update to issue, update in
  -- the bank, done and waiting for the answer of the entry behind
  EntPh: enum {EFree, EIssue, ELook, EWait, EWork, EUpd, EUpdBank, EDone};
  Entry: record
    ph: EntPh;
    line: Line;
    nv: Val;
    pv: Val;
    linked: boolean;
    handed: boolean;
    applied: boolean;
    hasway: boolean;
    snoop: boolean;
  end;

  Evict: record
    valid: boolean;
    line: Line;
    val: Val;
  end;

  -- bank stages after ARB: read, RAM output register, ECC, compare, encode, write
  Stage: enum {SRd, SRo, SEcc, SCmp, SMod, SWr};

var
  ram: Row;
  mark: array[Ent] of Mark;
  unmark: array[Ent] of boolean;
  unmarkq: array[Ent] of boolean;
  pipe: array[Stage] of Op;
  ht: array[Ent] of Entry;
  older: array[Ent] of array[Ent] of boolean;
  arrived: array[Ent] of array[Ent] of boolean;
  eb: Evict;
  truth: array[Line] of Val;

------------------------------------------------------------------------
-- Idle values

procedure ClearOp(var o: Op);
begin
  undefine o;
  o.valid := false;
  o.kind := OLook;
  o.nv := VHome;
  o.wr := false;
  for w: Way do
    o.marks[w] := false;
  endfor;
end;

procedure ClearEntry(var e: Entry);
begin
  undefine e;
  e.ph := EFree;
  e.linked := false;
  e.handed := false;
  e.applied := false;
  e.hasway := false;
  e.snoop := false;
end;

procedure ClearMark(var m: Mark);
begin
  undefine m;
  m.valid := false;
end;

procedure ClearEvict(var x: Evict);
begin
  undefine x;
  x.valid := false;
  x.val := VHome;
end;

------------------------------------------------------------------------
-- Line CAM

function Busy(l: Line): boolean;
begin
  if eb.valid & eb.line = l then
    return true;
  endif;
  for e: Ent do
    if ht[e].ph != EFree & ht[e].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

-- an entry that holds the line: not linked behind another entry
function Active(l: Line): boolean;
begin
  for e: Ent do
    if ht[e].ph != EFree & !ht[e].linked & ht[e].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

-- the oldest entry linked behind line l
function HasNext(l: Line): boolean;
begin
  for e: Ent do
    if ht[e].ph != EFree & ht[e].linked & ht[e].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

function NextOf(l: Line): Ent;
var pick: boolean;
begin
  for e: Ent do
    if ht[e].ph != EFree & ht[e].linked & ht[e].line = l then
      pick := true;
      for o: Ent do
        if o != e & ht[o].ph != EFree & ht[o].linked & ht[o].line = l & older[o][e] then
          pick := false;
        endif;
      endfor;
      if pick then
        return e;
      endif;
    endif;
  endfor;
  error "no entry linked behind the line";
end;

-- hand the line and its state to the oldest entry linked behind it
procedure WakeNext(l: Line);
var n: Ent;
begin
  if HasNext(l) then
    n := NextOf(l);
    ht[n].linked := false;
    ht[n].handed := true;
    ht[n].applied := false;
    if ht[n].ph = EWait then
      ht[n].ph := EWork;
    endif;
  endif;
end;

-- the entry next behind may take the line only once its own lookup is answered
function NextAnswered(l: Line): boolean;
var n: Ent;
begin
  if !HasNext(l) then
    return true;
  endif;
  n := NextOf(l);
  return ht[n].ph != EIssue & ht[n].ph != ELook;
end;

-- free an entry; its mark is cleared by a strobe that lands at the next clock
procedure FreeEntry(e: Ent);
begin
  ClearEntry(ht[e]);
  unmark[e] := true;
  for o: Ent do
    older[e][o] := false;
    older[o][e] := false;
    arrived[e][o] := false;
    arrived[o][e] := false;
  endfor;
end;

function Marked(w: Way): boolean;
begin
  for e: Ent do
    if mark[e].valid & mark[e].way = w then
      return true;
    endif;
  endfor;
  return false;
end;

-- free a finished entry at once if the entry behind it has its answer
procedure Finish(e: Ent);
var l: Line;
begin
  l := ht[e].line;
  if NextAnswered(l) then
    FreeEntry(e);
    WakeNext(l);
  else
    cover "entry waits for the answer of the entry behind" true;
    ht[e].ph := EDone;
  endif;
end;

------------------------------------------------------------------------
-- Compare stage: tag compare, the lookup's change and the update

-- the lookup's answer reaches its entry
procedure Answer(e: Ent; old: Val; applied: boolean; way: boolean);
begin
  ht[e].hasway := way;
  if ht[e].linked then
    ht[e].ph := EWait;
    undefine ht[e].pv;
  elsif ht[e].handed then
    ht[e].ph := EWork;
    undefine ht[e].pv;
  else
    assert old = truth[ht[e].line] "lookup returned a stale directory state";
    ht[e].applied := applied;
    if !applied then
      undefine ht[e].pv;
    endif;
    ht[e].ph := EWork;
  endif;
end;

procedure Compare(var o: Op);
var hit: boolean;
    w0: Way;
    found: boolean;
    free: boolean;
    old: Val;
begin
  hit := false;
  for w: Way do
    if o.row[w].valid & o.row[w].tag = o.line then
      if hit then
        error "two ways hold one line";
      endif;
      hit := true;
      w0 := w;
    endif;
  endfor;
  o.wr := false;

  if o.kind = OUpd then
    if !hit then
      error "update finds no way for its line";
    endif;
    if o.nv = VHome then
      o.row[w0].valid := false;
      undefine o.row[w0].tag;
      o.row[w0].val := VHome;
    else
      o.row[w0].val := o.nv;
    endif;
    o.wr := true;
    cover "update beside another busy line of the set" exists e: Ent do ht[e].ph != EFree & ht[e].line != o.line endexists;
    Finish(o.ent);
    return;
  endif;

  -- a line draining through the eviction buffer: the bank does not know and
  -- may already hold a new way for it, the HT links the entry behind the eviction
  if eb.valid & eb.line = o.line & !ht[o.ent].handed & !ht[o.ent].linked then
    cover "lookup meets the eviction buffer" true;
    ht[o.ent].linked := true;
    if ht[o.ent].snoop then
      -- a snoop goes directly behind the eviction entry
      for x: Ent do
        if x != o.ent & ht[x].ph != EFree & ht[x].linked & ht[x].line = o.line then
          older[o.ent][x] := true;
          older[x][o.ent] := false;
        endif;
      endfor;
    endif;
  endif;

  -- a slot is written only after the clear of its last occupant has landed
  assert !unmark[o.ent] & !unmarkq[o.ent] "late clear would meet the entry's next occupant";

  if hit then
    old := o.row[w0].val;
    mark[o.ent].valid := true;
    mark[o.ent].way := w0;
    if o.marks[w0] then
      -- the line is busy with another entry: no change
      cover "lookup finds its way marked" true;
      cover "lookup of an idle line finds a stale mark" !ht[o.ent].linked & !ht[o.ent].handed;
      cover "snoop lookup finds its way marked" ht[o.ent].snoop;
      Answer(o.ent, old, false, true);
      return;
    endif;
    if o.nv = VHome then
      o.row[w0].valid := false;
      undefine o.row[w0].tag;
      o.row[w0].val := VHome;
      ClearMark(mark[o.ent]);
      o.wr := true;
      Answer(o.ent, old, true, false);
      return;
    endif;
    o.row[w0].val := o.nv;
    o.wr := true;
    Answer(o.ent, old, true, true);
    return;
  endif;

  -- a lookup whose change leaves the line HOME allocates nothing, and a
  -- snoop's code never allocates
  if o.nv = VHome | ht[o.ent].snoop then
    Answer(o.ent, VHome, o.nv = VHome, false);
    return;
  endif;

  -- allocate a free way, or evict a way without a busy mark
  found := false;
  for w: Way do
    if !found & !o.row[w].valid then
      found := true;
      free := true;
      w0 := w;
    endif;
  endfor;
  if !found then
    assert !eb.valid "victim needed without a reserved eviction entry";
    for w: Way do
      if !found & !o.marks[w] then
        found := true;
        free := false;
        w0 := w;
      endif;
    endfor;
  endif;

  if !found then
    -- every way is busy
    cover "allocation finds no way" true;
    Answer(o.ent, VHome, false, false);
    return;
  endif;

  if !free then
    cover "victim moves to the eviction buffer" true;
    cover "victim line has a waiting request" Busy(o.row[w0].tag);
    assert !exists e: Ent do
              ht[e].ph != EFree & ht[e].line = o.row[w0].tag
              & (ht[e].handed | (ht[e].ph != EIssue & ht[e].ph != ELook))
            endexists "victim line is held by an entry";
    eb.valid := true;
    eb.line := o.row[w0].tag;
    eb.val := o.row[w0].val;
    assert eb.val = truth[eb.line] "victim moved with a stale directory state";
  endif;
  o.row[w0].valid := true;
  o.row[w0].tag := o.line;
  o.row[w0].val := o.nv;
  o.wr := true;
  mark[o.ent].valid := true;
  mark[o.ent].way := w0;
  Answer(o.ent, VHome, true, true);
end;

------------------------------------------------------------------------
-- One clock cycle

function InFlight(): boolean;
begin
  return pipe[SRd].valid | pipe[SRo].valid | pipe[SEcc].valid | pipe[SCmp].valid
         | pipe[SMod].valid;
end;

-- lookups leave in arrival order, through the port queue
function OldestIssue(e: Ent): boolean;
begin
  for o: Ent do
    if o != e & ht[o].ph = EIssue & arrived[o][e] then
      return false;
    endif;
  endfor;
  return true;
end;

-- issue one access; it reads the row and its marks in RD
procedure Issue(ie: Ent; pv: Val);
begin
  pipe[SRd].valid := true;
  pipe[SRd].ent := ie;
  pipe[SRd].line := ht[ie].line;
  pipe[SRd].row := ram;
  for w: Way do
    pipe[SRd].marks[w] := Marked(w);
  endfor;
  if ht[ie].ph = EIssue then
    -- the change the request leads to, a free choice here
    pipe[SRd].kind := OLook;
    pipe[SRd].nv := pv;
    ht[ie].pv := pv;
    ht[ie].ph := ELook;
  else
    pipe[SRd].kind := OUpd;
    pipe[SRd].nv := ht[ie].nv;
    ht[ie].ph := EUpdBank;
  endif;
end;

-- everything in a cycle up to the access: strobes, WR, CMP, and the pipe advance
procedure Advance();
begin
  -- the clear mask of entries freed in the last cycle is registered once and
  -- lands in the bank one edge later
  for e: Ent do
    if unmarkq[e] then
      ClearMark(mark[e]);
    endif;
    unmarkq[e] := unmark[e];
    unmark[e] := false;
  endfor;

  -- write stage takes the RAM port
  if pipe[SWr].valid & pipe[SWr].wr then
    ram := pipe[SWr].row;
  endif;

  -- compare stage; the answer is registered in MOD
  if pipe[SCmp].valid then
    Compare(pipe[SCmp]);
    for w: Way do
      pipe[SCmp].marks[w] := false;
    endfor;
  endif;

  pipe[SWr] := pipe[SMod];
  if !pipe[SWr].wr then
    ClearOp(pipe[SWr]);
  endif;
  pipe[SMod] := pipe[SCmp];
  pipe[SCmp] := pipe[SEcc];
  pipe[SEcc] := pipe[SRo];
  pipe[SRo] := pipe[SRd];
  ClearOp(pipe[SRd]);
end;

-- accept one request from the fabric or one socket snoop into a free entry;
-- its lookup is sent at once, and a snoop goes directly behind the active entry
procedure Arrive(al: Line; ebStart: Evict; snoop: boolean);
var n: Ent;
    found: boolean;
    busy: boolean;
begin
  found := false;
  for e: Ent do
    if !found & ht[e].ph = EFree then
      found := true;
      n := e;
    endif;
  endfor;
  if found then
    -- the CAM sees an entry freed this cycle but not a victim picked this cycle
    busy := ebStart.valid & ebStart.line = al;
    for e: Ent do
      if ht[e].ph != EFree & ht[e].line = al then
        busy := true;
      endif;
    endfor;
    ht[n].line := al;
    ht[n].ph := EIssue;
    ht[n].linked := busy;
    ht[n].snoop := snoop;
    for o: Ent do
      if o != n & ht[o].ph != EFree then
        arrived[o][n] := true;
        arrived[n][o] := false;
        if snoop & ht[o].linked & ht[o].line = al then
          older[n][o] := true;
          older[o][n] := false;
        else
          older[o][n] := true;
          older[n][o] := false;
        endif;
      endif;
    endfor;
  endif;
end;

-- snoop entries are limited to keep the runs under the time limit
function SnoopRoom(): boolean;
var count: 0..ENTRIES;
begin
  count := 0;
  for e: Ent do
    if ht[e].ph != EFree & ht[e].snoop then
      count := count + 1;
    endif;
  endfor;
  return count < SNOOP_ENTRIES;
end;

-- ARB holds an access while its row is in RD to MOD or MOD writes next cycle
-- an update leaves only while no entry is linked behind its line, and a
-- lookup that may allocate only with the eviction entry reserved
function CanIssue(e: Ent; pv: Val): boolean;
begin
  return !InFlight()
         & ((ht[e].ph = EIssue & OldestIssue(e) & (pv = VHome | ht[e].snoop | !eb.valid))
            | (ht[e].ph = EUpd & pv = VHome & !HasNext(ht[e].line)));
end;

-- a cycle may always pass without an access, because other sets hold the bank;
-- the change a lookup applies is chosen freely, an update's is the entry's own
rule "clock"
  true
==>
begin
  Advance();
end;

ruleset al: Line do
  rule "clock, arrival"
    true
  ==>
  var ebStart: Evict;
  begin
    ebStart := eb;
    Advance();
    Arrive(al, ebStart, false);
  end;
endruleset;

ruleset al: Line do
  rule "clock, snoop arrival"
    SnoopRoom()
  ==>
  var ebStart: Evict;
  begin
    ebStart := eb;
    Advance();
    Arrive(al, ebStart, true);
  end;
endruleset;

ruleset al: Line; ie: Ent; pv: Val do
  rule "clock, access and snoop arrival"
    CanIssue(ie, pv) & SnoopRoom()
  ==>
  var ebStart: Evict;
  begin
    ebStart := eb;
    Advance();
    Issue(ie, pv);
    Arrive(al, ebStart, true);
  end;
endruleset;

ruleset ie: Ent; pv: Val do
  rule "clock, access"
    CanIssue(ie, pv)
  ==>
  begin
    Advance();
    Issue(ie, pv);
  end;
endruleset;

ruleset al: Line; ie: Ent; pv: Val do
  rule "clock, access and arrival"
    CanIssue(ie, pv)
  ==>
  var ebStart: Evict;
  begin
    ebStart := eb;
    Advance();
    Issue(ie, pv);
    Arrive(al, ebStart, false);
  end;
endruleset;

------------------------------------------------------------------------
-- The protocol outside the pipe

-- the newest copy of the row: in MOD or WR if an access changed it, else the RAM
function LineHasWay(l: Line): boolean;
var r: Row;
begin
  r := ram;
  if pipe[SWr].valid & pipe[SWr].wr then
    r := pipe[SWr].row;
  endif;
  if pipe[SMod].valid & pipe[SMod].wr then
    r := pipe[SMod].row;
  endif;
  return exists w: Way do r[w].valid & r[w].tag = l endexists;
end;

-- an entry finishes its fabric and socket work with the line's next state
ruleset e: Ent; v: Val do
  rule "entry finishes"
    ht[e].ph = EWork
  ==>
  var l: Line;
  begin
    l := ht[e].line;
    truth[l] := v;
    if HasNext(l) then
      -- only the last entry on a line writes: hand the line on
      cover "entry hands its line on without an operation" true;
      cover "snoop entry hands its line on" ht[e].snoop;
      Finish(e);
    elsif !ht[e].hasway then
      -- its own answer gave it no way: evict its own line instead of writing,
      -- which ends it HOME
      assert !LineHasWay(l) "a way of the line is known to no entry";
      if v != VHome then
        cover "entry evicts its own line" true;
        truth[l] := VHome;
      endif;
      Finish(e);
    elsif ht[e].applied & !ht[e].handed & v = ht[e].pv then
      cover "entry freed without an update" true;
      Finish(e);
    else
      cover "entry needs an update" true;
      cover "update after an applied lookup" ht[e].applied & !ht[e].handed;
      cover "handed snoop writes its line" ht[e].snoop & ht[e].handed;
      ht[e].nv := v;
      ht[e].ph := EUpd;
    endif;
  end;
endruleset;

-- an entry linked behind before the update leaves takes the line instead
ruleset e: Ent do
  rule "update withdrawn"
    ht[e].ph = EUpd & HasNext(ht[e].line)
  ==>
  begin
    cover "update withdrawn for an entry linked behind" true;
    Finish(e);
  end;
endruleset;

-- a snoop placed directly behind an active entry is served beside it from the
-- held state, which the active entry's final choice covers, and sends no operation
ruleset s: Ent do
  rule "snoop served beside"
    ht[s].ph = EWait & ht[s].snoop & NextOf(ht[s].line) = s
    & exists a: Ent do ht[a].ph = EWork & !ht[a].linked & ht[a].line = ht[s].line endexists
  ==>
  begin
    cover "snoop served beside the active entry" true;
    FreeEntry(s);
  end;
endruleset;

-- a finished entry is freed once the entry behind it has its answer
ruleset e: Ent do
  rule "entry freed"
    ht[e].ph = EDone & NextAnswered(ht[e].line)
  ==>
  begin
    Finish(e);
  end;
endruleset;

-- the eviction buffer drains on acks or recalled data only
rule "eviction done"
  eb.valid
==>
var l: Line;
begin
  l := eb.line;
  truth[l] := VHome;
  ClearEvict(eb);
  if !Active(l) then
    WakeNext(l);
  endif;
end;

------------------------------------------------------------------------
-- Start: the bank sweep has cleared every way

startstate
begin
  for w: Way do
    undefine ram[w];
    ram[w].valid := false;
    ram[w].val := VHome;
  endfor;
  for st: Stage do
    ClearOp(pipe[st]);
  endfor;
  for e: Ent do
    ClearEntry(ht[e]);
    ClearMark(mark[e]);
    unmark[e] := false;
    unmarkq[e] := false;
    for o: Ent do
      older[e][o] := false;
      arrived[e][o] := false;
    endfor;
  endfor;
  ClearEvict(eb);
  for l: Line do
    truth[l] := VHome;
  endfor;
end;

------------------------------------------------------------------------
-- Properties

-- one owner per line: one active entry, and never an active entry beside the eviction buffer
invariant "one owner per line"
  forall l: Line do
    forall e: Ent do
      forall o: Ent do
        (e != o & ht[e].ph != EFree & !ht[e].linked & ht[e].line = l
         & ht[o].ph != EFree & !ht[o].linked & ht[o].line = l) -> false
      endforall
      & ((eb.valid & ht[e].ph != EFree & eb.line = ht[e].line)
          -> (ht[e].linked | ht[e].ph = EIssue | ht[e].ph = ELook))
    endforall
  endforall;

-- entries for one line become active in chain order: arrival order, with a
-- snoop placed directly behind the active entry
invariant "chain order per line"
  forall e: Ent do
    forall o: Ent do
      (ht[e].ph != EFree & !ht[e].linked & ht[o].ph != EFree & ht[o].linked
       & ht[e].line = ht[o].line)
        -> older[e][o]
    endforall
  endforall;

-- the RAM never holds one line twice
invariant "one way per line"
  forall v: Way do
    forall w: Way do
      (v != w & ram[v].valid & ram[w].valid) -> ram[v].tag != ram[w].tag
    endforall
  endforall;

-- a line at rest holds its latest state in the RAM
invariant "idle lines are current"
  forall l: Line do
    (!Busy(l) & !InFlight() & !pipe[SWr].valid)
      -> ((exists w: Way do ram[w].valid & ram[w].tag = l & ram[w].val = truth[l] endexists)
          | (truth[l] = VHome
             & forall w: Way do !(ram[w].valid & ram[w].tag = l) endforall))
  endforall;

-- an exported line always has its way, in the RAM or on its way there, or is busy
invariant "exported lines are tracked"
  forall l: Line do
    truth[l] != VHome -> (Busy(l) | LineHasWay(l))
  endforall;

-- with the pipe empty, the way of a busy line carries a mark, and only live entries mark
invariant "busy marks follow the entries"
  (!InFlight() & !pipe[SWr].valid)
    -> (forall w: Way do
          (ram[w].valid & exists e: Ent do ht[e].ph != EFree & ht[e].line = ram[w].tag
                                           & ht[e].ph != EIssue & ht[e].ph != ELook endexists)
            -> Marked(w)
        endforall
        & forall e: Ent do
            (mark[e].valid & !unmark[e] & !unmarkq[e]) -> ht[e].ph != EFree
          endforall);

function Empty(): boolean;
begin
  for e: Ent do
    if ht[e].ph != EFree then
      return false;
    endif;
  endfor;
  return !eb.valid & !InFlight() & !pipe[SWr].valid;
end;

-- every request can finish and the pipe can drain
liveness "tracker drains" Empty();
