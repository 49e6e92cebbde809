-- Tag pipeline timing

const
  SETS : 2;
  SBS : 2;
  LINES : 2;
  SLOTS : 3;
  MSHRS : 2;
  GROUPS : 1;
  OPS : 3;
  HOLD_ENTRIES : 2;
  REQUESTS : 2;
  UPDATES : 2;
  ATTACH : HOLD_ENTRIES / 2;

  -- Requests to set 1 are reads of the first SIDE_SBS super-blocks, which keeps its layouts few.
  SIDE_SBS : 1;

  -- Writes go to the first WRITE_SBS super-blocks of set 0.
  WRITE_SBS : 2;

  -- Set to 0 to leave out early predictor updates or policy markers. The update order and
  -- policy capture checks need them.
  EARLY_UPDATES : 1;
  POLICY_MARKERS : 1;

  -- Set FAULT to 1..12 to replay a case with its rule taken out.
  -- 1 S3 lookup blind to the S4 allocation of the same cycle,
  -- 2 MSHR retires past a lookup hit still in S3 or S4,
  -- 3 one CAM entry per super-block, 4 no bypass into the S1 read,
  -- 5 no update record reserved at allocation,
  -- 6 placement reads the policy of its own cycle,
  -- 7 no stage 3 wait behind an unplaced allocation,
  -- 8 attached line state not merged into the placement,
  -- 9 no stage 3 wait behind a decision in flight,
  -- 10 no update record reserved at decision hand-off,
  -- 11 decision hand-off with an older request in the issue slot,
  -- 12 decision and placement in flight together
  FAULT : 0;

type
  SetId : 0..SETS-1;
  SbId : 0..SBS-1;
  LineId : 0..LINES-1;
  SlotId : 0..SLOTS-1;
  SlotCount : 0..SLOTS;
  MshrId : scalarset(MSHRS);
  GroupId : scalarset(GROUPS);
  ChainIdx : 0..OPS-1;
  ChainLen : 0..OPS;
  HoldIdx : 0..HOLD_ENTRIES-1;
  HoldLen : 0..HOLD_ENTRIES;
  StageId : 1..4;
  UpdateIdx : 0..UPDATES-1;
  UpdateLen : 0..UPDATES;
  AttachCount : 0..ATTACH;

  LineState : enum { ABSENT, PRESENT, DIRTY };

  Resident : record
    valid : boolean;
    start : SlotId;
    state : array [LineId] of LineState;
  end;

  TagSet : record
    res : array [SbId] of Resident;
  end;

  ReqKind : enum { P_READ, P_WRITE };

  Stage : record
    valid : boolean;
    kind : ReqKind;
    set : SetId;
    sb : SbId;
    line : LineId;
    view : TagSet;
    camHit : boolean;
    camMshr : MshrId;
  end;

  OpKind : enum { OP_MSHR, OP_GROUP };

  ChainItem : record
    kind : OpKind;
    mshr : MshrId;
    grp : GroupId;
  end;

  MshrState : enum { M_FREE, M_ACTIVE, M_READY };

  Mshr : record
    state : MshrState;
    set : SetId;
    sb : SbId;
    pend : array [SbId] of array [LineId] of boolean;
  end;

  Group : record
    live : boolean;
    handed : boolean;
    set : SetId;
  end;

  HoldEntry : record
    set : SetId;
    sb : SbId;
    line : LineId;
    mshr : MshrId;
  end;

  -- The ahead count is a checker field that counts older decisions with an unwritten update.
  UpdateRecord : record
    filled : boolean;
    ahead : UpdateLen;
  end;

  -- The behind flag is a checker field set while an older decision has not handed off.
  Placement : record
    valid : boolean;
    kind : ReqKind;
    set : SetId;
    sb : SbId;
    line : LineId;
    mshr : MshrId;
    policy : boolean;
    state : array [LineId] of LineState;
    attachWrite : array [LineId] of boolean;
    attached : AttachCount;
    reserved : boolean;
    recorded : boolean;
    slot : UpdateIdx;
    ahead : UpdateLen;
    behind : boolean;
  end;

  Decision : record
    valid : boolean;
    kind : ReqKind;
    set : SetId;
    sb : SbId;
    line : LineId;
    reserved : boolean;
    slot : UpdateIdx;
    ahead : UpdateLen;
    behind : boolean;
  end;

  -- The after flags are checker fields that mark operations decided after the issued hit.
  Issue : record
    valid : boolean;
    set : SetId;
    after : array [MshrId] of boolean;
    afterGroup : array [GroupId] of boolean;
  end;

  Outcome : enum { HIT, BLOCK_MISS, SB_MISS };
  BlockCase : enum { BM_GROW, BM_RELOCATE, BM_EVICT };

var
  sram : array [SetId] of TagSet;
  pipe : array [StageId] of Stage;
  chain : array [ChainIdx] of ChainItem;
  chainLen : ChainLen;
  mshr : array [MshrId] of Mshr;
  grp : array [GroupId] of Group;
  hold : array [HoldIdx] of HoldEntry;
  holdLen : HoldLen;
  draining : boolean;
  place : Placement;
  dec : Decision;
  issue : Issue;
  update : array [UpdateIdx] of UpdateRecord;
  updateLen : UpdateLen;
  policy : boolean;

-- Layout helpers

function Wrap(x : 0..3 * SLOTS) : SlotId;
begin
  return x % SLOTS;
end;

function Size(t : TagSet; s : SbId) : SlotCount;
var n : SlotCount;
begin
  n := 0;
  if t.res[s].valid then
    for l : LineId do
      if t.res[s].state[l] != ABSENT then n := n + 1; end;
    endfor;
  end;
  return n;
end;

function Claims(t : TagSet; s : SbId; k : SlotId) : boolean;
begin
  return t.res[s].valid & Wrap(k + SLOTS - t.res[s].start) < Size(t, s);
end;

function SameTags(a : TagSet; b : TagSet) : boolean;
begin
  for s : SbId do
    if a.res[s].valid != b.res[s].valid then return false; end;
    if a.res[s].valid then
      if a.res[s].start != b.res[s].start then return false; end;
      for l : LineId do
        if a.res[s].state[l] != b.res[s].state[l] then return false; end;
      endfor;
    end;
  endfor;
  return true;
end;

function Other(s : SbId) : SbId;
begin
  return SBS - 1 - s;
end;

function GapAfter(t : TagSet; s : SbId) : SlotCount;
var n : SbId;
begin
  n := Other(s);
  if !t.res[n].valid then return SLOTS - Size(t, s); end;
  return Wrap(t.res[n].start + SLOTS - Wrap(t.res[s].start + Size(t, s)));
end;

function Classify(t : TagSet; s : SbId; l : LineId) : Outcome;
begin
  if !t.res[s].valid then return SB_MISS; end;
  if t.res[s].state[l] = ABSENT then return BLOCK_MISS; end;
  return HIT;
end;

function CaseOf(t : TagSet; s : SbId) : BlockCase;
begin
  if GapAfter(t, s) >= 1 then return BM_GROW; end;
  if GapAfter(t, Other(s)) >= Size(t, Other(s)) then return BM_RELOCATE; end;
  return BM_EVICT;
end;

function HasDirty(t : TagSet; s : SbId) : boolean;
begin
  return exists l : LineId do t.res[s].state[l] = DIRTY endexists;
end;

function HasAbove(t : TagSet; s : SbId; l : LineId) : boolean;
begin
  return exists j : LineId do j > l & t.res[s].state[j] != ABSENT endexists;
end;

-- Chain and CAM helpers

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

function ItemSet(i : ChainIdx) : SetId;
begin
  if chain[i].kind = OP_MSHR then return mshr[chain[i].mshr].set; end;
  return grp[chain[i].grp].set;
end;

-- Every older item of the same set has finished handing
function ChainGo(p : ChainIdx) : boolean;
begin
  return forall i : ChainIdx do
    i >= p | ItemSet(i) != ItemSet(p) | (chain[i].kind = OP_GROUP & grp[chain[i].grp].handed)
  endforall;
end;

-- Return the position of the youngest item of a set, or OPS when it has none
function Youngest(st : SetId) : ChainLen;
var y : ChainLen;
begin
  y := OPS;
  for i : ChainIdx do
    if i < chainLen then
      if ItemSet(i) = st then y := i; end;
    end;
  endfor;
  return y;
end;

function CamHit(st : SetId; s : SbId; l : LineId) : boolean;
begin
  return exists m : MshrId do
    mshr[m].state != M_FREE & mshr[m].set = st & mshr[m].pend[s][l]
  endexists;
end;

-- Return the youngest live MSHR moving the line
function CamMshr(st : SetId; s : SbId; l : LineId; oldest : boolean) : MshrId;
var best : MshrId;
    found : boolean;
begin
  found := false;
  for i : ChainIdx do
    if i < chainLen & chain[i].kind = OP_MSHR then
      if mshr[chain[i].mshr].set = st & mshr[chain[i].mshr].pend[s][l] & !(oldest & found) then
        best := chain[i].mshr;
        found := true;
      end;
    end;
  endfor;
  if place.valid & place.set = st & mshr[place.mshr].pend[s][l] & !(oldest & found) then
    best := place.mshr;
    found := true;
  end;
  assert found "CAM lookup without a hit";
  return best;
end;

function FreeMshrs() : 0..MSHRS;
var n : 0..MSHRS;
begin
  n := 0;
  for m : MshrId do
    if mshr[m].state = M_FREE then n := n + 1; end;
  endfor;
  return n;
end;

function FreeGroups() : 0..GROUPS;
var n : 0..GROUPS;
begin
  n := 0;
  for g : GroupId do
    if !grp[g].live then n := n + 1; end;
  endfor;
  return n;
end;

-- A block miss merges into the youngest operation of its set when that is an active MSHR of its super-block
function CanMerge(t : TagSet; st : SetId; s : SbId; l : LineId) : boolean;
var y : ChainLen;
begin
  if CaseOf(t, s) != BM_GROW | HasAbove(t, s, l) then return false; end;
  y := Youngest(st);
  if y = OPS then return false; end;
  if chain[y].kind != OP_MSHR then return false; end;
  return mshr[chain[y].mshr].state = M_ACTIVE & mshr[chain[y].mshr].sb = s;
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

procedure PopChain(i : ChainIdx);
begin
  for j : ChainIdx do
    if j >= i & j + 1 < chainLen then chain[j] := chain[j + 1]; end;
  endfor;
  chainLen := chainLen - 1;
  undefine chain[chainLen];
end;

procedure PushHold(st : SetId; s : SbId; l : LineId; m : MshrId);
begin
  assert holdLen < HOLD_ENTRIES "hold queue overflow";
  hold[holdLen].set := st;
  hold[holdLen].sb := s;
  hold[holdLen].line := l;
  hold[holdLen].mshr := m;
  holdLen := holdLen + 1;
end;

procedure PopHold(i : HoldIdx);
begin
  for j : HoldIdx do
    if j >= i & j + 1 < holdLen then hold[j] := hold[j + 1]; end;
  endfor;
  holdLen := holdLen - 1;
  undefine hold[holdLen];
end;

-- Issue slot checker

-- Mark operations of the issued request's set that are decided while it waits
procedure MarkMshr(st : SetId; m : MshrId);
begin
  if issue.valid & issue.set = st then issue.after[m] := true; end;
end;

procedure MarkGroup(st : SetId; g : GroupId);
begin
  if issue.valid & issue.set = st then issue.afterGroup[g] := true; end;
end;

procedure IssueHit(st : SetId);
begin
  issue.valid := true;
  issue.set := st;
  for m : MshrId do issue.after[m] := false; endfor;
  for g : GroupId do issue.afterGroup[g] := false; endfor;
end;

-- Update queue and placement helpers

procedure PushUpdate(filled : boolean; ahead : UpdateLen);
begin
  assert updateLen < UPDATES "update queue overflow";
  update[updateLen].filled := filled;
  update[updateLen].ahead := ahead;
  updateLen := updateLen + 1;
end;

-- Fill the entry's update record and forward its layout into every stage of the set
procedure ForwardLayout(st : SetId);
begin
  for i : StageId do
    if i >= 2 & pipe[i].valid & pipe[i].set = st then pipe[i].view := sram[st]; end;
  endfor;
end;

procedure WriteLayout(st : SetId; reserved : boolean; slot : UpdateIdx; ahead : UpdateLen);
begin
  if reserved then
    update[slot].filled := true;
  else
    PushUpdate(true, ahead);
  end;
  ForwardLayout(st);
end;

-- Write the oldest record to the predictor table, never past an unfilled one
procedure WriteUpdate();
begin
  if updateLen > 0 & update[0].filled then
    assert update[0].ahead = 0 "predictor table written out of decision order";
    for j : UpdateIdx do
      if j + 1 < updateLen then
        update[j] := update[j + 1];
        update[j].ahead := update[j].ahead - 1;
      end;
    endfor;
    updateLen := updateLen - 1;
    undefine update[updateLen];
    if place.valid then
      if place.reserved & place.slot = 0 then
        place.reserved := false;
        place.recorded := true;
      elsif place.reserved then
        place.slot := place.slot - 1;
      elsif place.ahead > 0 then
        place.ahead := place.ahead - 1;
      end;
    end;
    if dec.valid then
      if dec.reserved then
        dec.slot := dec.slot - 1;
      elsif dec.ahead > 0 then
        dec.ahead := dec.ahead - 1;
      end;
    end;
  end;
end;

-- Older decisions with an unwritten update, unreserved entries included
function UpdatesAhead() : UpdateLen;
var n : UpdateLen;
begin
  n := updateLen;
  if place.valid & !place.reserved & !place.recorded then n := n + 1; end;
  if dec.valid & !dec.reserved then n := n + 1; end;
  return n;
end;

function IsAttach(x : Stage) : boolean;
begin
  return place.valid & x.set = place.set & x.sb = place.sb & x.line > place.line;
end;

-- A request over the attach limit waits in stage 3 as a non-attacher, so it does not hold
-- up the placement. Nor does an attacher in stage 3 behind another request in stage 4,
-- which may itself wait for the placement to finish (a block miss of another set).
function AttachInFlight() : boolean;
begin
  if pipe[4].valid then return IsAttach(pipe[4]); end;
  return pipe[3].valid & IsAttach(pipe[3]) & place.attached < ATTACH;
end;

function PlaceFits() : boolean;
var n : SbId;
    needGroup : boolean;
    t : TagSet;
begin
  t := sram[place.set];
  n := Other(place.sb);
  needGroup := t.res[n].valid & Size(t, n) + LINES - place.line > SLOTS & HasDirty(t, n);
  if chainLen = OPS then return false; end;
  return !needGroup | (FreeGroups() > 0 & chainLen + 1 < OPS);
end;

-- Structural decisions

-- Resources a request at S4 needs this cycle, a block miss only those of its hand-off
function CanDecide(t : TagSet; x : Stage; early : boolean) : boolean;
begin
  if IsAttach(x) then
    return holdLen < HOLD_ENTRIES & updateLen < UPDATES;
  end;

  switch Classify(t, x.sb, x.line)
  case HIT:
    return (!x.camHit | holdLen < HOLD_ENTRIES) & (!early | updateLen < UPDATES);
  case BLOCK_MISS:
    if dec.valid | (FAULT != 12 & place.valid) then return false; end;
    return FAULT = 10 | updateLen < UPDATES;
  case SB_MISS:
    if place.valid | (FAULT != 12 & dec.valid) | FreeMshrs() = 0 then return false; end;
    return FAULT = 5 | updateLen < UPDATES;
  endswitch;
end;

-- Resources the decision in flight needs to finish
function CanFinish() : boolean;
var t : TagSet;
    needGroup : boolean;
begin
  t := sram[dec.set];
  if holdLen = HOLD_ENTRIES | (!dec.reserved & updateLen = UPDATES) then return false; end;
  if CanMerge(t, dec.set, dec.sb, dec.line) then return true; end;
  needGroup := CaseOf(t, dec.sb) = BM_EVICT & HasDirty(t, Other(dec.sb));
  if FreeMshrs() = 0 | chainLen = OPS then return false; end;
  return !needGroup | (FreeGroups() > 0 & chainLen + 1 < OPS);
end;

procedure Evict(var t : TagSet; st : SetId; v : SbId);
var g : GroupId;
begin
  if HasDirty(t, v) then
    for i : GroupId do
      if !grp[i].live then g := i; end;
    endfor;
    grp[g].live := true;
    grp[g].handed := false;
    grp[g].set := st;
    PushGroup(g);
    MarkGroup(st, g);
  end;
  undefine t.res[v];
  t.res[v].valid := false;
end;

function TakeMshr(st : SetId; s : SbId) : MshrId;
var m : MshrId;
begin
  for i : MshrId do
    if mshr[i].state = M_FREE then m := i; end;
  endfor;
  mshr[m].state := M_ACTIVE;
  mshr[m].set := st;
  mshr[m].sb := s;
  for t : SbId do
    for l : LineId do mshr[m].pend[t][l] := false; endfor;
  endfor;
  MarkMshr(st, m);
  return m;
end;

function NewMshr(st : SetId; s : SbId) : MshrId;
var m : MshrId;
begin
  m := TakeMshr(st, s);
  PushMshr(m);
  return m;
end;

-- Allocate a super-block miss and leave its layout to the placement
procedure Allocate(x : Stage; var m : MshrId);
begin
  m := TakeMshr(x.set, x.sb);
  for j : LineId do mshr[m].pend[x.sb][j] := j >= x.line; endfor;
  place.behind := dec.valid;
  place.valid := true;
  place.kind := x.kind;
  place.set := x.set;
  place.sb := x.sb;
  place.line := x.line;
  place.mshr := m;
  place.policy := policy;
  for j : LineId do
    place.state[j] := (j < x.line) ? ABSENT : PRESENT;
    place.attachWrite[j] := false;
  endfor;
  if x.kind = P_WRITE then place.state[x.line] := DIRTY; end;
  place.attached := 0;
  place.recorded := false;
  place.slot := 0;
  place.ahead := 0;

  -- Reserve the update record now so that later updates queue behind it
  if FAULT = 5 then
    place.reserved := false;
    place.ahead := updateLen;
  else
    place.reserved := true;
    place.slot := updateLen;
    PushUpdate(false, updateLen);
  end;
end;

-- Move a block miss from S4 into the decision entry
procedure HandOff(x : Stage);
var ahead : UpdateLen;
begin
  ahead := UpdatesAhead();
  dec.behind := place.valid;
  dec.valid := true;
  dec.kind := x.kind;
  dec.set := x.set;
  dec.sb := x.sb;
  dec.line := x.line;
  dec.slot := 0;
  dec.ahead := 0;

  -- Reserve the update record at hand-off so that passing hits queue behind it
  if FAULT = 10 then
    dec.reserved := false;
    dec.ahead := ahead;
  else
    dec.reserved := true;
    dec.slot := updateLen;
    PushUpdate(false, ahead);
  end;
end;

-- Hold an attacher on the new MSHR and merge its line state into the entry
procedure Attach(x : Stage);
begin
  assert x.camHit & x.camMshr = place.mshr "attached request not held on the placement's MSHR";
  PushHold(x.set, x.sb, x.line, place.mshr);
  if x.kind = P_WRITE then
    place.state[x.line] := DIRTY;
    place.attachWrite[x.line] := true;
  end;
  place.attached := place.attached + 1;
  PushUpdate(true, UpdatesAhead());
end;

-- Apply a block miss to the tag set and return the MSHR that holds its request
procedure DecideBlockMiss(var t : TagSet; st : SetId; s : SbId; l : LineId; k : ReqKind;
                          var m : MshrId);
var n : SbId;
    c : BlockCase;
    p : SlotId;
begin
  n := Other(s);
  if CanMerge(t, st, s, l) then
    m := chain[Youngest(st)].mshr;
    MarkMshr(st, m);
  else
    c := CaseOf(t, s);
    if c = BM_EVICT then Evict(t, st, n); end;
    m := NewMshr(st, s);
    if c = BM_RELOCATE then
      p := Wrap(t.res[n].start + Size(t, n));
      for j : LineId do
        if t.res[n].state[j] != ABSENT then mshr[m].pend[n][j] := true; end;
      endfor;
      t.res[n].start := p;
    end;
    for j : LineId do
      if j > l & t.res[s].state[j] != ABSENT then mshr[m].pend[s][j] := true; end;
    endfor;
  end;
  t.res[s].state[l] := (k = P_WRITE) ? DIRTY : PRESENT;
  mshr[m].pend[s][l] := true;
end;

-- One clock cycle

procedure Clock(arrive : boolean; a : Stage; early : boolean);
var x : Stage;
    t : TagSet;
    st : SetId;
    lookHit : boolean;
    lookMshr : MshrId;
    retire : array [MshrId] of boolean;
    release : HoldLen;
    advance : boolean;
    wrote : boolean;
    held : boolean;
    alloc : boolean;
    blocked : boolean;
    m : MshrId;
    y : MshrId;
    found : boolean;
    old : TagSet;
begin
  WriteUpdate();

  -- Look up the CAM for the request in S3
  lookHit := false;
  if pipe[3].valid then
    lookHit := CamHit(pipe[3].set, pipe[3].sb, pipe[3].line);
    if lookHit then
      lookMshr := CamMshr(pipe[3].set, pipe[3].sb, pipe[3].line, FAULT = 3);
    end;
  end;

  -- Pick MSHRs that retire at the end of the cycle
  for i : MshrId do
    retire[i] := mshr[i].state = M_READY
      & forall j : HoldIdx do j >= holdLen | hold[j].mshr != i endforall;
  endfor;

  -- Release the oldest held request whose MSHR is ready
  release := HOLD_ENTRIES;
  for j : HoldIdx do
    if release = HOLD_ENTRIES & j < holdLen & mshr[hold[j].mshr].state = M_READY then
      release := j;
    end;
  endfor;
  if release < HOLD_ENTRIES then
    for j : HoldIdx do
      if j < release then
        assert !(hold[j].set = hold[release].set & hold[j].sb = hold[release].sb
          & hold[j].line = hold[release].line)
          "held request released ahead of an older one to its line";
      end;
    endfor;
    PopHold(release);
  end;

  -- Decide at S4
  st := 0;
  wrote := false;
  held := false;
  alloc := false;
  advance := true;
  if pipe[4].valid then
    x := pipe[4];
    st := x.set;
    old := sram[st];
    assert SameTags(x.view, sram[st]) "S4 decided on a stale tag view";
    assert !(place.valid & place.set = st) | IsAttach(x)
      "request to the set passed an unplaced allocation";
    assert !(dec.valid & dec.set = st) "request to the set passed a decision in flight";

    -- Wait for the issue slot, and hand a block miss off only once it is empty
    if issue.valid
      & !(FAULT = 11 & !IsAttach(x) & Classify(x.view, x.sb, x.line) = BLOCK_MISS) then
      advance := false;
    elsif !CanDecide(x.view, x, early) then
      advance := false;
    else
      -- Drop a lookup hit whose MSHR has retired since S3
      if FAULT != 2 & x.camHit then
        if mshr[x.camMshr].state = M_FREE | retire[x.camMshr] then x.camHit := false; end;
      end;

      -- Compare the hold decision with the CAM entries that stay live
      if Classify(x.view, x.sb, x.line) = HIT then
        found := false;
        for i : ChainIdx do
          if i < chainLen & chain[i].kind = OP_MSHR then
            if mshr[chain[i].mshr].set = st & mshr[chain[i].mshr].pend[x.sb][x.line]
              & !retire[chain[i].mshr] then
              y := chain[i].mshr;
              found := true;
            end;
          end;
        endfor;
        if found then
          assert x.camHit "hit dispatched on a line that an operation still moves";
          assert x.camMshr = y "request held on an older operation than the one moving its line";
        else
          assert !x.camHit "request held on an operation that no longer moves its line";
        end;
      end;

      if IsAttach(x) then
        Attach(x);
      else
        switch Classify(x.view, x.sb, x.line)
        case HIT:
          t := x.view;
          if x.kind = P_WRITE then t.res[x.sb].state[x.line] := DIRTY; end;
          if x.camHit then
            held := true;
            m := x.camMshr;
            PushHold(st, x.sb, x.line, m);
          else
            IssueHit(st);
          end;
          if early & (place.valid | dec.valid) then PushUpdate(true, UpdatesAhead()); end;
          sram[st] := t;
          wrote := true;
        case BLOCK_MISS:
          HandOff(x);
        case SB_MISS:
          Allocate(x, m);
          alloc := true;
        endswitch;
      end;

      -- Let the S3 lookup see an allocation made in the same cycle
      if FAULT != 1 & pipe[3].valid & (held | alloc) then
        if pipe[3].set = st & mshr[m].pend[pipe[3].sb][pipe[3].line] then
          lookHit := true;
          lookMshr := CamMshr(pipe[3].set, pipe[3].sb, pipe[3].line, FAULT = 3);
        end;
      end;
    end;
  end;

  -- Retire
  for i : MshrId do
    if retire[i] then
      PopChain(PosOfMshr(i));
      undefine mshr[i];
      mshr[i].state := M_FREE;
    end;
  endfor;

  -- Drop a lookup hit in the cycle its MSHR retires, also in a stalled S4.
  -- The MSHR can be allocated again off the main path before the request is decided.
  if FAULT != 2 & !advance & pipe[4].camHit then
    if retire[pipe[4].camMshr] then pipe[4].camHit := false; end;
  end;

  -- Hold requests to a set with an entry in flight in S3, except an attacher
  blocked := false;
  if advance & pipe[3].valid then
    if FAULT != 7 & place.valid & pipe[3].set = place.set then
      blocked := !(IsAttach(pipe[3]) & place.attached < ATTACH);
    end;
    if FAULT != 9 & dec.valid & pipe[3].set = dec.set then
      blocked := true;
    end;
  end;

  if blocked then
    undefine pipe[4];
    pipe[4].valid := false;
    if wrote then
      if pipe[3].set = st then pipe[3].view := sram[st]; end;
      if pipe[2].valid & pipe[2].set = st then pipe[2].view := sram[st]; end;
    end;
  end;

  -- Advance the stages with the S4 write bypassed into every younger one
  if advance & !blocked then
    pipe[4] := pipe[3];
    if pipe[4].valid then
      if wrote & pipe[4].set = st then pipe[4].view := sram[st]; end;
      pipe[4].camHit := lookHit;
      if lookHit then
        pipe[4].camMshr := lookMshr;
        if FAULT != 2 & retire[lookMshr] then pipe[4].camHit := false; end;
      end;
    end;
    pipe[3] := pipe[2];
    if pipe[3].valid & wrote & pipe[3].set = st then pipe[3].view := sram[st]; end;
    pipe[2] := pipe[1];
    if pipe[2].valid then
      pipe[2].view := sram[pipe[2].set];
      if FAULT = 4 & wrote & pipe[2].set = st then pipe[2].view := old; end;
    end;
    undefine pipe[1];
    pipe[1].valid := false;
    if arrive then pipe[1] := a; end;
  end;
end;

-- Reset state

procedure ClearPipe();
begin
  for i : StageId do
    undefine pipe[i];
    pipe[i].valid := false;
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
  draining := false;
  undefine place;
  place.valid := false;
  undefine dec;
  dec.valid := false;
  undefine issue;
  issue.valid := false;
  undefine update;
  updateLen := 0;
  policy := false;
end;

startstate "reset"
begin
  undefine sram;
  for c : SetId do
    for s : SbId do sram[c].res[s].valid := false; endfor;
  endfor;
  ClearPipe();
end;

-- An idle state with line 1 of super-block 0 resident in both sets (set 0 only when set 1
-- takes no requests), as a read miss on that line and a drain leave it. It is reachable from reset, so it only shortens the
-- traces that need a resident in each set.
startstate "resident in both sets"
begin
  undefine sram;
  for c : SetId do
    sram[c].res[0].valid := c = 0 | SIDE_SBS > 0;
    if sram[c].res[0].valid then
      sram[c].res[0].start := 0;
      sram[c].res[0].state[0] := ABSENT;
      sram[c].res[0].state[1] := PRESENT;
    end;
    sram[c].res[1].valid := false;
  endfor;
  ClearPipe();
end;

-- Clock edges, with or without a new request

function Idle() : boolean;
begin
  return chainLen = 0 & holdLen = 0 & !place.valid & !dec.valid & !issue.valid
    & updateLen = 0 & forall i : StageId do !pipe[i].valid endforall;
end;

-- The early flag says whether a hit decided in this cycle crosses an update threshold.
-- It is taken only while a placement or decision is in flight, the only time its record
-- can be written out of order.
ruleset e : boolean do
  rule "clock"
    !Idle() & (e -> EARLY_UPDATES = 1 & (place.valid | dec.valid))
  ==>
  var a : Stage;
  begin
    undefine a;
    Clock(false, a, e);
  end;
end;

-- The decision in flight and the issued hit count as requests in the pipeline.
function InPipe() : 0..6;
var n : 0..6;
begin
  n := 0;
  for i : StageId do
    if pipe[i].valid then n := n + 1; end;
  endfor;
  if dec.valid then n := n + 1; end;
  if issue.valid then n := n + 1; end;
  return n;
end;

ruleset e : boolean; k : ReqKind; c : SetId; s : SbId; l : LineId do
  rule "clock with request"
    InPipe() < REQUESTS & !draining & (c = 0 | (s < SIDE_SBS & k = P_READ))
    & (k = P_WRITE -> s < WRITE_SBS)
    & (e -> EARLY_UPDATES = 1 & (place.valid | dec.valid))
  ==>
  var a : Stage;
  begin
    undefine a;
    a.valid := true;
    a.kind := k;
    a.set := c;
    a.sb := s;
    a.line := l;
    Clock(true, a, e);
  end;
end;

-- A state that cannot drain once requests stop is reported as a deadlock.
rule "stop requests"
  !draining & !Idle()
==>
begin
  draining := true;
end;

rule "resume requests"
  draining & Idle()
==>
begin
  draining := false;
end;

-- Placement, decision and policy marker

-- The slice fills the reserved record as soon as the layout is built, ahead of the
-- placement, because an attacher may wait for room in the update queue while the placement
-- waits for the attacher.
rule "placement fills its update record"
  place.valid & place.reserved & !update[place.slot].filled
==>
begin
  update[place.slot].filled := true;
end;

rule "placement writes the layout"
  place.valid & !AttachInFlight() & holdLen < HOLD_ENTRIES & PlaceFits()
    & (place.reserved | place.recorded | updateLen < UPDATES)
==>
var t : TagSet;
    n : SbId;
    p : SlotId;
    used : boolean;
begin
  -- Place the new resident after the neighbor or over it
  t := sram[place.set];
  n := Other(place.sb);
  p := 0;
  if t.res[n].valid then
    if Size(t, n) + LINES - place.line <= SLOTS then
      p := Wrap(t.res[n].start + Size(t, n));
    else
      p := t.res[n].start;
      Evict(t, place.set, n);
    end;
  end;

  used := (FAULT = 6) ? policy : place.policy;
  assert used = place.policy "placement used a policy other than the one captured at allocation";

  -- Write the entry with the attached line states merged
  t.res[place.sb].valid := true;
  t.res[place.sb].start := p;
  for j : LineId do
    if FAULT = 8 then
      t.res[place.sb].state[j] := (j < place.line) ? ABSENT : PRESENT;
      if j = place.line & place.kind = P_WRITE then t.res[place.sb].state[j] := DIRTY; end;
    else
      t.res[place.sb].state[j] := place.state[j];
    end;
    if place.attachWrite[j] then
      assert t.res[place.sb].state[j] = DIRTY "placement lost the line state of an attached write";
    end;
  endfor;
  sram[place.set] := t;

  -- Hand the chain entry, the demanded request and the update record
  assert !place.behind "placement handed off ahead of an older decision";
  PushMshr(place.mshr);
  PushHold(place.set, place.sb, place.line, place.mshr);
  if place.recorded then
    ForwardLayout(place.set);
  else
    WriteLayout(place.set, place.reserved, place.slot, place.ahead);
  end;
  if dec.valid then dec.behind := false; end;

  -- Start the marker value afresh, because only a change since the capture matters
  policy := false;

  undefine place;
  place.valid := false;
end;

rule "decision writes the layout"
  dec.valid & CanFinish()
==>
var t : TagSet;
    m : MshrId;
begin
  t := sram[dec.set];
  assert Classify(t, dec.sb, dec.line) = BLOCK_MISS "decision in flight found its line placed";
  DecideBlockMiss(t, dec.set, dec.sb, dec.line, dec.kind, m);
  sram[dec.set] := t;

  -- Hand the held request and the update record
  assert !dec.behind "decision handed off ahead of an older placement";
  PushHold(dec.set, dec.sb, dec.line, m);
  WriteLayout(dec.set, dec.reserved, dec.slot, dec.ahead);
  if place.valid then place.behind := false; end;

  undefine dec;
  dec.valid := false;
end;

-- A marker that changes the victim policy can pass a placement. Only a change since the
-- capture matters, and a second change is not taken, because toggling back and forth would
-- hide a stuck placement from the deadlock check.
rule "policy marker"
  POLICY_MARKERS = 1 & place.valid & policy = place.policy
==>
begin
  policy := !policy;
end;

-- Near scheduler taking the issued hit, after any number of cycles of back-pressure
rule "issue slot drains"
  issue.valid
==>
begin
  undefine issue;
  issue.valid := false;
end;

-- Miss and write-back engines

ruleset m : MshrId do
  rule "op ready"
    mshr[m].state = M_ACTIVE & PosOfMshr(m) < chainLen & ChainGo(PosOfMshr(m))
  ==>
  begin
    assert !(issue.valid & issue.set = mshr[m].set & issue.after[m])
      "operation handed ahead of an older hit of its set in the issue slot";
    mshr[m].state := M_READY;
  end;
end;

ruleset g : GroupId do
  rule "read-outs handed"
    grp[g].live & !grp[g].handed & ChainGo(PosOfGroup(g))
  ==>
  begin
    assert !(issue.valid & issue.set = grp[g].set & issue.afterGroup[g])
      "read-out handed ahead of an older hit of its set in the issue slot";
    grp[g].handed := true;
  end;

  rule "group retire"
    grp[g].live & grp[g].handed
  ==>
  begin
    PopChain(PosOfGroup(g));
    undefine grp[g];
    grp[g].live := false;
  end;
end;

-- Properties

invariant "no two residents claim a slot"
  forall c : SetId do
    forall k : SlotId do !(Claims(sram[c], 0, k) & Claims(sram[c], 1, k)) endforall
  endforall;

invariant "every held request has a live MSHR"
  forall j : HoldIdx do j >= holdLen | mshr[hold[j].mshr].state != M_FREE endforall;
