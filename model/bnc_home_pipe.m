-- Barrage-NC home tracker and export directory bank pipeline

const
  LINES: 3;
  WAYS: 2;
  ENTRIES: 3;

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
    busy: boolean;
  end;
  Row: array[Way] of Slot;

  OpKind: enum {OLook, OUpd};
  Op: record
    valid: boolean;
    kind: OpKind;
    ent: Ent;
    line: Line;
    nv: Val;
    row: Row;
    wr: boolean;
  end;

  -- free, linked behind a busy line, lookup to issue, lookup in the bank,
  -- held state while the protocol runs, update to issue, update in the bank
  EntPh: enum {EFree, EWait, EIssue, ELook, EWork, EUpd, EUpdBank};
  Entry: record
    ph: EntPh;
    line: Line;
    val: Val;
    nv: Val;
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
  pipe: array[Stage] of Op;
  ht: array[Ent] of Entry;
  older: array[Ent] of array[Ent] of boolean;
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
end;

procedure ClearEntry(var e: Entry);
begin
  undefine e;
  e.ph := EFree;
  e.val := VHome;
  e.nv := VHome;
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

function Active(l: Line): boolean;
begin
  for e: Ent do
    if ht[e].ph != EFree & ht[e].ph != EWait & ht[e].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

-- wake the oldest entry linked behind line l
procedure WakeNext(l: Line);
var pick: boolean;
begin
  for e: Ent do
    if ht[e].ph = EWait & ht[e].line = l then
      pick := true;
      for o: Ent do
        if o != e & ht[o].ph = EWait & ht[o].line = l & older[o][e] then
          pick := false;
        endif;
      endfor;
      if pick then
        ht[e].ph := EIssue;
        return;
      endif;
    endif;
  endfor;
end;

procedure FreeEntry(e: Ent);
begin
  ClearEntry(ht[e]);
  for o: Ent do
    older[e][o] := false;
    older[o][e] := false;
  endfor;
end;

------------------------------------------------------------------------
-- Compare stage: tag compare, busy marks and the row update

procedure Compare(var o: Op);
var hit: boolean;
    w0: Way;
    found: boolean;
    free: boolean;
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
    o.row[w0].busy := false;
    o.wr := true;
    cover "update beside another busy line of the set"
      exists e: Ent do ht[e].ph != EFree & ht[e].line != o.line endexists;

    -- the line stays busy until its update has passed this stage
    FreeEntry(o.ent);
    WakeNext(o.line);
    return;
  endif;

  -- a line that is draining through the eviction buffer waits for it
  if eb.valid & eb.line = o.line then
    assert !hit "evicting line still holds a way";
    cover "lookup waits for the eviction buffer" true;
    ht[o.ent].ph := EWait;
    return;
  endif;

  if hit then
    assert o.row[w0].val = truth[o.line] "lookup returned a stale directory state";
    assert !o.row[w0].busy "lookup hit a way that is already busy";
    o.row[w0].busy := true;
    o.wr := true;
    ht[o.ent].val := o.row[w0].val;
    ht[o.ent].ph := EWork;
    return;
  endif;

  assert truth[o.line] = VHome "lookup missed an exported line";

  -- allocate a free way, or evict a way without a busy mark
  found := false;
  for w: Way do
    if !found & !o.row[w].valid then
      found := true;
      free := true;
      w0 := w;
    endif;
  endfor;
  if !found & !eb.valid then
    for w: Way do
      if !found & !o.row[w].busy then
        found := true;
        free := false;
        w0 := w;
      endif;
    endfor;
  endif;

  if !found then
    -- every way is busy or the eviction buffer is full; the lookup is repeated
    cover "allocation finds every way busy" true;
    ht[o.ent].ph := EIssue;
    return;
  endif;

  if !free then
    cover "victim moves to the eviction buffer" true;
    cover "victim line has a waiting request" Busy(o.row[w0].tag);
    eb.valid := true;
    eb.line := o.row[w0].tag;
    eb.val := o.row[w0].val;
    assert eb.val = truth[eb.line] "victim moved with a stale directory state";
  endif;
  o.row[w0].valid := true;
  o.row[w0].tag := o.line;
  o.row[w0].val := VHome;
  o.row[w0].busy := true;
  o.wr := true;
  ht[o.ent].val := VHome;
  ht[o.ent].ph := EWork;
end;

------------------------------------------------------------------------
-- One clock cycle

function InFlight(): boolean;
begin
  return pipe[SRd].valid | pipe[SRo].valid | pipe[SEcc].valid | pipe[SCmp].valid
         | pipe[SMod].valid;
end;

procedure Clock(arrive: boolean; al: Line; ie: Ent);
var n: Ent;
    found: boolean;
    issue: boolean;
    ebStart: Evict;
    busy: boolean;
begin
  ebStart := eb;

  -- ARB holds an access while its row is in RD to MOD or MOD writes next cycle
  issue := !InFlight();

  -- write stage takes the RAM port
  if pipe[SWr].valid & pipe[SWr].wr then
    ram := pipe[SWr].row;
  endif;

  -- compare stage; the answer is registered in MOD
  if pipe[SCmp].valid then
    Compare(pipe[SCmp]);
  endif;

  -- advance the pipe
  pipe[SWr] := pipe[SMod];
  if !pipe[SWr].wr then
    ClearOp(pipe[SWr]);
  endif;
  pipe[SMod] := pipe[SCmp];
  pipe[SCmp] := pipe[SEcc];
  pipe[SEcc] := pipe[SRo];
  pipe[SRo] := pipe[SRd];
  ClearOp(pipe[SRd]);

  -- issue one access; it reads the row in RD
  if issue & (ht[ie].ph = EIssue | ht[ie].ph = EUpd) then
    pipe[SRd].valid := true;
    pipe[SRd].ent := ie;
    pipe[SRd].line := ht[ie].line;
    pipe[SRd].row := ram;
    if ht[ie].ph = EIssue then
      pipe[SRd].kind := OLook;
      ht[ie].ph := ELook;
    else
      pipe[SRd].kind := OUpd;
      pipe[SRd].nv := ht[ie].nv;
      ht[ie].ph := EUpdBank;
    endif;
  endif;

  -- accept one request from the fabric into a free entry
  if arrive then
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
      if busy then
        ht[n].ph := EWait;
      else
        ht[n].ph := EIssue;
      endif;
      for o: Ent do
        if o != n & ht[o].ph != EFree then
          older[o][n] := true;
          older[n][o] := false;
        endif;
      endfor;
    endif;
  endif;
end;

ruleset arrive: boolean; al: Line; ie: Ent do
  rule "clock"
    true
  ==>
  begin
    Clock(arrive, al, ie);
  end;
endruleset;

------------------------------------------------------------------------
-- The protocol outside the pipe

-- an entry finishes its fabric and socket work with the line's next state
ruleset e: Ent; v: Val do
  rule "entry finishes"
    ht[e].ph = EWork
  ==>
  begin
    truth[ht[e].line] := v;
    ht[e].nv := v;
    ht[e].ph := EUpd;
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
    ram[w].busy := false;
  endfor;
  for st: Stage do
    ClearOp(pipe[st]);
  endfor;
  for e: Ent do
    ClearEntry(ht[e]);
    for o: Ent do
      older[e][o] := false;
    endfor;
  endfor;
  ClearEvict(eb);
  for l: Line do
    truth[l] := VHome;
  endfor;
end;

------------------------------------------------------------------------
-- Properties

-- one owner per line: one active entry, and never an entry beside the eviction buffer
invariant "one owner per line"
  forall l: Line do
    forall e: Ent do
      forall o: Ent do
        (e != o & ht[e].ph != EFree & ht[e].ph != EWait & ht[e].line = l
         & ht[o].ph != EFree & ht[o].ph != EWait & ht[o].line = l) -> false
      endforall
      & ((eb.valid & ht[e].ph != EFree)
          -> (eb.line = ht[e].line
              -> (ht[e].ph = EWait | ht[e].ph = EIssue | ht[e].ph = ELook)))
    endforall
  endforall;

-- requests for one line become active in arrival order
invariant "arrival order per line"
  forall e: Ent do
    forall o: Ent do
      (ht[e].ph != EFree & ht[e].ph != EWait & ht[o].ph = EWait & ht[e].line = ht[o].line)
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

-- an exported line always has its way or sits in the eviction buffer
invariant "exported lines are tracked"
  forall l: Line do
    truth[l] != VHome
      -> (Busy(l) | exists w: Way do ram[w].valid & ram[w].tag = l endexists)
  endforall;

-- with the pipe empty, a way is marked exactly while its line's entry holds the state
invariant "busy marks follow the entries"
  (!InFlight() & !pipe[SWr].valid)
    -> (forall w: Way do
          (ram[w].valid & ram[w].busy)
            -> exists e: Ent do
                 (ht[e].ph = EWork | ht[e].ph = EUpd) & ht[e].line = ram[w].tag
               endexists
        endforall
        & forall e: Ent do
            (ht[e].ph = EWork | ht[e].ph = EUpd)
              -> exists w: Way do
                   ram[w].valid & ram[w].busy & ram[w].tag = ht[e].line
                 endexists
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
