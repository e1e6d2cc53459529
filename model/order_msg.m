-- The producer port sends REQS requests, each chosen freely on arrival. Ids
-- are given in arrival order, so a smaller id is an earlier request. The
-- egress port (the peer) also takes one CPU MMIO write, one CPU MMIO read and
-- one host read completion from the read unit.

const
  REQS: 3;
  EGRESS_MAX: 6;

type
  Id: 1..REQS;
  Count: 0..REQS;
  EgressCount: 0..EGRESS_MAX;
  Kind: enum {WrStrict, WrRelaxed, Msi, Read, CplStrict, CplRelaxed};
  Dest: enum {Ch0, Ch1, Bell, Peer, Cpu};
  Phase: enum {Queued, Issued, Performed, Responded};

  Request: record
    kind: Kind;
    dest: Dest;
    phase: Phase;
  end;

  IdQueue: record
    count: Count;
    slot: array [Id] of Id;
  end;

  Source: enum {FromPort, FromCpuWrite, FromCpuRead, FromReadUnit};

  EgressItem: record
    source: Source;
    id: Id;               -- producer request, FromPort only
    stamp: EgressCount;   -- egress P enqueue count
    ahead: EgressCount;   -- undelivered P entries ahead, checker only
  end;

  EgressQueue: record
    count: EgressCount;
    slot: array [1..EGRESS_MAX] of EgressItem;
  end;

var
  frozen: boolean;                  -- NP and Cpl never move, P must still drain
  arrived: Count;
  request: array [Id] of Request;

  -- ingress queues in arrival order
  posted_queue: IdQueue;
  nonposted_queue: IdQueue;
  completion_queue: IdQueue;

  -- AXI write channels and doorbell (one AXI ID per port), read channels
  write_queue: array [Dest] of IdQueue;
  response_queue: array [Dest] of IdQueue;
  read_queue: array [Dest] of IdQueue;

  -- egress port
  egress_posted: EgressQueue;
  egress_nonposted: EgressQueue;
  egress_completion: EgressQueue;
  posted_enqueued: EgressCount;
  posted_sent: EgressCount;
  cpu_write_done: boolean;
  cpu_read_done: boolean;
  read_unit_done: boolean;

-- QUEUE HELPERS

procedure Push(var q: IdQueue; id: Id);
begin
  assert q.count < REQS "ingress queue overflow";
  q.count := q.count + 1;
  q.slot[q.count] := id;
end;

procedure Pop(var q: IdQueue);
begin
  assert q.count > 0 "pop of empty queue";
  for i: Id do
    if i < q.count then
      q.slot[i] := q.slot[i + 1];
    endif;
  endfor;
  undefine q.slot[q.count];
  q.count := q.count - 1;
end;

procedure EgressPush(var q: EgressQueue; item: EgressItem);
begin
  assert q.count < EGRESS_MAX "egress queue overflow";
  q.count := q.count + 1;
  q.slot[q.count] := item;
end;

procedure EgressPop(var q: EgressQueue);
begin
  assert q.count > 0 "pop of empty egress queue";
  for i: 1..EGRESS_MAX do
    if i < q.count then
      q.slot[i] := q.slot[i + 1];
    endif;
  endfor;
  undefine q.slot[q.count];
  q.count := q.count - 1;
end;

-- CLASSES

function IsPosted(k: Kind): boolean;
begin
  return k = WrStrict | k = WrRelaxed | k = Msi;
end;

function IsNonPosted(k: Kind): boolean;
begin
  return k = Read;
end;

function IsHostChannel(d: Dest): boolean;
begin
  return d = Ch0 | d = Ch1;
end;

function ValidPair(k: Kind; d: Dest): boolean;
begin
  switch k
  case WrStrict, WrRelaxed:
    return IsHostChannel(d) | d = Peer;
  case Read:
    -- the two channels are symmetric, so one carries the reads
    return d = Ch0 | d = Peer;
  case Msi:
    return d = Bell;
  case CplStrict, CplRelaxed:
    return d = Cpu | d = Peer;
  endswitch;
end;

-- A posted write has completed for the fences: host and doorbell writes at
-- their B, a peer write once it is in the egress queue.
function Completed(id: Id): boolean;
begin
  if request[id].dest = Peer then
    return request[id].phase != Queued;
  else
    return request[id].phase = Responded;
  endif;
end;

-- What a consumer that reads after the flag will see. A peer write counts
-- once it is in the egress queue, because every later reader of the peer
-- passes through the same egress queues behind it.
function Visible(id: Id): boolean;
begin
  if request[id].dest = Peer then
    return request[id].phase != Queued;
  else
    return request[id].phase = Performed | request[id].phase = Responded;
  endif;
end;

function EarlierWritesVisible(id: Id): boolean;
begin
  return forall j: Id do
    (j < id & IsPosted(request[j].kind)) -> Visible(j)
  endforall;
end;

-- FENCES

function PostedMayIssue(id: Id): boolean;
begin
  switch request[id].kind
  case WrRelaxed:
    return true;
  case WrStrict:
    return forall j: Id do
      (j < id & IsPosted(request[j].kind) & request[j].dest != request[id].dest)
        -> Completed(j)
    endforall;
  case Msi:
    return forall j: Id do
      (j < id & IsPosted(request[j].kind)) -> Completed(j)
    endforall;
  else
    error "non-posted request in the posted queue";
  endswitch;
end;

function EarlierPostedCompleted(id: Id): boolean;
begin
  return forall j: Id do
    (j < id & IsPosted(request[j].kind)) -> Completed(j)
  endforall;
end;

function EarlierPostedIssued(id: Id): boolean;
begin
  return forall j: Id do
    (j < id & IsPosted(request[j].kind)) -> request[j].phase != Queued
  endforall;
end;

-- EGRESS

function EgressEligible(item: EgressItem; relaxed: boolean): boolean;
begin
  return relaxed | posted_sent >= item.stamp;
end;

procedure EgressEnqueue(var q: EgressQueue; source: Source; id: Id; is_posted: boolean);
var item: EgressItem;
begin
  item.source := source;
  if source = FromPort then
    item.id := id;
  else
    undefine item.id;
  endif;
  item.stamp := posted_enqueued;
  item.ahead := egress_posted.count;
  if is_posted then
    undefine item.stamp;
    undefine item.ahead;
    posted_enqueued := posted_enqueued + 1;
  endif;
  EgressPush(q, item);
end;

-- Each delivered P releases one P ahead of every waiting NP and Cpl entry.
procedure ReleaseAhead(var q: EgressQueue);
begin
  for i: 1..EGRESS_MAX do
    if i <= q.count then
      if q.slot[i].ahead > 0 then
        q.slot[i].ahead := q.slot[i].ahead - 1;
      endif;
    endif;
  endfor;
end;

function AllDone(): boolean;
begin
  return arrived = REQS
    & cpu_write_done & cpu_read_done & read_unit_done
    & egress_posted.count = 0
    & egress_nonposted.count = 0
    & egress_completion.count = 0
    & forall j: Id do
        request[j].phase = Responded
        | ((request[j].kind = CplStrict | request[j].kind = CplRelaxed
            | request[j].dest = Peer) & request[j].phase = Performed)
      endforall;
end;

function PostedDone(): boolean;
begin
  return arrived = REQS
    & cpu_write_done
    & egress_posted.count = 0
    & forall j: Id do
        IsPosted(request[j].kind) ->
          (request[j].phase = Responded
           | (request[j].dest = Peer & request[j].phase = Performed))
      endforall;
end;

-- START

ruleset mode: boolean do
  startstate "reset"
  begin
    frozen := mode;
    arrived := 0;
    undefine request;
    posted_queue.count := 0;
    undefine posted_queue.slot;
    nonposted_queue.count := 0;
    undefine nonposted_queue.slot;
    completion_queue.count := 0;
    undefine completion_queue.slot;
    for d: Dest do
      write_queue[d].count := 0;
      undefine write_queue[d].slot;
      response_queue[d].count := 0;
      undefine response_queue[d].slot;
      read_queue[d].count := 0;
      undefine read_queue[d].slot;
    endfor;
    egress_posted.count := 0;
    undefine egress_posted.slot;
    egress_nonposted.count := 0;
    undefine egress_nonposted.slot;
    egress_completion.count := 0;
    undefine egress_completion.slot;
    posted_enqueued := 0;
    posted_sent := 0;
    cpu_write_done := false;
    cpu_read_done := false;
    read_unit_done := false;
  end;
endruleset;

-- INGRESS ARRIVAL

ruleset k: Kind; d: Dest do
  rule "arrive"
    arrived < REQS & ValidPair(k, d)
  ==>
  var id: Id;
  begin
    id := arrived + 1;
    arrived := id;
    request[id].kind := k;
    request[id].dest := d;
    request[id].phase := Queued;
    if IsPosted(k) then
      Push(posted_queue, id);
    elsif IsNonPosted(k) then
      Push(nonposted_queue, id);
    else
      Push(completion_queue, id);
    endif;
  end;
endruleset;

-- INGRESS ISSUE

rule "issue posted"
  posted_queue.count > 0 & PostedMayIssue(posted_queue.slot[1])
==>
var id: Id;
begin
  id := posted_queue.slot[1];
  Pop(posted_queue);
  request[id].phase := Issued;
  if request[id].dest = Peer then
    EgressEnqueue(egress_posted, FromPort, id, true);
  else
    Push(write_queue[request[id].dest], id);
  endif;
end;

rule "issue read"
  !frozen & nonposted_queue.count > 0
  & EarlierPostedCompleted(nonposted_queue.slot[1])
==>
var id: Id;
begin
  id := nonposted_queue.slot[1];
  Pop(nonposted_queue);
  request[id].phase := Issued;
  if request[id].dest = Peer then
    EgressEnqueue(egress_nonposted, FromPort, id, false);
  else
    Push(read_queue[request[id].dest], id);
  endif;
end;

rule "issue completion"
  !frozen & completion_queue.count > 0
  & (request[completion_queue.slot[1]].kind = CplRelaxed
     -> EarlierPostedIssued(completion_queue.slot[1]))
  & (request[completion_queue.slot[1]].kind = CplStrict
     -> EarlierPostedCompleted(completion_queue.slot[1]))
==>
var id: Id;
begin
  id := completion_queue.slot[1];
  Pop(completion_queue);
  request[id].phase := Issued;
  if request[id].dest = Peer then
    EgressEnqueue(egress_completion, FromPort, id, false);
  else
    -- cal_outb takes a CPU completion at once
    if request[id].kind = CplStrict then
      assert EarlierWritesVisible(id) "CPU completion passed an earlier write";
    endif;
    request[id].phase := Performed;
  endif;
end;

-- HOST CHANNELS AND DOORBELL

ruleset d: Dest do
  rule "perform write"
    write_queue[d].count > 0
  ==>
  var id: Id;
  begin
    id := write_queue[d].slot[1];
    Pop(write_queue[d]);
    if request[id].phase != Issued | request[id].dest != d then
      error "write performed in an unexpected state";
    endif;
    if request[id].kind = WrStrict then
      assert EarlierWritesVisible(id) "strict host write seen before an earlier write";
    endif;
    if request[id].kind = Msi then
      assert EarlierWritesVisible(id) "MSI seen before an earlier write";
    endif;
    request[id].phase := Performed;
    Push(response_queue[d], id);
  end;

  rule "B response"
    response_queue[d].count > 0
  ==>
  var id: Id;
  begin
    id := response_queue[d].slot[1];
    Pop(response_queue[d]);
    -- B of this AXI ID must match the oldest write still waiting for one
    if request[id].phase != Performed | request[id].dest != d
       | exists j: Id do
           j < id & request[j].dest = d & IsPosted(request[j].kind)
           & request[j].phase != Responded
         endexists then
      error "unexpected B response";
    endif;
    request[id].phase := Responded;
  end;

  -- AXI does not order a read against writes, so the read can sample memory
  -- as soon as it is issued.
  rule "perform read"
    read_queue[d].count > 0
  ==>
  var id: Id;
  begin
    id := read_queue[d].slot[1];
    Pop(read_queue[d]);
    if request[id].phase != Issued | request[id].kind != Read then
      error "unexpected read data";
    endif;
    assert EarlierWritesVisible(id) "host read passed an earlier write";
    request[id].phase := Responded;
  end;
endruleset;

-- EGRESS SOURCES

rule "CPU MMIO write"
  !cpu_write_done
==>
begin
  cpu_write_done := true;
  EgressEnqueue(egress_posted, FromCpuWrite, 1, true);
end;

rule "CPU MMIO read"
  !cpu_read_done
==>
begin
  cpu_read_done := true;
  EgressEnqueue(egress_nonposted, FromCpuRead, 1, false);
end;

rule "read unit completion"
  !read_unit_done
==>
begin
  read_unit_done := true;
  EgressEnqueue(egress_completion, FromReadUnit, 1, false);
end;

-- EGRESS SEND

-- Credits are left free, so any eligible head can be chosen. A frozen run
-- grants no NP or Cpl credits.
rule "send posted"
  egress_posted.count > 0
==>
var item: EgressItem;
begin
  item := egress_posted.slot[1];
  EgressPop(egress_posted);
  posted_sent := posted_sent + 1;
  ReleaseAhead(egress_nonposted);
  ReleaseAhead(egress_completion);
  if item.source = FromPort then
    if request[item.id].phase != Issued | request[item.id].dest != Peer then
      error "peer write delivered in an unexpected state";
    endif;
    if request[item.id].kind = WrStrict then
      assert EarlierWritesVisible(item.id) "strict peer write seen before an earlier write";
    endif;
    request[item.id].phase := Performed;
  endif;
end;

rule "send non-posted"
  !frozen & egress_nonposted.count > 0
  & EgressEligible(egress_nonposted.slot[1], false)
==>
var item: EgressItem;
begin
  item := egress_nonposted.slot[1];
  EgressPop(egress_nonposted);
  assert item.ahead = 0 "egress read passed an earlier posted write";
  if item.source = FromPort then
    if request[item.id].phase != Issued | request[item.id].kind != Read then
      error "peer read delivered in an unexpected state";
    endif;
    assert EarlierWritesVisible(item.id) "peer read passed an earlier write";
    request[item.id].phase := Responded;
  endif;
end;

rule "send completion"
  !frozen & egress_completion.count > 0
  & EgressEligible(egress_completion.slot[1],
      egress_completion.slot[1].source = FromPort
      & request[egress_completion.slot[1].id].kind = CplRelaxed)
==>
var item: EgressItem;
var relaxed: boolean;
begin
  item := egress_completion.slot[1];
  EgressPop(egress_completion);
  relaxed := item.source = FromPort & request[item.id].kind = CplRelaxed;
  if !relaxed then
    assert item.ahead = 0 "egress completion passed an earlier posted write";
  endif;
  if item.source = FromPort then
    if request[item.id].phase != Issued | request[item.id].dest != Peer then
      error "peer completion delivered in an unexpected state";
    endif;
    if !relaxed then
      assert EarlierWritesVisible(item.id) "peer completion passed an earlier write";
    endif;
    request[item.id].phase := Performed;
  endif;
end;

-- PROPERTIES

liveness "every request completes"
  frozen | AllDone();

liveness "posted writes drain past stalled NP and Cpl"
  PostedDone();
