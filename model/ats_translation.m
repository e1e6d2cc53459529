-- One root port with translation enabled, two pages, one posted miss entry,
-- one non-posted miss entry and one prefetch entry. The SMMU answers each
-- translation request once, in any order and as late as it likes. Fields
-- named ghost_* are the checker's bookkeeping and are never read by the
-- design rules.

const
  REQS: 2;
  INVALS: 2;
  FLUSHES: 1;
  GENS: 2;                 -- 1-bit generation

type
  Id: 1..REQS;
  Count: 0..REQS;
  Page: 0..1;
  Version: 0..INVALS;
  Inval: 1..INVALS;
  InvalCount: 0..INVALS;
  Gen: 0..GENS - 1;
  Epoch: 0..1;

  Class: enum {Posted, NonPosted};
  Entry: enum {MissPosted, MissNonPosted, Prefetch};

  -- Pending waits for the fill of its entry, Replay waits for a lookup.
  -- Done is retired, dropped or answered. Discarded is a posted write
  -- discarded at a flush, kept until link up for the order check.
  Phase: enum {Pending, Replay, Ready, Issued, Done, Discarded};

  Request: record
    class: Class;          -- not Done
    page: Page;            -- not Done or Discarded
    phase: Phase;
    entry: Entry;          -- Pending only
    version: Version;      -- translation used, Ready and Issued only
    epoch: Epoch;          -- Ready and Issued only
  end;

  MissEntry: record
    busy: boolean;         -- waiting for the one response
    live: boolean;         -- timer running, headers may wait on it
    page: Page;            -- busy only
    gen: Gen;
    stale: boolean;        -- busy only
    ghost_given_up: boolean;
  end;

  -- Translation stream at the SMMU, one request per entry at most. The
  -- walk reads the mapping at some time between the request and the
  -- response, so the answer carries any version from the one at the
  -- request up to the current one.
  SmmuSlot: record
    sent: boolean;
    page: Page;            -- sent only
    gen: Gen;              -- sent only
    oldest: Version;       -- sent only
  end;

  TlbEntry: record
    valid: boolean;
    version: Version;      -- valid only
  end;

  InvalState: enum {Unsent, Queued, Taken, Completed};
  InvalRecord: record
    state: InvalState;
    page: Page;            -- not Unsent
    version: Version;      -- mapping version after the change
  end;

var
  arrived: Count;
  request: array [Id] of Request;
  port_up: boolean;
  flushes: 0..FLUSHES;

  -- port
  tlb: array [Page] of TlbEntry;
  entry: array [Entry] of MissEntry;
  epoch: Epoch;
  sync_active: boolean;
  member: array [Inval] of boolean;     -- in the running sync
  joined: array [Inval] of boolean;     -- waiting for the next sync
  taken: InvalCount;

  -- SMMU
  smmu: array [Entry] of SmmuSlot;
  mapping: array [Page] of Version;
  reusable: array [Page] of Version;    -- versions below are reusable
  sent: InvalCount;
  inval: array [Inval] of InvalRecord;

-- HELPERS

function ClassEntry(c: Class): Entry;
begin
  if c = Posted then
    return MissPosted;
  else
    return MissNonPosted;
  endif;
end;

function Final(ph: Phase): boolean;
begin
  return ph = Done | ph = Discarded;
end;

function Translated(ph: Phase): boolean;
begin
  return ph = Ready | ph = Issued;
end;

function Waiting(ph: Phase): boolean;
begin
  return ph = Pending | ph = Replay;
end;

function LiveFor(p: Page): boolean;
begin
  return exists e: Entry do
    entry[e].busy & entry[e].live & entry[e].page = p
  endexists;
end;

function CanLookUp(id: Id): boolean;
var e: Entry;
begin
  e := ClassEntry(request[id].class);
  return tlb[request[id].page].valid
    | !entry[e].busy
    | (entry[e].live & entry[e].page = request[id].page);
end;

procedure StepGen(e: Entry);
begin
  entry[e].gen := (entry[e].gen + 1) % GENS;
end;

-- The generation of a free entry is set to zero. No answer to it is owed,
-- so its value cannot matter, and the state count drops.
procedure FreeEntry(e: Entry);
begin
  entry[e].busy := false;
  entry[e].live := false;
  undefine entry[e].page;
  entry[e].gen := 0;
  undefine entry[e].stale;
  entry[e].ghost_given_up := false;
end;

procedure SendMiss(e: Entry; p: Page);
begin
  if smmu[e].sent then
    error "entry reused before its response";
  endif;
  entry[e].busy := true;
  entry[e].live := true;
  entry[e].page := p;
  entry[e].stale := false;
  entry[e].ghost_given_up := false;
  smmu[e].sent := true;
  smmu[e].page := p;
  smmu[e].gen := entry[e].gen;
  smmu[e].oldest := mapping[p];
end;

procedure Answer(id: Id; ph: Phase);
begin
  if Final(request[id].phase) then
    error "second answer to a request";
  endif;
  request[id].phase := ph;
  if ph = Done | request[id].class = NonPosted then
    request[id].phase := Done;
    undefine request[id].class;
  endif;
  undefine request[id].page;
  undefine request[id].entry;
  undefine request[id].version;
  undefine request[id].epoch;
end;

-- A hit takes the translation and the epoch together. A hit on page 0 with
-- page 1 absent and not being fetched sends the prefetch.
procedure LookUp(id: Id);
var p: Page;
var e: Entry;
begin
  p := request[id].page;
  e := ClassEntry(request[id].class);
  if tlb[p].valid then
    request[id].phase := Ready;
    request[id].version := tlb[p].version;
    request[id].epoch := epoch;
    undefine request[id].entry;
    if p = 0 & !tlb[1].valid & !entry[Prefetch].busy & !LiveFor(1) then
      SendMiss(Prefetch, 1);
    endif;
  elsif entry[e].busy & entry[e].live & entry[e].page = p then
    request[id].phase := Pending;
    request[id].entry := e;
  elsif !entry[e].busy then
    SendMiss(e, p);
    request[id].phase := Pending;
    request[id].entry := e;
  else
    request[id].phase := Replay;
    undefine request[id].entry;
  endif;
end;

function HeadOf(c: Class): Count;
begin
  for id: Id do
    if id <= arrived then
      if !Final(request[id].phase) & request[id].phase != Issued
         & request[id].class = c then
        return id;
      endif;
    endif;
  endfor;
  return 0;
end;

-- Every access holding a translation of page p is at least this new.
function AccessesAtLeast(p: Page; v: Version): boolean;
begin
  return forall id: Id do
    (id <= arrived & Translated(request[id].phase) & request[id].page = p)
      -> request[id].version >= v
  endforall;
end;

function EpochLeft(old: Epoch): boolean;
begin
  return exists id: Id do
    id <= arrived & Translated(request[id].phase) & request[id].epoch = old
  endexists;
end;

function AllDone(): boolean;
begin
  return !sync_active & taken = sent
    & (forall id: Id do id <= arrived -> Final(request[id].phase) endforall)
    & (forall i: Inval do i <= sent -> inval[i].state = Completed endforall);
end;

-- START

startstate "reset"
  begin
    arrived := 0;
    undefine request;
    port_up := true;
    flushes := 0;
    for p: Page do
      tlb[p].valid := false;
      undefine tlb[p].version;
      mapping[p] := 0;
      reusable[p] := 0;
    endfor;
    for e: Entry do
      FreeEntry(e);
      smmu[e].sent := false;
      undefine smmu[e].page;
      undefine smmu[e].gen;
      undefine smmu[e].oldest;
    endfor;
    epoch := 0;
    sync_active := false;
    for i: Inval do
      member[i] := false;
      joined[i] := false;
      inval[i].state := Unsent;
      undefine inval[i].page;
      undefine inval[i].version;
    endfor;
    taken := 0;
    sent := 0;
  end;

-- HOST REQUESTS

ruleset c: Class; p: Page do
  rule "arrive"
    port_up & arrived < REQS
  ==>
  var id: Id;
  begin
    id := arrived + 1;
    arrived := id;
    request[id].class := c;
    request[id].page := p;
    undefine request[id].version;
    undefine request[id].epoch;
    LookUp(id);
  end;
endruleset;

-- Replayed headers go through the lookup again. A header without an entry
-- is replayed once an entry of its class is free.
ruleset id: Id do
  rule "replay"
    id <= arrived & request[id].phase = Replay & CanLookUp(id)
  ==>
  begin
    LookUp(id);
  end;
endruleset;

-- The issue logic waits at a class head whose route is not ready.
ruleset c: Class do
  rule "issue"
    HeadOf(c) != 0 & request[HeadOf(c)].phase = Ready
  ==>
  var id: Id;
  begin
    id := HeadOf(c);
    if c = Posted then
      for j: Id do
        if j < id then
          assert request[j].phase != Discarded
            "posted write issued after an earlier one was discarded";
          if request[j].phase != Done & request[j].class = Posted then
            assert request[j].phase = Issued
              "posted write issued ahead of an earlier one";
          endif;
        endif;
      endfor;
    endif;
    assert request[id].version >= reusable[request[id].page]
      "access issued with a reusable physical page";
    request[id].phase := Issued;
  end;
endruleset;

-- writes retire at B, reads at the last R beat
ruleset id: Id do
  rule "retire"
    id <= arrived & request[id].phase = Issued
  ==>
  begin
    Answer(id, Done);
  end;
endruleset;

-- TRANSLATION RESPONSES

ruleset e: Entry; v: Version do
  rule "translation response"
    smmu[e].sent & smmu[e].oldest <= v & v <= mapping[smmu[e].page]
  ==>
  var p: Page;
  begin
    if !entry[e].busy then
      error "translation response for an idle entry";
    endif;
    p := smmu[e].page;
    if smmu[e].gen != entry[e].gen then
      -- late answer after a timeout or a flush
      FreeEntry(e);
    elsif entry[e].stale then
      smmu[e].oldest := mapping[p];
      entry[e].stale := false;
    else
      if entry[e].ghost_given_up then
        error "response taken by a request other than the one it answers";
      endif;
      tlb[p].valid := true;
      tlb[p].version := v;
      for id: Id do
        if id <= arrived then
          if request[id].phase = Pending & request[id].page = p then
            request[id].phase := Replay;
            undefine request[id].entry;
          endif;
        endif;
      endfor;
      FreeEntry(e);
    endif;
    if !entry[e].busy then
      smmu[e].sent := false;
      undefine smmu[e].page;
      undefine smmu[e].gen;
      undefine smmu[e].oldest;
    endif;
  end;
endruleset;

ruleset e: Entry do

  -- posted headers are dropped and logged, non-posted ones answered CA.
  -- Headers waiting for a lookup are not attached and are not timed.
  rule "translation timeout"
    entry[e].busy & entry[e].live
  ==>
  begin
    StepGen(e);
    entry[e].live := false;
    entry[e].ghost_given_up := true;
    for id: Id do
      if id <= arrived then
        if request[id].phase = Pending & request[id].entry = e then
          Answer(id, Done);
        endif;
      endif;
    endfor;
  end;
endruleset;

-- INVALIDATION AND SYNC

rule "take invalidation"
  taken < sent
==>
var i: Inval;
var p: Page;
begin
  i := taken + 1;
  taken := i;
  if inval[i].state != Queued then
    error "invalidation taken in an unexpected state";
  endif;
  inval[i].state := Taken;
  p := inval[i].page;
  tlb[p].valid := false;
  undefine tlb[p].version;
  for e: Entry do
    if entry[e].busy then
      entry[e].stale := true;
    endif;
  endfor;
  if sync_active then
    joined[i] := true;
  else
    member[i] := true;
    sync_active := true;
    epoch := 1 - epoch;
  endif;
end;

rule "sync done"
  sync_active & !EpochLeft(1 - epoch)
==>
begin
  for i: Inval do
    if member[i] then
      if inval[i].state != Taken then
        error "done for an invalidation in an unexpected state";
      endif;
      assert AccessesAtLeast(inval[i].page, inval[i].version)
        "done given while an access with an older translation is outstanding";
      inval[i].state := Completed;
      if reusable[inval[i].page] < inval[i].version then
        reusable[inval[i].page] := inval[i].version;
      endif;
      member[i] := false;
    endif;
  endfor;
  if exists i: Inval do joined[i] endexists then
    for i: Inval do
      member[i] := joined[i];
      joined[i] := false;
    endfor;
    epoch := 1 - epoch;
  else
    sync_active := false;
  endif;
end;

-- FLUSH AND LINK UP

-- Posted writes translated before the trigger drain up to the first one
-- without a translation. It and every later posted write are discarded,
-- because the stepped generations drop the fills they wait for.
rule "flush"
  port_up & flushes < FLUSHES
==>
var cut: boolean;
begin
  port_up := false;
  flushes := flushes + 1;
  for p: Page do
    tlb[p].valid := false;
    undefine tlb[p].version;
  endfor;
  for e: Entry do
    if entry[e].busy & entry[e].live then
      StepGen(e);
      entry[e].live := false;
      entry[e].ghost_given_up := true;
    endif;
  endfor;
  cut := false;
  for id: Id do
    if id <= arrived then
      if !Final(request[id].phase) & request[id].phase != Issued then
        if request[id].class = Posted & Waiting(request[id].phase) then
          cut := true;
        endif;
        if cut | request[id].class = NonPosted then
          Answer(id, Discarded);
        endif;
      endif;
    endif;
  endfor;
end;

-- Writes discarded at the flush leave the order check at link up.
rule "link up"
  !port_up
  & forall id: Id do
      id <= arrived -> (request[id].phase != Ready & !Waiting(request[id].phase))
    endforall
==>
begin
  port_up := true;
  for id: Id do
    if id <= arrived then
      if request[id].phase = Discarded then
        request[id].phase := Done;
        undefine request[id].class;
      endif;
    endif;
  endfor;
end;

-- SMMU

-- The SMMU changes the mapping, then sends the invalidation. The old
-- physical page is reused once the done arrives.
ruleset p: Page do
  rule "SMMU remap"
    sent < INVALS
  ==>
  var i: Inval;
  begin
    mapping[p] := mapping[p] + 1;
    i := sent + 1;
    sent := i;
    inval[i].state := Queued;
    inval[i].page := p;
    inval[i].version := mapping[p];
  end;
endruleset;

-- PROPERTIES

invariant "no access holds a reusable physical page"
  forall id: Id do
    (id <= arrived & Translated(request[id].phase))
      -> request[id].version >= reusable[request[id].page]
  endforall;

invariant "no TLB entry holds a reusable physical page"
  forall p: Page do
    tlb[p].valid -> tlb[p].version >= reusable[p]
  endforall;

invariant "a busy entry has its request at the SMMU"
  forall e: Entry do
    entry[e].busy = smmu[e].sent
  endforall;

liveness "every request completes and every invalidation is done"
  AllDone();
