Address translation model
=========================

The miss, fill, replay, invalidation and sync rules of cal_ats are
model-checked in Murphi before its RTL is written. ``model/ats_translation.m``
is a message model of one root port with translation enabled. A message that
arrives in a state that does not expect it (a translation response for an
idle entry, a done for an invalidation that is not waiting) is an error. The
rules below go into the specification of cal_ats.

The port side holds:

* a TLB of two pages, each entry with the version of the mapping it was
  filled from, so that a stale translation can be told apart;
* one posted miss entry, one non-posted miss entry and one prefetch entry,
  each with its generation, a stale bit and a live bit (the timer runs and
  headers may wait on it);
* the host requests, looked up on arrival. A hit takes the translation and
  the port's sync epoch. A miss waits on its class's entry, whose tag is
  {entry, generation}. A header waits for a lookup (replay) after a fill of
  its page, or while its class's entry is busy with another page;
* the issue of each class in arrival order, with the head waiting while its
  route is not ready, and the retirement of issued requests in any order
  (a write at its B, a read at its last R beat);
* the sync epoch, the running sync and the invalidations that wait for the
  next one;
* the translation timeout, and a flush (containment or link down) followed
  by link up.

The SMMU changes a mapping and then sends an invalidation. It may reuse the
old physical page only after the done. It answers each translation request
exactly once, in any order and as late as it likes. Its walk reads the
mapping at some point between the request and the answer, so an answer may
carry any version from the one current at the request up to the current
one.

We chose one miss entry per class. Two posted writes already collide on
the posted entry (a second write to the other page waits for it), a write
and a read collide on a page through the TLB and the replay, and the
prefetch adds a third request at the SMMU. Two misses of one class at the
SMMU at once, which two entries per class allow, are not covered.

What is checked
---------------

==============================================  ==================================================
property                                        check
==============================================  ==================================================
no access made with a translation older than    assertion at each done, over every request that
an invalidation is outstanding at its done      holds a translation (ready or issued). Invariants
                                                that no request and no TLB entry holds a version
                                                that the SMMU may reuse
no response is taken by a request other than    a fill accepted by an entry whose request timed
the one it answers                              out or was flushed is an error
an entry is never reused before its response    a miss sent on an entry whose request is still at
                                                the SMMU is an error, and an invariant ties the
                                                busy bit to the SMMU's open request
every non-posted request gets exactly one       a second answer is an error. The liveness check
answer                                          below gives at least one
posted writes issue in order                    at each issue, every earlier posted write of the
                                                same link-up period is issued, retired or dropped
                                                by a timeout. A write discarded by a flush ahead
                                                of a write that still issues is an error
no deadlock                                     liveness: from every state, a state can be reached
                                                in which every request is finished and every
                                                invalidation is done
==============================================  ==================================================

Posted writes to different physical pages go to different memory channels,
whose B responses return in any order. The model therefore checks the
issue order. Order after issue is the job of the fences and is checked by
the ordering models (see ``ordering_model.rst``).

Running
-------

``make model`` runs this model after the ordering models, in the same way
(``-O2 -mcx16``, two threads, 300 s limit).

================  ===========  ========  ======
model             states       run time  result
================  ===========  ========  ======
ats_translation   959,346      65 s      pass
================  ===========  ========  ======

What the model leaves out
-------------------------

* Two host requests in all, each a posted write or a non-posted read to
  either page, two invalidations and one flush. With three requests the
  checker had passed 27 million states after 300 s with its queue still
  growing, so the model was cut to two. A collision of two posted writes
  and a read at once is not covered.
* Translation faults, page sizes other than 4 KB, permissions and the
  requester ID. A fault answer ends a header like a timeout but steps no
  generation.
* The ATS dialog (Translation Requests, translated requests, Invalidate
  Requests to the device, ITags and the invalidation timeout).
* Invalidation scopes. Every invalidation names one page.
* More than one port, and the route pipeline's cycles. A lookup, a fill and
  a flush are each one step, so no hazard between a lookup in flight and a
  clear of the TLB is covered. The RTL must take a hit's translation and
  epoch in the same cycle.
* The fences between memory channels (see above). A read issued before a
  flush retires normally, and its data is then discarded.
* The generation of a free entry is set to zero. No answer is owed to a
  free entry, so the value cannot matter, and the state count drops.

Rules for the specification
---------------------------

The plan leaves the following open. The model uses these rules, and the
RTL should follow them.

====================================  =================================================
case                                  rule
====================================  =================================================
sync epoch                            a request takes the epoch together with its
                                      translation, at the lookup that hits. A header
                                      waiting for a fill holds no translation and no
                                      epoch, so the sync does not wait for it
replay                                a fill writes the TLB and marks every header
                                      waiting on that page for replay, in both classes.
                                      The replay looks the TLB up again, so an
                                      invalidation between the fill and the replay sends
                                      a new miss
miss on a busy page                   a header joins its class's entry when that entry
                                      is live for the same page. Otherwise it takes the
                                      entry when free, or waits for a lookup until the
                                      entry is free
prefetch                              sent at a hit on page n when page n + 1 is not in
                                      the TLB, the prefetch entry is free and no live
                                      entry fetches that page. A miss never joins the
                                      prefetch
stale mark                            an invalidation marks every busy entry stale. A
                                      stale fill is discarded and the same entry sends
                                      the request again with its generation, because the
                                      one answer owed has arrived
invalidations during a sync           clear the TLB and mark entries stale when they
                                      are taken, and join the next sync, which flips the
                                      epoch when the running sync ends
translation timeout                   fires on a live entry only. It steps the
                                      generation once, clears the live bit and ends the
                                      headers waiting on the entry (posted dropped and
                                      logged, non-posted answered CA). The entry stays
                                      busy until the late answer, which is dropped
headers without an entry              are not timed. They wait at most until the late
                                      answer to the entry's own request frees it
generation at a flush                 steps only on a live entry, so a request's
                                      generation steps at most once before its answer
                                      and one bit suffices
posted writes at a flush              the drain stops at the first posted write without
                                      a translation. It and every later posted write of
                                      the port are discarded and logged. Reads and
                                      completions are discarded as before
SMMU                                  must answer translation requests while an
                                      invalidation waits for its done
====================================  =================================================

Findings
--------

Three counterexamples show that the plan as written fails. Each fix is a
rule above. The traces are shortened to the steps that matter.

* A posted write waits at a flush for its translation. The plan drains
  every posted write committed before the trigger, and it steps the
  generations. The fill is then dropped, so the write never issues and the
  port never drains. The checker's trace ends with a posted write waiting
  on its miss entry at the flush, and it reports ``liveness property "every
  request completes and every invalidation is done" violated``. Discarding
  only the waiting write is wrong too. Trace: a write to page 1 misses and
  is filled, and it waits for its replay when a second write to page 1
  hits, flush. The second write issues although the first
  was discarded (``posted write issued after an earlier one was
  discarded``), so a consumer can see a flag without its data. The fix
  stops the drain at the first posted write without a translation.
* A request steps its generation twice before its answer. The plan steps
  the generation at a timeout and at a flush, and a one-bit generation then
  wraps. Trace: a write to page 0 misses, its timeout fires (generation 1),
  flush (generation 0), the late answer carries generation 0 and is taken
  as a fill (``response taken by a request other than the one it
  answers``). The fix steps only a live entry. A wider generation would
  also do, with one more bit for each way to give up a request.
* The done waits for a translation. A sync waits for every request of the
  old epoch, and a ready write of the old epoch waits at the posted head
  behind a write whose miss is still open. If the SMMU holds its answer for
  a page until the invalidation of that page is done, the port deadlocks.
  Trace: a write to page 1 waits for its replay, page 1 is invalidated, a
  write to page 0 hits (epoch 1) and sends the prefetch of page 1, and the
  first write misses again on the posted entry. The prefetch fill marks it
  for replay, the posted entry times out with no header attached, and a
  second invalidation of page 1 clears the TLB and starts a sync that waits
  for the write to page 0. That write waits behind the first, which waits
  for the posted entry, whose late answer the SMMU holds. The liveness
  check fails. By reasoning (this was not run), the same holds with the
  epoch taken at the first lookup. The fix is a rule on the SMMU, which the
  interface document must state.

The plan's other rules passed: the stale mark, the generation check, entry
reuse only after the answer and the joining of invalidations to the next
sync.

Copies with one rule broken
---------------------------

We ran copies of the model, each with one rule changed back to the plan's
wording or broken, to show that the checker catches it. They were run by hand in the build folder
and are not part of ``make model`` or ``make model-faults``.

==========================  ==========================================  =============================================
copy                        change                                      checker result
==========================  ==========================================  =============================================
timeout_frees_entry         the timeout frees the entry at once         invariant "a busy entry has its request at
                                                                        the SMMU" failed
no_gen_check                the generation of an answer is not          "response taken by a request other than the
                            compared                                    one it answers"
no_stale_mark               an invalidation marks no entry stale        invariant "no TLB entry holds a reusable
                                                                        physical page" failed
join_current_sync           an invalidation taken during a sync joins   "done given while an access with an older
                            that sync                                   translation is outstanding"
flush_keeps_posted          the plan's flush, posted writes waiting     liveness violated
                            for a translation are kept
flush_drops_pending_only    a flush discards only the waiting posted    "posted write issued after an earlier one
                            write                                       was discarded"
flush_steps_every_gen       a flush steps every busy entry's            "response taken by a request other than the
                            generation                                  one it answers"
smmu_holds_walks            the SMMU answers no request for a page      liveness violated
                            while that page's invalidation is open
==========================  ==========================================  =============================================

Tests from the model
--------------------

Each counterexample becomes a top-level test. None of these tests is
written yet, and the table gives what each must do.

=====================================  ======================================================  ==========================================================
test                                   stimulus                                                expected outcome
=====================================  ======================================================  ==========================================================
test_ats_flush_pending_posted          Page A is in port 0's TLB. The SMMU model holds its     Writes ahead of the first write without a translation
                                       answers. Port 0 writes page A, page B (miss), page A    land. That write and every later one do not land, and
                                       again, then is contained. Repeat with a link down.      the port reaches drained without the SMMU's answer.
test_ats_flush_after_timeout           A write misses and its translation times out. Port 0    The late answer is counted as dropped and fills no TLB
                                       is contained, released and linked up. The SMMU then     entry. A new write to the page gets its own translation.
                                       answers the first request.
test_ats_late_answer_reuse             A write misses and times out. A write to another page   The second write waits for the entry. The late answer is
                                       follows before the SMMU answers late.                   dropped, and the second write gets its own translation.
test_ats_invalidate_during_miss        A miss is open when the SMMU remaps its page and        The first answer is discarded and the miss is sent again.
                                       invalidates it. The SMMU then answers with the old      The write lands at the new physical page.
                                       mapping.
test_ats_invalidate_during_sync        A write to page A waits for its B. The SMMU remaps A    The second done is given only after every access made
                                       and invalidates it, then remaps B while a write to B    with the old translation of B has retired.
                                       holds its translation and invalidates B.
test_ats_sync_waits_for_miss           A write to page B misses, a write to page A hits and    Both writes land in order, and the done is given only
                                       waits behind it. The SMMU invalidates A and answers     after the write to A has its B.
                                       the miss 2,000 cycles later.
=====================================  ======================================================  ==========================================================
