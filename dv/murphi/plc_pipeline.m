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
  PLACES : 2;
  REQUESTS : 3;
  UPDATES : 2;
  HISTS : 2;
  ATTACH : HOLD_ENTRIES / 2;

  -- Requests to set 0 go to its first MAIN_SBS super-blocks. Requests to the sets above 0
  -- are reads of the first SIDE_SBS super-blocks, which keeps their layouts few.
  MAIN_SBS : 2;
  SIDE_SBS : 1;

  -- Writes go to the first WRITE_SBS super-blocks of set 0.
  WRITE_SBS : 2;

  -- Set to 0 to leave out early predictor updates or policy markers. The update order,
  -- lookup and policy capture checks need them.
  EARLY_UPDATES : 1;
  POLICY_MARKERS : 1;

  -- Set FAULT to 1..19 to replay a case with its rule taken out.
  -- 1 S3 lookup blind to the S4 allocation of the same cycle,
  -- 2 MSHR retires past a lookup hit still in S3 or S4,
  -- 3 one CAM entry per super-block, 4 no bypass into the S1 read,
  -- 5 no update record reserved at allocation,
  -- 6 placement reads the policy of its own cycle,
  -- 7 no stage 3 wait behind a placement in flight,
  -- 8 attached line state not merged into the placement,
  -- 9 no stage 3 wait behind a decision in flight,
  -- 10 no update record reserved at decision start,
  -- 11 decision start with an older request in the issue slot,
  -- 12 any entry hands off, not only the oldest,
  -- 13 set held only until the placement has built its layout,
  -- 14 super-block miss allocated past a block miss in flight,
  -- 15 predictor lookup never waits for queued updates,
  -- 16 reserved record counted by its own key only,
  -- 17 attacher in S4 not merged at the hand-off,
  -- 18 attach limit counted per placement,
  -- 19 placement start with an older request in the issue slot
  FAULT : 0;

  LOOK_TABLE : UPDATES;
  LOOK_WAIT : UPDATES + 1;

type
  SetId : 0..SETS-1;
  SbId : 0..SBS-1;
  LineId : 0..LINES-1;
  SlotId : 0..SLOTS-1;
  SlotCount : 0..SLOTS;
  MshrId : scalarset(MSHRS);
  GroupId : scalarset(GROUPS);
  PlaceId : scalarset(PLACES);
  EntryCount : 0..PLACES;
  ChainIdx : 0..OPS-1;
  ChainLen : 0..OPS;
  HoldIdx : 0..HOLD_ENTRIES-1;
  HoldLen : 0..HOLD_ENTRIES;
  StageId : 1..4;
  UpdateIdx : 0..UPDATES-1;
  UpdateLen : 0..UPDATES;
  AheadCount : 0..UPDATES + PLACES + 1;
  LookResult : 0..UPDATES + 1;
  HistId : 0..HISTS-1;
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
    attach : boolean;
    looked : boolean;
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

  -- The key of a record is its own super-block, written last, after the evicted neighbor
  -- when victim is set. The ahead count and the seen flags are checker fields: older
  -- decisions with an unwritten update, and history sets that a younger lookup read while
  -- the record was still unfilled.
  UpdateRecord : record
    filled : boolean;
    set : SetId;
    sb : SbId;
    victim : boolean;
    seen : array [HistId] of boolean;
    ahead : AheadCount;
  end;

  -- The older count is a checker field, the entries started earlier that have not handed off.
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
    ahead : AheadCount;
    older : EntryCount;
  end;

  Decision : record
    valid : boolean;
    kind : ReqKind;
    set : SetId;
    sb : SbId;
    line : LineId;
    reserved : boolean;
    slot : UpdateIdx;
    ahead : AheadCount;
    older : EntryCount;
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
  place : array [PlaceId] of Placement;
  dec : Decision;
  issue : Issue;
  update : array [UpdateIdx] of UpdateRecord;
  updateLen : UpdateLen;
  policy : boolean;
  marked : boolean;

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

function CamHit(st : SetId; s : SbId; l : LineId) : boolean;
begin
  return exists m : MshrId do
    mshr[m].state != M_FREE & mshr[m].set = st & mshr[m].pend[s][l]
  endexists;
end;

-- Return the youngest live MSHR moving the line, a placement's MSHR being younger than the chain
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
  for p : PlaceId do
    if place[p].valid & place[p].set = st & mshr[place[p].mshr].pend[s][l] & !(oldest & found) then
      best := place[p].mshr;
      found := true;
    end;
  endfor;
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

-- Entry helpers

function Places() : EntryCount;
var n : EntryCount;
begin
  n := 0;
  for p : PlaceId do
    if place[p].valid then n := n + 1; end;
  endfor;
  return n;
end;

function Entries() : 0..PLACES + 1;
begin
  return Places() + (dec.valid ? 1 : 0);
end;

function Attached() : 0..PLACES * ATTACH;
var n : 0..PLACES * ATTACH;
begin
  n := 0;
  for p : PlaceId do
    if place[p].valid then n := n + place[p].attached; end;
  endfor;
  return n;
end;

-- Count a younger entry one step closer to the head once an entry hands off
procedure HandedOff();
begin
  for p : PlaceId do
    if place[p].valid & place[p].older > 0 then place[p].older := place[p].older - 1; end;
  endfor;
  if dec.valid & dec.older > 0 then dec.older := dec.older - 1; end;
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

-- Update queue

function Hist(st : SetId; s : SbId) : HistId;
begin
  return (st + s) % HISTS;
end;

-- A filled record holds a key of the history set
function Holds(r : UpdateRecord; h : HistId) : boolean;
begin
  return r.filled & (Hist(r.set, r.sb) = h | (r.victim & Hist(r.set, Other(r.sb)) = h));
end;

-- The last key of the history set that a filled record writes
function LastKey(r : UpdateRecord; h : HistId) : SbId;
begin
  if Hist(r.set, r.sb) = h then return r.sb; end;
  return Other(r.sb);
end;

-- An unfilled record can hold the key of its own request and of every resident of its set
function CanHold(r : UpdateRecord; h : HistId) : boolean;
var n : SbId;
begin
  n := Other(r.sb);
  if Hist(r.set, r.sb) = h then return true; end;
  return FAULT != 16 & sram[r.set].res[n].valid & Hist(r.set, n) = h;
end;

procedure PushUpdate(filled : boolean; ahead : AheadCount; st : SetId; s : SbId; victim : boolean);
begin
  assert updateLen < UPDATES "update queue overflow";
  update[updateLen].filled := filled;
  update[updateLen].set := st;
  update[updateLen].sb := s;
  if filled then update[updateLen].victim := victim; end;
  for h : HistId do update[updateLen].seen[h] := false; endfor;
  update[updateLen].ahead := ahead;
  updateLen := updateLen + 1;
end;

-- Fill a reserved record, and fail when a younger lookup has read a history set it writes
procedure FillRecord(j : UpdateIdx; victim : boolean);
begin
  update[j].filled := true;
  update[j].victim := victim;
  for h : HistId do
    assert !(update[j].seen[h] & Holds(update[j], h)) "lookup missed an older update of its history set";
    update[j].seen[h] := false;
  endfor;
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
    for p : PlaceId do
      if place[p].valid then
        if place[p].reserved & place[p].slot = 0 then
          place[p].reserved := false;
          place[p].recorded := true;
          undefine place[p].slot;
        elsif place[p].reserved then
          place[p].slot := place[p].slot - 1;
        elsif place[p].ahead > 0 then
          place[p].ahead := place[p].ahead - 1;
        end;
      end;
    endfor;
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
function UpdatesAhead() : AheadCount;
var n : AheadCount;
begin
  n := updateLen;
  for p : PlaceId do
    if place[p].valid & !place[p].reserved & !place[p].recorded then n := n + 1; end;
  endfor;
  if dec.valid & !dec.reserved then n := n + 1; end;
  return n;
end;

-- Predictor lookup

-- Return the record that answers the lookup, LOOK_TABLE when no queued update can change
-- the answer, or LOOK_WAIT
function LookupSource(st : SetId; s : SbId) : LookResult;
var h : HistId;
    y : UpdateIdx;
    found : boolean;
begin
  if FAULT = 15 then return LOOK_TABLE; end;
  h := Hist(st, s);
  found := false;
  for j : UpdateIdx do
    if j < updateLen then
      if update[j].filled & Holds(update[j], h) | !update[j].filled & CanHold(update[j], h) then
        y := j;
        found := true;
      end;
    end;
  endfor;
  if !found then return LOOK_TABLE; end;
  if update[y].filled & update[y].set = st & LastKey(update[y], h) = s then return y; end;
  return LOOK_WAIT;
end;

-- Check the source against every older record, and mark the unfilled ones whose keys are not known yet
procedure CheckLookup(st : SetId; s : SbId; source : LookResult);
var h : HistId;
begin
  h := Hist(st, s);
  for j : UpdateIdx do
    if j < updateLen & (source = LOOK_TABLE | j > source) then
      if update[j].filled then
        assert !Holds(update[j], h) "lookup missed an older update of its history set";
      else
        update[j].seen[h] := true;
      end;
    end;
  endfor;
end;

-- Make the lookup of a super-block miss in S4 once no queued update can change its answer
procedure Lookup(var x : Stage);
var source : LookResult;
begin
  if x.valid & !x.attach & !x.looked & Classify(x.view, x.sb, x.line) = SB_MISS then
    source := LookupSource(x.set, x.sb);
    if source != LOOK_WAIT then
      CheckLookup(x.set, x.sb, source);
      x.looked := true;
    end;
  end;
end;

-- Placement helpers

procedure ForwardLayout(st : SetId);
begin
  for i : StageId do
    if i >= 2 & pipe[i].valid & pipe[i].set = st then pipe[i].view := sram[st]; end;
  endfor;
end;

function PlaceEvicts(p : PlaceId) : boolean;
var n : SbId;
    t : TagSet;
begin
  t := sram[place[p].set];
  n := Other(place[p].sb);
  return t.res[n].valid & Size(t, n) + LINES - place[p].line > SLOTS;
end;

function PlaceFits(p : PlaceId) : boolean;
var needGroup : boolean;
begin
  needGroup := PlaceEvicts(p) & HasDirty(sram[place[p].set], Other(place[p].sb));
  if chainLen = OPS then return false; end;
  return !needGroup | (FreeGroups() > 0 & chainLen + 1 < OPS);
end;

-- A placement has built its layout once its update record is filled
function Built(p : PlaceId) : boolean;
begin
  return place[p].recorded | (place[p].reserved & update[place[p].slot].filled);
end;

-- Decide whether a request moving into S4 attaches, under the limit over all placements
function AttachPlace(x : Stage) : boolean;
begin
  for p : PlaceId do
    if place[p].valid & x.set = place[p].set & x.sb = place[p].sb & x.line > place[p].line then
      if FAULT = 18 then return place[p].attached < ATTACH; end;
      return Attached() < ATTACH;
    end;
  endfor;
  return false;
end;

procedure CountAttach(x : Stage);
begin
  for p : PlaceId do
    if place[p].valid & x.set = place[p].set & x.sb = place[p].sb then
      place[p].attached := place[p].attached + 1;
    end;
  endfor;
end;

-- Structural decisions

-- Resources a request at S4 needs this cycle, a block miss only those of its start
function CanDecide(t : TagSet; x : Stage; early : boolean) : boolean;
begin
  if x.attach then
    return holdLen < HOLD_ENTRIES & updateLen < UPDATES;
  end;

  switch Classify(t, x.sb, x.line)
  case HIT:
    return (!x.camHit | holdLen < HOLD_ENTRIES) & (!early | updateLen < UPDATES);
  case BLOCK_MISS:
    if dec.valid then return false; end;
    return FAULT = 10 | updateLen < UPDATES;
  case SB_MISS:
    if !x.looked | Places() = PLACES | FreeMshrs() = 0 then return false; end;
    if FAULT != 14 & dec.valid then return false; end;
    return FAULT = 5 | updateLen < UPDATES;
  endswitch;
end;

-- Resources the decision in flight needs to hand off
function CanFinish() : boolean;
var t : TagSet;
    needGroup : boolean;
begin
  t := sram[dec.set];
  if holdLen = HOLD_ENTRIES | (!dec.reserved & updateLen = UPDATES) then return false; end;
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

-- Start a placement for a super-block miss, which allocates its MSHR at once
procedure Allocate(x : Stage; var m : MshrId);
var p : PlaceId;
begin
  assert !dec.valid "MSHR allocated ahead of an older block miss";
  for i : PlaceId do
    if !place[i].valid then p := i; end;
  endfor;
  m := TakeMshr(x.set, x.sb);
  for j : LineId do mshr[m].pend[x.sb][j] := j >= x.line; endfor;
  place[p].older := Entries();
  place[p].ahead := UpdatesAhead();
  place[p].valid := true;
  place[p].kind := x.kind;
  place[p].set := x.set;
  place[p].sb := x.sb;
  place[p].line := x.line;
  place[p].mshr := m;
  place[p].policy := policy;
  for j : LineId do
    place[p].state[j] := (j < x.line) ? ABSENT : PRESENT;
    place[p].attachWrite[j] := false;
  endfor;
  if x.kind = P_WRITE then place[p].state[x.line] := DIRTY; end;
  place[p].attached := 0;
  place[p].recorded := false;

  -- Reserve the update record now so that later updates queue behind it
  if FAULT = 5 then
    place[p].reserved := false;
  else
    place[p].reserved := true;
    place[p].slot := updateLen;
    place[p].ahead := 0;
    PushUpdate(false, updateLen, x.set, x.sb, false);
  end;
end;

-- Start the decision entry for a block miss
procedure StartDecision(x : Stage);
var ahead : AheadCount;
begin
  ahead := UpdatesAhead();
  dec.older := Places();
  dec.valid := true;
  dec.kind := x.kind;
  dec.set := x.set;
  dec.sb := x.sb;
  dec.line := x.line;

  -- Reserve the update record at the start so that passing hits queue behind it
  if FAULT = 10 then
    dec.reserved := false;
    dec.ahead := ahead;
  else
    dec.reserved := true;
    dec.slot := updateLen;
    dec.ahead := 0;
    PushUpdate(false, ahead, x.set, x.sb, false);
  end;
end;

-- Return whether the placement of an attacher is still in flight
function AttachOpen(x : Stage) : boolean;
begin
  return x.attach & exists p : PlaceId do
    place[p].valid & place[p].set = x.set & place[p].sb = x.sb
  endexists;
end;

-- Hold an attacher on the new MSHR and merge its line state into the placement
procedure Attach(x : Stage);
begin
  for p : PlaceId do
    if place[p].valid & place[p].set = x.set & place[p].sb = x.sb then
      assert x.camHit & x.camMshr = place[p].mshr "attached request not held on the placement's MSHR";
      if x.kind = P_WRITE then
        place[p].state[x.line] := DIRTY;
        place[p].attachWrite[x.line] := true;
      end;
    end;
  endfor;
  PushHold(x.set, x.sb, x.line, x.camMshr);
  PushUpdate(true, UpdatesAhead(), x.set, x.sb, false);
end;

-- Apply a block miss to the tag set with a new MSHR chained behind the set's operations
procedure DecideBlockMiss(var t : TagSet; st : SetId; s : SbId; l : LineId; k : ReqKind;
                          var m : MshrId);
var n : SbId;
    c : BlockCase;
    p : SlotId;
begin
  n := Other(s);
  c := CaseOf(t, s);
  if c = BM_EVICT then Evict(t, st, n); end;
  m := TakeMshr(st, s);
  PushMshr(m);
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
    attach : boolean;
    m : MshrId;
    y : MshrId;
    found : boolean;
    old : TagSet;
begin
  WriteUpdate();

  -- Retry the predictor lookup of a super-block miss waiting in S4
  Lookup(pipe[4]);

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
    assert x.attach | !exists p : PlaceId do place[p].valid & place[p].set = st endexists
      "request to the set passed a placement in flight";
    assert !(dec.valid & dec.set = st) "request to the set passed a decision in flight";

    -- Wait for the issue slot, and start an entry only once it is empty
    if issue.valid
      & !(FAULT = 11 & !x.attach & Classify(x.view, x.sb, x.line) = BLOCK_MISS)
      & !(FAULT = 19 & !x.attach & Classify(x.view, x.sb, x.line) = SB_MISS) then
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

      if AttachOpen(x) then
        Attach(x);
        held := true;
        m := x.camMshr;
      else
        -- An attacher whose placement handed off while it waited is decided on the layout
        -- written, which already holds its line state.
        if x.attach then
          assert x.kind = P_READ | x.view.res[x.sb].state[x.line] = DIRTY
            "placement lost the line state of an attached write";
        end;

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
          if early | x.attach then PushUpdate(true, UpdatesAhead(), st, x.sb, false); end;
          sram[st] := t;
          wrote := true;
        case BLOCK_MISS:
          StartDecision(x);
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

  -- Hold a request to a set with an entry in flight in S3, unless it attaches
  blocked := false;
  attach := false;
  if advance & pipe[3].valid then
    attach := AttachPlace(pipe[3]);
    for p : PlaceId do
      if place[p].valid & pipe[3].set = place[p].set & !attach
        & FAULT != 7 & !(FAULT = 13 & Built(p)) then
        blocked := true;
      end;
    endfor;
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
      if !pipe[4].camHit then undefine pipe[4].camMshr; end;
      pipe[4].attach := attach;
      if attach then CountAttach(pipe[4]); end;
      pipe[4].looked := false;
      Lookup(pipe[4]);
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
  for p : PlaceId do
    undefine place[p];
    place[p].valid := false;
  endfor;
  undefine dec;
  dec.valid := false;
  undefine issue;
  issue.valid := false;
  undefine update;
  updateLen := 0;
  policy := false;
  marked := false;
end;

startstate "reset"
begin
  undefine sram;
  for c : SetId do
    for s : SbId do sram[c].res[s].valid := false; endfor;
  endfor;
  ClearPipe();
end;

-- An idle state with line 1 of super-block 0 resident in every set that takes requests, as
-- a read miss on that line and a drain leave it. It is reachable from reset, so it only
-- shortens the traces that need a resident in each set.
startstate "resident in every set"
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
  return chainLen = 0 & holdLen = 0 & Entries() = 0 & !issue.valid
    & updateLen = 0 & forall i : StageId do !pipe[i].valid endforall;
end;

-- The early flag says whether a hit decided in this cycle crosses an update threshold. It
-- is taken only while an entry is in flight, the only time a record can wait in the
-- queue, or while a super-block miss can look up the predictor in the same cycle.
function EarlyAllowed() : boolean;
begin
  return EARLY_UPDATES = 1
    & (Entries() > 0 | (pipe[3].valid & Classify(pipe[3].view, pipe[3].sb, pipe[3].line) = SB_MISS));
end;

ruleset e : boolean do
  rule "clock"
    !Idle() & (e -> EarlyAllowed())
  ==>
  var a : Stage;
  begin
    undefine a;
    Clock(false, a, e);
  end;
end;

-- Entries in flight and the issued hit count as requests in the pipeline.
function InPipe() : 0..8;
var n : 0..8;
begin
  n := Entries();
  for i : StageId do
    if pipe[i].valid then n := n + 1; end;
  endfor;
  if issue.valid then n := n + 1; end;
  return n;
end;

ruleset e : boolean; k : ReqKind; c : SetId; s : SbId; l : LineId do
  rule "clock with request"
    InPipe() < REQUESTS & !draining & (c = 0 & s < MAIN_SBS | c > 0 & s < SIDE_SBS & k = P_READ)
    & (k = P_WRITE -> s < WRITE_SBS) & (e -> EarlyAllowed())
  ==>
  var a : Stage;
  begin
    undefine a;
    a.valid := true;
    a.kind := k;
    a.set := c;
    a.sb := s;
    a.line := l;
    a.camHit := false;
    a.attach := false;
    a.looked := false;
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

-- Placements, decision and policy marker

ruleset p : PlaceId do
  -- The slice fills the reserved record as soon as the layout is built, ahead of the
  -- hand-off, because an attacher may wait for room in the update queue.
  rule "placement fills its update record"
    place[p].valid & place[p].reserved & !update[place[p].slot].filled
  ==>
  begin
    FillRecord(place[p].slot, PlaceEvicts(p));
  end;

  rule "placement hands off"
    place[p].valid & (FAULT = 12 | place[p].older = 0) & holdLen < HOLD_ENTRIES & PlaceFits(p)
      & (place[p].reserved | place[p].recorded | updateLen < UPDATES)
  ==>
  var t : TagSet;
      n : SbId;
      start : SlotId;
      victim : boolean;
      used : boolean;
      state : array [LineId] of LineState;
  begin
    assert place[p].older = 0 "entry handed off ahead of an older one";

    -- Place the new resident after the neighbor or over it
    t := sram[place[p].set];
    n := Other(place[p].sb);
    start := 0;
    victim := PlaceEvicts(p);
    if t.res[n].valid then
      if victim then
        start := t.res[n].start;
        Evict(t, place[p].set, n);
      else
        start := Wrap(t.res[n].start + Size(t, n));
      end;
    end;

    used := (FAULT = 6) ? policy : place[p].policy;
    assert used = place[p].policy "placement used a policy other than the one captured at allocation";

    -- Merge an attacher that waits in S4, which leaves its own copy update for later
    state := place[p].state;
    if FAULT != 17 & pipe[4].valid & pipe[4].attach & pipe[4].set = place[p].set
      & pipe[4].kind = P_WRITE then
      state[pipe[4].line] := DIRTY;
    end;

    -- Write the entry with the attached line states merged
    t.res[place[p].sb].valid := true;
    t.res[place[p].sb].start := start;
    for j : LineId do
      if FAULT = 8 then
        t.res[place[p].sb].state[j] := (j < place[p].line) ? ABSENT : PRESENT;
        if j = place[p].line & place[p].kind = P_WRITE then
          t.res[place[p].sb].state[j] := DIRTY;
        end;
      else
        t.res[place[p].sb].state[j] := state[j];
      end;
      if place[p].attachWrite[j] then
        assert t.res[place[p].sb].state[j] = DIRTY "placement lost the line state of an attached write";
      end;
    endfor;
    sram[place[p].set] := t;

    -- Hand the chain entry, the demanded request and the update record
    PushMshr(place[p].mshr);
    PushHold(place[p].set, place[p].sb, place[p].line, place[p].mshr);
    if place[p].reserved then
      if !update[place[p].slot].filled then FillRecord(place[p].slot, victim); end;
    elsif !place[p].recorded then
      PushUpdate(true, place[p].ahead, place[p].set, place[p].sb, victim);
    end;
    ForwardLayout(place[p].set);
    undefine place[p];
    place[p].valid := false;
    HandedOff();

    -- Start the marker value afresh, because only a change since the capture matters
    if Places() = 0 then
      policy := false;
      marked := false;
    end;
  end;
end;

rule "decision hands off"
  dec.valid & (FAULT = 12 | dec.older = 0) & CanFinish()
==>
var t : TagSet;
    m : MshrId;
    victim : boolean;
begin
  assert dec.older = 0 "entry handed off ahead of an older one";
  t := sram[dec.set];
  assert Classify(t, dec.sb, dec.line) = BLOCK_MISS "decision in flight found its line placed";
  victim := CaseOf(t, dec.sb) = BM_EVICT;
  DecideBlockMiss(t, dec.set, dec.sb, dec.line, dec.kind, m);
  sram[dec.set] := t;

  -- Hand the held request and the update record
  PushHold(dec.set, dec.sb, dec.line, m);
  if dec.reserved then
    FillRecord(dec.slot, victim);
  else
    PushUpdate(true, dec.ahead, dec.set, dec.sb, victim);
  end;
  ForwardLayout(dec.set);
  undefine dec;
  dec.valid := false;
  HandedOff();
end;

-- A marker that changes the victim policy can pass a placement. Only a change since the
-- capture matters, and a second change is not taken, because toggling back and forth would
-- hide a stuck placement from the deadlock check.
rule "policy marker"
  POLICY_MARKERS = 1 & Places() > 0 & !marked
==>
begin
  policy := !policy;
  marked := true;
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

invariant "no two entries hold one set"
  forall p : PlaceId do
    !place[p].valid
    | (!(dec.valid & dec.set = place[p].set)
       & forall q : PlaceId do q = p | !place[q].valid | place[q].set != place[p].set endforall)
  endforall;
