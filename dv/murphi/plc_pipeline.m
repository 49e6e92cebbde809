-- Tag pipeline timing

const
  SBS : 2;
  LINES : 2;
  SLOTS : 3;
  MSHRS : 2;
  GROUPS : 1;
  OPS : 3;
  HOLD_ENTRIES : 2;
  DECIDE_CYCLES : 2;
  REQUESTS : 2;
  UPDATES : 2;
  ATTACH : HOLD_ENTRIES / 2;

  -- Set FAULT to 1..8 to replay a case with its rule taken out.
  -- 1 S3 lookup blind to the S4 allocation of the same cycle,
  -- 2 MSHR retires past a lookup hit still in S3 or S4,
  -- 3 one CAM entry per super-block, 4 no bypass into the S1 read,
  -- 5 no update record reserved at allocation,
  -- 6 placement reads the policy of its own cycle,
  -- 7 no stage 3 wait behind an unplaced allocation,
  -- 8 attached line state not merged into the placement
  FAULT : 0;

type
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
  DecideCount : 0..DECIDE_CYCLES;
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
    sb : SbId;
    line : LineId;
    view : TagSet;
    camHit : boolean;
    camMshr : MshrId;
    cycles : DecideCount;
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
    sb : SbId;
    pend : array [SbId] of array [LineId] of boolean;
  end;

  Group : record
    live : boolean;
    handed : boolean;
  end;

  HoldEntry : record
    sb : SbId;
    line : LineId;
    mshr : MshrId;
  end;

  -- The ahead count is a checker field that counts older decisions with an unwritten update.
  UpdateRecord : record
    filled : boolean;
    ahead : UpdateLen;
  end;

  Placement : record
    valid : boolean;
    kind : ReqKind;
    sb : SbId;
    line : LineId;
    mshr : MshrId;
    policy : boolean;
    state : array [LineId] of LineState;
    attachWrite : array [LineId] of boolean;
    attached : AttachCount;
    reserved : boolean;
    slot : UpdateIdx;
    ahead : UpdateLen;
  end;

  Outcome : enum { HIT, BLOCK_MISS, SB_MISS };
  BlockCase : enum { BM_GROW, BM_RELOCATE, BM_EVICT };

var
  sram : TagSet;
  pipe : array [StageId] of Stage;
  chain : array [ChainIdx] of ChainItem;
  chainLen : ChainLen;
  mshr : array [MshrId] of Mshr;
  grp : array [GroupId] of Group;
  hold : array [HoldIdx] of HoldEntry;
  holdLen : HoldLen;
  draining : boolean;
  place : Placement;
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

function ChainGo(p : ChainLen) : boolean;
begin
  return forall i : ChainIdx do
    i >= p | (chain[i].kind = OP_GROUP & grp[chain[i].grp].handed)
  endforall;
end;

function CamHit(s : SbId; l : LineId) : boolean;
begin
  return exists m : MshrId do mshr[m].state != M_FREE & mshr[m].pend[s][l] endexists;
end;

-- Return the youngest live MSHR moving the line
function CamMshr(s : SbId; l : LineId; oldest : boolean) : MshrId;
var best : MshrId;
    found : boolean;
begin
  found := false;
  for i : ChainIdx do
    if i < chainLen & chain[i].kind = OP_MSHR then
      if mshr[chain[i].mshr].pend[s][l] & !(oldest & found) then
        best := chain[i].mshr;
        found := true;
      end;
    end;
  endfor;
  if place.valid & mshr[place.mshr].pend[s][l] & !(oldest & found) then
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

-- A block miss merges into the youngest operation when that is an active MSHR of its super-block
function CanMerge(t : TagSet; s : SbId; l : LineId) : boolean;
begin
  if CaseOf(t, s) != BM_GROW | HasAbove(t, s, l) | chainLen = 0 then return false; end;
  if chain[chainLen - 1].kind != OP_MSHR then return false; end;
  return mshr[chain[chainLen - 1].mshr].state = M_ACTIVE & mshr[chain[chainLen - 1].mshr].sb = s;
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

procedure PushHold(s : SbId; l : LineId; m : MshrId);
begin
  assert holdLen < HOLD_ENTRIES "hold queue overflow";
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

-- Update queue and placement helpers

procedure PushUpdate(filled : boolean; ahead : UpdateLen);
begin
  assert updateLen < UPDATES "update queue overflow";
  update[updateLen].filled := filled;
  update[updateLen].ahead := ahead;
  updateLen := updateLen + 1;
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
      if place.reserved then
        place.slot := place.slot - 1;
      elsif place.ahead > 0 then
        place.ahead := place.ahead - 1;
      end;
    end;
  end;
end;

-- Older decisions with an unwritten update, the unreserved placement included
function UpdatesAhead() : UpdateLen;
begin
  if place.valid & !place.reserved then return updateLen + 1; end;
  return updateLen;
end;

function IsAttach(x : Stage) : boolean;
begin
  return place.valid & x.sb = place.sb & x.line > place.line;
end;

function AttachInFlight() : boolean;
begin
  return exists i : StageId do
    i >= 3 & pipe[i].valid & IsAttach(pipe[i])
  endexists;
end;

function PlaceFits() : boolean;
var n : SbId;
    needGroup : boolean;
begin
  n := Other(place.sb);
  needGroup := sram.res[n].valid & Size(sram, n) + LINES - place.line > SLOTS
    & HasDirty(sram, n);
  if chainLen = OPS then return false; end;
  return !needGroup | (FreeGroups() > 0 & chainLen + 1 < OPS);
end;

-- Structural decisions

-- Resources a decision at S4 needs this cycle
function CanDecide(t : TagSet; x : Stage) : boolean;
var needGroup : boolean;
begin
  if IsAttach(x) then
    return holdLen < HOLD_ENTRIES & updateLen < UPDATES;
  end;

  switch Classify(t, x.sb, x.line)
  case HIT:
    return !x.camHit | holdLen < HOLD_ENTRIES;
  case BLOCK_MISS:
    if holdLen = HOLD_ENTRIES | updateLen = UPDATES then return false; end;
    if CanMerge(t, x.sb, x.line) then return true; end;
    needGroup := CaseOf(t, x.sb) = BM_EVICT & HasDirty(t, Other(x.sb));
  case SB_MISS:
    if place.valid | FreeMshrs() = 0 then return false; end;
    return FAULT = 5 | updateLen < UPDATES;
  endswitch;
  if FreeMshrs() = 0 | chainLen = OPS then return false; end;
  return !needGroup | (FreeGroups() > 0 & chainLen + 1 < OPS);
end;

function IsStructural(t : TagSet; x : Stage) : boolean;
begin
  return Classify(t, x.sb, x.line) = BLOCK_MISS;
end;

procedure Evict(var t : TagSet; v : SbId);
var g : GroupId;
begin
  if HasDirty(t, v) then
    for i : GroupId do
      if !grp[i].live then g := i; end;
    endfor;
    grp[g].live := true;
    grp[g].handed := false;
    PushGroup(g);
  end;
  undefine t.res[v];
  t.res[v].valid := false;
end;

function TakeMshr(s : SbId) : MshrId;
var m : MshrId;
begin
  for i : MshrId do
    if mshr[i].state = M_FREE then m := i; end;
  endfor;
  mshr[m].state := M_ACTIVE;
  mshr[m].sb := s;
  for t : SbId do
    for l : LineId do mshr[m].pend[t][l] := false; endfor;
  endfor;
  return m;
end;

function NewMshr(s : SbId) : MshrId;
var m : MshrId;
begin
  m := TakeMshr(s);
  PushMshr(m);
  return m;
end;

-- Allocate a super-block miss and leave its layout to the placement
procedure Allocate(x : Stage; var m : MshrId);
begin
  m := TakeMshr(x.sb);
  for j : LineId do mshr[m].pend[x.sb][j] := j >= x.line; endfor;
  place.valid := true;
  place.kind := x.kind;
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

-- Hold an attacher on the new MSHR and merge its line state into the entry
procedure Attach(x : Stage);
begin
  assert x.camHit & x.camMshr = place.mshr "attached request not held on the placement's MSHR";
  PushHold(x.sb, x.line, place.mshr);
  if x.kind = P_WRITE then
    place.state[x.line] := DIRTY;
    place.attachWrite[x.line] := true;
  end;
  place.attached := place.attached + 1;
  PushUpdate(true, UpdatesAhead());
end;

-- Apply one decision to the tag set and return the MSHR that holds its request
procedure Decide(var t : TagSet; x : Stage; var held : boolean; var m : MshrId;
                 var alloc : boolean);
var n : SbId;
    c : BlockCase;
    p : SlotId;
begin
  held := false;
  alloc := false;
  n := Other(x.sb);
  switch Classify(t, x.sb, x.line)
  case HIT:
    if x.kind = P_WRITE then t.res[x.sb].state[x.line] := DIRTY; end;
    if x.camHit then
      held := true;
      m := x.camMshr;
    end;

  case BLOCK_MISS:
    if CanMerge(t, x.sb, x.line) then
      m := chain[chainLen - 1].mshr;
    else
      c := CaseOf(t, x.sb);
      if c = BM_EVICT then Evict(t, n); end;
      m := NewMshr(x.sb);
      if c = BM_RELOCATE then
        p := Wrap(t.res[n].start + Size(t, n));
        for j : LineId do
          if t.res[n].state[j] != ABSENT then mshr[m].pend[n][j] := true; end;
        endfor;
        t.res[n].start := p;
      end;
      for j : LineId do
        if j > x.line & t.res[x.sb].state[j] != ABSENT then mshr[m].pend[x.sb][j] := true; end;
      endfor;
    end;
    t.res[x.sb].state[x.line] := (x.kind = P_WRITE) ? DIRTY : PRESENT;
    mshr[m].pend[x.sb][x.line] := true;
    held := true;
    PushUpdate(true, UpdatesAhead());

  case SB_MISS:
    Allocate(x, m);
    alloc := true;
  endswitch;
end;

-- One clock cycle

procedure Clock(arrive : boolean; a : Stage);
var x : Stage;
    t : TagSet;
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
    lookHit := CamHit(pipe[3].sb, pipe[3].line);
    if lookHit then lookMshr := CamMshr(pipe[3].sb, pipe[3].line, FAULT = 3); end;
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
        assert !(hold[j].sb = hold[release].sb & hold[j].line = hold[release].line)
          "held request released ahead of an older one to its line";
      end;
    endfor;
    PopHold(release);
  end;

  -- Decide at S4
  old := sram;
  wrote := false;
  held := false;
  alloc := false;
  advance := true;
  if pipe[4].valid then
    x := pipe[4];
    assert SameTags(x.view, sram) "S4 decided on a stale tag view";
    assert !place.valid | IsAttach(x) "request to the set passed an unplaced allocation";
    if IsStructural(x.view, x) & x.cycles + 1 < DECIDE_CYCLES then
      advance := false;
      pipe[4].cycles := x.cycles + 1;
    elsif !CanDecide(x.view, x) then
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
            if mshr[chain[i].mshr].pend[x.sb][x.line] & !retire[chain[i].mshr] then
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
        t := x.view;
        Decide(t, x, held, m, alloc);
        if held then PushHold(x.sb, x.line, m); end;
        sram := t;
        wrote := true;
      end;

      -- Let the S3 lookup see an allocation made in the same cycle
      if FAULT != 1 & pipe[3].valid & (held | alloc) then
        if mshr[m].pend[pipe[3].sb][pipe[3].line] then
          lookHit := true;
          lookMshr := CamMshr(pipe[3].sb, pipe[3].line, FAULT = 3);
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

  -- Hold every request but an attacher in S3 while the placement is in flight
  blocked := false;
  if FAULT != 7 & advance & pipe[3].valid & place.valid then
    blocked := !(IsAttach(pipe[3]) & place.attached < ATTACH);
  end;

  if blocked then
    undefine pipe[4];
    pipe[4].valid := false;
    if wrote then
      pipe[3].view := sram;
      if pipe[2].valid then pipe[2].view := sram; end;
    end;
  end;

  -- Advance the stages with the S4 write bypassed into every younger one
  if advance & !blocked then
    pipe[4] := pipe[3];
    if pipe[4].valid then
      if wrote then pipe[4].view := sram; end;
      pipe[4].cycles := 0;
      pipe[4].camHit := lookHit;
      if lookHit then pipe[4].camMshr := lookMshr; end;
    end;
    pipe[3] := pipe[2];
    if pipe[3].valid & wrote then pipe[3].view := sram; end;
    pipe[2] := pipe[1];
    if pipe[2].valid then
      pipe[2].view := sram;
      if FAULT = 4 & wrote then pipe[2].view := old; end;
    end;
    undefine pipe[1];
    pipe[1].valid := false;
    if arrive then pipe[1] := a; end;
  end;
end;

startstate "reset"
begin
  undefine sram;
  for s : SbId do sram.res[s].valid := false; endfor;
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
  undefine update;
  updateLen := 0;
  policy := false;
end;

-- Clock edges, with or without a new request

function Idle() : boolean;
begin
  return chainLen = 0 & holdLen = 0 & !place.valid & updateLen = 0
    & forall i : StageId do !pipe[i].valid endforall;
end;

rule "clock"
  !Idle()
==>
var a : Stage;
begin
  undefine a;
  Clock(false, a);
end;

function InPipe() : 0..4;
var n : 0..4;
begin
  n := 0;
  for i : StageId do
    if pipe[i].valid then n := n + 1; end;
  endfor;
  return n;
end;

ruleset k : ReqKind; s : SbId; l : LineId do
  rule "clock with request"
    InPipe() < REQUESTS & !draining
  ==>
  var a : Stage;
  begin
    undefine a;
    a.valid := true;
    a.kind := k;
    a.sb := s;
    a.line := l;
    Clock(true, a);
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

-- Placement and policy marker

rule "placement writes the layout"
  place.valid & !AttachInFlight() & holdLen < HOLD_ENTRIES & PlaceFits()
    & (place.reserved | updateLen < UPDATES)
==>
var t : TagSet;
    n : SbId;
    p : SlotId;
    used : boolean;
begin
  -- Place the new resident after the neighbor or over it
  t := sram;
  n := Other(place.sb);
  p := 0;
  if t.res[n].valid then
    if Size(t, n) + LINES - place.line <= SLOTS then
      p := Wrap(t.res[n].start + Size(t, n));
    else
      p := t.res[n].start;
      Evict(t, n);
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
  sram := t;

  -- Hand the chain entry, the demanded request and the update record
  PushMshr(place.mshr);
  PushHold(place.sb, place.line, place.mshr);
  if place.reserved then
    update[place.slot].filled := true;
  else
    PushUpdate(true, place.ahead);
  end;

  -- Forward the layout into every stage
  for i : StageId do
    if i >= 2 & pipe[i].valid then pipe[i].view := sram; end;
  endfor;

  undefine place;
  place.valid := false;
end;

-- A marker that changes the victim policy can pass a placement.
rule "policy marker"
  place.valid
==>
begin
  policy := !policy;
end;

-- Miss and write-back engines

ruleset m : MshrId do
  rule "op ready"
    mshr[m].state = M_ACTIVE & PosOfMshr(m) < chainLen & ChainGo(PosOfMshr(m))
  ==>
  begin
    mshr[m].state := M_READY;
  end;
end;

ruleset g : GroupId do
  rule "read-outs handed"
    grp[g].live & !grp[g].handed & ChainGo(PosOfGroup(g))
  ==>
  begin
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
  forall k : SlotId do !(Claims(sram, 0, k) & Claims(sram, 1, k)) endforall;

invariant "every held request has a live MSHR"
  forall j : HoldIdx do j >= holdLen | mshr[hold[j].mshr].state != M_FREE endforall;

