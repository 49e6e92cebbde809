-- Slice ordering messages

const
  SBS : 2;
  LINES : 2;
  SLOTS : 3;
  MSHRS : 2;
  GROUPS : 2;
  OPS : 3;
  HOLD_ENTRIES : 3;
  NEAR_ENTRIES : 2;
  FRB_ENTRIES : 1;
  WBB_ENTRIES : 2;
  REQUESTS : 3;
  DECISIONS : 3;
  MOVES : 2;
  POISON : 2;

  -- Set FAULT to 1..8 to replay a review case with its rule taken out.
  -- 1 one CAM entry per super-block, 2 merge past a younger decision,
  -- 3 far read waits for younger groups, 4 far writes of a line unordered,
  -- 5 CAM entry dropped at op_ready, 6 FRB reserved out of MSHR order,
  -- 7 failed line kept in the write-back, 8 refetched failed line dropped
  FAULT : 0;

type
  SbId : 0..SBS-1;
  LineId : 0..LINES-1;
  SlotId : 0..SLOTS-1;
  SlotCount : 0..SLOTS;
  Data : 0..1;
  Value : 0..POISON;
  MshrId : scalarset(MSHRS);
  GroupId : scalarset(GROUPS);
  ChainIdx : 0..OPS-1;
  ChainLen : 0..OPS;
  HoldIdx : 0..HOLD_ENTRIES-1;
  HoldLen : 0..HOLD_ENTRIES;
  NearIdx : 0..NEAR_ENTRIES-1;
  NearLen : 0..NEAR_ENTRIES;
  FrbId : 0..FRB_ENTRIES-1;
  WbbId : scalarset(WBB_ENTRIES);
  MoveIdx : 0..MOVES-1;
  MoveLen : 0..MOVES;

  LineState : enum { ABSENT, PRESENT, DIRTY };

  -- bad: the observed line holds the data of a failed far read
  Resident : record
    valid : boolean;
    start : SlotId;
    state : array [LineId] of LineState;
    bad : boolean;
  end;

  LineRef : record
    sb : SbId;
    line : LineId;
  end;

  OpKind : enum { OP_MSHR, OP_GROUP };

  ChainItem : record
    kind : OpKind;
    mshr : MshrId;
    grp : GroupId;
  end;

  MoveState : enum { MV_WAIT, MV_READ, MV_HAVE, MV_DONE };

  Move : record
    state : MoveState;
    source : SlotId;
    target : SlotId;
    line : LineRef;
    data : Value;
  end;

  MshrState : enum { M_FREE, M_ACTIVE, M_READY };

  Mshr : record
    state : MshrState;
    failed : boolean;
    sb : SbId;
    pend : array [SbId] of array [LineId] of boolean;
    fetch : array [LineId] of boolean;
    fill : array [LineId] of boolean;
    slot : array [LineId] of SlotId;
    moves : array [MoveIdx] of Move;
    moveCount : MoveLen;
  end;

  ReadState : enum { RO_NONE, RO_WAIT, RO_HANDED };

  Group : record
    live : boolean;
    sb : SbId;
    read : array [LineId] of ReadState;
    slot : array [LineId] of SlotId;
    expect : array [LineId] of Value;
  end;

  NearBuf : enum { NB_RBUF, NB_WBB, NB_MOVE, NB_WDB, NB_FRB };

  NearEntry : record
    write : boolean;
    buffer : NearBuf;
    slot : SlotId;
    line : LineRef;
    data : Value;
    mshr : MshrId;
    frb : FrbId;
    wbb : WbbId;
    move : MoveIdx;
  end;

  HoldEntry : record
    write : boolean;
    err : boolean;
    line : LineRef;
    slot : SlotId;
    data : Value;
    mshr : MshrId;
  end;

  FrbState : enum { FR_FREE, FR_FULL, FR_HANDED };

  FrbEntry : record
    state : FrbState;
    mshr : MshrId;
    line : LineId;
    data : Value;
  end;

  WbbState : enum { WB_FREE, WB_READING, WB_FULL, WB_WRITING };

  WbbEntry : record
    state : WbbState;
    grp : GroupId;
    line : LineRef;
    data : Value;
  end;

  Outcome : enum { HIT, BLOCK_MISS, SB_MISS };
  BlockCase : enum { BM_GROW, BM_RELOCATE, BM_EVICT };

var
  tags : array [SbId] of Resident;
  chain : array [ChainIdx] of ChainItem;
  chainLen : ChainLen;
  mshr : array [MshrId] of Mshr;
  grp : array [GroupId] of Group;
  hold : array [HoldIdx] of HoldEntry;
  holdLen : HoldLen;
  near : array [NearIdx] of NearEntry;
  nearLen : NearLen;
  frb : array [FrbId] of FrbEntry;
  wbb : array [WbbId] of WbbEntry;
  nearMem : array [SlotId] of Value;
  content : array [SlotId] of LineRef;
  farMem : array [SbId] of array [LineId] of Value;
  latest : array [SbId] of array [LineId] of Value;
  observed : LineRef;
  decisions : 0..DECISIONS;
  errUsed : boolean;
  failed : boolean;
  repairPending : boolean;

-- Layout helpers

function Wrap(x : 0..3 * SLOTS) : SlotId;
begin
  return x % SLOTS;
end;

function Size(s : SbId) : SlotCount;
var n : SlotCount;
begin
  n := 0;
  if tags[s].valid then
    for l : LineId do
      if tags[s].state[l] != ABSENT then n := n + 1; end;
    endfor;
  end;
  return n;
end;

function SlotOf(s : SbId; l : LineId) : SlotId;
var n : SlotCount;
begin
  n := 0;
  for j : LineId do
    if j < l & tags[s].state[j] != ABSENT then n := n + 1; end;
  endfor;
  return Wrap(tags[s].start + n);
end;

function Claims(s : SbId; k : SlotId) : boolean;
begin
  return tags[s].valid & Wrap(k + SLOTS - tags[s].start) < Size(s);
end;

function Other(s : SbId) : SbId;
begin
  return SBS - 1 - s;
end;

function GapAfter(s : SbId) : SlotCount;
var n : SbId;
begin
  n := Other(s);
  if !tags[n].valid then return SLOTS - Size(s); end;
  return Wrap(tags[n].start + SLOTS - Wrap(tags[s].start + Size(s)));
end;

function Classify(s : SbId; l : LineId) : Outcome;
begin
  if !tags[s].valid then return SB_MISS; end;
  if tags[s].state[l] = ABSENT then return BLOCK_MISS; end;
  return HIT;
end;

function CaseOf(s : SbId) : BlockCase;
var n : SbId;
begin
  n := Other(s);
  if GapAfter(s) >= 1 then return BM_GROW; end;
  if GapAfter(n) >= Size(n) then return BM_RELOCATE; end;
  return BM_EVICT;
end;

function HasDirty(s : SbId) : boolean;
begin
  return exists l : LineId do tags[s].state[l] = DIRTY endexists;
end;

function IsObserved(s : SbId; l : LineId) : boolean;
begin
  return s = observed.sb & l = observed.line;
end;

-- Check a miss would fetch the observed line, which can then fail once per run
function CanFail(s : SbId; l : LineId; full : boolean; wide : boolean) : boolean;
begin
  if errUsed | s != observed.sb then return false; end;
  switch Classify(s, l)
  case HIT:
    return false;
  case BLOCK_MISS:
    return l = observed.line & !full;
  case SB_MISS:
    return (wide | l = observed.line) & !(full & l = observed.line);
  endswitch;
end;

function HasAbove(s : SbId; l : LineId) : boolean;
begin
  return exists j : LineId do j > l & tags[s].state[j] != ABSENT endexists;
end;

-- Chain helpers

function PosOfMshr(m : MshrId) : ChainLen;
begin
  for i : ChainIdx do
    if i < chainLen & chain[i].kind = OP_MSHR & chain[i].mshr = m then return i; end;
  endfor;
  return OPS;
end;

function PosOfGroup(g : GroupId) : ChainLen;
begin
  for i : ChainIdx do
    if i < chainLen & chain[i].kind = OP_GROUP & chain[i].grp = g then return i; end;
  endfor;
  return OPS;
end;

function GroupHanded(g : GroupId) : boolean;
begin
  return forall l : LineId do grp[g].read[l] != RO_WAIT endforall;
end;

-- An item may touch the row once every older item of the set has finished handing.
function ChainGo(p : ChainLen) : boolean;
begin
  return forall i : ChainIdx do
    i >= p | (chain[i].kind = OP_GROUP & GroupHanded(chain[i].grp))
  endforall;
end;

function FreeMshr() : MshrId;
begin
  for m : MshrId do
    if mshr[m].state = M_FREE then return m; end;
  endfor;
  error "no free MSHR";
end;

function FreeGroup() : GroupId;
begin
  for g : GroupId do
    if !grp[g].live then return g; end;
  endfor;
  error "no free group";
end;

function MshrAvail() : boolean;
begin
  return exists m : MshrId do mshr[m].state = M_FREE endexists;
end;

function GroupAvail() : boolean;
begin
  return exists g : GroupId do !grp[g].live endexists;
end;

-- Look up the hazard CAM, youngest matching operation first
function CamHit(s : SbId; l : LineId) : boolean;
begin
  return exists m : MshrId do mshr[m].state != M_FREE & mshr[m].pend[s][l] endexists;
end;

function CamMshr(s : SbId; l : LineId) : MshrId;
var best : MshrId;
    found : boolean;
begin
  found := false;
  for i : ChainIdx do
    if i < chainLen & chain[i].kind = OP_MSHR then
      if mshr[chain[i].mshr].pend[s][l] then
        if FAULT = 1 then
          if !found then best := chain[i].mshr; end;
        else
          best := chain[i].mshr;
        end;
        found := true;
      end;
    end;
  endfor;
  assert found "CAM lookup without a hit";
  return best;
end;

-- Find the active MSHR a block miss could merge into
function Mergeable(m : MshrId; s : SbId) : boolean;
begin
  return mshr[m].state = M_ACTIVE & mshr[m].sb = s
    & (FAULT = 2 | PosOfMshr(m) = chainLen - 1);
end;

function MergeTarget(s : SbId) : MshrId;
var best : MshrId;
begin
  for m : MshrId do
    if Mergeable(m, s) then best := m; end;
  endfor;
  return best;
end;

function CanMerge(s : SbId; l : LineId) : boolean;
begin
  return CaseOf(s) = BM_GROW & !HasAbove(s, l)
    & exists m : MshrId do Mergeable(m, s) endexists;
end;

function Requests() : 0..HOLD_ENTRIES + NEAR_ENTRIES;
var n : 0..HOLD_ENTRIES + NEAR_ENTRIES;
begin
  n := holdLen;
  for i : NearIdx do
    if i < nearLen & (near[i].buffer = NB_RBUF | near[i].buffer = NB_WDB) then n := n + 1; end;
  endfor;
  return n;
end;

-- Resource checks before a decision
function CanDecide(s : SbId; l : LineId) : boolean;
begin
  if Requests() = REQUESTS then return false; end;
  switch Classify(s, l)
  case HIT:
    if CamHit(s, l) then return holdLen < HOLD_ENTRIES; end;
    return nearLen < NEAR_ENTRIES;
  case BLOCK_MISS:
    if holdLen = HOLD_ENTRIES then return false; end;
    if CanMerge(s, l) then return true; end;
    if !MshrAvail() | chainLen = OPS then return false; end;
    if CaseOf(s) = BM_EVICT & HasDirty(Other(s)) then return GroupAvail() & chainLen + 1 < OPS; end;
    return true;
  case SB_MISS:
    if holdLen = HOLD_ENTRIES | !MshrAvail() | chainLen = OPS then return false; end;
    if !tags[Other(s)].valid | !HasDirty(Other(s)) then return true; end;
    return GroupAvail() & chainLen + 1 < OPS;
  endswitch;
end;

-- Queue helpers

procedure PushNear(w : boolean; b : NearBuf; k : SlotId; s : SbId; l : LineId; d : Value);
begin
  assert nearLen < NEAR_ENTRIES "near queue overflow";
  undefine near[nearLen];
  near[nearLen].write := w;
  near[nearLen].buffer := b;
  near[nearLen].slot := k;
  near[nearLen].line.sb := s;
  near[nearLen].line.line := l;
  if b = NB_RBUF | b = NB_WDB then near[nearLen].data := d; end;
  nearLen := nearLen + 1;
end;

procedure PushHold(w : boolean; e : boolean; s : SbId; l : LineId; k : SlotId; d : Value; m : MshrId);
begin
  assert holdLen < HOLD_ENTRIES "hold queue overflow";
  hold[holdLen].write := w;
  hold[holdLen].err := e;
  hold[holdLen].line.sb := s;
  hold[holdLen].line.line := l;
  hold[holdLen].slot := k;
  hold[holdLen].data := d;
  hold[holdLen].mshr := m;
  holdLen := holdLen + 1;
end;

procedure PopNear(i : NearIdx);
begin
  for j : NearIdx do
    if j >= i & j + 1 < nearLen then near[j] := near[j + 1]; end;
  endfor;
  nearLen := nearLen - 1;
  undefine near[nearLen];
end;

procedure PopHold(i : HoldIdx);
begin
  for j : HoldIdx do
    if j >= i & j + 1 < holdLen then hold[j] := hold[j + 1]; end;
  endfor;
  holdLen := holdLen - 1;
  undefine hold[holdLen];
end;

procedure PopChain(i : ChainIdx);
begin
  for j : ChainIdx do
    if j >= i & j + 1 < chainLen then chain[j] := chain[j + 1]; end;
  endfor;
  chainLen := chainLen - 1;
  undefine chain[chainLen];
end;

procedure PushMshr(m : MshrId);
begin
  chain[chainLen].kind := OP_MSHR;
  chain[chainLen].mshr := m;
  chainLen := chainLen + 1;
end;

procedure PushGroup(g : GroupId);
begin
  chain[chainLen].kind := OP_GROUP;
  chain[chainLen].grp := g;
  chainLen := chainLen + 1;
end;

-- Operation setup

function NewMshr(s : SbId) : MshrId;
var m : MshrId;
begin
  m := FreeMshr();
  undefine mshr[m];
  mshr[m].state := M_ACTIVE;
  mshr[m].failed := false;
  mshr[m].sb := s;
  for t : SbId do
    for l : LineId do mshr[m].pend[t][l] := false; endfor;
  endfor;
  for l : LineId do
    mshr[m].fetch[l] := false;
    mshr[m].fill[l] := false;
  endfor;
  mshr[m].moveCount := 0;
  PushMshr(m);
  return m;
end;

procedure AddMove(m : MshrId; source : SlotId; target : SlotId; s : SbId; l : LineId);
var i : MoveLen;
begin
  i := mshr[m].moveCount;
  assert i < MOVES "too many moves";
  mshr[m].moves[i].state := MV_WAIT;
  mshr[m].moves[i].source := source;
  mshr[m].moves[i].target := target;
  mshr[m].moves[i].line.sb := s;
  mshr[m].moves[i].line.line := l;
  mshr[m].moveCount := i + 1;
end;

-- A failed line holds no defined data, so no eviction writes it back. A line that a
-- later miss fetched again holds defined data and is written back.
function DropFailed(v : SbId; l : LineId) : boolean;
begin
  if !IsObserved(v, l) | FAULT = 7 then return false; end;
  if FAULT = 8 then return failed; end;
  return tags[v].bad;
end;

-- Evict a resident, with one victim record when it has dirty lines
procedure Evict(v : SbId);
var g : GroupId;
begin
  if HasDirty(v) then
    g := FreeGroup();
    undefine grp[g];
    grp[g].live := true;
    grp[g].sb := v;
    for l : LineId do
      if tags[v].state[l] = DIRTY & !DropFailed(v, l) then
        grp[g].read[l] := RO_WAIT;
        grp[g].slot[l] := SlotOf(v, l);
        grp[g].expect[l] := latest[v][l];
      else
        grp[g].read[l] := RO_NONE;
      end;
    endfor;
    PushGroup(g);
  end;
  undefine tags[v];
  tags[v].valid := false;
end;

procedure Fetch(m : MshrId; l : LineId; k : SlotId; full : boolean);
begin
  mshr[m].pend[mshr[m].sb][l] := true;
  mshr[m].slot[l] := k;
  if !full then
    mshr[m].fetch[l] := true;
    mshr[m].fill[l] := true;
  end;
end;

procedure MarkFailed(m : MshrId; s : SbId);
begin
  mshr[m].failed := true;
  tags[s].bad := true;
  failed := true;
  errUsed := true;
end;

-- Take one request through the tag state in acceptance order
procedure Decide(s : SbId; l : LineId; write : boolean; full : boolean; d : Value; wide : boolean; fail : boolean);
var m : MshrId;
    n : SbId;
    c : BlockCase;
    k : SlotId;
    p : SlotId;
    e : Value;
    slverr : boolean;
begin
  n := Other(s);

  -- A request to a failed line is answered SLVERR until a full write replaces it. A miss on
  -- a failed line of an evicted residency is served normally.
  slverr := IsObserved(s, l) & !full & (fail | (failed & Classify(s, l) = HIT));

  switch Classify(s, l)
  case HIT:
    if write then
      tags[s].state[l] := DIRTY;
      if !slverr then latest[s][l] := d; end;
    end;
    e := latest[s][l];
    k := SlotOf(s, l);
    if CamHit(s, l) then
      PushHold(write, slverr, s, l, k, e, CamMshr(s, l));
    elsif slverr then
      -- Answered without a near access
    elsif write then
      PushNear(true, NB_WDB, k, s, l, e);
    else
      PushNear(false, NB_RBUF, k, s, l, e);
    end;

  case BLOCK_MISS:
    if CanMerge(s, l) then
      m := MergeTarget(s);
    else
      c := CaseOf(s);
      if c = BM_EVICT then Evict(n); end;
      m := NewMshr(s);

      -- Relocate the neighbour to the start of the gap after it
      if c = BM_RELOCATE then
        p := Wrap(tags[n].start + Size(n));
        for j : LineId do
          if tags[n].state[j] != ABSENT then
            k := SlotOf(n, j);
            AddMove(m, k, Wrap(k + p + SLOTS - tags[n].start), n, j);
            mshr[m].pend[n][j] := true;
          end;
        endfor;
        tags[n].start := p;
      end;

      -- Shift the lines above the miss, highest first
      for j := LINES - 1 to 0 by -1 do
        if j > l & tags[s].state[j] != ABSENT then
          k := SlotOf(s, j);
          AddMove(m, k, Wrap(k + 1), s, j);
          mshr[m].pend[s][j] := true;
        end;
      endfor;
    end;
    if write then
      tags[s].state[l] := DIRTY;
      if !slverr then latest[s][l] := d; end;
    else
      tags[s].state[l] := PRESENT;
    end;
    k := SlotOf(s, l);
    Fetch(m, l, k, full);
    PushHold(write, slverr, s, l, k, latest[s][l], m);
    if fail then MarkFailed(m, s); end;

  case SB_MISS:
    p := 0;
    if tags[n].valid then
      if SLOTS - Size(n) >= (wide ? LINES : 1) then
        p := Wrap(tags[n].start + Size(n));
      else
        p := tags[n].start;
        Evict(n);
      end;
    end;
    m := NewMshr(s);
    tags[s].valid := true;
    tags[s].start := p;
    tags[s].bad := false;
    for j : LineId do
      tags[s].state[j] := (wide | j = l) ? PRESENT : ABSENT;
    endfor;
    if write then
      tags[s].state[l] := DIRTY;
      if !slverr then latest[s][l] := d; end;
    end;
    for j : LineId do
      if tags[s].state[j] != ABSENT then
        Fetch(m, j, SlotOf(s, j), full & j = l);
      end;
    endfor;
    PushHold(write, slverr, s, l, SlotOf(s, l), latest[s][l], m);
    if fail then MarkFailed(m, s); end;
  endswitch;

  -- A full write ends the failure of its line, also in a new residency
  if full & IsObserved(s, l) then
    failed := false;
    tags[s].bad := false;
  end;
end;

-- Slots that no resident, record or queued access needs lose their contents
procedure Tidy();
var used : boolean;
begin
  for k : SlotId do
    used := false;
    for s : SbId do
      if tags[s].valid then
        for l : LineId do
          if tags[s].state[l] != ABSENT & SlotOf(s, l) = k then
            if !CamHit(s, l) then
              used := true;
            elsif !isundefined(content[k].sb) then
              if content[k].sb = s & content[k].line = l then used := true; end;
            end;
          end;
        endfor;
      end;
    endfor;
    for g : GroupId do
      if grp[g].live then
        for l : LineId do
          if grp[g].read[l] = RO_WAIT & grp[g].slot[l] = k then used := true; end;
        endfor;
      end;
    endfor;
    for i : NearIdx do
      if i < nearLen & near[i].slot = k then used := true; end;
    endfor;
    for i : HoldIdx do
      if i < holdLen & hold[i].slot = k then used := true; end;
    endfor;
    for m : MshrId do
      if mshr[m].state != M_FREE then
        for i : MoveIdx do
          if i < mshr[m].moveCount & mshr[m].moves[i].state = MV_WAIT & mshr[m].moves[i].source = k then
            used := true;
          end;
        endfor;
      end;
    endfor;
    if !used then
      undefine nearMem[k];
      undefine content[k];
    end;
  endfor;
end;

function Quiet() : boolean;
begin
  return chainLen = 0 & holdLen = 0 & nearLen = 0
    & forall f : FrbId do frb[f].state = FR_FREE endforall
    & forall w : WbbId do wbb[w].state = WB_FREE endforall;
end;

function MovesHanded(m : MshrId) : boolean;
begin
  return forall i : MoveIdx do
    i >= mshr[m].moveCount | mshr[m].moves[i].state = MV_DONE
  endforall;
end;

-- Miss and write-back engines

function FarReadAllowed(m : MshrId; l : LineId) : boolean;
begin
  return mshr[m].state != M_FREE & mshr[m].fetch[l]
    & (exists f : FrbId do frb[f].state = FR_FREE endexists)
    & (FAULT = 6 | forall i : ChainIdx do
         i >= PosOfMshr(m) | chain[i].kind != OP_MSHR
         | forall j : LineId do !mshr[chain[i].mshr].fetch[j] endforall
       endforall)
    & forall g : GroupId do
        !grp[g].live | grp[g].sb != mshr[m].sb
        | (FAULT != 3 & PosOfGroup(g) > PosOfMshr(m))
      endforall;
end;

procedure IssueFarRead(m : MshrId; l : LineId);
var f : FrbId;
begin
  for i : FrbId do
    if frb[i].state = FR_FREE then f := i; end;
  endfor;
  frb[f].state := FR_FULL;
  frb[f].mshr := m;
  frb[f].line := l;
  if mshr[m].failed & IsObserved(mshr[m].sb, l) then
    frb[f].data := POISON;
  else
    frb[f].data := farMem[mshr[m].sb][l];
  end;
  mshr[m].fetch[l] := false;
end;

function OlderFarWrite(w : WbbId) : boolean;
begin
  return exists v : WbbId do
    v != w & wbb[v].state != WB_FREE & wbb[v].line = wbb[w].line
    & PosOfGroup(wbb[v].grp) < PosOfGroup(wbb[w].grp)
  endexists;
end;

-- Hand every step that its rules allow, oldest operation first
procedure Engines(var changed : boolean);
var l : LineId;
    w : WbbId;
begin
  -- Issue far reads
  if FAULT != 6 then
    for m : MshrId do
      for j : LineId do
        if FarReadAllowed(m, j) then
          IssueFarRead(m, j);
          changed := true;
        end;
      endfor;
    endfor;
  end;

  for m : MshrId do
    if mshr[m].state = M_ACTIVE & ChainGo(PosOfMshr(m)) then

      -- Hand moves, one at a time
      for i : MoveIdx do
        if i < mshr[m].moveCount & nearLen < NEAR_ENTRIES then
          if mshr[m].moves[i].state = MV_WAIT & (i = 0 | mshr[m].moves[i - 1].state = MV_DONE) then
            PushNear(false, NB_MOVE, mshr[m].moves[i].source, mshr[m].moves[i].line.sb, mshr[m].moves[i].line.line, 0);
            near[nearLen - 1].mshr := m;
            near[nearLen - 1].move := i;
            mshr[m].moves[i].state := MV_READ;
            changed := true;
          elsif mshr[m].moves[i].state = MV_HAVE then
            PushNear(true, NB_MOVE, mshr[m].moves[i].target, mshr[m].moves[i].line.sb, mshr[m].moves[i].line.line, 0);
            near[nearLen - 1].data := mshr[m].moves[i].data;
            undefine mshr[m].moves[i].data;
            mshr[m].moves[i].state := MV_DONE;
            changed := true;
          end;
        end;
      endfor;

      -- Hand fills whose data is in the far read buffer
      if MovesHanded(m) then
        for f : FrbId do
          if frb[f].state = FR_FULL & nearLen < NEAR_ENTRIES then
            if frb[f].mshr = m then
              l := frb[f].line;
              if mshr[m].fill[l] then
                PushNear(true, NB_FRB, mshr[m].slot[l], mshr[m].sb, l, 0);
                near[nearLen - 1].frb := f;
                frb[f].state := FR_HANDED;
                undefine frb[f].mshr;
                undefine frb[f].line;
                mshr[m].fill[l] := false;
                changed := true;
              end;
            end;
          end;
        endfor;
      end;
    end;
  endfor;

  -- Hand read-outs into the write-back buffer
  for g : GroupId do
    if grp[g].live & ChainGo(PosOfGroup(g)) then
      for j : LineId do
        if grp[g].read[j] = RO_WAIT & nearLen < NEAR_ENTRIES
           & exists v : WbbId do wbb[v].state = WB_FREE endexists then
          for v : WbbId do
            if wbb[v].state = WB_FREE then w := v; end;
          endfor;
          wbb[w].state := WB_READING;
          wbb[w].grp := g;
          wbb[w].line.sb := grp[g].sb;
          wbb[w].line.line := j;
          PushNear(false, NB_WBB, grp[g].slot[j], grp[g].sb, j, 0);
          near[nearLen - 1].wbb := w;
          grp[g].read[j] := RO_HANDED;
          changed := true;
        end;
      endfor;
    end;
  endfor;

  -- Issue far writes
  for v : WbbId do
    if wbb[v].state = WB_FULL & (FAULT = 4 | !OlderFarWrite(v)) then
      wbb[v].state := WB_WRITING;
      changed := true;
    end;
  endfor;
end;

-- Raise op_ready and retire operations as soon as they qualify
procedure Settle();
var changed : boolean;
    p : ChainLen;
begin
  changed := true;
  while changed do
    changed := false;
    Engines(changed);
    for m : MshrId do
      if mshr[m].state = M_ACTIVE & MovesHanded(m) & ChainGo(PosOfMshr(m))
         & forall l : LineId do !mshr[m].fetch[l] & !mshr[m].fill[l] endforall then
        mshr[m].state := M_READY;
        if FAULT = 5 then
          for s : SbId do
            for l : LineId do mshr[m].pend[s][l] := false; endfor;
          endfor;
        end;
        changed := true;
      end;
      if mshr[m].state = M_READY
         & forall i : HoldIdx do i >= holdLen | hold[i].mshr != m endforall then
        if mshr[m].failed then repairPending := true; end;
        PopChain(PosOfMshr(m));
        undefine mshr[m];
        mshr[m].state := M_FREE;
        changed := true;
      end;
    endfor;
    for g : GroupId do
      if grp[g].live & GroupHanded(g)
         & forall w : WbbId do wbb[w].state = WB_FREE | wbb[w].grp != g endforall then
        PopChain(PosOfGroup(g));
        undefine grp[g];
        grp[g].live := false;
        changed := true;
      end;
    endfor;
  endwhile;
end;

procedure Finish();
begin
  Settle();
  Tidy();
end;

-- Requests and maintenance

procedure Reset();
begin
  for s : SbId do
    undefine tags[s];
    tags[s].valid := false;
    for l : LineId do
      farMem[s][l] := 0;
      latest[s][l] := 0;
    endfor;
  endfor;
  undefine chain;
  chainLen := 0;
  for m : MshrId do
    undefine mshr[m];
    mshr[m].state := M_FREE;
  endfor;
  for g : GroupId do
    undefine grp[g];
    grp[g].live := false;
  endfor;
  undefine hold;
  holdLen := 0;
  undefine near;
  nearLen := 0;
  for f : FrbId do
    undefine frb[f];
    frb[f].state := FR_FREE;
  endfor;
  for w : WbbId do
    undefine wbb[w];
    wbb[w].state := WB_FREE;
  endfor;
  undefine nearMem;
  undefine content;
  decisions := 0;
  errUsed := false;
  failed := false;
  repairPending := false;
end;

-- Only the observed line carries data, because the rules treat every line alike
-- and two values per line would multiply the states by every line in flight.
-- The two super-blocks are interchangeable, so only super-block 0 is observed.
ruleset l : LineId do
  startstate "reset"
  begin
    observed.sb := 0;
    observed.line := l;
    Reset();
  end;
end;

-- Start again once the request budget is spent and everything has drained.
-- A state that cannot drain after the last decision is reported as a deadlock.
rule "restart"
  decisions = DECISIONS & Quiet() & !repairPending
==>
begin
  Reset();
end;

-- A full write hits only a failed line, where it differs from a partial write.
-- With fail set, the far read of the observed line that the decision issues will fail.
ruleset s : SbId; l : LineId; wide : boolean; fail : boolean do
  rule "read"
    decisions < DECISIONS & CanDecide(s, l) & (wide -> !tags[s].valid)
    & (fail -> CanFail(s, l, false, wide))
  ==>
  begin
    Decide(s, l, false, false, 0, wide, fail);
    decisions := decisions + 1;
    Finish();
  end;

  ruleset d : Data; full : boolean do
    rule "write"
      decisions < DECISIONS & (d = 0 | IsObserved(s, l)) & CanDecide(s, l) & (wide -> !tags[s].valid)
      & (full -> Classify(s, l) != HIT | (failed & IsObserved(s, l)))
      & (fail -> CanFail(s, l, full, wide))
    ==>
    begin
      Decide(s, l, true, full, d, wide, fail);
      decisions := decisions + 1;
      Finish();
    end;
  end;
end;

ruleset s : SbId do
  rule "flush step"
    decisions < DECISIONS & tags[s].valid & (HasDirty(s) -> GroupAvail() & chainLen < OPS)
  ==>
  begin
    Evict(s);
    decisions := decisions + 1;
    Finish();
  end;
end;

-- The repair step of a failed miss evicts its super-block when it is resident
rule "repair step"
  repairPending
  & (tags[observed.sb].valid & HasDirty(observed.sb) -> GroupAvail() & chainLen < OPS)
==>
begin
  if tags[observed.sb].valid then Evict(observed.sb); end;
  failed := false;
  repairPending := false;
  Finish();
end;

-- Hold queue

-- A request answered SLVERR leaves the queue without a near access
rule "hold release"
  nearLen < NEAR_ENTRIES
  & exists i : HoldIdx do i < holdLen & mshr[hold[i].mshr].state = M_READY endexists
==>
var i : HoldLen;
begin
  i := 0;
  while mshr[hold[i].mshr].state != M_READY do i := i + 1; end;
  if !hold[i].err then
    PushNear(hold[i].write, hold[i].write ? NB_WDB : NB_RBUF, hold[i].slot, hold[i].line.sb, hold[i].line.line, hold[i].data);
  end;
  PopHold(i);
  Finish();
end;

-- Far memory

-- Far reads issue as soon as they are allowed, except that with FAULT 6 they
-- issue in any order so that a younger MSHR can take the buffer first.
ruleset m : MshrId; l : LineId do
  rule "far read issue"
    FAULT = 6 & FarReadAllowed(m, l)
  ==>
  begin
    IssueFarRead(m, l);
    Finish();
  end;
end;

ruleset w : WbbId do
  rule "far write resp"
    wbb[w].state = WB_WRITING
  ==>
  begin
    assert !OlderFarWrite(w) "far writes of a line completed out of order";
    assert wbb[w].data != POISON "far write of a failed line";
    farMem[wbb[w].line.sb][wbb[w].line.line] := wbb[w].data;
    undefine wbb[w];
    wbb[w].state := WB_FREE;
    Finish();
  end;
end;

-- Near memory: per-slot order, any order across slots

ruleset i : NearIdx do
  rule "near complete"
    i < nearLen
    & forall j : NearIdx do
        j >= i | near[j].slot != near[i].slot | (!near[j].write & !near[i].write)
      endforall
  ==>
  var k : SlotId;
      m : MshrId;
      x : MoveIdx;
  begin
    k := near[i].slot;
    switch near[i].buffer
    case NB_RBUF:
      assert content[k] = near[i].line "read found another line in its slot";
      assert nearMem[k] = near[i].data "read did not return the latest write";
    case NB_WBB:
      assert wbb[near[i].wbb].state = WB_READING "unexpected read-out data";
      assert content[k] = near[i].line "read-out found another line in its slot";
      wbb[near[i].wbb].data := nearMem[k];
      wbb[near[i].wbb].state := WB_FULL;
      assert nearMem[k] = grp[wbb[near[i].wbb].grp].expect[near[i].line.line] "read-out missed the latest write";
    case NB_WDB:
      nearMem[k] := near[i].data;
      content[k] := near[i].line;
    case NB_FRB:
      assert frb[near[i].frb].state = FR_HANDED "unexpected fill response";
      nearMem[k] := frb[near[i].frb].data;
      content[k] := near[i].line;
      undefine frb[near[i].frb];
      frb[near[i].frb].state := FR_FREE;
    case NB_MOVE:
      if near[i].write then
        nearMem[k] := near[i].data;
        content[k] := near[i].line;
      else
        m := near[i].mshr;
        x := near[i].move;
        assert mshr[m].state = M_ACTIVE & mshr[m].moves[x].state = MV_READ "unexpected move read data";
        assert content[k] = near[i].line "move read found another line in its slot";
        mshr[m].moves[x].data := nearMem[k];
        mshr[m].moves[x].state := MV_HAVE;
      end;
    endswitch;
    PopNear(i);
    Finish();
  end;
end;

-- Properties

invariant "no two residents claim a slot"
  forall k : SlotId do !(Claims(0, k) & Claims(1, k)) endforall;

invariant "drained row and far memory hold the latest writes"
  Quiet() ->
  forall s : SbId do forall l : LineId do
    (tags[s].valid & tags[s].state[l] != ABSENT & !(IsObserved(s, l) & tags[s].bad)
       -> nearMem[SlotOf(s, l)] = latest[s][l] & content[SlotOf(s, l)].sb = s
          & content[SlotOf(s, l)].line = l)
    & ((tags[s].valid & tags[s].state[l] = DIRTY & !(IsObserved(s, l) & tags[s].bad))
       | farMem[s][l] = latest[s][l])
  endforall endforall;

