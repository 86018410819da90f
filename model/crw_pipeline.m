-- =============================================================================
-- crw_pipeline.m : one slice home pipeline, cycle by cycle
-- =============================================================================

const
  NumSets   : 2;
  NumSfSets : 1;
  NumWays   : 1;
  NumLines  : 3;
  NumGen    : 2;
  CorrDepth : 2;

  EnableScrub : true;
  CheckDrain  : true;

  -- tracker indices: general, the victim tracker, the CompAck-wait entry, the scrubber
  TrkVic    : NumGen;
  TrkAck    : NumGen + 1;
  TrkScrub  : NumGen + 2;
  TrkNone   : NumGen + 3;

type
  Set    : 0 .. NumSets - 1;
  SfSet  : 0 .. NumSfSets - 1;
  Way    : 0 .. NumWays - 1;
  Line   : 0 .. NumLines - 1;
  Trk    : 0 .. NumGen + 2;
  TrkRef : 0 .. NumGen + 3;
  Stage  : 0 .. 8;
  CorrIx : 0 .. CorrDepth - 1;
  Count  : 0 .. 2;

  Kind   : enum {KRead, KWriteBack, KVictim, KAckWait, KScrub};
  TState : enum {TsQueued, TsReady, TsPipe, TsWait, TsSnoop};
  SlotA  : enum {AccNone, AccRead, AccVictimRead, AccWrite};

  Pass : record
    valid   : boolean;
    trk     : Trk;
    set     : Set;
    sfset   : SfSet;
    sfread  : boolean;
    stale   : boolean;   -- an older pass wrote the row after this one read it
    lkmask  : array [Way] of boolean;
    abort   : boolean;
    acc     : SlotA;
    way     : Way;
    second  : boolean;   -- write after the victim read, in a later slot B
    rdstale : boolean;   -- the way was written after this pass read it
    terr    : boolean;
    sferr   : boolean;
  end;

  Corr : record
    valid : boolean;
    trk   : Trk;
    set   : Set;
    way   : Way;
    stale : boolean;
  end;

  -- every LLC line is treated as dirty, so every replacement reads its victim
  TagWay : record
    valid : boolean;
    line  : Line;
  end;

  SfRow : record
    valid : boolean;
    line  : Line;
    held  : boolean;
  end;

  TrkRec : record
    busy   : boolean;
    kind   : Kind;
    line   : Line;
    prev   : TrkRef;
    st     : TState;
    passed : boolean;
    lock   : boolean;
    lset   : Set;
    lway   : Way;
    rd     : boolean;    -- a data read or its correction is outstanding
    dw     : boolean;    -- a deferred write is waiting for slot B
    fill   : boolean;    -- waiting for memory
    alloc  : boolean;    -- the fill is written into the locked way
    ack    : boolean;    -- waiting for CompAck
    dlv    : boolean;    -- read data delivered
    vdirty : boolean;    -- victim collected dirty data and needs a pass
  end;

var
  cycle  : 0 .. 1;
  pipe   : array [Stage] of Pass;
  corr   : array [CorrIx] of Corr;
  tag    : array [Set] of array [Way] of TagWay;
  sf     : array [SfSet] of SfRow;
  terr   : array [Set] of boolean;
  tlog   : array [Set] of boolean;
  sferr  : array [SfSet] of boolean;
  sflog  : array [SfSet] of boolean;
  tinj   : array [Set] of boolean;
  sfinj  : array [SfSet] of boolean;
  trk    : array [Trk] of TrkRec;

-- =============================================================================
-- Helpers
-- =============================================================================

-- lines 0 and 2 share an LLC set, and all three share the one filter set
function SetOf(l: Line): Set;
begin
  if l = 1 then
    return 1;
  end;
  return 0;
end;

function SfSetOf(l: Line): SfSet;
begin
  return 0;
end;

function HasLine(t: Trk; l: Line): boolean;
begin
  return trk[t].busy & trk[t].kind != KScrub & trk[t].line = l;
end;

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

function LockedBy(s: Set; w: Way; me: Trk): boolean;
begin
  return exists t: Trk do
           t != me & trk[t].busy & trk[t].lock & trk[t].lset = s & trk[t].lway = w
         end;
end;

-- LLC and SF sets with a pass in P0..P4 that has not written its row
function LlcBusy(s: Set): boolean;
begin
  return exists k: Stage do k <= 4 & pipe[k].valid & pipe[k].set = s end;
end;

function SfBusy(s: SfSet): boolean;
begin
  return exists k: Stage do k <= 4 & pipe[k].valid & pipe[k].sfread & pipe[k].sfset = s end;
end;

function CanIssue(t: Trk): boolean;
begin
  return trk[t].busy & trk[t].st = TsReady & trk[t].prev = TrkNone
       & !LlcBusy(SetOf(trk[t].line)) & !SfBusy(SfSetOf(trk[t].line));
end;

function CorrPending(): boolean;
begin
  return exists i: CorrIx do corr[i].valid end;
end;

-- one array error outstanding at a time, injected while no pass is in flight
function NoFlip(): boolean;
begin
  return (forall s: Set do !terr[s] end) & (forall f: SfSet do !sferr[f] end)
       & (forall k: Stage do !pipe[k].valid end);
end;

function Quiet(): boolean;
begin
  return (forall t: Trk do !trk[t].busy end)
       & (forall k: Stage do !pipe[k].valid end)
       & !CorrPending();
end;

-- =============================================================================
-- Procedures
-- =============================================================================

procedure ClearPass(k: Stage);
begin
  pipe[k].valid   := false;
  pipe[k].trk     := 0;
  pipe[k].set     := 0;
  pipe[k].sfset   := 0;
  pipe[k].sfread  := false;
  pipe[k].stale   := false;
  pipe[k].abort   := false;
  pipe[k].acc     := AccNone;
  pipe[k].way     := 0;
  pipe[k].second  := false;
  pipe[k].rdstale := false;
  pipe[k].terr    := false;
  pipe[k].sferr   := false;
  for w: Way do
    pipe[k].lkmask[w] := false;
  end;
end;

procedure ClearCorr(i: CorrIx);
begin
  corr[i].valid := false;
  corr[i].trk   := 0;
  corr[i].set   := 0;
  corr[i].way   := 0;
  corr[i].stale := false;
end;

procedure ClearTrk(t: Trk);
begin
  trk[t].busy   := false;
  trk[t].kind   := KRead;
  trk[t].line   := 0;
  trk[t].prev   := TrkNone;
  trk[t].st     := TsQueued;
  trk[t].passed := false;
  trk[t].lock   := false;
  trk[t].lset   := 0;
  trk[t].lway   := 0;
  trk[t].rd     := false;
  trk[t].dw     := false;
  trk[t].fill   := false;
  trk[t].alloc  := false;
  trk[t].ack    := false;
  trk[t].dlv    := false;
  trk[t].vdirty := false;
end;

procedure StartTrk(t: Trk);
begin
  if trk[t].kind = KVictim then
    trk[t].st := TsSnoop;
  else
    trk[t].st := TsReady;
  end;
end;

-- free a tracker and start its successor in the line queue
procedure Complete(t: Trk);
begin
  for u: Trk do
    if trk[u].busy & trk[u].prev = t then
      trk[u].prev := TrkNone;
      StartTrk(u);
    end;
  end;
  ClearTrk(t);
end;

-- the lock is held while the tracker has a data access or a deferred write outstanding
procedure Settle(t: Trk);
var l: Line;
    p: TrkRef;
begin
  if trk[t].lock & !trk[t].rd & !trk[t].dw & !trk[t].fill then
    trk[t].lock := false;
    trk[t].lset := 0;
    trk[t].lway := 0;
  end;
  if trk[t].busy & trk[t].passed & !trk[t].rd & !trk[t].dw & !trk[t].fill then
    if trk[t].kind = KScrub then
      ClearTrk(t);
    elsif trk[t].ack then
      -- only the CompAck is left: move into the CompAck-wait entry
      if t < NumGen & !trk[TrkAck].busy then
        cover "read moves into the CompAck-wait entry" true;
        l := trk[t].line;
        p := trk[t].prev;
        ClearTrk(TrkAck);
        trk[TrkAck].busy   := true;
        trk[TrkAck].kind   := KAckWait;
        trk[TrkAck].line   := l;
        trk[TrkAck].prev   := p;
        trk[TrkAck].st     := TsWait;
        trk[TrkAck].passed := true;
        trk[TrkAck].ack    := true;
        trk[TrkAck].dlv    := true;
        for u: Trk do
          if trk[u].busy & trk[u].prev = t then
            trk[u].prev := TrkAck;
          end;
        end;
        ClearTrk(t);
      end;
    elsif trk[t].kind != KVictim | !trk[t].vdirty then
      Complete(t);
    end;
  end;
end;

-- a victim-pool tracker goes directly behind the line's passed tracker, or at the head
procedure PlaceVictim(l: Line);
var h: TrkRef;
begin
  ClearTrk(TrkVic);
  trk[TrkVic].busy := true;
  trk[TrkVic].kind := KVictim;
  trk[TrkVic].line := l;
  h := Head(l, TrkVic);
  if h != TrkNone & trk[h].passed then
    for u: Trk do
      if u != TrkVic & trk[u].busy & trk[u].prev = h then
        trk[u].prev := TrkVic;
      end;
    end;
    trk[TrkVic].prev := h;
    trk[TrkVic].st   := TsQueued;
    cover "victim placed behind a passed tracker" true;
  else
    cover "victim placed at the head of a queue" h != TrkNone;
    if h != TrkNone then
      trk[h].prev := TrkVic;
      trk[h].st   := TsQueued;
    end;
    trk[TrkVic].prev := TrkNone;
    trk[TrkVic].st   := TsSnoop;
  end;
end;

-- a data write makes every outstanding read of the way stale
procedure Invalidate(s: Set; w: Way; t: Trk);
begin
  for k: Stage do
    if pipe[k].valid & k >= 5 & (pipe[k].acc = AccRead | pipe[k].acc = AccVictimRead)
       & pipe[k].set = s & pipe[k].way = w then
      pipe[k].rdstale := true;
    end;
  end;
  for i: CorrIx do
    if corr[i].valid & corr[i].set = s & corr[i].way = w then
      corr[i].stale := true;
    end;
  end;
end;

-- a tracker writes only a way that it has locked and nobody else has
procedure DataWrite(s: Set; w: Way; t: Trk);
begin
  assert trk[t].lock & trk[t].lset = s & trk[t].lway = w "data write without the way lock";
  assert !LockedBy(s, w, t) "way written while another tracker holds it";
  Invalidate(s, w, t);
end;

-- the pass decides in P4, with the lock mask that it sampled in P3
procedure Decide(k: Stage);
var t: Trk;
    l: Line;
    s: Set;
    f: SfSet;
    hit: boolean;
    hw: Way;
    cand: boolean;
    vw: Way;
begin
  t := pipe[k].trk;
  l := trk[t].line;
  s := pipe[k].set;
  f := pipe[k].sfset;

  -- the scrubber reads a valid way that nobody has locked
  if trk[t].kind = KScrub then
    if tag[s][0].valid & !pipe[k].lkmask[0] then
      pipe[k].acc := AccRead;
      pipe[k].way := 0;
      trk[t].rd   := true;
      trk[t].lock := true;
      trk[t].lset := s;
      trk[t].lway := 0;
    end;
    return;
  end;

  hit := false;
  hw  := 0;
  for w: Way do
    if tag[s][w].valid & tag[s][w].line = l then
      hit := true;
      hw  := w;
    end;
  end;
  cand := false;
  vw   := 0;
  for w: Way do
    if !pipe[k].lkmask[w] & !cand & !tag[s][w].valid then
      cand := true;
      vw   := w;
    end;
  end;
  for w: Way do
    if !pipe[k].lkmask[w] & !cand then
      cand := true;
      vw   := w;
    end;
  end;

  -- a locked way is never read or written; a full filter set needs the victim tracker
  if hit & pipe[k].lkmask[hw] then
    cover "[errors] pass aborts on a locked way" true;
    pipe[k].abort := true;
  elsif trk[t].kind = KRead & sf[f].valid & sf[f].line != l & sf[f].held
        & trk[TrkVic].busy then
    cover "pass aborts for lack of a victim tracker" true;
    pipe[k].abort := true;
  end;
  if pipe[k].abort then
    return;
  end;

  switch trk[t].kind
  case KRead:
    if sf[f].valid & sf[f].line != l & sf[f].held then
      PlaceVictim(sf[f].line);
    end;
    if hit then
      pipe[k].acc := AccRead;
      pipe[k].way := hw;
      trk[t].rd   := true;
    elsif cand then
      if tag[s][vw].valid then
        pipe[k].acc := AccVictimRead;
        trk[t].rd   := true;
      end;
      pipe[k].way  := vw;
      trk[t].alloc := true;
      trk[t].fill  := true;
    else
      trk[t].fill := true;
    end;
    trk[t].ack := true;

  case KWriteBack, KVictim:
    if hit then
      pipe[k].acc := AccWrite;
      pipe[k].way := hw;
    elsif cand then
      pipe[k].way := vw;
      if tag[s][vw].valid then
        pipe[k].acc    := AccVictimRead;
        pipe[k].second := true;
        trk[t].rd      := true;
      else
        pipe[k].acc := AccWrite;
      end;
    end;
  end;

  if pipe[k].acc != AccNone | trk[t].alloc then
    assert !LockedBy(s, pipe[k].way, t) "two owners lock one way";
    trk[t].lock := true;
    trk[t].lset := s;
    trk[t].lway := pipe[k].way;
  end;
end;

-- P5: row write with the error actions, whether or not the pass aborted, and slot A
procedure WriteRow(k: Stage);
var t: Trk;
    l: Line;
    s: Set;
    f: SfSet;
    w: Way;
begin
  t := pipe[k].trk;
  l := trk[t].line;
  s := pipe[k].set;
  f := pipe[k].sfset;
  w := pipe[k].way;
  assert !pipe[k].stale "pass read a row that an earlier pass had not yet written";

  -- error actions
  if pipe[k].terr then
    cover "tag error corrected by an aborted pass" pipe[k].abort;
    assert !tlog[s] "tag error logged twice";
    tlog[s] := true;
    terr[s] := false;
    tinj[s] := false;
  end;
  if pipe[k].sferr then
    cover "filter parity error rewritten by an aborted pass" pipe[k].abort;
    assert !sflog[f] "filter error logged twice";
    sflog[f] := true;
    sferr[f] := false;
    sfinj[f] := false;
    sf[f].held := true;
  end;
  if !terr[s] then
    tlog[s] := false;
  end;
  if !sferr[f] then
    sflog[f] := false;
  end;
  pipe[k].terr  := false;
  pipe[k].sferr := false;
  pipe[k].stale := false;
  for v: Way do
    pipe[k].lkmask[v] := false;
  end;

  -- younger passes that already read these rows would now be stale
  for j: Stage do
    if pipe[j].valid & j < k & pipe[j].set = s then
      pipe[j].stale := true;
    end;
    if pipe[j].valid & j < k & pipe[j].sfread & pipe[k].sfread & pipe[j].sfset = f then
      pipe[j].stale := true;
    end;
  end;

  if pipe[k].abort then
    trk[t].st := TsReady;
    ClearPass(k);
    return;
  end;
  if trk[t].kind = KScrub then
    if pipe[k].acc != AccRead then
      ClearPass(k);
    end;
    trk[t].passed := true;
    Settle(t);
    return;
  end;

  -- tag and filter update
  switch trk[t].kind
  case KRead:
    if trk[t].alloc then
      tag[s][w].valid := true;
      tag[s][w].line  := l;
    end;
    sf[f].valid := true;
    sf[f].line  := l;
    sf[f].held  := true;
  case KWriteBack, KVictim:
    if pipe[k].acc != AccNone then
      tag[s][w].valid := true;
      tag[s][w].line  := l;
    end;
    if trk[t].kind = KWriteBack & sf[f].valid & sf[f].line = l then
      sf[f].held := false;
    end;
    if trk[t].kind = KVictim then
      trk[t].vdirty := false;
    end;
  end;

  -- slot A
  if pipe[k].acc = AccWrite then
    DataWrite(s, w, t);
  end;
  if pipe[k].second then
    cover "victim read followed by a second access" true;
    trk[t].dw := true;
  end;
  trk[t].passed := true;
  trk[t].st     := TsWait;
  -- only a data read has work after P5
  if pipe[k].acc != AccRead & pipe[k].acc != AccVictimRead then
    ClearPass(k);
  end;
  Settle(t);
end;

-- P8: read data corrected and delivered; a correctable error in a hit queues its write-back.
-- A victim read sends corrected data to memory and writes nothing back, because the way
-- is about to be overwritten by this tracker.
procedure ReadDone(k: Stage; ce: boolean);
var t: Trk;
    placed: boolean;
begin
  t := pipe[k].trk;
  if pipe[k].acc = AccRead & trk[t].kind = KRead then
    trk[t].dlv := true;
  end;
  if ce & pipe[k].acc = AccRead then
    placed := false;
    for i: CorrIx do
      if !corr[i].valid & !placed then
        corr[i].valid := true;
        corr[i].trk   := t;
        corr[i].set   := pipe[k].set;
        corr[i].way   := pipe[k].way;
        corr[i].stale := pipe[k].rdstale;
        placed := true;
      end;
    end;
    assert placed "correction queue overflow";
  else
    trk[t].rd := false;
    Settle(t);
  end;
end;

-- slot B: corrections first, then deferred writes
procedure SlotB();
var done: boolean;
    t: Trk;
begin
  done := false;
  for i: CorrIx do
    if corr[i].valid & !done then
      assert !corr[i].stale "correction overwrites newer data";
      cover "correction written in slot B" true;
      cover "deferred write waits behind a correction" exists u: Trk do trk[u].busy & trk[u].dw end;
      t := corr[i].trk;
      Invalidate(corr[i].set, corr[i].way, t);
      ClearCorr(i);
      trk[t].rd := false;
      Settle(t);
      done := true;
    end;
  end;
  for u: Trk do
    if !done & trk[u].busy & trk[u].dw then
      DataWrite(trk[u].lset, trk[u].lway, u);
      trk[u].dw := false;
      Settle(u);
      done := true;
    end;
  end;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate
begin
  cycle := 0;
  for k: Stage do
    ClearPass(k);
  end;
  for i: CorrIx do
    ClearCorr(i);
  end;
  for s: Set do
    for w: Way do
      tag[s][w].valid := false;
      tag[s][w].line  := 0;
    end;
    terr[s] := false;
    tlog[s] := false;
    tinj[s] := false;
  end;
  for f: SfSet do
    sf[f].valid := false;
    sf[f].line  := 0;
    sf[f].held  := false;
    sferr[f] := false;
    sflog[f] := false;
    sfinj[f] := false;
  end;
  for t: Trk do
    ClearTrk(t);
  end;
end;

-- =============================================================================
-- Environment between clock edges
-- =============================================================================

ruleset t: Trk do
  rule "memory fill returns"
    trk[t].busy & trk[t].passed & trk[t].fill
  ==>
  begin
    trk[t].fill := false;
    trk[t].dlv  := true;
    if trk[t].alloc then
      trk[t].dw := true;
    end;
    Settle(t);
  end;

  rule "CompAck arrives"
    trk[t].busy & trk[t].passed & trk[t].ack & trk[t].dlv
  ==>
  begin
    trk[t].ack := false;
    Settle(t);
  end;
end;

ruleset dirty: boolean do
  rule "back-invalidation answered"
    trk[TrkVic].busy & trk[TrkVic].kind = KVictim & trk[TrkVic].st = TsSnoop
  ==>
  begin
    if dirty then
      trk[TrkVic].vdirty := true;
      trk[TrkVic].st     := TsReady;
    else
      Complete(TrkVic);
    end;
  end;
end;

ruleset s: Set do
  rule "tag row bit flip"
    NoFlip()
  ==>
  begin
    terr[s] := true;
    tinj[s] := true;
  end;
end;

ruleset f: SfSet do
  rule "filter row parity flip"
    NoFlip() & sf[f].valid
  ==>
  begin
    sferr[f] := true;
    sfinj[f] := true;
  end;
end;

-- =============================================================================
-- Clock edge
-- =============================================================================

-- arrival: 0 is none, else line and kind of a new core request
ruleset arrival: 0 .. 2 * NumLines; ce: boolean; scrub: 0 .. NumSets do
  rule "clock"
    (arrival = 0 | exists t: Trk do t < NumGen & !trk[t].busy end)
    & (scrub = 0 | (EnableScrub & cycle = 0 & !trk[TrkScrub].busy))
    & (!ce | (pipe[8].valid & pipe[8].acc = AccRead))
  ==>
  var nt: TrkRef;
      tl: TrkRef;
      l: Line;
      iss: TrkRef;
  begin
    -- request arrival, queued behind the last tracker of its line
    if arrival != 0 then
      nt := TrkNone;
      for t: Trk do
        if t < NumGen & !trk[t].busy & nt = TrkNone then
          nt := t;
        end;
      end;
      l := (arrival - 1) / 2;
      tl := Tail(l);
      ClearTrk(nt);
      trk[nt].busy := true;
      trk[nt].line := l;
      if (arrival - 1) % 2 = 0 then
        trk[nt].kind := KRead;
      else
        trk[nt].kind := KWriteBack;
      end;
      trk[nt].prev := tl;
      if tl = TrkNone then
        trk[nt].st := TsReady;
      end;
    end;

    -- issue on even cycles: the victim tracker first, because a replaying pass may be
    -- waiting for it, then the lowest ready index
    if cycle = 0 then
      iss := TrkNone;
      if CanIssue(TrkVic) then
        iss := TrkVic;
      end;
      for t: Trk do
        if iss = TrkNone & CanIssue(t) then
          iss := t;
        end;
      end;
      assert !pipe[0].valid "P0 occupied";
      if iss != TrkNone then
        pipe[0].valid := true;
        pipe[0].trk   := iss;
        pipe[0].set   := SetOf(trk[iss].line);
        pipe[0].sfset := SfSetOf(trk[iss].line);
        pipe[0].sfread := true;
        pipe[0].terr  := terr[SetOf(trk[iss].line)];
        pipe[0].sferr := sferr[SfSetOf(trk[iss].line)];
        trk[iss].st   := TsPipe;
      elsif scrub != 0 & !LlcBusy(scrub - 1) then
        -- a scrub pass takes an issue slot that no tracker wants; its filter set is
        -- one that no tracker here uses
        ClearTrk(TrkScrub);
        trk[TrkScrub].busy := true;
        trk[TrkScrub].kind := KScrub;
        trk[TrkScrub].st   := TsPipe;
        pipe[0].valid := true;
        pipe[0].trk   := TrkScrub;
        pipe[0].set   := scrub - 1;
        pipe[0].sfset := 0;
        pipe[0].terr  := terr[scrub - 1];
      end;
    end;

    -- P3 samples the way locks of its set
    if pipe[3].valid then
      for w: Way do
        pipe[3].lkmask[w] := LockedBy(pipe[3].set, w, pipe[3].trk);
      end;
    end;

    if pipe[4].valid then
      Decide(4);
    end;

    if pipe[5].valid then
      assert cycle = 1 "row write in an even cycle";
      WriteRow(5);
    end;

    -- slot B before P8, so a correction found in P8 waits for the next slot B
    if cycle = 0 then
      SlotB();
    end;

    if pipe[8].valid & (pipe[8].acc = AccRead | pipe[8].acc = AccVictimRead) then
      ReadDone(8, ce);
    end;

    -- advance
    for j: 0 .. 7 do
      pipe[8 - j] := pipe[7 - j];
    end;
    ClearPass(0);
    cycle := 1 - cycle;
  end;
end;

-- =============================================================================
-- Invariants
-- =============================================================================

function Active(l: Line): Count;
var n: Count;
begin
  n := 0;
  for t: Trk do
    if HasLine(t, l) & trk[t].prev = TrkNone & n < 2 then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "at most one active tracker per line"
  forall l: Line do
    Active(l) <= 1
  end;

invariant "no pass for a line while its CompAck is awaited"
  forall k: Stage do
    !pipe[k].valid | k > 4 | pipe[k].trk = TrkScrub
    | !(HasLine(TrkAck, trk[pipe[k].trk].line))
  end;

invariant "an array error stays in its row until it is logged"
  (forall s: Set do !tinj[s] | terr[s] end) & (forall f: SfSet do !sfinj[f] | sferr[f] end);

invariant "one lock owner per way"
  forall a: Trk do
    forall b: Trk do
      a >= b | !(trk[a].busy & trk[b].busy & trk[a].lock & trk[b].lock
                 & trk[a].lset = trk[b].lset & trk[a].lway = trk[b].lway)
    end
  end;

liveness "every tracker can complete"
  !CheckDrain | Quiet();
