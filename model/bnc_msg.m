-- Barrage-NC internode message model

const
  NODES: 2;
  LINES: 2;
  READS: 2;
  -- requests that all sockets together may issue in one run
  OPS: 3;
  -- share of that budget taken by each socket writeback or evict
  WB_COST: 0;

type
  -- remote nodes, with the home of both lines modelled apart
  Node: scalarset(NODES);
  Line: scalarset(LINES);
  Acks: 0..2;
  Reads: 0..READS;
  ReadIndex: 0..READS-1;

  CacheState: enum {CI, CS, CM};

  -- remote socket
  SockReq: enum {QNone, QRd, QOwn, QUpg, QWb, QEv};
  Socket: record
    st: CacheState;
    fresh: boolean;
    req: SockReq;
    reads: Reads;
    late: array[ReadIndex] of boolean;
    wbfresh: boolean;
  end;

  -- socket link at a remote node
  Cmp: enum {CDataS, CDataI, CDataM, CGrantM, CWbDone, CEvDone};
  CmpSlot: record
    kind: Cmp;
    fresh: boolean;
  end;
  SnpKind: enum {SnNone, SnInv, SnData};
  SnpRsp: enum {RNone, RI, RS, RDataI, RDataS};
  Link: record
    up: SockReq;
    upreads: Reads;
    upfresh: boolean;
    down: array[ReadIndex] of CmpSlot;
    downs: Reads;
    snp: SnpKind;
    rsp: SnpRsp;
    rspfresh: boolean;
  end;

  -- requester side of the controller
  EntryKind: enum {ENone, ERd, EOwn, EUpg};
  Got: enum {GNone, GS, GM, GGrant};
  Fwd: enum {FNone, FRdS, FRdO, FInv};
  Entry: record
    kind: EntryKind;
    sentUpg: boolean;
    got: Got;
    fresh: boolean;
    need: Acks;
    acks: Acks;
    inv: boolean;
    reads: Reads;
    park: Fwd;
    parkHome: boolean;
    parkTo: Node;
  end;
  WbKind: enum {WNone, WWb, WRecall};
  WbPhase: enum {WSnoopWait, WSnoop, WPutM, WStale};
  WbEntry: record
    kind: WbKind;
    ph: WbPhase;
    fresh: boolean;
    served: boolean;
    held: boolean;
  end;
  RldState: enum {LNone, LAlloc, LS, LM};
  IsePhase: enum {INone, IWait, ISnoop};
  Ise: record
    ph: IsePhase;
    kind: Fwd;
    toHome: boolean;
    target: Node;
    held: boolean;
    fresh: boolean;
  end;
  Ctl: record
    e: Entry;
    wb: WbEntry;
    rld: RldState;
    mark: boolean;
    ise: Ise;
  end;

  -- fabric packets, each network kept as a count per distinct packet
  ReqOp: enum {MRdS, MRdO, MUpg, MPutM};
  RspOp: enum {MDataS, MDataM, MGrantM, MInvAck, MWbAck, MWbAckStale};
  HomeRspOp: enum {MHomeAck, MHomeData};
  Count: 0..3;

  -- home side
  DirState: enum {DHome, DFresh, DGone};
  Dir: record
    st: DirState;
    sh: array[Node] of boolean;
    own: Node;
  end;
  AeKind: enum {ANone, ARd, AOwn, AUpg, APut, AEvict};
  AePhase: enum {ASock, AFwd, AAcks, AWrite, AWbSent};
  Active: record
    kind: AeKind;
    ph: AePhase;
    req: Node;
    fresh: boolean;
    acks: Acks;
    toShared: boolean;
  end;
  SeKind: enum {SNone, SInv, SData};
  SePhase: enum {SWait, SAcks, SRecall};
  SnoopEntry: record
    kind: SeKind;
    ph: SePhase;
    acks: Acks;
    fresh: boolean;
    hasData: boolean;
  end;
  HomeReq: enum {HNone, HRdS, HRdO, HWbS, HWbI};
  HomeCmp: enum {KNone, KDataS, KDataM, KWbDone};
  LocalReq: enum {XNone, XRd, XWr};
  HomeLine: record
    dir: Dir;
    way: boolean;
    ae: Active;
    se: SnoopEntry;
    down: HomeReq;
    downfresh: boolean;
    up: HomeCmp;
    upfresh: boolean;
    snp: SnpKind;
    rsp: SnpRsp;
    rspfresh: boolean;
    mem: boolean;
    lst: CacheState;
    lfresh: boolean;
    cp: CacheState;
    lreq: LocalReq;
    ackwait: Reads;
  end;

var
  ops: 0..OPS;
  sock: array[Node] of array[Line] of Socket;
  link: array[Node] of array[Line] of Link;
  ctl: array[Node] of array[Line] of Ctl;
  home: array[Line] of HomeLine;
  reqnet: array[Node] of array[Line] of array[ReqOp] of array[boolean] of Count;
  fwdhome: array[Node] of array[Line] of array[Fwd] of Count;
  fwdnode: array[Node] of array[Line] of array[Fwd] of array[Node] of Count;
  rspnode: array[Node] of array[Line] of array[RspOp] of array[boolean] of array[Acks] of Count;
  rsphome: array[Line] of array[HomeRspOp] of array[boolean] of Count;

------------------------------------------------------------------------
-- Idle values

procedure ClearEntry(var e: Entry);
begin
  undefine e;
  e.kind := ENone;
  e.sentUpg := false;
  e.got := GNone;
  e.fresh := false;
  e.need := 0;
  e.acks := 0;
  e.inv := false;
  e.reads := 0;
  e.park := FNone;
  e.parkHome := false;
end;

procedure ClearWb(var w: WbEntry);
begin
  w.kind := WNone;
  w.ph := WSnoopWait;
  w.fresh := false;
  w.served := false;
  w.held := false;
end;

procedure ClearIse(var i: Ise);
begin
  undefine i;
  i.ph := INone;
  i.kind := FNone;
  i.toHome := false;
  i.held := false;
  i.fresh := false;
end;

procedure ClearActive(var a: Active);
begin
  undefine a;
  a.kind := ANone;
  a.ph := ASock;
  a.fresh := false;
  a.acks := 0;
  a.toShared := false;
end;

procedure ClearSnoop(var s: SnoopEntry);
begin
  s.kind := SNone;
  s.ph := SWait;
  s.acks := 0;
  s.fresh := false;
  s.hasData := false;
end;

------------------------------------------------------------------------
-- Network sends

procedure SendReq(op: ReqOp; n: Node; l: Line; f: boolean);
begin
  assert reqnet[n][l][op][f] < 3 "REQ network full";
  reqnet[n][l][op][f] := reqnet[n][l][op][f] + 1;
end;

procedure SendFwdNode(op: Fwd; dst: Node; l: Line; target: Node);
begin
  assert fwdnode[dst][l][op][target] < 3 "FWD network full";
  fwdnode[dst][l][op][target] := fwdnode[dst][l][op][target] + 1;
end;

procedure SendFwdHome(op: Fwd; dst: Node; l: Line);
begin
  assert fwdhome[dst][l][op] < 3 "FWD network full";
  fwdhome[dst][l][op] := fwdhome[dst][l][op] + 1;
end;

procedure SendRspNode(op: RspOp; dst: Node; l: Line; f: boolean; a: Acks);
begin
  assert rspnode[dst][l][op][f][a] < 3 "RSP network full";
  rspnode[dst][l][op][f][a] := rspnode[dst][l][op][f][a] + 1;
end;

procedure SendRspHome(op: HomeRspOp; l: Line; f: boolean);
begin
  assert rsphome[l][op][f] < 3 "RSP network full";
  rsphome[l][op][f] := rsphome[l][op][f] + 1;
end;

procedure SendAck(toHome: boolean; target: Node; l: Line);
begin
  if toHome then
    SendRspHome(MHomeAck, l, false);
  else
    SendRspNode(MInvAck, target, l, false, 0);
  endif;
end;

------------------------------------------------------------------------
-- Data abstraction: a copy is fresh while it holds the newest write

procedure NewWrite(l: Line);
begin
  for n: Node do
    sock[n][l].fresh := false;
    sock[n][l].wbfresh := false;
    for r: ReadIndex do
      sock[n][l].late[r] := true;
    endfor;
    link[n][l].upfresh := false;
    link[n][l].rspfresh := false;
    for r: ReadIndex do
      link[n][l].down[r].fresh := false;
    endfor;
    ctl[n][l].e.fresh := false;
    ctl[n][l].wb.fresh := false;
    ctl[n][l].ise.fresh := false;
  endfor;
  home[l].ae.fresh := false;
  home[l].se.fresh := false;
  home[l].downfresh := false;
  home[l].upfresh := false;
  home[l].rspfresh := false;
  home[l].mem := false;
  home[l].lfresh := false;
  for n: Node do
    for op: ReqOp do
      reqnet[n][l][op][false] := reqnet[n][l][op][false] + reqnet[n][l][op][true];
      reqnet[n][l][op][true] := 0;
    endfor;
    for op: RspOp do
      for a: Acks do
        rspnode[n][l][op][false][a] := rspnode[n][l][op][false][a] + rspnode[n][l][op][true][a];
        rspnode[n][l][op][true][a] := 0;
      endfor;
    endfor;
  endfor;
  for op: HomeRspOp do
    rsphome[l][op][false] := rsphome[l][op][false] + rsphome[l][op][true];
    rsphome[l][op][true] := 0;
  endfor;
end;

------------------------------------------------------------------------
-- Small queries

function DataPending(n: Node; l: Line): boolean;
var p: boolean;
begin
  p := false;
  for r: ReadIndex do
    if r < link[n][l].downs then
      if link[n][l].down[r].kind = CDataS | link[n][l].down[r].kind = CDataI
         | link[n][l].down[r].kind = CDataM | link[n][l].down[r].kind = CGrantM then
        p := true;
      endif;
    endif;
  endfor;
  return p;
end;

function LineBusyAtNode(n: Node; l: Line): boolean;
begin
  return ctl[n][l].e.kind != ENone | ctl[n][l].wb.kind != WNone
         | ctl[n][l].ise.ph != INone | ctl[n][l].mark;
end;

function HomeBusy(l: Line): boolean;
begin
  return home[l].ae.kind != ANone | home[l].se.kind != SNone;
end;

procedure PushCmp(n: Node; l: Line; k: Cmp; f: boolean);
begin
  assert link[n][l].downs < READS "completion channel full";
  link[n][l].down[link[n][l].downs].kind := k;
  link[n][l].down[link[n][l].downs].fresh := f;
  link[n][l].downs := link[n][l].downs + 1;
end;

procedure PopCmp(n: Node; l: Line);
begin
  for r: ReadIndex do
    if r + 1 < link[n][l].downs then
      link[n][l].down[r] := link[n][l].down[r + 1];
    endif;
  endfor;
  link[n][l].downs := link[n][l].downs - 1;
  link[n][l].down[link[n][l].downs].kind := CDataS;
  link[n][l].down[link[n][l].downs].fresh := false;
end;

procedure ClearDir(var d: Dir);
begin
  undefine d.own;
  d.st := DHome;
  for n: Node do
    d.sh[n] := false;
  endfor;
end;

-- free an export directory way once its line is HOME and idle
procedure ReleaseWay(l: Line);
begin
  if home[l].dir.st = DHome & !HomeBusy(l) then
    home[l].way := false;
  endif;
end;

------------------------------------------------------------------------
-- Remote socket

ruleset n: Node; l: Line do

  rule "socket read"
    sock[n][l].st = CI & (sock[n][l].req = QNone | sock[n][l].req = QRd)
    & sock[n][l].reads < READS
    & (link[n][l].up = QNone | link[n][l].up = QRd)
    & ops < OPS
  ==>
  begin
    ops := ops + 1;
    sock[n][l].late[sock[n][l].reads] := false;
    sock[n][l].reads := sock[n][l].reads + 1;
    sock[n][l].req := QRd;
    link[n][l].up := QRd;
    link[n][l].upreads := link[n][l].upreads + 1;
  end;

  rule "socket read for ownership"
    sock[n][l].st = CI & sock[n][l].req = QNone & link[n][l].up = QNone
    & ops < OPS
  ==>
  begin
    ops := ops + 1;
    sock[n][l].req := QOwn;
    link[n][l].up := QOwn;
  end;

  rule "socket upgrade"
    sock[n][l].st = CS & sock[n][l].req = QNone & link[n][l].up = QNone
    & ops < OPS
  ==>
  begin
    ops := ops + 1;
    sock[n][l].req := QUpg;
    link[n][l].up := QUpg;
  end;

  rule "socket writeback"
    sock[n][l].st = CM & sock[n][l].req = QNone & link[n][l].up = QNone
    & ops + WB_COST <= OPS
  ==>
  begin
    ops := ops + WB_COST;
    sock[n][l].req := QWb;
    sock[n][l].wbfresh := sock[n][l].fresh;
    sock[n][l].st := CI;
    sock[n][l].fresh := false;
    link[n][l].up := QWb;
    link[n][l].upfresh := sock[n][l].wbfresh;
  end;

  rule "socket evict"
    sock[n][l].st = CS & sock[n][l].req = QNone & link[n][l].up = QNone
    & ops + WB_COST <= OPS
  ==>
  begin
    ops := ops + WB_COST;
    sock[n][l].req := QEv;
    sock[n][l].st := CI;
    sock[n][l].fresh := false;
    link[n][l].up := QEv;
  end;

  -- a snoop is ordered before the socket's own outstanding request
  rule "socket answers snoop"
    link[n][l].snp != SnNone & link[n][l].rsp = RNone
  ==>
  var s: CacheState;
  begin
    s := sock[n][l].st;
    if s = CM then
      link[n][l].rspfresh := sock[n][l].fresh;
      if link[n][l].snp = SnInv then
        link[n][l].rsp := RDataI;
        sock[n][l].st := CI;
        sock[n][l].fresh := false;
      else
        link[n][l].rsp := RDataS;
        sock[n][l].st := CS;
      endif;
    elsif s = CS then
      if link[n][l].snp = SnInv then
        link[n][l].rsp := RI;
        sock[n][l].st := CI;
        sock[n][l].fresh := false;
      else
        link[n][l].rsp := RS;
      endif;
    elsif sock[n][l].req = QWb then
      link[n][l].rsp := RDataI;
      link[n][l].rspfresh := sock[n][l].wbfresh;
    else
      link[n][l].rsp := RI;
    endif;
    link[n][l].snp := SnNone;
  end;

  rule "socket takes completion"
    link[n][l].downs > 0
  ==>
  var c: CmpSlot;
  begin
    c := link[n][l].down[0];
    PopCmp(n, l);
    switch c.kind
    case CDataS, CDataI:
      if sock[n][l].req != QRd | sock[n][l].reads = 0 then
        error "read completion without a read";
      endif;
      assert c.fresh | sock[n][l].late[0] "read returned data older than its issue";
      if c.kind = CDataS then
        if sock[n][l].st = CM then
          error "shared completion to a modified line";
        endif;
        sock[n][l].st := CS;
        sock[n][l].fresh := c.fresh;
      endif;
      for r: ReadIndex do
        if r + 1 < READS then
          sock[n][l].late[r] := sock[n][l].late[r + 1];
        endif;
      endfor;
      sock[n][l].late[READS - 1] := false;
      sock[n][l].reads := sock[n][l].reads - 1;
      if sock[n][l].reads = 0 then
        sock[n][l].req := QNone;
      endif;
    case CDataM:
      if sock[n][l].req != QOwn & sock[n][l].req != QUpg then
        error "ownership completion without an ownership request";
      endif;
      assert c.fresh "ownership granted with stale data";
      NewWrite(l);
      sock[n][l].st := CM;
      sock[n][l].fresh := true;
      sock[n][l].req := QNone;
    case CGrantM:
      if sock[n][l].req != QUpg then
        error "GrantM without an upgrade";
      endif;
      if sock[n][l].st != CS then
        error "GrantM without data to a socket that lost its copy";
      endif;
      assert sock[n][l].fresh "upgrade granted on a stale copy";
      NewWrite(l);
      sock[n][l].st := CM;
      sock[n][l].fresh := true;
      sock[n][l].req := QNone;
    case CWbDone:
      if sock[n][l].req != QWb then
        error "writeback completion without a writeback";
      endif;
      sock[n][l].req := QNone;
      sock[n][l].wbfresh := false;
    case CEvDone:
      if sock[n][l].req != QEv then
        error "evict completion without an evict";
      endif;
      sock[n][l].req := QNone;
    endswitch;
  end;

endruleset;

------------------------------------------------------------------------
-- Requester side: RRT, RLD, writeback and recall entries

-- the socket gave the line up; an open request keeps its way
procedure DropLine(n: Node; l: Line);
begin
  if ctl[n][l].e.kind != ENone then
    ctl[n][l].rld := LAlloc;
  else
    ctl[n][l].rld := LNone;
  endif;
end;

-- secure an RLD way for line l, recalling the other line if it is idle
function WayReady(n: Node; l: Line): boolean;
var ok: boolean;
begin
  if ctl[n][l].rld != LNone then
    return true;
  endif;
  ok := true;
  for o: Line do
    if o != l & ctl[n][o].rld != LNone then
      ok := !LineBusyAtNode(n, o) & ctl[n][o].rld != LAlloc;
    endif;
  endfor;
  return ok;
end;

procedure TakeWay(n: Node; l: Line);
begin
  if ctl[n][l].rld = LNone then
    for o: Line do
      if o != l & ctl[n][o].rld != LNone then
        assert ctl[n][o].rld = LS | ctl[n][o].rld = LM "recall of a way with no line";
        cover "RLD recall" true;
        ctl[n][o].wb.kind := WRecall;
        ctl[n][o].wb.ph := WSnoopWait;
        ctl[n][o].rld := LNone;
      endif;
    endfor;
    ctl[n][l].rld := LAlloc;
  endif;
end;

procedure OpenEntry(n: Node; l: Line; k: EntryKind);
begin
  ClearEntry(ctl[n][l].e);
  ctl[n][l].e.kind := k;
end;

ruleset n: Node; l: Line do

  rule "rrt accepts read"
    link[n][l].up = QRd & ctl[n][l].wb.kind = WNone
    & (ctl[n][l].e.kind = ENone -> WayReady(n, l))
    & (ctl[n][l].e.kind != ENone -> !ctl[n][l].e.inv)
  ==>
  begin
    if ctl[n][l].e.kind != ENone then
      if ctl[n][l].e.kind != ERd then
        error "read merged into an ownership entry";
      endif;
      ctl[n][l].e.reads := ctl[n][l].e.reads + 1;
      cover "read merged" true;
    else
      if ctl[n][l].rld = LM & !ctl[n][l].mark then
        error "read for a line held modified";
      endif;
      if ctl[n][l].rld = LS & !ctl[n][l].mark then
        -- a completed read whose data is still on its way to the socket
        assert link[n][l].downs > 0 | sock[n][l].st = CS
          "read for a line the RLD holds shared";
      endif;
      TakeWay(n, l);
      OpenEntry(n, l, ERd);
      ctl[n][l].e.reads := 1;
      SendReq(MRdS, n, l, false);
    endif;
    link[n][l].upreads := link[n][l].upreads - 1;
    if link[n][l].upreads = 0 then
      link[n][l].up := QNone;
    endif;
  end;

  rule "rrt accepts read for ownership"
    link[n][l].up = QOwn & ctl[n][l].wb.kind = WNone & WayReady(n, l)
  ==>
  begin
    if ctl[n][l].e.kind != ENone then
      error "second request entry for one line";
    endif;
    if (ctl[n][l].rld = LM | ctl[n][l].rld = LS) & !ctl[n][l].mark then
      error "read for ownership for a line the RLD holds";
    endif;
    TakeWay(n, l);
    OpenEntry(n, l, EOwn);
    SendReq(MRdO, n, l, false);
    link[n][l].up := QNone;
  end;

  -- an upgrade waits for the RLD lookup and goes as RdOwn on a miss
  rule "rrt accepts upgrade"
    link[n][l].up = QUpg & ctl[n][l].wb.kind = WNone & WayReady(n, l)
  ==>
  begin
    if ctl[n][l].e.kind != ENone then
      error "second request entry for one line";
    endif;
    if ctl[n][l].rld = LM & !ctl[n][l].mark then
      error "upgrade for a line held modified";
    endif;
    OpenEntry(n, l, EUpg);
    if ctl[n][l].rld = LS & !ctl[n][l].mark then
      ctl[n][l].e.sentUpg := true;
      SendReq(MUpg, n, l, false);
    else
      cover "upgrade sent as RdOwn" true;
      TakeWay(n, l);
      SendReq(MRdO, n, l, false);
    endif;
    link[n][l].up := QNone;
  end;

  rule "rrt accepts writeback"
    link[n][l].up = QWb & link[n][l].downs < READS
  ==>
  begin
    if ctl[n][l].e.kind != ENone then
      error "writeback beside a request entry";
    endif;
    if ctl[n][l].wb.kind = WRecall & ctl[n][l].wb.ph = WSnoopWait then
      -- recall not yet snooped: the writeback supplies its data
      ctl[n][l].wb.ph := WPutM;
      ctl[n][l].wb.fresh := link[n][l].upfresh;
      SendReq(MPutM, n, l, link[n][l].upfresh);
    elsif ctl[n][l].wb.kind = WRecall & ctl[n][l].wb.ph = WSnoop then
      -- keep the data in case the completion overtakes the recall snoop
      cover "writeback meets a recall snoop" true;
      ctl[n][l].wb.held := true;
      ctl[n][l].wb.fresh := link[n][l].upfresh;
    elsif ctl[n][l].wb.kind = WRecall then
      -- the recall snoop met this writeback and its answer carried the data
    elsif ctl[n][l].wb.kind != WNone then
      error "writeback beside a writeback entry";
    elsif ctl[n][l].mark then
      -- keep the data in case the completion overtakes the snoop
      cover "writeback meets a marked line" true;
      assert ctl[n][l].ise.ph != INone "snoop mark without a snoop";
      ctl[n][l].ise.held := true;
      ctl[n][l].ise.fresh := link[n][l].upfresh;
      DropLine(n, l);
    elsif ctl[n][l].rld = LM then
      ctl[n][l].wb.kind := WWb;
      ctl[n][l].wb.ph := WPutM;
      ctl[n][l].wb.fresh := link[n][l].upfresh;
      ctl[n][l].wb.served := false;
      ctl[n][l].rld := LNone;
      SendReq(MPutM, n, l, link[n][l].upfresh);
    elsif ctl[n][l].rld = LS | ctl[n][l].rld = LAlloc then
      error "writeback of a line not held modified";
    else
      cover "writeback after the snoop answer dropped the line" true;
    endif;
    PushCmp(n, l, CWbDone, false);
    link[n][l].up := QNone;
    link[n][l].upfresh := false;
  end;

  rule "rrt accepts evict"
    link[n][l].up = QEv & link[n][l].downs < READS
  ==>
  begin
    if ctl[n][l].e.kind != ENone then
      error "evict beside a request entry";
    endif;
    if ctl[n][l].rld = LM & !ctl[n][l].mark then
      error "evict of a modified line";
    endif;
    if ctl[n][l].wb.kind = WRecall & ctl[n][l].wb.ph = WSnoopWait then
      ClearWb(ctl[n][l].wb);
    endif;
    if ctl[n][l].rld = LS | ctl[n][l].rld = LM then
      ctl[n][l].rld := LNone;
    endif;
    PushCmp(n, l, CEvDone, false);
    link[n][l].up := QNone;
  end;

  -- a recall snoops only after every CompAck of the line has come back
  rule "recall snoops socket"
    ctl[n][l].wb.kind = WRecall & ctl[n][l].wb.ph = WSnoopWait
    & link[n][l].snp = SnNone & !DataPending(n, l) & ctl[n][l].ise.ph = INone
  ==>
  begin
    link[n][l].snp := SnInv;
    ctl[n][l].wb.ph := WSnoop;
  end;

  rule "recall takes snoop answer"
    ctl[n][l].wb.kind = WRecall & ctl[n][l].wb.ph = WSnoop & link[n][l].rsp != RNone
  ==>
  begin
    switch link[n][l].rsp
    case RDataI:
      cover "recall of a modified line" true;
      ctl[n][l].wb.ph := WPutM;
      ctl[n][l].wb.fresh := link[n][l].rspfresh;
      ctl[n][l].wb.served := false;
      ctl[n][l].wb.held := false;
      SendReq(MPutM, n, l, link[n][l].rspfresh);
    case RI:
      if ctl[n][l].wb.held then
        ctl[n][l].wb.ph := WPutM;
        ctl[n][l].wb.held := false;
        SendReq(MPutM, n, l, ctl[n][l].wb.fresh);
      else
        ClearWb(ctl[n][l].wb);
      endif;
    else
      error "recall snoop answered without giving up the line";
    endswitch;
    link[n][l].rsp := RNone;
    link[n][l].rspfresh := false;
  end;

  -- send one deferred response; the last one frees the entry
  rule "rrt sends deferred response"
    ctl[n][l].e.kind != ENone & ctl[n][l].e.got != GNone
    & ctl[n][l].e.acks = ctl[n][l].e.need & link[n][l].downs < READS
  ==>
  var last: boolean;
  begin
    last := true;
    if ctl[n][l].e.kind = ERd then
      if ctl[n][l].e.inv then
        cover "use-once grant" true;
        cover "use-once grant after a shared one" ctl[n][l].e.reads < 2 & READS = 2 & sock[n][l].reads = 2;
        PushCmp(n, l, CDataI, ctl[n][l].e.fresh);
      else
        PushCmp(n, l, CDataS, ctl[n][l].e.fresh);
        if ctl[n][l].rld = LAlloc then
          ctl[n][l].rld := LS;
        endif;
      endif;
      ctl[n][l].e.reads := ctl[n][l].e.reads - 1;
      last := ctl[n][l].e.reads = 0;
    elsif ctl[n][l].e.got = GGrant then
      PushCmp(n, l, CGrantM, false);
      ctl[n][l].rld := LM;
    else
      PushCmp(n, l, CDataM, ctl[n][l].e.fresh);
      ctl[n][l].rld := LM;
    endif;
    if last then
      if ctl[n][l].rld = LAlloc then
        ctl[n][l].rld := LNone;
      endif;
      if ctl[n][l].e.park != FNone then
        if ctl[n][l].ise.ph != INone then
          error "parked forward meets a busy snoop engine";
        endif;
        ctl[n][l].ise.ph := IWait;
        ctl[n][l].mark := true;
        ctl[n][l].ise.kind := ctl[n][l].e.park;
        ctl[n][l].ise.toHome := ctl[n][l].e.parkHome;
        if !ctl[n][l].e.parkHome then
          ctl[n][l].ise.target := ctl[n][l].e.parkTo;
        endif;
      endif;
      ClearEntry(ctl[n][l].e);
    endif;
  end;

endruleset;

------------------------------------------------------------------------
-- Requester side: responses from the fabric

ruleset n: Node; l: Line; op: RspOp; f: boolean; a: Acks do
  rule "node takes response"
    rspnode[n][l][op][f][a] > 0
  ==>
  begin
    rspnode[n][l][op][f][a] := rspnode[n][l][op][f][a] - 1;
    switch op
    case MDataS:
      if ctl[n][l].e.kind != ERd | ctl[n][l].e.got != GNone then
        error "DataS without a waiting read entry";
      endif;
      ctl[n][l].e.got := GS;
      ctl[n][l].e.fresh := f;
      ctl[n][l].e.need := 0;
    case MDataM:
      if (ctl[n][l].e.kind != EOwn & ctl[n][l].e.kind != EUpg) | ctl[n][l].e.got != GNone then
        error "DataM without a waiting ownership entry";
      endif;
      ctl[n][l].e.got := GM;
      ctl[n][l].e.fresh := f;
      ctl[n][l].e.need := a;
      if ctl[n][l].e.acks > a then
        error "more acks than the grant counts";
      endif;
    case MGrantM:
      if ctl[n][l].e.kind != EUpg | !ctl[n][l].e.sentUpg | ctl[n][l].e.got != GNone then
        error "GrantM without a waiting upgrade";
      endif;
      if ctl[n][l].e.inv then
        error "GrantM without data after the upgrade's copy was invalidated";
      endif;
      ctl[n][l].e.got := GGrant;
      ctl[n][l].e.need := a;
      if ctl[n][l].e.acks > a then
        error "more acks than the grant counts";
      endif;
    case MInvAck:
      if ctl[n][l].e.kind != EOwn & ctl[n][l].e.kind != EUpg then
        error "InvAck without an ownership entry";
      endif;
      if ctl[n][l].e.got != GNone & ctl[n][l].e.acks >= ctl[n][l].e.need then
        error "unexpected InvAck";
      endif;
      ctl[n][l].e.acks := ctl[n][l].e.acks + 1;
    case MWbAck, MWbAckStale:
      if ctl[n][l].wb.kind = WNone | ctl[n][l].wb.ph != WPutM then
        error "WbAck without a PutM";
      endif;
      if op = MWbAck then
        if ctl[n][l].wb.served then
          error "WbAck from the owner after a forward was served";
        endif;
        ClearWb(ctl[n][l].wb);
      elsif ctl[n][l].wb.served then
        cover "stale WbAck after the forward" true;
        ClearWb(ctl[n][l].wb);
      else
        cover "stale WbAck before the forward" true;
        ctl[n][l].wb.ph := WStale;
      endif;
    else
      error "response type not expected at a node";
    endswitch;
  end;
endruleset;

------------------------------------------------------------------------
-- Incoming snoop engine

-- serve a forward from a writeback or recall buffer
procedure ServeFromBuffer(n: Node; l: Line; op: Fwd; toHome: boolean; target: Node);
var f: boolean;
begin
  f := ctl[n][l].wb.fresh;
  cover "forward served from a writeback buffer" ctl[n][l].wb.kind = WWb;
  cover "forward served from a recall buffer" ctl[n][l].wb.kind = WRecall;
  if op = FRdS then
    if toHome then
      SendRspHome(MHomeData, l, f);
    else
      SendRspNode(MDataS, target, l, f, 0);
      SendRspHome(MHomeData, l, f);
    endif;
  else
    if toHome then
      SendRspHome(MHomeData, l, f);
    else
      SendRspNode(MDataM, target, l, f, 0);
    endif;
  endif;
  if ctl[n][l].wb.ph = WStale then
    ClearWb(ctl[n][l].wb);
  else
    if ctl[n][l].wb.served then
      error "second forward served from one writeback";
    endif;
    ctl[n][l].wb.served := true;
  endif;
end;

-- a forward or Inv as the snoop engine sees it
procedure TakeForward(n: Node; l: Line; op: Fwd; toHome: boolean; target: Node);
begin
    if op = FInv then
      -- an Inv is never parked
      if ctl[n][l].e.kind != ENone then
        cover "Inv before the grant" ctl[n][l].e.got = GNone;
        cover "Inv between grant and deferred response" ctl[n][l].e.got != GNone;
        ctl[n][l].e.inv := true;
      endif;
      if ctl[n][l].rld = LM then
        error "Inv to the owner of a line";
      elsif ctl[n][l].rld = LS then
        ctl[n][l].ise.ph := IWait;
        ctl[n][l].mark := true;
        ctl[n][l].ise.kind := FInv;
        ctl[n][l].ise.toHome := toHome;
        if !toHome then
          ctl[n][l].ise.target := target;
        endif;
      else
        SendAck(toHome, target, l);
      endif;
    elsif ctl[n][l].wb.kind != WNone then
      -- writeback and recall entries are matched before request entries
      ServeFromBuffer(n, l, op, toHome, target);
    elsif ctl[n][l].e.kind != ENone then
      if ctl[n][l].e.kind = ERd then
        error "forward to a node waiting for a read";
      endif;
      if ctl[n][l].e.park != FNone then
        error "second forward parked in one entry";
      endif;
      cover "forward parked in a waiting entry" true;
      ctl[n][l].e.park := op;
      ctl[n][l].e.parkHome := toHome;
      if !toHome then
        ctl[n][l].e.parkTo := target;
      endif;
    else
      -- mark the line before waiting, so a crossing writeback is caught
      ctl[n][l].ise.ph := IWait;
      ctl[n][l].mark := true;
      ctl[n][l].ise.kind := op;
      ctl[n][l].ise.toHome := toHome;
      if !toHome then
        ctl[n][l].ise.target := target;
      endif;
    endif;
end;

function ForwardReady(n: Node; l: Line): boolean;
begin
  return ctl[n][l].ise.ph = INone
         & !(ctl[n][l].wb.kind = WRecall
             & (ctl[n][l].wb.ph = WSnoopWait | ctl[n][l].wb.ph = WSnoop));
end;

ruleset n: Node; l: Line; op: Fwd; t: Node do
  rule "snoop engine takes forward or Inv"
    fwdnode[n][l][op][t] > 0 & ForwardReady(n, l)
  ==>
  begin
    fwdnode[n][l][op][t] := fwdnode[n][l][op][t] - 1;
    TakeForward(n, l, op, false, t);
  end;
endruleset;

ruleset n: Node; l: Line; op: Fwd do
  rule "snoop engine takes home forward or Inv"
    fwdhome[n][l][op] > 0 & ForwardReady(n, l)
  ==>
  var t: Node;
  begin
    fwdhome[n][l][op] := fwdhome[n][l][op] - 1;
    undefine t;
    TakeForward(n, l, op, true, t);
  end;
endruleset;

ruleset n: Node; l: Line do

  -- snoop only after the CompAck of every completion of the line
  rule "snoop engine snoops socket"
    ctl[n][l].ise.ph = IWait & link[n][l].snp = SnNone & !DataPending(n, l)
    & link[n][l].rsp = RNone
  ==>
  begin
    if ctl[n][l].ise.kind = FRdS then
      link[n][l].snp := SnData;
    else
      link[n][l].snp := SnInv;
    endif;
    ctl[n][l].ise.ph := ISnoop;
  end;

  rule "snoop engine takes snoop answer"
    ctl[n][l].ise.ph = ISnoop & link[n][l].rsp != RNone
  ==>
  var r: SnpRsp;
      f: boolean;
  begin
    r := link[n][l].rsp;
    f := link[n][l].rspfresh;
    if r = RI & ctl[n][l].ise.held then
      r := RDataI;
      f := ctl[n][l].ise.fresh;
    endif;
    link[n][l].rsp := RNone;
    link[n][l].rspfresh := false;
    ctl[n][l].mark := false;
    switch ctl[n][l].ise.kind
    case FInv:
      if r != RI then
        error "Inv snoop answered with data or a kept copy";
      endif;
      SendAck(ctl[n][l].ise.toHome, ctl[n][l].ise.target, l);
      DropLine(n, l);
    case FRdS:
      if r = RDataS then
        -- an evict that overtook this answer has already dropped the line
        if ctl[n][l].rld = LM then
          ctl[n][l].rld := LS;
        endif;
      elsif r = RDataI then
        DropLine(n, l);
      else
        error "forward found no data at the owner";
      endif;
      if ctl[n][l].ise.toHome then
        SendRspHome(MHomeData, l, f);
      else
        SendRspNode(MDataS, ctl[n][l].ise.target, l, f, 0);
        SendRspHome(MHomeData, l, f);
      endif;
    case FRdO:
      if r != RDataI then
        error "forward for ownership found no data at the owner";
      endif;
      DropLine(n, l);
      if ctl[n][l].ise.toHome then
        SendRspHome(MHomeData, l, f);
      else
        SendRspNode(MDataM, ctl[n][l].ise.target, l, f, 0);
      endif;
    endswitch;
    ClearIse(ctl[n][l].ise);
  end;

endruleset;

------------------------------------------------------------------------
-- Home socket: memory, local cores, and the controller as one caching agent

ruleset l: Line do

  rule "local read from memory"
    home[l].lst = CI & home[l].lreq = XNone & home[l].cp != CM
    & ops < OPS
  ==>
  begin
    ops := ops + 1;
    assert home[l].mem "local read found stale memory";
    home[l].lst := CS;
    home[l].lfresh := home[l].mem;
  end;

  -- the socket snoops a line only after the CompAck of its own completion
  rule "local read snoops controller"
    home[l].lst = CI & home[l].lreq = XNone & home[l].cp = CM
    & home[l].snp = SnNone & home[l].ackwait = 0
    & ops < OPS
  ==>
  begin
    ops := ops + 1;
    home[l].snp := SnData;
    home[l].lreq := XRd;
  end;

  rule "local write from memory"
    home[l].lst != CM & home[l].lreq = XNone & home[l].cp = CI
    & ops < OPS
  ==>
  begin
    ops := ops + 1;
    if home[l].lst = CI then
      assert home[l].mem "local write found stale memory";
    endif;
    NewWrite(l);
    home[l].lst := CM;
    home[l].lfresh := true;
  end;

  rule "local write snoops controller"
    home[l].lst != CM & home[l].lreq = XNone & home[l].cp != CI
    & home[l].snp = SnNone & home[l].ackwait = 0
    & ops < OPS
  ==>
  begin
    ops := ops + 1;
    home[l].snp := SnInv;
    home[l].lreq := XWr;
  end;

  rule "local evict"
    home[l].lst != CI & home[l].lreq = XNone
  ==>
  begin
    if home[l].lst = CM then
      home[l].mem := home[l].lfresh;
    endif;
    home[l].lst := CI;
    home[l].lfresh := false;
  end;

  rule "home socket takes snoop answer"
    home[l].rsp != RNone
  ==>
  var r: SnpRsp;
      f: boolean;
  begin
    r := home[l].rsp;
    f := home[l].rspfresh;
    home[l].rsp := RNone;
    home[l].rspfresh := false;
    if home[l].lreq = XNone then
      error "snoop answer without a snoop";
    endif;
    if r = RDataI | r = RDataS then
      -- the answer to a snoop that met an applied writeback repeats its data
      if home[l].cp != CM then
        assert f = home[l].mem "data answer differs from the written-back line";
      endif;
      home[l].mem := f;
    elsif home[l].cp = CM then
      error "owner answered a snoop without data";
    endif;
    if r = RS | r = RDataS then
      if home[l].lreq = XWr then
        error "SnpInv answered with a kept copy";
      endif;
      home[l].cp := CS;
    else
      home[l].cp := CI;
    endif;
    assert home[l].mem "local request completed with stale data";
    home[l].lfresh := home[l].mem;
    if home[l].lreq = XRd then
      home[l].lst := CS;
    else
      NewWrite(l);
      home[l].lst := CM;
      home[l].lfresh := true;
    endif;
    home[l].lreq := XNone;
  end;

  -- the socket holds a controller read while its own snoop is open
  rule "home socket serves controller request"
    home[l].down != HNone & home[l].up = KNone
    & ((home[l].down = HRdS | home[l].down = HRdO)
       -> (home[l].lreq = XNone & home[l].ackwait < READS))
  ==>
  begin
    switch home[l].down
    case HRdS:
      if home[l].cp = CM then
        error "controller reads a line it owns";
      endif;
      if home[l].lst = CM then
        home[l].mem := home[l].lfresh;
        home[l].lst := CS;
      endif;
      home[l].cp := CS;
      home[l].up := KDataS;
      home[l].upfresh := home[l].mem;
      home[l].ackwait := home[l].ackwait + 1;
    case HRdO:
      if home[l].cp = CM then
        error "controller reads for ownership a line it owns";
      endif;
      if home[l].lst = CM then
        home[l].mem := home[l].lfresh;
      endif;
      home[l].lst := CI;
      home[l].lfresh := false;
      home[l].cp := CM;
      home[l].up := KDataM;
      home[l].upfresh := home[l].mem;
      home[l].ackwait := home[l].ackwait + 1;
    case HWbS, HWbI:
      -- a writeback is applied only while the controller is the recorded owner
      -- the home answers no snoop of the line while its write is outstanding
      cover "writeback applied with a snoop open" home[l].cp = CM & home[l].lreq != XNone;
      assert home[l].cp = CM "home writeback reaches the socket after a data answer";
      if home[l].cp = CM then
        home[l].mem := home[l].downfresh;
        if home[l].down = HWbS then
          home[l].cp := CS;
        else
          home[l].cp := CI;
        endif;
      endif;
      home[l].up := KWbDone;
      home[l].upfresh := false;
    endswitch;
    home[l].down := HNone;
    home[l].downfresh := false;
  end;

endruleset;

------------------------------------------------------------------------
-- Home tracker

-- invalidate every listed sharer with the home as the ack target
procedure InvAllToHome(l: Line; var count: Acks);
begin
  count := 0;
  for n: Node do
    if home[l].dir.sh[n] then
      SendFwdHome(FInv, n, l);
      count := count + 1;
    endif;
  endfor;
end;

procedure AnswerSocket(l: Line; r: SnpRsp; f: boolean);
begin
  assert home[l].rsp = RNone "snoop answer channel busy";
  home[l].rsp := r;
  home[l].rspfresh := f;
end;

procedure FinishSnoop(l: Line);
begin
  ClearSnoop(home[l].se);
  ReleaseWay(l);
end;

procedure FinishActive(l: Line);
begin
  ClearActive(home[l].ae);
  ReleaseWay(l);
end;

-- a socket snoop served from the state the home holds now
procedure ServeSnoop(l: Line);
var c: Acks;
    f: boolean;
    held: boolean;
begin
  held := home[l].ae.kind != ANone & home[l].ae.ph = AWrite;
  if home[l].ae.kind != ANone & home[l].ae.ph = AWbSent then
    error "snoop served beside a socket write already sent";
  endif;
  if held then
    f := home[l].ae.fresh;
    -- the waiting snoop takes the data and the socket write is dropped
    ClearActive(home[l].ae);
    if home[l].dir.st = DFresh & home[l].se.kind = SInv then
      InvAllToHome(l, c);
      home[l].se.ph := SAcks;
      home[l].se.acks := c;
      home[l].se.fresh := f;
      home[l].se.hasData := true;
    elsif home[l].dir.st = DFresh then
      AnswerSocket(l, RDataS, f);
      FinishSnoop(l);
    elsif home[l].dir.st = DHome then
      AnswerSocket(l, RDataI, f);
      FinishSnoop(l);
    else
      error "held data for a GONE line";
    endif;
  else
    switch home[l].dir.st
    case DHome:
      AnswerSocket(l, RI, false);
      FinishSnoop(l);
    case DFresh:
      if home[l].se.kind = SData then
        AnswerSocket(l, RS, false);
        FinishSnoop(l);
      else
        InvAllToHome(l, c);
        home[l].se.ph := SAcks;
        home[l].se.acks := c;
        home[l].se.hasData := false;
      endif;
    case DGone:
      if home[l].se.kind = SData then
        SendFwdHome(FRdS, home[l].dir.own, l);
      else
        SendFwdHome(FRdO, home[l].dir.own, l);
      endif;
      home[l].se.ph := SRecall;
    endswitch;
  endif;
end;

function WaitsOnFabric(l: Line): boolean;
begin
  return home[l].ae.ph = AFwd | home[l].ae.ph = AAcks;
end;

procedure CompleteSnoopAcks(l: Line);
begin
  ClearDir(home[l].dir);
  if home[l].se.hasData then
    AnswerSocket(l, RDataI, home[l].se.fresh);
  else
    AnswerSocket(l, RI, false);
  endif;
  FinishSnoop(l);
end;

-- move an idle exported line into the eviction buffer and free its way
procedure StartEviction(o: Line);
var c: Acks;
begin
  cover "eviction with back-invalidation" home[o].dir.st = DFresh;
  cover "eviction with recall" home[o].dir.st = DGone;
  home[o].way := false;
  ClearActive(home[o].ae);
  home[o].ae.kind := AEvict;
  if home[o].dir.st = DFresh then
    InvAllToHome(o, c);
    home[o].ae.ph := AAcks;
    home[o].ae.acks := c;
  elsif home[o].dir.st = DGone then
    SendFwdHome(FRdO, home[o].dir.own, o);
    home[o].ae.ph := AFwd;
  else
    error "eviction of a HOME line";
  endif;
end;

function EvictionBusy(): boolean;
begin
  for o: Line do
    if home[o].ae.kind = AEvict then
      return true;
    endif;
  endfor;
  return false;
end;

-- allocation of lines outside the model can evict any idle exported line
ruleset l: Line do
  rule "export directory evicts idle line"
    home[l].way & !HomeBusy(l) & home[l].dir.st != DHome & !EvictionBusy()
  ==>
  begin
    StartEviction(l);
  end;
endruleset;

function RequestReady(l: Line; op: ReqOp): boolean;
begin
  if HomeBusy(l) then
    return false;
  endif;
  if op = MPutM | home[l].dir.st = DGone then
    return true;
  endif;
  return home[l].down = HNone;
end;

ruleset r: Node; l: Line; op: ReqOp; f: boolean do
  rule "home accepts request"
    reqnet[r][l][op][f] > 0 & RequestReady(l, op)
  ==>
  begin
    reqnet[r][l][op][f] := reqnet[r][l][op][f] - 1;
    if op = MPutM then
      if home[l].dir.st = DGone & home[l].dir.own = r then
        ClearDir(home[l].dir);
        home[l].ae.kind := APut;
        home[l].ae.ph := AWrite;
        home[l].ae.fresh := f;
        home[l].ae.toShared := false;
        SendRspNode(MWbAck, r, l, false, 0);
      else
        SendRspNode(MWbAckStale, r, l, false, 0);
      endif;
    elsif home[l].dir.st = DGone then
      if home[l].dir.own = r then
        error "request from the recorded owner";
      endif;
      if op = MRdS then
        SendFwdNode(FRdS, home[l].dir.own, l, r);
        home[l].ae.kind := ARd;
        home[l].ae.ph := AFwd;
        home[l].ae.req := r;
      else
        -- the home is done once the forward is sent
        SendFwdNode(FRdO, home[l].dir.own, l, r);
        home[l].dir.own := r;
      endif;
    else
      home[l].way := true;
      home[l].ae.req := r;
      home[l].ae.ph := ASock;
      if op = MRdS then
        home[l].ae.kind := ARd;
        home[l].down := HRdS;
      elsif op = MRdO then
        home[l].ae.kind := AOwn;
        home[l].down := HRdO;
      else
        home[l].ae.kind := AUpg;
        home[l].down := HRdO;
      endif;
    endif;
  end;
endruleset;

ruleset l: Line do

  -- grants and Invs go out once the socket has answered
  rule "home takes socket completion"
    home[l].up = KDataS | home[l].up = KDataM
  ==>
  var r: Node;
      f: boolean;
      c: Acks;
      listed: boolean;
  begin
    if home[l].ae.kind = ANone | home[l].ae.ph != ASock then
      error "socket completion without a waiting entry";
    endif;
    f := home[l].upfresh;
    home[l].up := KNone;
    home[l].upfresh := false;
    home[l].ackwait := home[l].ackwait - 1;
    r := home[l].ae.req;
    switch home[l].ae.kind
    case ARd:
      SendRspNode(MDataS, r, l, f, 0);
      home[l].dir.st := DFresh;
      home[l].dir.sh[r] := true;
    case AOwn, AUpg:
      listed := home[l].dir.st = DFresh & home[l].dir.sh[r];
      c := 0;
      if home[l].dir.st = DFresh then
        for n: Node do
          if home[l].dir.sh[n] & n != r then
            SendFwdNode(FInv, n, l, r);
            c := c + 1;
          endif;
        endfor;
      endif;
      cover "upgrade of an unlisted requester gets data" home[l].ae.kind = AUpg & !listed;
      if home[l].ae.kind = AUpg & listed then
        cover "GrantM with an Inv" c > 0;
        SendRspNode(MGrantM, r, l, false, c);
      else
        SendRspNode(MDataM, r, l, f, c);
      endif;
      ClearDir(home[l].dir);
      home[l].dir.st := DGone;
      home[l].dir.own := r;
    else
      error "socket data for an entry that did not ask";
    endswitch;
    FinishActive(l);
  end;

  rule "home takes writeback completion"
    home[l].up = KWbDone
  ==>
  begin
    if home[l].ae.kind = ANone | home[l].ae.ph != AWbSent then
      error "writeback completion without a writeback";
    endif;
    home[l].up := KNone;
    FinishActive(l);
  end;

  -- a waiting snoop is served before the entry's own socket write
  rule "home writes socket"
    home[l].ae.kind != ANone & home[l].ae.ph = AWrite
    & (home[l].se.kind = SNone -> home[l].down = HNone)
  ==>
  begin
    if home[l].se.kind != SNone then
      if home[l].se.ph != SWait then
        error "snoop in service beside a pending socket write";
      endif;
      cover "waiting snoop served before the socket write" true;
      ServeSnoop(l);
    else
      if home[l].ae.toShared then
        home[l].down := HWbS;
      else
        home[l].down := HWbI;
      endif;
      home[l].downfresh := home[l].ae.fresh;
      home[l].ae.ph := AWbSent;
    endif;
  end;

  rule "home takes socket snoop"
    home[l].snp != SnNone & home[l].se.kind = SNone
  ==>
  begin
    if home[l].snp = SnInv then
      home[l].se.kind := SInv;
    else
      home[l].se.kind := SData;
    endif;
    home[l].snp := SnNone;
    home[l].se.ph := SWait;
    -- a snoop waits behind an entry that waits on the fabric alone, and
    -- behind a socket write already sent until the socket completes it
    cover "snoop beside a socket request" home[l].ae.kind != ANone & home[l].ae.ph = ASock;
    cover "snoop waits for a socket write sent" home[l].ae.kind != ANone & home[l].ae.ph = AWbSent;
    cover "snoop waits on the fabric" home[l].ae.kind != ANone & WaitsOnFabric(l);
    if !(home[l].ae.kind != ANone & (WaitsOnFabric(l) | home[l].ae.ph = AWbSent)) then
      ServeSnoop(l);
    endif;
  end;

  rule "home serves waiting snoop"
    home[l].se.kind != SNone & home[l].se.ph = SWait & home[l].ae.kind = ANone
  ==>
  begin
    ServeSnoop(l);
  end;

endruleset;

ruleset l: Line; op: HomeRspOp; f: boolean do
  rule "home takes response"
    rsphome[l][op][f] > 0
  ==>
  begin
    rsphome[l][op][f] := rsphome[l][op][f] - 1;
    switch op
    case MHomeAck:
      if home[l].se.kind != SNone & home[l].se.ph = SAcks then
        home[l].se.acks := home[l].se.acks - 1;
        if home[l].se.acks = 0 then
          CompleteSnoopAcks(l);
        endif;
      elsif home[l].ae.kind = AEvict & home[l].ae.ph = AAcks then
        home[l].ae.acks := home[l].ae.acks - 1;
        if home[l].ae.acks = 0 then
          ClearDir(home[l].dir);
          FinishActive(l);
        endif;
      else
        error "InvAck at the home without a waiting entry";
      endif;
    case MHomeData:
      if home[l].se.kind != SNone & home[l].se.ph = SRecall then
        if home[l].se.kind = SData then
          home[l].dir.sh[home[l].dir.own] := true;
          undefine home[l].dir.own;
          home[l].dir.st := DFresh;
          AnswerSocket(l, RDataS, f);
        else
          ClearDir(home[l].dir);
          AnswerSocket(l, RDataI, f);
        endif;
        FinishSnoop(l);
      elsif home[l].ae.kind = ARd & home[l].ae.ph = AFwd then
        home[l].dir.sh[home[l].dir.own] := true;
        home[l].dir.sh[home[l].ae.req] := true;
        undefine home[l].dir.own;
        home[l].dir.st := DFresh;
        home[l].ae.fresh := f;
        home[l].ae.toShared := true;
        home[l].ae.ph := AWrite;
      elsif home[l].ae.kind = AEvict & home[l].ae.ph = AFwd then
        ClearDir(home[l].dir);
        home[l].ae.fresh := f;
        home[l].ae.toShared := false;
        home[l].ae.ph := AWrite;
      else
        error "owner data at the home without a waiting entry";
      endif;
    else
      error "response type not expected at the home";
    endswitch;
  end;
endruleset;

------------------------------------------------------------------------
-- Start

startstate
begin
  ops := 0;
  for n: Node do
    for l: Line do
      undefine sock[n][l];
      sock[n][l].st := CI;
      sock[n][l].fresh := false;
      sock[n][l].req := QNone;
      sock[n][l].reads := 0;
      for r: ReadIndex do
        sock[n][l].late[r] := false;
      endfor;
      sock[n][l].wbfresh := false;

      link[n][l].up := QNone;
      link[n][l].upreads := 0;
      link[n][l].upfresh := false;
      for r: ReadIndex do
        link[n][l].down[r].kind := CDataS;
        link[n][l].down[r].fresh := false;
      endfor;
      link[n][l].downs := 0;
      link[n][l].snp := SnNone;
      link[n][l].rsp := RNone;
      link[n][l].rspfresh := false;

      ClearEntry(ctl[n][l].e);
      ClearWb(ctl[n][l].wb);
      ctl[n][l].rld := LNone;
      ctl[n][l].mark := false;
      ClearIse(ctl[n][l].ise);
    endfor;
  endfor;
  for l: Line do
    ClearDir(home[l].dir);
    home[l].way := false;
    ClearActive(home[l].ae);
    ClearSnoop(home[l].se);
    home[l].down := HNone;
    home[l].downfresh := false;
    home[l].up := KNone;
    home[l].upfresh := false;
    home[l].snp := SnNone;
    home[l].rsp := RNone;
    home[l].rspfresh := false;
    home[l].mem := true;
    home[l].lst := CI;
    home[l].lfresh := false;
    home[l].cp := CI;
    home[l].lreq := XNone;
    home[l].ackwait := 0;
  endfor;
  clear reqnet;
  clear fwdhome;
  clear fwdnode;
  clear rspnode;
  clear rsphome;
end;

------------------------------------------------------------------------
-- Properties

-- one writer or many readers per line, over every socket
invariant "one writer or many readers"
  forall l: Line do
    (home[l].lst = CM ->
       forall n: Node do sock[n][l].st = CI endforall)
    & forall n: Node do
        sock[n][l].st = CM ->
          (home[l].lst = CI
           & forall o: Node do o = n | sock[o][l].st = CI endforall)
      endforall
  endforall;

-- every cached copy holds the newest write
invariant "cached copies are current"
  forall l: Line do
    (home[l].lst != CI -> home[l].lfresh)
    & forall n: Node do sock[n][l].st != CI -> sock[n][l].fresh endforall
  endforall;

-- memory is current whenever nobody may hold a newer copy
invariant "memory current when unowned"
  forall l: Line do
    (home[l].lst != CM & home[l].cp != CM & home[l].lreq = XNone & home[l].down = HNone
     & home[l].rsp = RNone)
      -> home[l].mem
  endforall;

-- a line that is exported has a way or is draining through the eviction buffer
invariant "exported lines are tracked"
  forall l: Line do
    home[l].dir.st != DHome -> (home[l].way | home[l].ae.kind = AEvict)
  endforall;

-- the remote-line directory covers every line the socket holds
invariant "RLD inclusive"
  forall n: Node do
    forall l: Line do
      (sock[n][l].st = CS -> (ctl[n][l].rld = LS | ctl[n][l].rld = LM | ctl[n][l].mark | ctl[n][l].wb.kind = WRecall))
      & (sock[n][l].st = CM -> (ctl[n][l].rld = LM | ctl[n][l].mark | ctl[n][l].wb.kind = WRecall))
    endforall
  endforall;

function Quiet(): boolean;
begin
  for n: Node do
    for l: Line do
      if sock[n][l].req != QNone | ctl[n][l].e.kind != ENone | ctl[n][l].wb.kind != WNone
         | ctl[n][l].ise.ph != INone then
        return false;
      endif;
    endfor;
  endfor;
  for l: Line do
    if home[l].ae.kind != ANone | home[l].se.kind != SNone | home[l].lreq != XNone
       | home[l].ackwait > 0 then
      return false;
    endif;
  endfor;
  for n: Node do
    for l: Line do
      for op: ReqOp do
        if reqnet[n][l][op][false] + reqnet[n][l][op][true] > 0 then
          return false;
        endif;
      endfor;
      for op: Fwd do
        if fwdhome[n][l][op] > 0 then
          return false;
        endif;
        for t: Node do
          if fwdnode[n][l][op][t] > 0 then
            return false;
          endif;
        endfor;
      endfor;
      for op: RspOp do
        for a: Acks do
          if rspnode[n][l][op][false][a] + rspnode[n][l][op][true][a] > 0 then
            return false;
          endif;
        endfor;
      endfor;
    endfor;
  endfor;
  for l: Line do
    for op: HomeRspOp do
      if rsphome[l][op][false] + rsphome[l][op][true] > 0 then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

-- the run ends once every request is spent and the machine has drained
rule "run complete"
  ops = OPS & Quiet()
==>
begin
end;

-- from every state the machine can drain every open request
liveness "every request can complete" Quiet();
