-- Sources are the ingress ports, the CPU path and the read unit. Only the
-- class of an entry and its relaxed ordering bit matter to the order, so an
-- arrival names its class. Fields named ghost_* are the checker's own.

const
  STAMP_MOD: 4;            -- egress P enqueue and send counts, 2 bits
  POSTED_DEPTH: 2;
  NONPOSTED_DEPTH: 1;
  COMPLETION_DEPTH: 2;
  WAIT_MAX: 2;             -- cycles an eligible head with credits may lose

type
  Stamp: 0..STAMP_MOD - 1;
  Other: enum {NoOther, ReadArrives, CplArrives, CplRelaxedArrives};
  Stall: enum {NoStall, PostedBlocked, NonpostedBlocked, CompletionBlocked};
  Mode: enum {Busy, Quiet, QuietFrozen};

  Entry: record
    relaxed: boolean;
    stamp: Stamp;
    released: boolean;                  -- every P in the stamp has been sent
    completions_ahead: 0..COMPLETION_DEPTH;   -- NP only, older Cpl entries
    ghost_ahead: 0..POSTED_DEPTH;
    ghost_wait: 0..WAIT_MAX;
  end;

var
  mode: Mode;
  posted_count: 0..POSTED_DEPTH;
  nonposted: array [1..NONPOSTED_DEPTH] of Entry;
  nonposted_count: 0..NONPOSTED_DEPTH;
  completion: array [1..COMPLETION_DEPTH] of Entry;
  completion_count: 0..COMPLETION_DEPTH;
  enqueued: Stamp;
  sent: Stamp;

function StampHit(count: Stamp; mark: Stamp): boolean;
begin
  return count = mark;
end;

function Released(entry: Entry): boolean;
begin
  return entry.released | StampHit(sent, entry.stamp);
end;

function NewEntry(relaxed: boolean): Entry;
var entry: Entry;
begin
  entry.relaxed := relaxed;
  entry.stamp := enqueued;
  entry.released := StampHit(sent, enqueued);
  undefine entry.completions_ahead;
  entry.ghost_ahead := posted_count;
  entry.ghost_wait := 0;
  return entry;
end;

-- Rotating both counts and every stamp together changes no equality, so the
-- send count is rotated back to zero after each clock.
procedure Normalize();
var shift: Stamp;
begin
  shift := sent;
  enqueued := (enqueued + STAMP_MOD - shift) % STAMP_MOD;
  for i: 1..NONPOSTED_DEPTH do
    if i <= nonposted_count then
      nonposted[i].stamp := (nonposted[i].stamp + STAMP_MOD - shift) % STAMP_MOD;
    endif;
  endfor;
  for i: 1..COMPLETION_DEPTH do
    if i <= completion_count then
      completion[i].stamp := (completion[i].stamp + STAMP_MOD - shift) % STAMP_MOD;
    endif;
  endfor;
  sent := 0;
end;

procedure Wait(var entry: Entry);
begin
  assert entry.ghost_wait < WAIT_MAX "eligible head with credits passed over too long";
  entry.ghost_wait := entry.ghost_wait + 1;
end;

function Drained(): boolean;
begin
  return posted_count = 0 & nonposted_count = 0 & completion_count = 0;
end;

-- START

startstate "reset"
begin
  mode := Busy;
  posted_count := 0;
  undefine nonposted;
  nonposted_count := 0;
  undefine completion;
  completion_count := 0;
  enqueued := 0;
  sent := 0;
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

ruleset posted_in: boolean; other: Other; stall: Stall do
rule "clock"
  mode != Busy -> (!posted_in & other = NoOther)
==>
var
  frozen: boolean;
  posted_credit: boolean;
  np_credit: boolean;
  cpl_credit: boolean;
  np_eligible: boolean;
  cpl_eligible: boolean;
  np_ready: boolean;
  cpl_ready: boolean;
  cpl_behind_posted: boolean;
  send_posted: boolean;
  send_nonposted: boolean;
  send_completion: boolean;
  entry: Entry;
begin
  frozen := mode = QuietFrozen;
  posted_credit := stall != PostedBlocked;
  np_credit := stall != NonpostedBlocked & !frozen;
  cpl_credit := stall != CompletionBlocked & !frozen;

  -- ELIGIBILITY
  np_eligible := false;
  cpl_eligible := false;
  cpl_behind_posted := false;
  if nonposted_count > 0 then
    np_eligible := Released(nonposted[1]);
  endif;
  if completion_count > 0 then
    cpl_eligible := completion[1].relaxed | Released(completion[1]);
    cpl_behind_posted := !Released(completion[1]);
  endif;
  np_ready := np_eligible & np_credit;
  cpl_ready := cpl_eligible & cpl_credit;

  -- SEND CHOICE
  -- An eligible NP or strict Cpl head is older than every queued P. A
  -- relaxed Cpl that is still behind a P is younger than the P head, so it
  -- goes first only when the P lacks credits.
  send_posted := false;
  send_nonposted := false;
  send_completion := false;
  if np_ready & (!cpl_ready | nonposted[1].completions_ahead = 0) then
    send_nonposted := true;
  elsif cpl_ready & !(cpl_behind_posted & posted_count > 0 & posted_credit) then
    send_completion := true;
  elsif posted_count > 0 & posted_credit then
    send_posted := true;
  endif;

  -- CHECKS AT SEND
  if send_nonposted then
    assert nonposted[1].ghost_ahead = 0 "NP sent ahead of an earlier P";
  endif;
  if send_completion & !completion[1].relaxed then
    assert completion[1].ghost_ahead = 0 "Cpl sent ahead of an earlier P";
  endif;

  -- RELEASE BITS AND WAIT COUNT
  -- The release bit reads the send count from the start of the cycle.
  for i: 1..NONPOSTED_DEPTH do
    if i <= nonposted_count then
      nonposted[i].released := Released(nonposted[i]);
    endif;
  endfor;
  for i: 1..COMPLETION_DEPTH do
    if i <= completion_count then
      completion[i].released := Released(completion[i]);
    endif;
  endfor;
  if np_ready & !send_nonposted then
    Wait(nonposted[1]);
  endif;
  if cpl_ready & !send_completion & !(cpl_behind_posted & send_posted) then
    Wait(completion[1]);
  endif;

  -- SEND
  if send_posted then
    posted_count := posted_count - 1;
    sent := (sent + 1) % STAMP_MOD;
    for i: 1..NONPOSTED_DEPTH do
      if i <= nonposted_count then
        if nonposted[i].ghost_ahead > 0 then
          nonposted[i].ghost_ahead := nonposted[i].ghost_ahead - 1;
        endif;
      endif;
    endfor;
    for i: 1..COMPLETION_DEPTH do
      if i <= completion_count then
        if completion[i].ghost_ahead > 0 then
          completion[i].ghost_ahead := completion[i].ghost_ahead - 1;
        endif;
      endif;
    endfor;
  endif;
  if send_nonposted then
    for i: 1..NONPOSTED_DEPTH do
      if i < nonposted_count then
        nonposted[i] := nonposted[i + 1];
      endif;
    endfor;
    undefine nonposted[nonposted_count];
    nonposted_count := nonposted_count - 1;
  endif;
  if send_completion then
    for i: 1..COMPLETION_DEPTH do
      if i < completion_count then
        completion[i] := completion[i + 1];
      endif;
    endfor;
    undefine completion[completion_count];
    completion_count := completion_count - 1;
    for i: 1..NONPOSTED_DEPTH do
      if i <= nonposted_count then
        if nonposted[i].completions_ahead > 0 then
          nonposted[i].completions_ahead := nonposted[i].completions_ahead - 1;
        endif;
      endif;
    endfor;
  endif;

  -- ENQUEUE
  -- A P of this cycle is counted before an NP or Cpl of the same cycle.
  -- Sources hold their entry while the queue is full.
  if posted_in & posted_count < POSTED_DEPTH then
    posted_count := posted_count + 1;
    enqueued := (enqueued + 1) % STAMP_MOD;
  endif;
  switch other
  case ReadArrives:
    if nonposted_count < NONPOSTED_DEPTH then
      entry := NewEntry(false);
      entry.completions_ahead := completion_count;
      nonposted_count := nonposted_count + 1;
      nonposted[nonposted_count] := entry;
    endif;
  case CplArrives, CplRelaxedArrives:
    if completion_count < COMPLETION_DEPTH then
      completion_count := completion_count + 1;
      completion[completion_count] := NewEntry(other = CplRelaxedArrives);
    endif;
  else
  endswitch;

  Normalize();
end;
endruleset;

-- PROPERTIES

invariant "released once every earlier P has been sent"
  forall i: 1..NONPOSTED_DEPTH do
    i <= nonposted_count -> (nonposted[i].ghost_ahead = 0 -> Released(nonposted[i]))
  endforall
  & forall i: 1..COMPLETION_DEPTH do
    i <= completion_count -> (completion[i].ghost_ahead = 0 -> Released(completion[i]))
  endforall;

liveness "every entry is sent once traffic stops"
  mode != Quiet | Drained();

liveness "posted writes drain while NP and Cpl get no credits"
  mode = Busy | posted_count = 0;
