-- Traffic never ends, so every counter wraps. Fields named ghost_* are the
-- checker's exact bookkeeping and are never read by the design rules.

const
  COUNT_MOD: 4;            -- issued and completed counters, 2 bits
  STAMP_MOD: 4;            -- posted arrival and issue counts, 2 bits
  OUTSTANDING_MAX: 3;      -- COUNT_MOD - 1
  POSTED_DEPTH: 2;
  GHOST_MAX: 5;            -- OUTSTANDING_MAX + POSTED_DEPTH

type
  Counter: 0..COUNT_MOD - 1;
  Stamp: 0..STAMP_MOD - 1;
  Ghost: 0..GHOST_MAX;

  -- destinations that answer with B, peer writes complete at issue
  Fenced: enum {Ch0, Bell};
  Dest: enum {ToCh0, ToBell, ToPeer};

  Arrival: enum {NoArrival, StrictCh0, RelaxedCh0, StrictPeer, MsiWrite,
                 HostRead, CplArrivalStrict, CplArrivalRelaxed};
  Response: enum {NoResponse, RespCh0, RespBell};
  Stall: enum {NoStall, OrderedBlocked, PeerBlocked};
  Mode: enum {Busy, Quiet, QuietFrozen};
  PostedKind: enum {Strict, Relaxed, Msi};

  -- fence state of a waiting head
  Fence: record
    snapped: boolean;
    snap: array [Fenced] of Counter;
    done: array [Fenced] of boolean;
  end;

  PostedEntry: record
    kind: PostedKind;
    dest: Dest;
    fence: Fence;                       -- head only
    ghost_earlier: array [Dest] of Ghost;
  end;

  OrderedKind: enum {Read, CplStrict, CplRelaxed};

  OrderedEntry: record                  -- NP or Cpl
    kind: OrderedKind;
    stamp: Stamp;
    released: boolean;                  -- every P in the stamp has issued
    fence: Fence;                       -- head only
    ghost_earlier: array [Dest] of Ghost;
    ghost_unissued: Ghost;
  end;

var
  mode: Mode;
  posted: array [1..POSTED_DEPTH] of PostedEntry;
  posted_count: 0..POSTED_DEPTH;
  ordered: OrderedEntry;               -- NP or Cpl queue head
  ordered_valid: boolean;
  posted_arrived: Stamp;
  posted_issued: Stamp;
  issued: array [Fenced] of Counter;
  completed: array [Fenced] of Counter;
  ghost_inflight: array [Fenced] of 0..OUTSTANDING_MAX;
  ghost_incomplete: array [Dest] of Ghost;

-- COUNTER ARITHMETIC

function CountSub(a: Counter; b: Counter): Counter;
begin
  return (a + COUNT_MOD - b) % COUNT_MOD;
end;

-- A counter that moves by at most one a cycle cannot step over its mark, so
-- equality seen once and kept in a sticky bit is exact through wrap.
function CounterHit(count: Counter; mark: Counter): boolean;
begin
  return count = mark;
end;

function StampHit(count: Stamp; mark: Stamp): boolean;
begin
  return count = mark;
end;

function DestOf(f: Fenced): Dest;
begin
  switch f
  case Ch0: return ToCh0;
  case Bell: return ToBell;
  endswitch;
end;

-- FENCE EVALUATION

-- Fence bits seen by a head this cycle. In its first cycle at the head an
-- entry compares against the live issued counters, so a write that follows
-- another to the same channel loses no cycle.
function FenceMet(fence: Fence; f: Fenced): boolean;
begin
  if fence.snapped then
    return fence.done[f] | CounterHit(completed[f], fence.snap[f]);
  else
    return CounterHit(completed[f], issued[f]);
  endif;
end;

procedure FenceUpdate(var fence: Fence);
begin
  for f: Fenced do
    fence.done[f] := FenceMet(fence, f);
    if !fence.snapped then
      fence.snap[f] := issued[f];
    endif;
  endfor;
  fence.snapped := true;
end;

procedure FenceReset(var fence: Fence);
begin
  undefine fence;
  fence.snapped := false;
end;

function PostedNeeds(entry: PostedEntry; f: Fenced): boolean;
begin
  switch entry.kind
  case Relaxed: return false;
  case Strict: return DestOf(f) != entry.dest;
  case Msi: return true;
  endswitch;
end;

function PostedFenceMet(entry: PostedEntry): boolean;
begin
  return forall f: Fenced do
    PostedNeeds(entry, f) -> FenceMet(entry.fence, f)
  endforall;
end;

function OrderedReleased(entry: OrderedEntry): boolean;
begin
  return entry.released | StampHit(posted_issued, entry.stamp);
end;

-- The snapshot is taken only in a cycle that already sees every earlier P
-- as issued, which is what the registered released bit gives.
function OrderedFenceMet(entry: OrderedEntry): boolean;
begin
  return entry.released
    & forall f: Fenced do FenceMet(entry.fence, f) endforall;
end;

procedure OrderedTick(var entry: OrderedEntry);
begin
  if entry.released then
    FenceUpdate(entry.fence);
  endif;
  entry.released := OrderedReleased(entry);
end;

-- CHECKER HELPERS

function NoEarlierExcept(earlier: array [Dest] of Ghost; skip: Dest): boolean;
begin
  return forall d: Dest do d != skip -> earlier[d] = 0 endforall;
end;

function NoEarlier(earlier: array [Dest] of Ghost): boolean;
begin
  return forall d: Dest do earlier[d] = 0 endforall;
end;

-- The oldest incomplete write to a destination has completed.
procedure GhostComplete(d: Dest);
begin
  ghost_incomplete[d] := ghost_incomplete[d] - 1;
  for i: 1..POSTED_DEPTH do
    if i <= posted_count then
      if posted[i].ghost_earlier[d] > 0 then
        posted[i].ghost_earlier[d] := posted[i].ghost_earlier[d] - 1;
      endif;
    endif;
  endfor;
  if ordered_valid then
    if ordered.ghost_earlier[d] > 0 then
      ordered.ghost_earlier[d] := ordered.ghost_earlier[d] - 1;
    endif;
  endif;
end;

procedure GhostIssue();
begin
  if ordered_valid then
    if ordered.ghost_unissued > 0 then
      ordered.ghost_unissued := ordered.ghost_unissued - 1;
    endif;
  endif;
end;

function Drained(): boolean;
begin
  return posted_count = 0 & !ordered_valid
    & forall f: Fenced do ghost_inflight[f] = 0 endforall;
end;

function PostedDrained(): boolean;
begin
  return posted_count = 0
    & forall f: Fenced do ghost_inflight[f] = 0 endforall;
end;

function NewOrderedEntry(kind: OrderedKind): OrderedEntry;
var entry: OrderedEntry;
begin
  entry.kind := kind;
  entry.stamp := posted_arrived;
  entry.released := StampHit(posted_issued, posted_arrived);
  FenceReset(entry.fence);
  entry.ghost_earlier := ghost_incomplete;
  entry.ghost_unissued := posted_count;
  return entry;
end;

-- ROTATION

-- Every compare above is an equality or a modular difference, so rotating a
-- counter together with every mark taken from it changes no decision. Each
-- group is rotated back to zero after the clock, which folds the absolute
-- values and keeps every distance, wrap included.
function Rotate(value: Counter; shift: Counter): Counter;
begin
  return (value + COUNT_MOD - shift) % COUNT_MOD;
end;

procedure Normalize();
var shift: Counter;
begin
  for f: Fenced do
    shift := completed[f];
    issued[f] := Rotate(issued[f], shift);
    completed[f] := 0;
    if posted_count > 0 then
      if posted[1].fence.snapped then
        posted[1].fence.snap[f] := Rotate(posted[1].fence.snap[f], shift);
      endif;
    endif;
    if ordered_valid then
      if ordered.fence.snapped then
        ordered.fence.snap[f] := Rotate(ordered.fence.snap[f], shift);
      endif;
    endif;
  endfor;
  shift := posted_issued;
  posted_arrived := (posted_arrived + STAMP_MOD - shift) % STAMP_MOD;
  if ordered_valid then
    ordered.stamp := (ordered.stamp + STAMP_MOD - shift) % STAMP_MOD;
  endif;
  posted_issued := 0;
end;

-- START

startstate "reset"
begin
  mode := Busy;
  undefine posted;
  posted_count := 0;
  undefine ordered;
  ordered_valid := false;
  posted_arrived := 0;
  posted_issued := 0;
  for f: Fenced do
    issued[f] := 0;
    completed[f] := 0;
    ghost_inflight[f] := 0;
  endfor;
  for d: Dest do
    ghost_incomplete[d] := 0;
  endfor;
end;

-- TRAFFIC ENDS

rule "traffic stops"
  mode = Busy
==>
begin
  mode := Quiet;
end;

rule "traffic stops, NP and Cpl frozen"
  mode = Busy
==>
begin
  mode := QuietFrozen;
end;

-- ONE CLOCK

ruleset arrival: Arrival; response: Response; stall: Stall do
rule "clock"
  (mode != Busy -> arrival = NoArrival)
==>
var
  issue_posted: boolean;
  issue_ordered: boolean;
  head_kind: PostedKind;
  head_dest: Dest;
  response_dest: Fenced;
  has_response: boolean;
  frozen: boolean;
  new_posted: PostedEntry;
begin
  frozen := mode = QuietFrozen;

  -- POSTED ISSUE
  issue_posted := false;
  if posted_count > 0 then
    head_kind := posted[1].kind;
    head_dest := posted[1].dest;
    issue_posted := PostedFenceMet(posted[1]);
    if head_dest = ToPeer then
      issue_posted := issue_posted & stall != PeerBlocked;
    else
      -- outstanding limit keeps issued - completed unambiguous
      for f: Fenced do
        if DestOf(f) = head_dest then
          issue_posted := issue_posted
            & CountSub(issued[f], completed[f]) < OUTSTANDING_MAX;
        endif;
      endfor;
    endif;
  endif;

  -- NP AND CPL ISSUE
  -- A blocked head stands for a busy read slot or a full egress Cpl queue.
  issue_ordered := false;
  if ordered_valid then
    if ordered.kind = CplRelaxed then
      issue_ordered := ordered.released;
    else
      issue_ordered := OrderedFenceMet(ordered);
    endif;
    issue_ordered := issue_ordered & !frozen & stall != OrderedBlocked;
  endif;

  -- B RESPONSE
  has_response := false;
  switch response
  case RespCh0:
    response_dest := Ch0;
    has_response := ghost_inflight[Ch0] > 0;
  case RespBell:
    response_dest := Bell;
    has_response := ghost_inflight[Bell] > 0;
  else
  endswitch;

  -- CHECKS AT ISSUE
  if issue_posted then
    switch head_kind
    case Strict:
      assert NoEarlierExcept(posted[1].ghost_earlier, head_dest)
        "strict write issued before an earlier write to another destination completed";
    case Msi:
      assert NoEarlier(posted[1].ghost_earlier)
        "MSI issued before every earlier write completed";
    else
    endswitch;
  endif;
  if issue_ordered then
    assert ordered.ghost_unissued = 0
      "NP or Cpl issued before an earlier write issued";
    switch ordered.kind
    case Read:
      assert NoEarlier(ordered.ghost_earlier)
        "host read issued before an earlier write completed";
    case CplStrict:
      assert NoEarlier(ordered.ghost_earlier)
        "strict completion issued before an earlier write completed";
    else
    endswitch;
  endif;

  -- FENCE REGISTERS OF WAITING HEADS
  -- These read the counters as they were at the start of the cycle.
  if posted_count > 0 & !issue_posted then
    FenceUpdate(posted[1].fence);
  endif;
  if ordered_valid & !issue_ordered then
    OrderedTick(ordered);
  endif;

  -- COUNTER AND QUEUE UPDATES
  if has_response then
    completed[response_dest] := (completed[response_dest] + 1) % COUNT_MOD;
    ghost_inflight[response_dest] := ghost_inflight[response_dest] - 1;
    GhostComplete(DestOf(response_dest));
  endif;

  if issue_ordered then
    undefine ordered;
    ordered_valid := false;
  endif;

  if issue_posted then
    for i: 1..POSTED_DEPTH do
      if i < posted_count then
        posted[i] := posted[i + 1];
      endif;
    endfor;
    undefine posted[posted_count];
    posted_count := posted_count - 1;
    if posted_count > 0 then
      FenceReset(posted[1].fence);
    endif;
    posted_issued := (posted_issued + 1) % STAMP_MOD;
    GhostIssue();
    if head_dest = ToPeer then
      -- accepted into the egress queue, which completes it
      GhostComplete(ToPeer);
    else
      for f: Fenced do
        if DestOf(f) = head_dest then
          issued[f] := (issued[f] + 1) % COUNT_MOD;
          assert ghost_inflight[f] < OUTSTANDING_MAX "outstanding writes overflow";
          ghost_inflight[f] := ghost_inflight[f] + 1;
        endif;
      endfor;
    endif;
  endif;

  -- ARRIVAL
  -- Credits bound the link partner, so nothing arrives into a full queue.
  switch arrival
  case StrictCh0, RelaxedCh0, StrictPeer, MsiWrite:
    if posted_count < POSTED_DEPTH then
      switch arrival
      case StrictCh0: new_posted.kind := Strict; new_posted.dest := ToCh0;
      case RelaxedCh0: new_posted.kind := Relaxed; new_posted.dest := ToCh0;
      case StrictPeer: new_posted.kind := Strict; new_posted.dest := ToPeer;
      case MsiWrite: new_posted.kind := Msi; new_posted.dest := ToBell;
      else
      endswitch;
      new_posted.ghost_earlier := ghost_incomplete;
      if posted_count = 0 then
        FenceReset(new_posted.fence);
      else
        undefine new_posted.fence;
      endif;
      posted_count := posted_count + 1;
      posted[posted_count] := new_posted;
      posted_arrived := (posted_arrived + 1) % STAMP_MOD;
      ghost_incomplete[new_posted.dest] := ghost_incomplete[new_posted.dest] + 1;
    endif;
  case HostRead, CplArrivalStrict, CplArrivalRelaxed:
    if !ordered_valid then
      switch arrival
      case HostRead: ordered := NewOrderedEntry(Read);
      case CplArrivalStrict: ordered := NewOrderedEntry(CplStrict);
      else ordered := NewOrderedEntry(CplRelaxed);
      endswitch;
      ordered_valid := true;
    endif;
  else
  endswitch;

  Normalize();
end;
endruleset;

-- PROPERTIES

invariant "outstanding writes fit the counters"
  forall f: Fenced do
    CountSub(issued[f], completed[f]) = ghost_inflight[f]
  endforall;

invariant "released once every earlier P has issued"
  ordered_valid -> (ordered.ghost_unissued = 0 -> OrderedReleased(ordered));

liveness "every request drains once traffic stops"
  mode != Quiet | Drained();

liveness "posted writes drain while NP and Cpl are frozen"
  mode = Busy | PostedDrained();
