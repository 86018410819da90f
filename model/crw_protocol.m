-- =============================================================================
-- crw_protocol.m : home node coherence protocol, message level
-- =============================================================================

const
  NumCaches : 3;
  NumLines  : 2;
  NumGen    : 2;
  MaxReqs   : 3;

  EnableIo         : true;
  EnableUpgrade    : true;
  FillerLine1      : false;
  EnableAtomic     : true;
  EnableEvictClean : true;
  EnableParity     : true;
  EnableAckWait    : true;
  EnableClean      : true;

  -- tracker indices: general pool first, then one each of the other pools
  TrkWb     : NumGen;
  TrkIo     : NumGen + 1;
  TrkVic    : NumGen + 2;
  TrkAck    : NumGen + 3;
  TrkNone   : NumGen + 4;

type
  Cache  : scalarset(NumCaches);
  Line   : 0 .. NumLines - 1;
  Trk    : 0 .. NumGen + 3;
  TrkRef : 0 .. NumGen + 4;
  Count  : 0 .. 2;
  ReqNum : 0 .. 7;

  CState : enum {CI, CS, CE, CO, CM};
  Ver    : enum {VerOld, VerLast};
  CReq   : enum {RqNone, RqReadShared, RqReadUnique, RqCleanUnique, RqAtomic,
                 RqWriteBack, RqEvictClean};
  Pool   : enum {PoolGen, PoolWb};
  SnpOp  : enum {SnpShared, SnpUnique, SnpOnce, SnpInvalidate, SnpMakeInvalid,
                 SnpClean};
  RspOp  : enum {RspComp, RspDbid, RspRetry};
  OwnSt  : enum {OwnNone, OwnUnique, OwnOwned, OwnUnknown};
  TOp    : enum {OpReadShared, OpReadUnique, OpCleanUnique, OpAtomic, OpWriteBack,
                 OpEvictClean, OpReadOnce, OpWriteUnique, OpVictim, OpClean, OpAckWait};
  Phase  : enum {PhReady, PhWbData, PhResp, PhAck, PhIoData, PhEcData};
  IoOp   : enum {IoNone, IoReadOnce, IoWriteUnique};

  -- core side of one line, with its writeback buffer
  CoreLine : record
    st      : CState;
    ver     : Ver;
    req     : CReq;
    retried : boolean;
    wbst    : CState;
    wbver   : Ver;
  end;

  -- message slots, one per kind, destination and line
  ReqMsg : record
    valid   : boolean;
    op      : CReq;
    granted : boolean;
  end;

  SnpMsg : record
    valid : boolean;
    op    : SnpOp;
    copy  : boolean;
    fwd   : boolean;
    toio  : boolean;
    tgt   : Cache;
    htid  : TrkRef;
  end;

  -- idx is the index that the read's CompAck must return
  DatMsg : record
    valid : boolean;
    st    : CState;
    ver   : Ver;
    idx   : TrkRef;
  end;

  RspMsg : record
    valid : boolean;
    op    : RspOp;
    idx   : TrkRef;
  end;

  Entry : record
    valid : boolean;
    line  : Line;
    pres  : array [Cache] of boolean;
    own   : OwnSt;
    owner : Cache;
    perr  : boolean;
  end;

  TrkRec : record
    busy   : boolean;
    rsv    : boolean;
    owed   : boolean;
    op     : TOp;
    line   : Line;
    req    : Cache;
    prev   : TrkRef;
    ph     : Phase;
    pend   : array [Cache] of boolean;
    fwded  : boolean;
    upg    : boolean;
    acked  : boolean;
    hold   : TrkRef;
    gst    : CState;
    dv     : boolean;
    ddirty : boolean;
    dver   : Ver;
    vpres  : array [Cache] of boolean;
    vown   : OwnSt;
    vowner : Cache;
  end;

var
  core   : array [Cache] of array [Line] of CoreLine;
  nreq   : ReqNum;
  held   : array [Cache] of array [Pool] of Count;
  reqnet : array [Cache] of array [Line] of ReqMsg;
  snpnet : array [Cache] of array [Line] of SnpMsg;
  cdat   : array [Cache] of array [Line] of DatMsg;
  crsp   : array [Cache] of array [Line] of RspMsg;
  ack    : array [Cache] of array [Line] of boolean;
  ackidx : array [Cache] of array [Line] of TrkRef;
  ackrsv : boolean;
  grant  : array [Cache] of array [Pool] of Count;
  pendg  : array [Cache] of array [Pool] of Count;
  io     : record op: IoOp; line: Line; data: boolean; comp: boolean; end;
  ioreq  : record valid: boolean; op: IoOp; line: Line; end;
  iodat  : record valid: boolean; fwd: boolean; end;
  iorsp  : RspMsg;
  once   : record valid: boolean; src: Cache; fwded: boolean; end;
  trk    : array [Trk] of TrkRec;
  sf     : Entry;
  home   : array [Line] of Ver;
  filler : Cache;

-- =============================================================================
-- Helpers
-- =============================================================================

function PoolOf(op: CReq): Pool;
begin
  if op = RqWriteBack | op = RqEvictClean then
    return PoolWb;
  end;
  return PoolGen;
end;

function InPool(t: Trk; p: Pool): boolean;
begin
  if p = PoolGen then
    return t < NumGen;
  end;
  return t = TrkWb;
end;

function IsRetryPool(t: Trk): boolean;
begin
  return t < NumGen | t = TrkWb;
end;

function PoolOfTrk(t: Trk): Pool;
begin
  if t = TrkWb then
    return PoolWb;
  end;
  return PoolGen;
end;

function OpOf(r: CReq): TOp;
begin
  switch r
  case RqReadShared:  return OpReadShared;
  case RqReadUnique:  return OpReadUnique;
  case RqCleanUnique: return OpCleanUnique;
  case RqAtomic:      return OpAtomic;
  case RqWriteBack:   return OpWriteBack;
  else                return OpEvictClean;
  end;
end;

function IsRead(op: TOp): boolean;
begin
  return op = OpReadShared | op = OpReadUnique | op = OpCleanUnique;
end;

function HasLine(t: Trk; l: Line): boolean;
begin
  return trk[t].busy & trk[t].line = l;
end;

function HasReq(t: Trk): boolean;
begin
  return trk[t].op != OpReadOnce & trk[t].op != OpWriteUnique & trk[t].op != OpVictim
       & trk[t].op != OpClean;
end;

-- a WriteBack that has sent DBID needs no further tracker, so it counts as passed
function Passed(t: Trk): boolean;
begin
  return trk[t].ph != PhReady;
end;

function Hit(l: Line): boolean;
begin
  return sf.valid & sf.line = l;
end;

function HasOwner(): boolean;
begin
  return sf.own = OwnUnique | sf.own = OwnOwned;
end;

function EntryEmpty(): boolean;
begin
  if !sf.valid then
    return true;
  end;
  if sf.perr | sf.own != OwnNone then
    return false;
  end;
  return forall c: Cache do !sf.pres[c] end;
end;

function OthersPresent(r: Cache): boolean;
begin
  return exists c: Cache do c != r & sf.pres[c] end;
end;

function SumPend(p: Pool): ReqNum;
var n: ReqNum;
begin
  n := 0;
  for c: Cache do
    n := n + pendg[c][p];
  end;
  return n;
end;

function Owed(p: Pool): ReqNum;
var n: ReqNum;
begin
  n := 0;
  for t: Trk do
    if IsRetryPool(t) & PoolOfTrk(t) = p & trk[t].rsv & trk[t].owed then
      n := n + 1;
    end;
  end;
  return n;
end;

function FindFree(p: Pool): TrkRef;
begin
  for t: Trk do
    if InPool(t, p) & !trk[t].busy & !trk[t].rsv then
      return t;
    end;
  end;
  return TrkNone;
end;

function FindRsv(p: Pool): TrkRef;
begin
  for t: Trk do
    if InPool(t, p) & trk[t].rsv & !trk[t].owed then
      return t;
    end;
  end;
  return TrkNone;
end;

-- last entry of a line queue
function Tail(l: Line): TrkRef;
begin
  for t: Trk do
    if HasLine(t, l) & !(exists u: Trk do trk[u].busy & trk[u].prev = t end) then
      return t;
    end;
  end;
  return TrkNone;
end;

function Head(l: Line; skip: Trk): TrkRef;
begin
  for t: Trk do
    if t != skip & HasLine(t, l) & trk[t].prev = TrkNone then
      return t;
    end;
  end;
  return TrkNone;
end;

function NoPend(t: Trk): boolean;
begin
  return forall c: Cache do !trk[t].pend[c] end;
end;


-- where so configured, the second line is only read and dropped, and only by one core
-- that touches no other line
function Full(l: Line): boolean;
begin
  return !FillerLine1 | l = 0;
end;

function Touches(c: Cache; l: Line): boolean;
begin
  return !FillerLine1 | ((c = filler) = (l = 1));
end;

function MayIssue(c: Cache; l: Line): boolean;
begin
  return core[c][l].req = RqNone & nreq < MaxReqs & Touches(c, l);
end;

-- =============================================================================
-- Guards shared by rules and the progress check
-- =============================================================================

function CanDbid(t: Trk): boolean;
begin
  return trk[t].busy & trk[t].prev = TrkNone & trk[t].op = OpWriteBack
       & trk[t].ph = PhReady;
end;

function CanPass(t: Trk): boolean;
begin
  return trk[t].busy & trk[t].prev = TrkNone & trk[t].ph = PhReady
       & trk[t].op != OpWriteBack & trk[t].op != OpVictim & trk[t].op != OpAckWait;
end;

-- the pass needs a filter entry that another line holds, and no victim tracker is free
function Blocked(t: Trk): boolean;
begin
  return IsRead(trk[t].op) & !Hit(trk[t].line) & !EntryEmpty() & trk[TrkVic].busy;
end;

function CanGrant(t: Trk; c: Cache): boolean;
begin
  return IsRetryPool(t) & trk[t].rsv & trk[t].owed & pendg[c][PoolOfTrk(t)] > 0;
end;

-- =============================================================================
-- Procedures
-- =============================================================================

procedure ClearTrk(t: Trk);
begin
  trk[t].busy   := false;
  trk[t].op     := OpReadShared;
  undefine trk[t].line;
  undefine trk[t].req;
  trk[t].prev   := TrkNone;
  trk[t].ph     := PhReady;
  trk[t].fwded  := false;
  trk[t].upg    := false;
  trk[t].acked  := false;
  trk[t].hold   := TrkNone;
  trk[t].gst    := CI;
  trk[t].dv     := false;
  trk[t].ddirty := false;
  trk[t].dver   := VerOld;
  trk[t].vown   := OwnNone;
  undefine trk[t].vowner;
  for c: Cache do
    trk[t].pend[c]  := false;
    trk[t].vpres[c] := false;
  end;
end;

procedure ClearEntry();
begin
  sf.valid := false;
  undefine sf.line;
  sf.own   := OwnNone;
  undefine sf.owner;
  sf.perr  := false;
  for c: Cache do
    sf.pres[c] := false;
  end;
end;

-- parity error action: present in every core, owner unknown, parity good
procedure SafeForm();
begin
  sf.perr := false;
  sf.own  := OwnUnknown;
  undefine sf.owner;
  for c: Cache do
    sf.pres[c] := true;
  end;
end;

procedure SetOnly(r: Cache);
begin
  for c: Cache do
    sf.pres[c] := (c = r);
  end;
  sf.own   := OwnUnique;
  sf.owner := r;
end;

procedure ClearOwner();
begin
  sf.own := OwnNone;
  undefine sf.owner;
end;

procedure CoreIdle(c: Cache; l: Line);
begin
  core[c][l].req := RqNone;
  nreq := nreq - 1;
end;

-- every copy of the line becomes older than the version about to be written
procedure Age(l: Line);
begin
  for c: Cache do
    core[c][l].ver   := VerOld;
    core[c][l].wbver := VerOld;
    cdat[c][l].ver   := VerOld;
  end;
  for t: Trk do
    if HasLine(t, l) then
      trk[t].dver := VerOld;
    end;
  end;
  home[l] := VerOld;
end;

-- the LLC and memory together hold one home copy; clean data never changes it
procedure HomeWrite(l: Line; v: Ver; dirty: boolean);
begin
  if dirty then
    home[l] := v;
  end;
end;

procedure SendSnp(t: Trk; c: Cache; op: SnpOp; copy: boolean; fwd: boolean; toio: boolean);
var l: Line;
begin
  l := trk[t].line;
  assert !snpnet[c][l].valid "two snoops for one core and line";
  snpnet[c][l].valid := true;
  snpnet[c][l].op    := op;
  snpnet[c][l].copy  := copy;
  snpnet[c][l].fwd   := fwd;
  snpnet[c][l].toio  := toio;
  if fwd & !toio then
    snpnet[c][l].tgt  := trk[t].req;
    snpnet[c][l].htid := t;
  end;
  trk[t].pend[c] := true;
end;

procedure SendDat(c: Cache; l: Line; st: CState; v: Ver; idx: TrkRef);
begin
  assert !cdat[c][l].valid "two CompData for one core and line";
  cdat[c][l].valid := true;
  cdat[c][l].st    := st;
  cdat[c][l].ver   := v;
  cdat[c][l].idx   := idx;
end;

procedure SendRsp(c: Cache; l: Line; op: RspOp);
begin
  assert !crsp[c][l].valid "two responses for one core and line";
  crsp[c][l].valid := true;
  crsp[c][l].op    := op;
end;

procedure SendIoRsp(op: RspOp);
begin
  assert !iorsp.valid "two responses for the I/O bridge";
  iorsp.valid := true;
  iorsp.op    := op;
end;

procedure SendReq(c: Cache; l: Line; granted: boolean);
begin
  assert !reqnet[c][l].valid "two requests for one core and line";
  reqnet[c][l].valid   := true;
  reqnet[c][l].op      := core[c][l].req;
  reqnet[c][l].granted := granted;
end;

-- a victim tracker snoops every holder it took over as soon as it heads its queue
procedure StartVictim();
begin
  for c: Cache do
    if trk[TrkVic].vown = OwnUnknown | trk[TrkVic].vpres[c] then
      SendSnp(TrkVic, c, SnpInvalidate, false, false, false);
    end;
  end;
  trk[TrkVic].ph := PhResp;
end;

-- free a tracker, start its successor, and reserve it for a pending Grant
procedure Complete(t: Trk);
var p: Pool;
    v: boolean;
begin
  v := false;
  for u: Trk do
    if trk[u].busy & trk[u].prev = t then
      trk[u].prev := TrkNone;
      v := (u = TrkVic & trk[u].op = OpVictim);
    end;
  end;
  if t != TrkAck & trk[t].hold = TrkAck then
    ackrsv := false;
  end;
  ClearTrk(t);
  if v then
    StartVictim();
  end;
  if IsRetryPool(t) then
    p := PoolOfTrk(t);
    if SumPend(p) > Owed(p) then
      trk[t].rsv  := true;
      trk[t].owed := true;
    end;
  end;
end;

-- a victim-pool tracker goes directly behind the line's passed tracker, or at the head
-- of its queue, so it never waits for a tracker that still needs a victim tracker
procedure PlaceVictimPool(l: Line);
var h: TrkRef;
begin
  h := Head(l, TrkVic);
  if h != TrkNone & Passed(h) then
    for u: Trk do
      if u != TrkVic & trk[u].busy & trk[u].prev = h then
        trk[u].prev := TrkVic;
      end;
    end;
    trk[TrkVic].prev := h;
    cover "[two_lines] victim-pool tracker placed behind a passed tracker" true;
  else
    cover "[two_lines] victim-pool tracker placed ahead of an unpassed tracker" h != TrkNone;
    if h != TrkNone then
      trk[h].prev := TrkVic;
    end;
    trk[TrkVic].prev := TrkNone;
  end;
end;

-- filter victim: takes over the entry and back-invalidates its holders
procedure HandToVictim();
var l: Line;
    h: TrkRef;
begin
  assert !trk[TrkVic].busy "victim tracker taken twice";
  l := sf.line;
  ClearTrk(TrkVic);
  trk[TrkVic].busy := true;
  trk[TrkVic].op   := OpVictim;
  trk[TrkVic].line := l;
  trk[TrkVic].ph   := PhReady;
  trk[TrkVic].vown := sf.own;
  if HasOwner() then
    trk[TrkVic].vowner := sf.owner;
  end;
  for c: Cache do
    trk[TrkVic].vpres[c] := sf.pres[c];
  end;
  PlaceVictimPool(l);
  ClearEntry();
  if trk[TrkVic].prev = TrkNone then
    StartVictim();
  end;
end;

-- snoop answers are all in: place collected data and answer the requester
procedure Resolve(t: Trk);
var l: Line;
    r: Cache;
begin
  l := trk[t].line;
  if HasReq(t) then
    r := trk[t].req;
  end;
  if trk[t].dv then
    HomeWrite(l, trk[t].dver, trk[t].ddirty);
    trk[t].dv     := false;
    trk[t].ddirty := false;
    trk[t].dver   := VerOld;
  end;

  switch trk[t].op
  case OpReadShared, OpReadUnique, OpCleanUnique:
    if trk[t].upg then
      SendRsp(r, l, RspComp);
      crsp[r][l].idx := trk[t].hold;
    elsif !trk[t].fwded then
      SendDat(r, l, trk[t].gst, home[l], trk[t].hold);
    end;
    trk[t].ph := PhAck;
    if trk[t].acked then
      Complete(t);
    end;

  case OpAtomic:
    assert home[l] = VerLast "atomic operand is not the last write";
    Age(l);
    HomeWrite(l, VerLast, true);
    SendDat(r, l, CI, VerOld, t);
    Complete(t);

  case OpReadOnce:
    if trk[t].fwded then
      SendIoRsp(RspComp);
    else
      assert home[l] = VerLast "ReadOnce from the home is not the last write";
      assert !iodat.valid "two CompData for the I/O bridge";
      iodat.valid := true;
    end;
    Complete(t);

  case OpWriteUnique:
    SendIoRsp(RspDbid);
    trk[t].ph := PhIoData;

  case OpVictim:
    Complete(t);

  case OpClean:
    nreq := nreq - 1;
    Complete(t);

  else
    error "resolve of a tracker without snoops";
  end;
end;

-- remove a core that gave the line up
procedure Remove(r: Cache);
begin
  sf.pres[r] := false;
  if HasOwner() & sf.owner = r then
    ClearOwner();
  end;
  if EntryEmpty() then
    ClearEntry();
  end;
end;

-- one pass: read, decide and write the filter entry, and send the snoop set
procedure Pass(t: Trk; alloc: boolean);
var l: Line;
    r: Cache;
    o: Cache;
    hit: boolean;
    unk: boolean;
    asru: boolean;
    sole: boolean;
    fwd: boolean;
begin
  l := trk[t].line;
  if HasReq(t) then
    r := trk[t].req;
  end;
  fwd := false;

  -- error action
  if sf.valid & sf.perr then
    cover "parity error rewritten in its safe form" true;
    SafeForm();
  end;

  -- entry acquisition
  hit := Hit(l);
  if !hit & sf.valid & sf.own = OwnUnknown & !trk[TrkVic].busy then
    cover "[two_lines] safe-form entry of another line handed to the victim tracker" true;
    HandToVictim();
  end;
  if IsRead(trk[t].op) & !hit then
    if !EntryEmpty() then
      HandToVictim();
    end;
    ClearEntry();
    sf.valid := true;
    sf.line  := l;
    hit := true;
  end;
  unk := hit & sf.own = OwnUnknown;

  switch trk[t].op
  case OpReadShared:
    -- a safe-form entry is made exact by invalidating every other core
    if unk then
      for c: Cache do
        if c != r then
          SendSnp(t, c, SnpInvalidate, false, false, false);
        end;
      end;
      SetOnly(r);
      trk[t].gst := CE;
    elsif HasOwner() & sf.owner != r then
      o := sf.owner;
      SendSnp(t, o, SnpShared, alloc, true, false);
      fwd := true;
      sf.pres[r] := true;
      if alloc then
        ClearOwner();
      else
        sf.own := OwnOwned;
      end;
      trk[t].gst := CS;
    else
      -- a recorded owner that reads again dropped a clean line silently
      ClearOwner();
      if OthersPresent(r) then
        sf.pres[r] := true;
        trk[t].gst := CS;
      else
        SetOnly(r);
        trk[t].gst := CE;
      end;
    end;

  case OpReadUnique, OpCleanUnique:
    asru := trk[t].op = OpReadUnique | unk | !sf.pres[r];
    if unk then
      for c: Cache do
        if c != r | trk[t].op = OpCleanUnique then
          SendSnp(t, c, SnpInvalidate, false, false, false);
        end;
      end;
    elsif HasOwner() & sf.owner != r then
      o := sf.owner;
      sole := !(exists c: Cache do c != r & c != o & sf.pres[c] end);
      if asru & sole then
        SendSnp(t, o, SnpUnique, false, true, false);
        fwd := true;
      else
        for c: Cache do
          if c != r & sf.pres[c] then
            SendSnp(t, c, SnpInvalidate, false, false, false);
          end;
        end;
      end;
    else
      for c: Cache do
        if c != r & sf.pres[c] then
          SendSnp(t, c, SnpMakeInvalid, false, false, false);
        end;
      end;
    end;
    cover "[one_line] CleanUnique served as ReadUnique" trk[t].op = OpCleanUnique & asru;
    cover "[one_line] CleanUnique answered with Comp" !asru;
    trk[t].upg := !asru;
    trk[t].gst := CE;
    SetOnly(r);

  case OpAtomic:
    cover "[one_line] atomic snoops its own requester" hit & sf.pres[r];
    if hit then
      for c: Cache do
        if unk | sf.pres[c] then
          SendSnp(t, c, SnpInvalidate, false, false, false);
        end;
      end;
      ClearEntry();
    end;

  case OpReadOnce:
    if unk then
      for c: Cache do
        SendSnp(t, c, SnpInvalidate, false, false, false);
      end;
      ClearEntry();
    elsif hit & HasOwner() then
      SendSnp(t, sf.owner, SnpOnce, false, true, true);
    end;

  case OpWriteUnique:
    if hit then
      for c: Cache do
        if unk | sf.pres[c] then
          SendSnp(t, c, SnpMakeInvalid, false, false, false);
        end;
      end;
      ClearEntry();
    end;

  -- clean by address: the owner keeps a clean copy, its dirty data goes to memory
  case OpClean:
    if unk then
      for c: Cache do
        SendSnp(t, c, SnpInvalidate, false, false, false);
      end;
      ClearEntry();
    elsif hit & HasOwner() then
      SendSnp(t, sf.owner, SnpClean, false, false, false);
      ClearOwner();
    end;

  case OpEvictClean:
    if hit & !unk then
      Remove(r);
    end;
    if alloc then
      cover "[one_line] EvictClean answered with DBID" true;
      SendRsp(r, l, RspDbid);
      trk[t].ph := PhEcData;
    else
      SendRsp(r, l, RspComp);
      Complete(t);
    end;

  else
    error "pass of a tracker that makes none";
  end;

  -- A read reserves the CompAck-wait entry for its completion to name. A
  -- forwarded read and an upgrade are named by their tracker.
  if IsRead(trk[t].op) then
    if EnableAckWait & !fwd & !trk[t].upg & !ackrsv & !trk[TrkAck].busy then
      cover "read reserves the CompAck-wait entry" true;
      assert !(exists c: Cache do exists m: Line do ack[c][m] & ackidx[c][m] = TrkAck end end)
        "CompAck-wait entry reserved while a CompAck that names it is on its way";
      ackrsv := true;
      trk[t].hold := TrkAck;
    else
      trk[t].hold := t;
    end;
  end;

  if trk[t].busy & trk[t].op != OpEvictClean then
    trk[t].ph := PhResp;
    if NoPend(t) then
      Resolve(t);
    end;
  end;
end;

-- snoop response, taken by the home in the step that sends it
procedure HomeSnpResp(c: Cache; l: Line; fwded: boolean; data: boolean; dirty: boolean; v: Ver);
var t: TrkRef;
begin
  t := TrkNone;
  for u: Trk do
    if HasLine(u, l) & trk[u].pend[c] then
      t := u;
    end;
  end;
  if t = TrkNone then
    error "unexpected snoop response";
  end;
  trk[t].pend[c] := false;
  if fwded then
    trk[t].fwded := true;
  end;
  if data then
    if trk[t].dv then
      error "second data response to one snoop set";
    end;
    trk[t].dv     := true;
    trk[t].ddirty := dirty;
    trk[t].dver   := v;
  end;
  if trk[t].ph = PhResp & NoPend(t) then
    Resolve(t);
  end;
end;

-- WriteData, taken by the home in the step that sends it; a WriteBack makes its pass on it
procedure HomeWriteData(c: Cache; l: Line; cancel: boolean; v: Ver);
var t: TrkRef;
begin
  t := TrkNone;
  for u: Trk do
    if HasLine(u, l) & HasReq(u) & trk[u].req = c
       & ((trk[u].op = OpWriteBack & trk[u].ph = PhWbData)
         | (trk[u].op = OpEvictClean & trk[u].ph = PhEcData)) then
      t := u;
    end;
  end;
  if t = TrkNone then
    error "unexpected WriteData";
  end;

  if trk[t].op = OpWriteBack then
    if sf.valid & sf.perr then
      SafeForm();
    end;
    if Hit(l) & sf.own != OwnUnknown then
      Remove(c);
    end;
    if !cancel then
      assert v = VerLast "WriteBack data is not the last write";
      HomeWrite(l, v, true);
    end;
  elsif !cancel then
    assert v = VerLast "EvictClean data is not the last write";
  end;
  Complete(t);
end;

-- =============================================================================
-- Start state
-- =============================================================================

ruleset f: Cache do
startstate
begin
  if FillerLine1 then
    filler := f;
  else
    undefine filler;
  end;
  nreq := 0;
  for c: Cache do
    for l: Line do
      core[c][l].st      := CI;
      core[c][l].ver     := VerOld;
      core[c][l].req     := RqNone;
      core[c][l].retried := false;
      core[c][l].wbst    := CI;
      core[c][l].wbver   := VerOld;
      reqnet[c][l].valid   := false;
      reqnet[c][l].op      := RqNone;
      reqnet[c][l].granted := false;
      snpnet[c][l].valid := false;
      snpnet[c][l].op    := SnpShared;
      snpnet[c][l].copy  := false;
      snpnet[c][l].fwd   := false;
      snpnet[c][l].toio  := false;
      undefine snpnet[c][l].tgt;
      snpnet[c][l].htid  := TrkNone;
      cdat[c][l].valid := false;
      cdat[c][l].st    := CI;
      cdat[c][l].ver   := VerOld;
      cdat[c][l].idx   := TrkNone;
      crsp[c][l].valid := false;
      crsp[c][l].op    := RspComp;
      crsp[c][l].idx   := TrkNone;
      ack[c][l] := false;
      ackidx[c][l] := TrkNone;
    end;
    for p: Pool do
      held[c][p]  := 0;
      grant[c][p] := 0;
      pendg[c][p] := 0;
    end;
  end;
  io.op   := IoNone;
  io.data := false;
  io.comp := false;
  undefine io.line;
  ioreq.valid := false;
  ioreq.op    := IoNone;
  undefine ioreq.line;
  iodat.valid := false;
  iodat.fwd   := false;
  iorsp.valid := false;
  iorsp.op    := RspComp;
  once.valid := false;
  undefine once.src;
  once.fwded := false;
  for t: Trk do
    ClearTrk(t);
    trk[t].rsv  := false;
    trk[t].owed := false;
  end;
  ackrsv := false;
  ClearEntry();
  for l: Line do
    home[l] := VerLast;
  end;
end;
end;

-- =============================================================================
-- Cores
-- =============================================================================

ruleset c: Cache; l: Line do

  -- requests
  rule "core ReadShared"
    MayIssue(c, l) & core[c][l].st = CI
  ==>
  begin
    core[c][l].req := RqReadShared;
    nreq := nreq + 1;
    SendReq(c, l, false);
  end;

  rule "core ReadUnique"
    Full(l) & MayIssue(c, l) & core[c][l].st = CI
  ==>
  begin
    core[c][l].req := RqReadUnique;
    nreq := nreq + 1;
    SendReq(c, l, false);
  end;

  rule "core CleanUnique"
    EnableUpgrade & Full(l) & MayIssue(c, l) & (core[c][l].st = CS | core[c][l].st = CO)
  ==>
  begin
    core[c][l].req := RqCleanUnique;
    nreq := nreq + 1;
    SendReq(c, l, false);
  end;

  rule "core Atomic"
    EnableAtomic & Full(l) & MayIssue(c, l)
  ==>
  begin
    core[c][l].req := RqAtomic;
    nreq := nreq + 1;
    SendReq(c, l, false);
  end;

  rule "core WriteBack"
    Full(l) & MayIssue(c, l) & (core[c][l].st = CM | core[c][l].st = CO)
  ==>
  begin
    core[c][l].req   := RqWriteBack;
    nreq := nreq + 1;
    core[c][l].wbst  := core[c][l].st;
    core[c][l].wbver := core[c][l].ver;
    core[c][l].st    := CI;
    core[c][l].ver   := VerOld;
    SendReq(c, l, false);
  end;

  rule "core EvictClean"
    EnableEvictClean & Full(l) & MayIssue(c, l) & (core[c][l].st = CE | core[c][l].st = CS)
  ==>
  begin
    core[c][l].req   := RqEvictClean;
    nreq := nreq + 1;
    core[c][l].wbst  := core[c][l].st;
    core[c][l].wbver := core[c][l].ver;
    core[c][l].st    := CI;
    core[c][l].ver   := VerOld;
    SendReq(c, l, false);
  end;

  rule "core drops clean line"
    core[c][l].req = RqNone & (core[c][l].st = CE | core[c][l].st = CS)
  ==>
  begin
    core[c][l].st  := CI;
    core[c][l].ver := VerOld;
  end;

  rule "core store"
    Full(l) & core[c][l].req = RqNone & (core[c][l].st = CE | core[c][l].st = CM)
  ==>
  begin
    Age(l);
    core[c][l].st  := CM;
    core[c][l].ver := VerLast;
  end;

  -- snoop, answered without waiting for the core's own requests
  rule "core snoop"
    snpnet[c][l].valid
  ==>
  var snpop: SnpOp;
      inbuf: boolean;
      s: CState;
      ns: CState;
      v: Ver;
      fwded: boolean;
      data: boolean;
      dirty: boolean;
      fst: CState;
      r: Cache;
  begin
    snpop := snpnet[c][l].op;
    inbuf := core[c][l].req = RqWriteBack | core[c][l].req = RqEvictClean;
    cover "snoop answered from a writeback buffer" inbuf;
    cover "[two_lines] back-invalidation answered from a writeback buffer" inbuf & trk[TrkVic].busy & trk[TrkVic].op = OpVictim & trk[TrkVic].pend[c];
    cover "[one_line] SnpOnce answered from a writeback buffer" inbuf & snpop = SnpOnce;
    cover "[one_line] SnpClean sent by a clean operation" snpop = SnpClean;
    if inbuf then
      s := core[c][l].wbst;
      v := core[c][l].wbver;
    else
      s := core[c][l].st;
      v := core[c][l].ver;
    end;
    ns    := s;
    fwded := false;
    data  := false;
    dirty := false;
    fst   := CI;

    switch snpnet[c][l].op
    case SnpShared:
      if s != CI then
        if snpnet[c][l].fwd then
          fwded := true;
          fst   := CS;
        end;
        if s = CM | s = CO then
          if snpnet[c][l].copy then
            data  := true;
            dirty := true;
            ns    := CS;
          else
            ns := CO;
          end;
        elsif s = CE then
          ns := CS;
        end;
      end;

    case SnpUnique:
      if s != CI then
        if !snpnet[c][l].fwd then
          error "SnpUnique without a forward target";
        end;
        fwded := true;
        if s = CM | s = CO then
          fst := CM;
        else
          fst := CE;
        end;
        ns := CI;
      end;

    case SnpOnce:
      if s != CI then
        fwded := true;
      end;

    case SnpClean:
      if s = CM | s = CO then
        data  := true;
        dirty := true;
        ns    := CS;
      elsif s = CE then
        ns := CS;
      end;

    case SnpInvalidate:
      if s = CM | s = CO then
        data  := true;
        dirty := true;
      end;
      ns := CI;

    case SnpMakeInvalid:
      ns := CI;
    end;

    -- forward
    if fwded then
      if snpnet[c][l].toio then
        assert v = VerLast "ReadOnce forward is not the last write";
        assert !iodat.valid "two CompData for the I/O bridge";
        iodat.valid := true;
        iodat.fwd   := true;
      else
        r := snpnet[c][l].tgt;
        SendDat(r, l, fst, v, snpnet[c][l].htid);
      end;
    end;

    if inbuf then
      core[c][l].wbst := ns;
      if ns = CI then
        core[c][l].wbver := VerOld;
      end;
    else
      core[c][l].st := ns;
      if ns = CI then
        core[c][l].ver := VerOld;
      end;
    end;

    snpnet[c][l].valid := false;
    snpnet[c][l].op    := SnpShared;
    snpnet[c][l].copy  := false;
    snpnet[c][l].fwd   := false;
    snpnet[c][l].toio  := false;
    undefine snpnet[c][l].tgt;
    snpnet[c][l].htid  := TrkNone;

    -- the answer to SnpOnce stays in flight: the bridge may see its data first
    if snpop = SnpOnce then
      assert !once.valid "two SnpOnce responses";
      once.valid := true;
      once.src   := c;
      once.fwded := fwded;
    elsif data then
      HomeSnpResp(c, l, fwded, true, dirty, v);
    else
      HomeSnpResp(c, l, fwded, false, false, VerOld);
    end;
  end;

  -- CompData from the home or a forwarding owner
  rule "core CompData"
    cdat[c][l].valid
  ==>
  begin
    switch core[c][l].req
    case RqReadShared, RqReadUnique, RqCleanUnique:
      if core[c][l].st != CI then
        error "CompData for a core that still holds the line";
      end;
      assert cdat[c][l].ver = VerLast "read does not return the last write";
      core[c][l].st  := cdat[c][l].st;
      core[c][l].ver := cdat[c][l].ver;
      CoreIdle(c, l);
      assert !ack[c][l] "two CompAck for one core and line";
      ack[c][l] := true;
      ackidx[c][l] := cdat[c][l].idx;
    case RqAtomic:
      if core[c][l].st != CI then
        error "atomic completes while the core holds the line";
      end;
      CoreIdle(c, l);
    else
      error "unexpected CompData";
    end;
    cdat[c][l].valid := false;
    cdat[c][l].st    := CI;
    cdat[c][l].ver   := VerOld;
    cdat[c][l].idx   := TrkNone;
  end;

  -- Comp and Retry
  rule "core response"
    crsp[c][l].valid & crsp[c][l].op != RspDbid
  ==>
  var p: Pool;
  begin
    if crsp[c][l].op = RspComp then
      if core[c][l].req = RqCleanUnique & core[c][l].st = CS then
        core[c][l].st := CE;
        assert !ack[c][l] "two CompAck for one core and line";
        ack[c][l] := true;
        ackidx[c][l] := crsp[c][l].idx;
      elsif core[c][l].req = RqCleanUnique & core[c][l].st = CO then
        core[c][l].st := CM;
        assert !ack[c][l] "two CompAck for one core and line";
        ack[c][l] := true;
        ackidx[c][l] := crsp[c][l].idx;
      elsif core[c][l].req = RqEvictClean then
        core[c][l].wbst  := CI;
        core[c][l].wbver := VerOld;
      else
        error "unexpected Comp";
      end;
      CoreIdle(c, l);
    else
      if core[c][l].req = RqNone | core[c][l].retried then
        error "unexpected Retry";
      end;
      p := PoolOf(core[c][l].req);
      if held[c][p] > 0 then
        held[c][p] := held[c][p] - 1;
        SendReq(c, l, true);
      else
        core[c][l].retried := true;
      end;
    end;
    crsp[c][l].valid := false;
    crsp[c][l].op    := RspComp;
    crsp[c][l].idx   := TrkNone;
  end;

  -- DBID: the data leaves the buffer, with cancel set once a snoop took the dirty data
    rule "core DBID"
      crsp[c][l].valid & crsp[c][l].op = RspDbid
    ==>
    var cancel: boolean;
        v: Ver;
    begin
      if core[c][l].req = RqWriteBack then
        cancel := !(core[c][l].wbst = CM | core[c][l].wbst = CO);
      elsif core[c][l].req = RqEvictClean then
        cancel := core[c][l].wbst = CI;
      else
        error "unexpected DBID";
      end;
      cover "WriteData sent with its cancel flag" cancel;
      if cancel then
        v := VerOld;
      else
        v := core[c][l].wbver;
      end;
      CoreIdle(c, l);
      core[c][l].wbst  := CI;
      core[c][l].wbver := VerOld;
      crsp[c][l].valid := false;
      crsp[c][l].op    := RspComp;
      HomeWriteData(c, l, cancel, v);
    end;

end;

-- Grant: resend one retried request of the pool, or keep the Grant for a Retry still on its way
ruleset c: Cache; p: Pool do

  ruleset l: Line do
    rule "core Grant resends"
      grant[c][p] > 0 & core[c][l].retried & PoolOf(core[c][l].req) = p
    ==>
    begin
      grant[c][p] := grant[c][p] - 1;
      core[c][l].retried := false;
      SendReq(c, l, true);
    end;
  end;

  rule "core Grant kept"
    grant[c][p] > 0
    & !(exists l: Line do core[c][l].retried & PoolOf(core[c][l].req) = p end)
  ==>
  begin
    cover "Grant kept until its Retry arrives" true;
    grant[c][p] := grant[c][p] - 1;
    assert held[c][p] < 2 "too many Grants kept";
    held[c][p] := held[c][p] + 1;
  end;

end;

-- =============================================================================
-- I/O bridge
-- =============================================================================

procedure IoDone();
begin
  nreq    := nreq - 1;
  io.op   := IoNone;
  io.data := false;
  io.comp := false;
  undefine io.line;
end;

ruleset l: Line do
  rule "io ReadOnce"
    EnableIo & io.op = IoNone & nreq < MaxReqs
  ==>
  begin
    nreq := nreq + 1;
    io.op := IoReadOnce;
    io.line := l;
    ioreq.valid := true;
    ioreq.op := IoReadOnce;
    ioreq.line := l;
  end;

  rule "io WriteUniqueFull"
    EnableIo & io.op = IoNone & nreq < MaxReqs
  ==>
  begin
    nreq := nreq + 1;
    io.op := IoWriteUnique;
    io.line := l;
    ioreq.valid := true;
    ioreq.op := IoWriteUnique;
    ioreq.line := l;
  end;
end;

-- a forwarded ReadOnce ends with the owner's CompData and the home's Comp
rule "io CompData"
  iodat.valid
==>
begin
  if io.op != IoReadOnce | io.data then
    error "unexpected CompData at the I/O bridge";
  end;
  io.data := true;
  if io.comp | !iodat.fwd then
    IoDone();
  end;
  iodat.valid := false;
  iodat.fwd   := false;
end;

-- the bridge sends its write data with DBID, and the home writes it at once
  rule "io response"
    iorsp.valid
  ==>
  var l: Line;
  begin
    if iorsp.op = RspDbid & io.op = IoWriteUnique then
      if !(trk[TrkIo].busy & trk[TrkIo].op = OpWriteUnique & trk[TrkIo].ph = PhIoData) then
        error "unexpected I/O WriteData";
      end;
      iorsp.valid := false;
      iorsp.op    := RspComp;
      l := trk[TrkIo].line;
      Age(l);
      HomeWrite(l, VerLast, true);
      SendIoRsp(RspComp);
      Complete(TrkIo);
    elsif iorsp.op = RspComp & io.op = IoWriteUnique then
      IoDone();
      iorsp.valid := false;
      iorsp.op    := RspComp;
    elsif iorsp.op = RspComp & io.op = IoReadOnce & !io.comp then
      io.comp := true;
      if io.data then
        IoDone();
      end;
      iorsp.valid := false;
      iorsp.op    := RspComp;
    else
      error "unexpected response at the I/O bridge";
    end;
  end;

-- =============================================================================
-- Home: message intake
-- =============================================================================

ruleset c: Cache; l: Line do

  rule "home request"
    reqnet[c][l].valid
  ==>
  var p: Pool;
      t: TrkRef;
      tl: TrkRef;
  begin
    p := PoolOf(reqnet[c][l].op);
    if reqnet[c][l].granted then
      t := FindRsv(p);
      if t = TrkNone then
        error "granted request without a reservation";
      end;
    else
      t := FindFree(p);
    end;

    if t = TrkNone then
      cover "request retried" true;
      SendRsp(c, l, RspRetry);
      assert pendg[c][p] < 2 "retry count overflow";
      pendg[c][p] := pendg[c][p] + 1;
    else
      tl := Tail(l);
      assert !(exists d: Cache do exists m: Line do ack[d][m] & ackidx[d][m] = t end end)
        "tracker given a request while a CompAck that names it is on its way";
      ClearTrk(t);
      trk[t].rsv  := false;
      trk[t].owed := false;
      trk[t].busy := true;
      trk[t].op   := OpOf(reqnet[c][l].op);
      trk[t].line := l;
      trk[t].req  := c;
      trk[t].prev := tl;
      trk[t].ph   := PhReady;
    end;
    reqnet[c][l].valid   := false;
    reqnet[c][l].op      := RqNone;
    reqnet[c][l].granted := false;
  end;

  -- The CompAck names its entry. A reserved entry that its read has not
  -- moved into yet is served by that read's tracker.
  rule "home CompAck"
    ack[c][l]
  ==>
  var t: TrkRef;
      w: TrkRef;
  begin
    w := TrkNone;
    for u: Trk do
      if HasLine(u, l) & (IsRead(trk[u].op) | trk[u].op = OpAckWait)
         & trk[u].req = c & Passed(u) & !trk[u].acked then
        w := u;
      end;
    end;
    t := ackidx[c][l];
    if t = TrkAck & !trk[TrkAck].busy then
      t := TrkNone;
      for u: Trk do
        if trk[u].busy & u != TrkAck & trk[u].hold = TrkAck then
          t := u;
        end;
      end;
    end;
    if w = TrkNone then
      error "unexpected CompAck";
    end;
    if t != w then
      error "CompAck index names another entry than its read";
    end;
    ack[c][l] := false;
    ackidx[c][l] := TrkNone;
    trk[t].acked := true;
    if trk[t].ph = PhAck then
      Complete(t);
    end;
  end;

end;

rule "home SnpOnce response"
  once.valid
==>
var c: Cache;
begin
  c := once.src;
  once.valid := false;
  undefine once.src;
  HomeSnpResp(c, trk[TrkIo].line, once.fwded, false, false, VerOld);
  once.fwded := false;
end;

rule "home I/O request"
  ioreq.valid
==>
var tl: TrkRef;
begin
  if trk[TrkIo].busy then
    error "I/O request with its tracker busy";
  end;
  tl := Tail(ioreq.line);
  ClearTrk(TrkIo);
  trk[TrkIo].busy := true;
  if ioreq.op = IoReadOnce then
    trk[TrkIo].op := OpReadOnce;
  else
    trk[TrkIo].op := OpWriteUnique;
  end;
  trk[TrkIo].line := ioreq.line;
  trk[TrkIo].prev := tl;
  trk[TrkIo].ph   := PhReady;
  ioreq.valid := false;
  ioreq.op    := IoNone;
  undefine ioreq.line;
end;

-- =============================================================================
-- Home: trackers
-- =============================================================================

ruleset t: Trk do

  rule "home WriteBack DBID"
    CanDbid(t)
  ==>
  begin
    SendRsp(trk[t].req, trk[t].line, RspDbid);
    trk[t].ph := PhWbData;
  end;

  ruleset alloc: boolean do
    rule "home pass"
      CanPass(t) & !Blocked(t)
    ==>
    begin
      Pass(t, alloc);
    end;
  end;

  -- no victim tracker: the pass applies its error action only and replays
  rule "home pass aborts"
    CanPass(t) & Blocked(t)
  ==>
  begin
    cover "[two_lines] pass aborts for lack of a victim tracker" true;
    if sf.valid & sf.perr then
      SafeForm();
    end;
  end;

  rule "home CompAck-wait entry"
    EnableAckWait & t < NumGen & trk[t].busy & IsRead(trk[t].op) & trk[t].ph = PhAck
    & !trk[t].acked & trk[t].hold = TrkAck
  ==>
  var l: Line;
      r: Cache;
      p: TrkRef;
  begin
    cover "read moves into the CompAck-wait entry" true;
    l := trk[t].line;
    r := trk[t].req;
    p := trk[t].prev;
    assert ackrsv & !trk[TrkAck].busy "move into an entry not reserved";
    ClearTrk(TrkAck);
    trk[TrkAck].busy := true;
    trk[TrkAck].op   := OpAckWait;
    trk[TrkAck].line := l;
    trk[TrkAck].req  := r;
    trk[TrkAck].prev := p;
    trk[TrkAck].ph   := PhAck;
    trk[TrkAck].hold := TrkAck;
    ackrsv := false;
    for u: Trk do
      if trk[u].busy & trk[u].prev = t then
        trk[u].prev := TrkAck;
      end;
    end;
    Complete(t);
  end;

  ruleset c: Cache do
    rule "home Grant"
      CanGrant(t, c)
    ==>
    var p: Pool;
    begin
      p := PoolOfTrk(t);
      pendg[c][p] := pendg[c][p] - 1;
      assert grant[c][p] < 2 "too many Grants in flight";
      grant[c][p] := grant[c][p] + 1;
      trk[t].owed := false;
    end;
  end;

end;

-- clean by address range reaches this line
ruleset l: Line do
  rule "home clean by address"
    EnableClean & !trk[TrkVic].busy & nreq < MaxReqs
  ==>
  begin
    nreq := nreq + 1;
    ClearTrk(TrkVic);
    trk[TrkVic].busy := true;
    trk[TrkVic].op   := OpClean;
    trk[TrkVic].line := l;
    trk[TrkVic].ph   := PhReady;
    PlaceVictimPool(l);
  end;
end;

-- the presence and owner bits read back as garbage; with a filler line only its entry
-- is hit, and the first line's entry is covered by the one-line run
rule "filter parity error"
  EnableParity & sf.valid & !sf.perr & Full(sf.line) = !FillerLine1
==>
begin
  sf.perr := true;
  sf.own  := OwnNone;
  undefine sf.owner;
  for c: Cache do
    sf.pres[c] := false;
  end;
end;

-- =============================================================================
-- Invariants
-- =============================================================================

function Holds(c: Cache; l: Line): boolean;
begin
  return core[c][l].st != CI
       | ((core[c][l].req = RqWriteBack | core[c][l].req = RqEvictClean)
          & core[c][l].wbst != CI);
end;

function MayBeDirty(c: Cache; l: Line): boolean;
begin
  return core[c][l].st = CE | core[c][l].st = CM | core[c][l].st = CO
       | (core[c][l].req = RqWriteBack
          & (core[c][l].wbst = CM | core[c][l].wbst = CO));
end;

function VictimHas(l: Line): boolean;
begin
  return trk[TrkVic].busy & trk[TrkVic].op = OpVictim & trk[TrkVic].line = l;
end;

function Recorded(c: Cache; l: Line): boolean;
begin
  return (Hit(l) & (sf.perr | sf.own = OwnUnknown | sf.pres[c]))
       | (VictimHas(l) & (trk[TrkVic].vown = OwnUnknown | trk[TrkVic].vpres[c]));
end;

function OwnerRecorded(c: Cache; l: Line): boolean;
begin
  return (Hit(l) & (sf.perr | sf.own = OwnUnknown | (HasOwner() & sf.owner = c)))
       | (VictimHas(l) & (trk[TrkVic].vown = OwnUnknown
                          | ((trk[TrkVic].vown = OwnUnique | trk[TrkVic].vown = OwnOwned)
                             & trk[TrkVic].vowner = c)));
end;

-- a core with a snoop on its way, or whose EvictClean has passed, is already written out
function Leaving(c: Cache; l: Line): boolean;
begin
  return snpnet[c][l].valid
       | (core[c][l].req = RqEvictClean & crsp[c][l].valid & crsp[c][l].op != RspRetry)
       | (exists t: Trk do
            HasLine(t, l) & trk[t].op = OpEvictClean & trk[t].req = c & Passed(t)
          end);
end;

function LastExists(l: Line): boolean;
begin
  return home[l] = VerLast
       | (exists c: Cache do
            (core[c][l].st != CI & core[c][l].ver = VerLast)
          | (core[c][l].req = RqWriteBack
             & (core[c][l].wbst = CM | core[c][l].wbst = CO)
             & core[c][l].wbver = VerLast)
          | (cdat[c][l].valid & core[c][l].req != RqAtomic & cdat[c][l].ver = VerLast)
          end)
       | (exists t: Trk do HasLine(t, l) & trk[t].dv & trk[t].dver = VerLast end);
end;

-- a full-line write that has passed may discard the old data
function Overwriting(l: Line): boolean;
begin
  return HasLine(TrkIo, l) & trk[TrkIo].op = OpWriteUnique & Passed(TrkIo);
end;

function Quiescent(): boolean;
begin
  return nreq = 0 & io.op = IoNone
       & (forall t: Trk do !trk[t].busy & !trk[t].rsv end)
       & (forall c: Cache do
            (forall l: Line do !ack[c][l] end)
          & (forall p: Pool do held[c][p] = 0 & grant[c][p] = 0 & pendg[c][p] = 0 end)
          end);
end;

function AnyMessage(): boolean;
begin
  return ioreq.valid | iodat.valid | iorsp.valid | once.valid
       | (exists c: Cache do
            (exists l: Line do
               reqnet[c][l].valid | snpnet[c][l].valid | cdat[c][l].valid
             | crsp[c][l].valid | ack[c][l]
             end)
          | (exists p: Pool do grant[c][p] > 0 end)
          end);
end;

function HomeCanStep(): boolean;
begin
  return exists t: Trk do
           CanDbid(t) | (CanPass(t) & !Blocked(t))
         | (exists c: Cache do CanGrant(t, c) end)
         end;
end;

function Owners(l: Line): ReqNum;
var n: ReqNum;
begin
  n := 0;
  for c: Cache do
    if core[c][l].st = CE | core[c][l].st = CM | core[c][l].st = CO then
      n := n + 1;
    end;
  end;
  return n;
end;

function Copies(l: Line): ReqNum;
var n: ReqNum;
begin
  n := 0;
  for c: Cache do
    if core[c][l].st != CI then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "single writer or multiple readers"
  forall l: Line do
    Owners(l) <= 1
    & ((forall c: Cache do core[c][l].st != CE & core[c][l].st != CM end) | Copies(l) = 1)
  end;

invariant "every valid copy holds the last write"
  forall c: Cache do
    forall l: Line do
      core[c][l].st = CI | core[c][l].ver = VerLast
    end
  end;

invariant "no dirty data is lost"
  forall l: Line do
    LastExists(l) | Overwriting(l)
  end;

invariant "filter never under-reports"
  forall c: Cache do
    forall l: Line do
      !Holds(c, l) | Recorded(c, l) | Leaving(c, l)
    end
  end;

invariant "filter records every possible dirty owner"
  forall c: Cache do
    forall l: Line do
      !MayBeDirty(c, l) | OwnerRecorded(c, l) | Leaving(c, l)
    end
  end;

invariant "one filter record per line"
  forall l: Line do
    !(Hit(l) & VictimHas(l))
  end;

function Active(l: Line): ReqNum;
var n: ReqNum;
begin
  n := 0;
  for t: Trk do
    if HasLine(t, l) & trk[t].prev = TrkNone then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "at most one active tracker per line"
  forall l: Line do
    Active(l) <= 1
  end;

invariant "every CompAck on its way names the entry of its read"
  forall c: Cache do
    forall l: Line do
      ack[c][l] ->
        exists u: Trk do
          HasLine(u, l) & HasReq(u) & trk[u].req = c & !trk[u].acked
          & (u = ackidx[c][l] | (ackidx[c][l] = TrkAck & u != TrkAck & trk[u].hold = TrkAck))
        end
    end
  end;

invariant "every state can progress or is quiescent"
  Quiescent() | AnyMessage() | HomeCanStep();

liveness "every transaction can drain"
  Quiescent();
