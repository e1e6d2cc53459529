Design review
=============

The architecture was reviewed before design work by reviewers who had no
part in it and who worked concrete cases through it. A second reading of the
plan against the requirements added cases R2-1 to R2-6. Every case up to
R2-6 was shown on the plan, R3-1, R3-2 and R5-1 were found in the design,
R4-1 to R4-4 by ``test_mixed_random``, R5-2 and R5-3 were known issues
left by the R4-2 and R4-4 fixes, and R5-4 was found by
``test_peer_requester_flush``. R6-1, R6-2 and R6-5 were found by
``test_contain_ur_bytes``, ``test_contain_return_read`` and
``test_mixed_random``, R6-3 and R6-4 were known issues of release 1.0,
R6-6 to R6-8 were found by reading the RTL, R6-9 by
``test_cpu_np_after_mmio``, R6-10 to R6-13 by ``test_stuck_credits``, and
R6-14 to R6-16 by reading the RTL, R6-14 and R6-16 confirmed by a probe
simulation before the fix, R6-17 by ``test_stuck_credits``, and R6-18
by reading the RTL, confirmed by its unit-test phase before the fix.
R7-1 to R7-12 were found at the ports of release 1.3 and by reading its RTL
and constraints, each shown by a case at the ports or in the source, and
R7-13 to R7-15 at the ports and in synthesis after their mends.
The table keeps the failing case, its severity, the fix and the test or run
that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The CPU posts a descriptor to a card, and the write waits at the
       egress port for posted credits. The CPU then writes a flag in host
       memory, the card reads it, and the read completion reaches the card
       ahead of the descriptor.
     - high
     - Host read completions join the egress order with a stamp of the
       egress posted count. A read or completion is eligible only after
       every posted TLP in its stamp has been sent, also on the bypass of an
       empty queue.
     - ``tb_tx`` unit test (stamp case); top-level
       ``test_cpl_behind_mmio``
   * - DR-2
     - Two ports stream peer writes into a third at twice its link rate. A
       fixed class priority in the transmit unit never sends that port's
       completions or the CPU's configuration read.
     - high
     - The transmit unit sends the oldest eligible TLP that has credits. A
       posted TLP passes an older one only while that one lacks credits.
     - ``tb_tx`` unit test (fan-in wait, a request held past 2300 writes);
       top-level ``test_egress_fanin``
   * - DR-3
     - A port's reads spread over four channels. Four read beats for the
       port arrive in one cycle, but a per-port buffer takes one write a
       cycle, so beats are lost.
     - high
     - Read data lands in per-channel completion RAMs with space reserved at
       AR issue, then crosses to the requester's egress queue.
     - ``tb_drd`` unit test (all channels, equal latency); top-level
       ``test_host_read``
   * - DR-4
     - A function that has not seen a configuration write answers with
       completer bus 0, and a completer ID check drops the completion.
     - medium
     - Completions are matched to an outstanding tag or peer read, never
       checked by completer ID.
     - ``tb_outb`` unit test; top-level ``test_cfg_completer_zero``
   * - DR-5
     - A peer completion is held behind a host write when its source port
       is contained. The requester gets a synthesized UR and later the held
       completion, so a reused tag takes the wrong data.
     - high
     - A peer completion is forwarded only on a match with an open slot
       whose target is its ingress port. A slot closes in one stage.
     - ``tb_drd`` unit test (slot closure, early closure); ``tb_tx`` unit
       test (cancelled completions); top-level ``test_contain_split_read``
   * - DR-6
     - A peer drops a read, the slot never closes, and after 32 such reads
       the port's host reads stop.
     - high
     - Peer slots time out on the 250 ns tick and send a Completer Abort for
       the remaining bytes.
     - ``tb_drd`` unit test (timeout); top-level ``test_peer_timeout``
   * - DR-7
     - Dropped TLPs return no credits, so a long run of them stalls the link
       with the port still normal.
     - high
     - Every TLP consumed without being queued releases its credits at its
       last beat.
     - ``tb_rx`` unit test (225 dropped TLPs, then good traffic);
       top-level ``test_errors``, which fails for another reason (README
       known issues)
   * - DR-8
     - A hung device holds every tag, four requests wait in its queue, and
       after link down they take tags and wait for a timeout.
     - high
     - While a port is not normal, queued and new CPU requests to it are
       answered at once without a tag. Tag values, not slots, are
       quarantined.
     - ``tb_outb`` unit test; top-level ``test_tag_exhaust_linkdown``
   * - DR-9
     - A one-beat CAM-hit posted write took 11 to 13 cycles through the
       planned stages.
     - high
     - Route from the arrival register, decode with the CAM grant, pass the
       result to issue with the write-back, keep the head beat in flops and
       bypass an empty egress queue.
     - Top-level ``test_latency_p2p``
   * - DR-10
     - A peer read for a contained port waits behind fenced writes for
       over 12 us and misses the 1 us answer.
     - high
     - At containment, non-posted entries routed to the contained port are
       found by a parallel compare, answered with UR and skipped at issue.
     - ``tb_rx`` (target left normal) and ``tb_order`` (skip behind
       fenced writes) unit tests; top-level ``test_contain_fenced_reads``
       and ``test_contain_drained_time``
   * - DR-11
     - Eight ports of one-dword peer writes need about six CAM lookups a
       cycle against two.
     - medium
     - Each port keeps its last CAM decision keyed by requester ID, page,
       access type and table version.
     - ``tb_rx`` unit test (decision reuse); top-level
       ``test_p2p_small_writes``
   * - R2-1
     - A peer read times out, the device reuses the tag for a new read to
       the same target, and the late completion of the first read answers
       the second.
     - high
     - After a timeout or flush the slot's requester ID, tag and target are
       quarantined for one timeout period. A late completion for them is
       dropped, and a new read that matches them is answered with a
       Completer Abort.
     - ``tb_drd`` unit test (quarantine)
   * - R2-2
     - With 144-byte writes a partner stays within 512 posted data credits
       but needs 280 beats of a 256-beat RAM, because each TLP starts a new
       beat.
     - high
     - Advertise 448 posted and 224 completion data credits, which bounds
       the worst case at the RAM sizes.
     - Top-level ``test_rx_credit_fill``
   * - R2-3
     - A card withholds non-posted credits but accepts posted writes. Peer
       reads to it block the NP queue of their source, and the egress stall
       timer never fires because writes still flow.
     - high
     - One egress stall timer per class, restarted only when that class
       sends or its queue is empty.
     - ``tb_tx`` unit test (non-posted credits withheld); top-level
       ``test_egress_stall_np``
   * - R2-4
     - A port that keeps writing one page keeps the channel forever and
       starves the other ports.
     - medium
     - A page run ends after 128 W beats, and the next run is granted by
       weighted round robin.
     - ``tb_dwr`` unit test (runs of exactly 16 writes of 256 bytes)
   * - R2-5
     - A synthesized UR for a contained peer read either passes the read's
       own earlier data in the egress queue or waits behind it past 1 us.
     - high
     - When a peer read is closed early, its completions still queued at the
       requester's egress port are cancelled and one UR covers every byte
       not yet sent.
     - ``tb_drd`` unit test (early closure), ``tb_tx`` unit test (cancelled
       completions); top-level ``test_contain_queued_cpl``
   * - R2-6
     - CPU posted writes to a port wait behind reads that wait for tags, so
       the shared AW channel is held for up to a timeout.
     - high
     - Each port has a posted-write queue apart from its tagged requests,
       and configuration writes are buffered apart, so a write never holds
       AW behind a read.
     - ``tb_outb`` unit test (a posted write passes reads that wait for
       tags)
   * - EGR-1
     - Found by ``test_order_egress_long_hold`` in the small build. A read
       held for NP credits at an egress port while more than 2,047 younger
       posted writes pass it is sent after all of them once its credits
       come. Past 2,048 the held read's sequence looks 1024 to 2047
       younger than the write heads, so each write head that waited a
       cycle for the link was marked senior too and won the wrapped
       compare. With TX at half the link rate every write head waits.
     - high
     - Every queue entry is marked aged once 1024 later TLPs have joined
       the port behind it, and an aged head is shown with the floor
       sequence, so the compare never spans more than 1024. Aged heads tie
       and the higher class wins. The held head starts within the transmit
       unit's bound once its credits show.
     - ``tb_tx`` unit test (a request and a completion held past 2300
       writes, the completion with the link ready one cycle in three);
       top-level ``test_order_egress_long_hold``,
       ``test_order_egress_long_hold_cpl``,
       ``test_order_egress_long_hold_sources``
   * - R3-1
     - A peer read times out while one of its completions waits in the
       requester's egress queue behind a stalled link. The cancellation
       record expires after one timeout period, or is replaced when the slot
       is reused. The requester, which got its Completer Abort, reuses the
       tag, and the old completion is then sent and taken as the new read's
       data.
     - high
     - Every slot counts its accepted completions until they enter the
       egress queue and until the transmit unit pops them, and is not
       allocated again before both counts are zero. The cancel mark lives in
       the slot until then.
     - ``tb_drd`` unit test (late cancellation, dropped last completion);
       top-level ``test_peer_late_cpl``
   * - R3-2
     - A read for a contained port is taken by the route pipeline around the
       flush. Between the take and the write-back no busy flag names its
       target, so the port is drained before the read is answered.
     - medium
     - The route reports every non-posted request in its pipeline as busy
       for its target. Until the CAM answers, the lowest-index owner of the
       window hit stands in, and in the cycle of the answer the CAM's egress
       port is counted. R6-4 widened this.
     - ``tb_rx`` unit test (window stand-in); top-level
       ``test_contain_route_read``
   * - R4-1
     - Found by ``test_mixed_random`` (small build, seed 2). A port is
       contained while the host read unit pushes a completion into its
       egress queue. The read unit stops pushing at the flush, but the
       queue stays bound to that completion until its last beat, so it
       takes nothing more. The port never drains, and a peer write of
       another port to it waits for ever, holding that port's fences.
     - high
     - The read unit pushes a completion whose first beat was taken to its
       last beat, also after a flush. The egress queue discards the beats.
     - ``tb_drd`` unit test (flush half-way through a push); top-level
       ``test_contain_cpl_cut``
   * - R4-2
     - Found by ``test_mixed_random`` (small build, seeds 101 and 102 with
       800 TLPs in 10 rounds). A peer write to a contained port waits at its
       sender behind a fenced host write. Posted writes queued for a port
       did not count towards its drained state, so the port drained and was
       released, and the write was sent afterwards.
     - high
     - A routed posted write to a peer, in the receive queue, the route
       pipeline or the push engine, keeps its target from draining. It then
       reaches the egress queue while the target is not normal and is
       discarded. Writes routed while the target is not normal are R5-2.
     - ``tb_rx`` unit test (a write routed while the target is normal
       holds it after it leaves normal). Top-level
       ``test_contain_fenced_write`` sends its write after the flush, so
       since R5-2 it takes the discard path instead
   * - R4-3
     - Found by ``test_mixed_random`` (small build, seed 101 with 800 TLPs
       in 10 rounds) on RTL without the R3-1 fix. The last completion of a
       peer read passes its slot check, which frees the slot, and the
       target is flushed by link down before the completion's first beat
       enters the requester's egress queue. The target's issue logic drops
       the completion at the flush, and the read is no longer open, so no
       UR is made. The requester never gets the read's last bytes.
     - high
     - Fixed with R3-1. A free slot whose last completion is still counted
       between its check and the egress queue closes with a UR for the
       unsent bytes when its target is flushed. A check in the flush cycle
       is refused, so the read is then closed as an open one.
     - top-level ``test_contain_last_cpl_flush`` (link down 0 to 24 cycles
       after the completion's last beat); ``tb_drd`` unit test (dropped
       last completion); top-level ``test_contain_last_cpl_held`` (a held
       completion at the requester)
   * - R4-4
     - Found by ``test_mixed_random`` (small build, seeds 101 and 102 with
       800 TLPs in 10 rounds). A port is flushed while a beat is offered to
       its link with ``link_tx_ready_i`` low. The transmit unit's output
       queue was cleared at once, so the beat was withdrawn before it moved.
     - medium
     - The beat offered at the flush stays until the link takes it, and
       while the link is up the rest of its TLP follows to its eop beat.
       The TLPs behind it are dropped. Since R5-3 this holds only while the
       link is up.
     - ``tb_tx`` unit test (flush with ready low in most cycles, and a
       TLP flushed after 2 to 6 beats); top-level ``test_contain_tx_hold``,
       ``test_contain_tlp_whole``
   * - R5-1
     - Port A's device reads from port B's device through a CAM window. B's
       completion waits in B's receive queue behind a posted write held by
       a fence, or was accepted and waits for B's push engine. A's link
       goes down, so A is flushed and its read slots close and forget
       their counts. A is normal again and its device sends a new read with
       the same tag to B. B's old completion then matches the new read, or
       is counted on its reused slot without a cancel mark, and is sent to
       A as the new read's data. A read whose last completion was accepted
       before the flush had no cancel mark at all.
     - high
     - The receive unit marks a peer completion as stale while its
       requester port is not normal, and the issue logic drops a stale
       completion as unexpected without a slot check. A port that left
       normal does not drain while a completion waits for its route. A
       slot keeps counting the accepted completions still held at the
       target through its requester's flush, is cancelled, and is not
       allocated again before they have gone. A peer read takes only a slot
       without a live quarantine record and waits while there is none, so
       a record is never replaced before it expires.
     - ``tb_drd`` unit test (requester flush in transit, every free slot
       quarantined); ``tb_rx`` unit test (completions queued while their
       requester is not normal)
   * - R5-2
     - A peer write of another port is routed to a port after its flush,
       waits at its sender behind fenced writes while the port drains, is
       released and comes back up, and is then sent. The drained state
       counted only writes routed before it, so a stale write reached the
       device.
     - high
     - A peer write is routed in the cycle of its route write-back. One
       routed while its target is not normal, from the flush cycle to the
       release cycle, is written back as discarded and popped at issue
       without a log entry or a fence. One routed while the target is normal
       holds it from its write-back, also before its last beat, until it is
       discarded at the egress queue.
     - ``tb_rx`` unit test (writes to a port not normal, write-back
       boundary 0 to 4 cycles either side); ``tb_order`` unit test
       (discarded write popped before the B ahead of it); top-level
       ``test_contain_fenced_write`` (the port drains and is released while
       the write waits, and the write never leaves); assertions
       ``route_write_to_normal_target`` and ``ingress_discard_pops``
   * - R5-3
     - A beat held at a link-down flush with ``link_tx_ready_i`` low for the
       whole time the link is down was offered again when the link came
       back, so a middle beat of a TLP from before the flush reached the
       device.
     - high
     - The transmit unit holds a beat only while ``link_up_i`` is high. In
       the cycle after one with the link down no beat is offered, so the
       held beat and the rest of the output queue are dropped. With the link
       up (containment) the held beat and the rest of its TLP are still
       sent, as R4-4 requires.
     - ``tb_tx`` unit test (middle beat held with ready low through link
       down and up); the link model flags a beat offered after a cycle with
       the link down; assertion ``tx_link_down_withdraws``
   * - R5-4
     - Found by ``test_peer_requester_flush``. Port A's peer read of port B
       is closed by a flush of A, and A's device sends a new read with the
       same requester ID, tag and target inside the quarantine. The read
       slots refused it and sent the Completer Abort, but the ordering unit
       pushed every peer read that got a slot to its target, so the refused
       read also reached B's device.
     - high
     - The read slots report with ready whether a peer read opened a slot
       (``rd_req_open``). The ordering unit registers the refusal and pops
       a refused read from its push state without a push. A read to a
       target that is not normal at that moment is not forwarded either.
     - ``tb_drd`` unit test (new read inside the quarantine of a requester
       flush, open flag of every peer read); ``tb_order`` unit test
       (refused reads are not pushed); top-level
       ``test_peer_requester_flush``; assertions ``quarantined_not_open``,
       ``open_is_peer_slot`` and ``ingress_refused_not_pushed``
   * - R6-1
     - Found by ``test_contain_ur_bytes`` and ``test_mixed_random`` (small
       build, seeds 9, 49, 52 and 58). A peer read's last completion is
       accepted, so its slot is free and still counts it, and the transmit
       unit starts an earlier completion of the read in the cycle before the
       target's flush. The flush closes the slot, and in the free state the
       close took priority over the sent report of that cycle, so the UR
       counted the completion the requester had just received. The
       requester got its bytes twice and a byte count that did not follow
       from its last completion.
     - high
     - The free state applies a sent report in every cycle, also in the
       cycle that closes the slot. A completion started up to the flush
       cycle is reported and counted, and every later one is cancelled, so
       the UR covers exactly the bytes not sent.
     - ``tb_drd`` unit test (sent report in the cycle of the target flush);
       top-level ``test_contain_ur_bytes`` in both builds and
       ``test_mixed_random`` small seeds 9, 49, 52 and 58
   * - R6-2
     - Known issue of release 1.0 (``test_contain_return_read``;
       ``test_mixed_random`` small build, seeds 4, 22 and 40). A peer read
       comes in a few cycles before its target's link comes back after a
       flush. The specification named no cycle that decides for a read.
       The route wrote the read back while the target was not normal, but
       the receive queue compared a routed read with the port state only
       from the next cycle on, so a read written back in the target's last
       cycle before normal was sent to it.
     - medium
     - A peer read is decided in the cycle of its route write-back, as a
       peer write is, and ``doc/interface.rst`` states the cycles at the
       ports. The non-posted receive queue records a read whose target is
       not normal at the write-back, answers it with a UR and holds it at
       the head from the next cycle, before the record is registered, until
       it is skipped.
     - ``tb_rx`` unit test (target back 0 to 4 cycles after the read's
       beat); assertion ``hdrq_down_at_wb_answered``; top-level
       ``test_contain_return_read`` in both builds (every offset from 6
       cycles before to 4 after the link return, cold and warm) and
       ``test_mixed_random`` (small build, seeds 4, 22 and 40), with the
       reference model deciding a peer read at its route
   * - R6-3
     - A peer read is closed by its timeout, and a late completion for it
       waits in the target's completion queue because the requester grants
       no completion credits. The quarantine ends, the device reuses the tag
       for a new read to the same target, and the old completion reaches the
       head. It matched the new read's slot and was sent as its data, and
       the new read's own completion came after it as a second answer.
     - high
     - A quarantine record whose period ends while its target's completion
       queue is not empty is held, keeping the queue's commit count of that
       cycle, until the queue's pop count reaches it. A held record lets a
       new read open, but the check refuses a completion of its triple at
       the target's head until then, so every completion committed before
       the end of the quarantine is dropped as unexpected.

       The test then failed in Verilator only, with the design doing the
       same in both simulators. The second read repeats the first read's
       header, so the test's wait for it at the target matched the first
       read's transmit record at once, and the answer entered the target's
       port in the cycle in which the read entered the requester's. The
       reference model opens a peer read when its link model delivers it,
       so where the target's link model ran first in that cycle the answer
       found no open read and was expected to be dropped. The test now waits
       for a transmit record made after the second read was sent.
     - ``tb_drd`` unit test (held quarantine); ``tb_rx`` unit test
       (completion queue counts); assertion ``live_record_no_match``;
       top-level ``test_peer_stale_cpl`` in both builds and both
       simulators
   * - R6-4
     - Known issue of release 1.0. A read for a port that left normal was
       counted by the route from the cycle after its take, and until the
       CAM answered only for the lowest port whose window it hit. The
       drained decision reads registered busy flags, so a read taken up to
       two cycles before the decision, or one whose CAM entry names another
       egress port than the window owner, was not seen, and the port could
       be drained a few cycles before the read's UR was handed over.
     - medium
     - The route counts a peer read from the cycle of its take until its
       write-back: for every port until the CAM answers, for the kept
       decision's port when that decides, and for the answer's port from
       the answer. The ports of a read taken in the current cycle reach the
       drained decision unregistered, so a read taken in the cycle of the
       decision holds the port. Writes keep the window owner as stand-in,
       because a write routed while its target is not normal is discarded.
     - ``tb_rx`` unit test (read counted for every port from its take,
       write stand-in); ``tb_err`` unit test (read taken in the decision
       cycle); top-level ``test_contain_route_read`` in both builds, which
       checks every read taken before the drained state, with a CAM entry
       that names a port other than the window owner in the large build;
       assertions
       ``route_read_taken_busy`` and ``route_read_wb_busy``
   * - R6-5
     - Found by ``test_mixed_random`` (small build, seeds 103 and 104 with
       800 TLPs in 10 rounds, second simulator). Port 0 is flushed while
       host read data for it waits for room in its egress queue, or while a
       synthesized completion for it waits behind another TLP. The source
       drops the offer in the flush cycle without a transfer, and
       ``egr_drd_handshake`` or ``egr_syn_handshake`` fires. Nothing wrong
       was seen at the ports.
     - low
     - The design was right and the assertions were too strict. Both
       sources drop the port's traffic from the flush cycle, as the egress
       queue does, and the queue keeps no state for an offer it did not
       take. ``microarchitecture.rst`` now allows an offer on
       ``drd_push`` and ``err_syn`` to be withdrawn in its port's flush
       cycle, and the two assertions allow exactly that. A read data push
       whose first beat was taken still runs to its last beat (R4-1).
     - top-level ``test_contain_egress_push`` (fires both assertions on
       the old ones in every round); the two long runs in
       ``dv/tests/long.txt``
   * - R6-6
     - Left by the R6-3 fix. A quarantine record took its target's completion
       commit count in the cycle of the tick that ends the quarantine. The
       receive unit counts a completion two cycles after its last beat at the
       port, so a late completion whose last beat came in the cycle before
       that tick or in the tick's own cycle was not in the kept count. The
       record was released or held short of it, and a new read of the same
       triple could take the old completion as its data. The specification
       named no cycle for the end of the quarantine.
     - medium
     - The record stays live for two cycles after its ending tick and then
       takes the count, so every completion whose last beat was on the
       target's ``link_rx_i`` in that tick's cycle or earlier is refused.
       ``doc/interface.rst`` names the ending tick from the closure cycle
       and ``CPL_TIMEOUT``, and which last-beat cycles count as before it.
     - ``tb_drd`` unit test (quarantine end, last beat two cycles before to
       one cycle after the ending tick, which fails on the old RTL in the
       second simulator for the cycle before and the tick's cycle);
       assertion ``expiry_ticks_apart``; top-level
       ``test_quarantine_end`` in both builds (last beat four cycles
       before to three after the ending tick, after a timeout), whose
       queued rounds for the cycle before and the tick's cycle fail on
       the old RTL in the second simulator in both builds
   * - R6-7
     - The CPU writes a descriptor into a card's memory window and then
       writes a configuration register of the card. The MemWr still waits
       in the CPU path's posted write ring, for the rest of its W beats or
       for the egress push, while the configuration write takes a tag and
       joins the egress queue first. A read to the port (MMIO or
       configuration) accepted after the write's AW passes it in the same
       way, since the read path never looked at the ring, so a read of the
       descriptor could return the old data.
     - high
     - Each port counts its posted MMIO writes that are not yet pushed. A
       read takes its port's count at AR, including a write still in the
       AW register, and a configuration write takes it at its last W beat.
       A count kept beside every entry of the port's read queue and
       configuration write queue falls as the port's writes are pushed, and
       only a head with none ahead may take a tag. Posted writes are never
       held, and requests to other ports do not see the count. A write in
       the AW register keeps its first decode, so a write that a read has
       counted cannot change port. The rule is stated in the CPU requests
       section of the interface specification.
     - ``tb_outb`` unit test (order monitor in the random MMIO phase, and
       the phase of reads and configuration writes behind posted writes,
       both failing on the old RTL with MemRd, CfgRd and CfgWr ahead of
       older MemWr); assertions ``rdtxn_behind_posted``,
       ``port_cw_behind_posted``, ``fence_ordered`` and ``porder_counts``.
       No top-level test of the rule yet.
   * - R6-8
     - A device sends a one-beat posted write in the last cycle before
       ``link_up_i`` falls. The receive unit judged a start beat by
       ``link_up_i`` of the next cycle, so the write was dropped without a
       log entry, while a TLP whose last beat came in the same cycle after
       earlier beats was committed. A PTM Request in that cycle was
       counted but never passed on for an answer, and a Request in the
       last cycle before the port returned to normal could be counted
       without being taken. The specification did not say which beats around a
       link down are taken.
     - low
     - A beat is registered only with ``link_up_i`` high in its own cycle,
       and a beat is taken when the port was normal with its link up in
       that cycle and is still normal in the next, for start beats and PTM
       counts alike. The rule is stated in the TLP stream section of the
       interface specification.
     - ``tb_rx`` unit test (link down edge: a write and a PTM Request in
       each of the cycles X - 1, X and X + 1 around the fall, failing on
       the old RTL for the write in X - 1); top-level
       ``test_ptm_link_events``
   * - R6-9
     - A card stops granting posted credits while the CPU writes to it.
       Its egress queue takes 16 MemWr and the 17th waits in the CPU path's
       push register, which every CPU TLP passes in turn, and the write
       ring behind it pushed in AW order. A read, configuration request or
       MMIO write to any other port waited until the card's credits came
       back, about 600 cycles in the test's rounds, against the 360 cycles
       of the fan-in rule.
     - high
     - The egress port reports a CPU start beat that does not fit. The
       push register then hands a posted start beat back to the write
       segmenter whenever another TLP waits, and only such a beat is ever
       withdrawn. The segmenter keeps its 4 cut TLPs in a store from
       which each port's oldest may start, and gives ring rows back in
       ring order once every TLP that used them has left. The cost is 4
       descriptor tried bits, a 16-entry row-owner table, 16 release bits
       and the selection over 4 entries. W still waits while the buffer is
       full, which ``doc/interface.rst`` now states with its sizes, and a
       write is ready for the fan-in rule at its last W.
     - top-level ``test_cpu_np_after_mmio`` (known on the old RTL, the
       other port's requests started up to about 605 cycles after their
       handshakes); ``tb_outb`` with a random egress that reports
       stalled posted start beats as not fitting; assertions
       ``outb_push_handshake``, ``egr_outb_handshake``,
       ``wseg_start_after_sent`` and ``wseg_beat_stable``
   * - R6-10
     - Found by ``test_stuck_credits``. One port's partner stops granting
       non-posted credits, its non-posted egress queue fills, and the next
       CPU read or configuration request to it waits in the CPU path's push
       register, which every CPU TLP passes in turn. CPU requests to every
       other port then waited until the egress stall contained the stuck
       port, up to about 1,700 cycles after their address handshakes where
       the specification allows 360. Reads and configuration requests to a
       port that wait behind its MMIO writes for posted credits stay in that
       port's queues and hold no other port until a queue is full.
     - medium
     - The push register hands a read or configuration start beat that
       does not fit back when another TLP waits, as it does for posted
       ones (R6-9). The request keeps its slot and tag in a register of its
       port, one per port, and is offered in the port's place, so the port
       issues nothing else meanwhile and the order of its requests holds.
       Its deadline starts when the egress port takes it, and a port that
       leaves normal drops it while the port answers its slot. The cost is
       166 flops a port. ``doc/interface.rst`` now states what a request to
       a port without room holds back: its port's later requests, the
       answers of later requests with its AXI ID, and AR or AW once that
       port's read or configuration write queue is full.
     - ``tb_outb`` phase of a port that takes no non-posted TLP (fails on
       the old RTL with the first request to another port unanswered after
       2,000 cycles); top-level ``test_cpu_np_stuck`` in both builds (fails
       on the old RTL with the other ports' requests started about 2,950
       cycles after their offer); assertions ``outb_push_handshake``,
       ``outb_park_one_place`` and ``outb_park_normal``
   * - R6-11
     - Found by ``test_stuck_credits`` (large build), on the RTL before
       R6-9. The assertion ``wseg_push_handshake`` of the CPU path's posted
       write segmenter fired in the cycle in which the stuck port's
       ``link_disable_o`` rose while an MMIO write to it waited for the
       push register. The segmenter drops a port's TLPs from its flush
       cycle, so it withdrew the start beat it offered, which the
       assertion's plain valid/ready rule did not allow. Nothing wrong was
       seen at the ports. R6-9 removed the assertion, and its start offer
       could then also change while it waited. In the second simulator the
       old RTL (commit ``530d4a4``) fires it at the link disable of seeds 1
       and 2 of the large build, and with the flush exception below it
       fires in neither.
     - low
     - The design was right at the flush and the assertion too strict. An
       offered start beat now stays the segmenter's choice until the push
       register takes it, and ``doc/microarchitecture.rst`` states the two
       exceptions: the offer may change in a cycle in which the push
       register hands a posted start beat back, and a start beat is
       withdrawn in its port's flush cycle. ``wseg_push_handshake`` is back
       and states exactly these exceptions. A beat after a taken start beat
       is never withdrawn.
     - assertion ``wseg_push_handshake`` in ``tb_outb`` in both simulators
       and in the top-level tests of the CPU path and of containment in the
       second simulator in both builds, among them ``test_stuck_credits``
       seeds 1 and 2, where it did not fire; assertion
       ``wseg_held_candidate``. No test makes the segmenter withdraw a
       start beat at a flush on the new RTL: a copy whose assertion allows
       no withdrawal did not fire in ``test_stuck_credits`` (large, seeds 1
       and 2), ``test_contain_egress_push`` or ``test_cpu_np_after_mmio``
   * - R6-12
     - Found by ``test_stuck_credits``. The stuck port's partner stops
       granting completion credits. A peer completion that a healthy port
       A pushes to the stuck port waits at A's push engine, whose start
       beat the full egress queue never takes. Every later TLP of A that
       uses the engine waits with it: peer writes and requests to every
       port, and A's completions to the CPU and to other peers. A's host
       reads wait too when they are behind such a write or a peer read.
       The host read completions of healthy ports that the test found
       waiting have another cause: a completion of the stuck port's own
       host read that does not fit its queue stays at the head of its
       memory channel's read-out queue, and every later read completion
       of that channel, for every port, waits behind it until the
       containment.
     - medium
     - The egress queues report an ingress start beat that does not fit.
       The push engine keeps a peer completion's command until its start
       beat is taken, and the completion handler pops it only then. While
       a posted or non-posted TLP of A waits for the engine, or A has left
       normal, the engine hands such a completion back unsent and the
       handler offers it again later, so A's writes, requests and host
       reads pass it. The cost is two state bits and a tag bit per output
       beat, and a peer completion takes the engine again only after its
       start beat has been taken.

       A's later completions then still waited behind it in the receive
       completion queue. That queue now frees its slots in arrival order
       through a release pointer, and a pop only marks its slot. The
       completion handler parks a peer completion that the engine hands
       back, keeps its check, and holds only A's completions for the same
       requester port behind it, so completions to the CPU and to other
       peers pass it while the completions of one read and of one
       transaction ID keep their order. It offers the parked completion
       again once 32 cycles have passed or nothing else waits. The egress
       side keeps the parked completion's slot reference in a register of
       A, so that the other completions take theirs from the FIFO in
       order. Each completion carries its commit index into the peer
       check, and a held quarantine record (R6-3, R6-6) refuses a
       completion whose index is below its kept count, because the head
       is no longer the oldest completion. The read channel hold was fixed
       by the staged read-out (R6-14). A peer read of A to a port without
       non-posted room is parked (R6-17).

       Credits still returned in arrival order, so once the completions
       for the stuck port and those that passed them filled A's queue (32
       completions, 4 KB), A's later completions waited until containment.
       The queue now frees a slot, its payload beats and its credits at
       the pop, in any order. Slots come from a free mask and the head from
       an age matrix. Payload beats are a linked free list
       (``cal_rx_beat_list``): a TLP takes beats from its head, a cancelled
       TLP puts them back ahead of it, a completion that leaves appends its
       chain behind the tail, and the issue logic reads every beat after
       the first by following the link. The commit index is 8 bits, and
       the oldest index that the quarantine records wait for steps by one
       a cycle. A completion held for a stuck port keeps its index, so the
       queue holds back a header credit rather than let an index be used
       twice. This takes effect only after about 224 completions have
       passed it. What A's queue still holds until containment is what a
       finite queue cannot avoid, a queue full of completions for stuck
       ports.

       One completion was parked at a time, so a second one waiting for
       another stuck port held A's later completions. The completion
       handler now parks one completion per requester port, each with its
       own 32-cycle retry, and the egress side keeps a parked slot
       reference per ingress and requester port. The completions parked
       for other ports count as waiting, so the parked ones are offered in
       turn and one whose port has room again does not wait for another's
       offer.
     - ``tb_order`` unit test (a peer write, a peer read and a host read
       behind a completion to a full port leave within 200 cycles, failing
       on the old RTL); ``tb_rx`` phase of completions for the CPU and for
       another port passing a parked one, with their commit indexes and
       the release count; ``tb_drd`` phase of a held quarantine record
       with a later completion passing the refused one; top-level
       ``test_cpl_stuck_pass`` (CPU reads, host reads, and in the large
       build peer reads of a third port, not run on the RTL before the
       pass) and ``test_cpl_stuck_dest`` (known, because the completions
       for the stuck port fill the queue); assertions ``push_handshake``,
       ``push_withdraw_start``, ``ingress_withdraw_streamed``,
       ``egr_ing_handshake``, ``cplq_pass_only_held``,
       ``cplq_held_in_order``, ``cplq_hold_skips``, ``ingress_park_one``,
       ``ingress_park_port``, ``ingress_parked_skipped``,
       ``ingress_resume_parked``, ``egr_park_one``, ``egr_park_offered``
       and ``rx_cpl_seq_queued``. For the release in any order:
       ``test_stuck_credits`` small seed 2 and large seed 3 (known before,
       failing on the RTL with release in arrival order), the ``tb_rx``
       phases of completions passing a parked one, assertions
       ``cplq_pass_only_held``, ``cplq_held_in_order``,
       ``cplq_indices_fit``, ``cplq_index_queued``,
       ``beats_take_free`` and ``beats_empty_count``, and the containment
       proof, which reads the new queue as a cut point.
       ``test_cpl_stuck_many_pass`` and ``test_cpl_stuck_hold_back`` (both
       builds), which fail on the RTL with release in arrival order;
       ``tb_order`` phase of two completions parked for two full ports;
       ``test_cpl_two_stuck`` (large build); assertions
       ``ingress_park_per_port``, ``ingress_hold_parked`` and
       ``egr_parked_valid``. ``test_cpl_stuck_dest`` stays known, because
       its completions for the stuck port fill the queue by themselves
   * - R6-13
     - Found by ``test_stuck_credits`` (large build, second simulator).
       In the round that withholds every class, a port's device gets
       completions for reads for which the model expected a UR, and 7 to
       17 TLPs that the model expects at that port never leave, so the
       traffic does not drain in the test's limit. In seeds 1 and 2 each of
       these reads reuses the requester ID and tag of a peer read of the
       same port to port 0 that the containment of port 0 in the first
       round had closed with a UR. The new read goes to another port, so no
       quarantine applies.
     - low
     - The model was wrong and the design was right. A UR completes its
       read, so its requester ID and tag are free again, and the
       specification holds back only a new read of the same requester ID,
       tag and target during the quarantine. The scoreboard kept the closed
       read's record for the rest of the test and took every later
       completion with that requester ID and tag for one sent after the UR,
       without counting it against the new read's expected completions.
       A record now ends when its requester sends a new non-posted request
       with the same requester ID and tag. A completion of the closed read
       after its UR still fails, as before the new request and as an
       unexpected TLP after it.
     - top-level ``test_contain_tag_reuse`` (both builds, fails with the
       old scoreboard in every reuse); ``test_stuck_credits`` large seeds 1
       and 2 no longer report these completions and drain
   * - R6-14
     - One port's partner withholds completion or posted credits and the
       port's 1 KB of egress completion payload is full. The next host read
       of that port's device starts its read-out on channel c, its first beat
       does not fit, and c's four-entry output queue stops, so every later
       read-out on c waits, for every port. The completion RAM was released
       in AR order, so once it filled no read was issued on c at all. A
       healthy port's host read completions then waited until the stuck port
       was contained (up to ``EGRESS_STALL_LIMIT`` cycles) where the
       specification allows 360. A probe showed it: a read of port 0 on
       channel 0 was not pushed in 5,000 cycles while port 1's data on that
       channel was not taken.
     - high
     - Each port has a staging buffer of 32 beats and 4 headers between the
       channels and its egress queue. A channel starts a read-out only when
       the port's buffer has room for all of it, and reserves that room at
       the grant, so the output queues never wait for an egress queue and a
       read-out for a full port is passed over. The completion RAM is split
       into blocks of 17 beats with a free map. A read takes one block at AR
       issue and returns it after its read-out or drop, in any order. A port
       holds at most ``Blocks - ports + 1`` blocks of a channel, which in
       both builds is above its slot count (45 blocks a channel in the
       large build, 22 in the small build, whose RAM grew from 256 to 384
       beats a channel so that a port's 16 reads fit on one channel).
     - ``tb_drd`` stalled-port phase (port 1 takes nothing while 32 of its
       reads land on channel 0, and 48 reads of port 0 on that channel must
       finish within 4,000 cycles; about 850 after the fix, never before);
       assertions ``stage_reserve_fits``, ``pop_from_owner``,
       ``held_within_limit``
   * - R6-15
     - A port's 32-entry synthesized completion queue in ``cal_err`` is full
       because its partner withholds completion credits while its device
       keeps sending requests that get UR. When a target flush or timeout
       then closes one of that port's peer reads, the closure waited in
       ``cal_drd``'s single ``syn_o`` register, and the UR and Completer
       Abort closures of every other port waited behind it, against the
       1 us answer of the containment rules.
     - high
     - The closure stays in its slot until ``cal_err`` takes it, and the
       register only offers it. An offer that is refused for 4 cycles makes
       way for another waiting closure (round robin over requester ports),
       and an offer whose requester is flushed is withdrawn.
     - ``tb_drd`` full synthesized queue phase (port 3 refuses every offer
       while port 1's UR and port 5's Completer Abort must come within 40
       and 200 cycles); assertions ``syn_stable``, ``syn_offer_waits``
   * - R6-16
     - The egress stall timer compared count + 1 with the limit for
       equality. A limit written below the count that a waiting class had
       already reached was never met, so the stall was reported only if
       the class sent and waited again, and the stuck port was never
       contained. A probe showed no stall in 200,000 cycles after the limit
       went from 20,000 to 5,000 at count 10,000.
     - medium
     - The timer compares count + 1 >= limit and parks the count at all
       ones once it has reported, so each wait is reported once. A limit of
       zero still disables it.
     - ``tb_tx`` phase that lowers the limit from 1,600 to 400 at count
       800 and expects one non-posted stall within two cycles; assertion
       ``stall_once_per_wait``
   * - R6-17
     - Found by ``test_stuck_credits`` in its non-posted round. The stuck
       port's partner stops granting non-posted credits and its egress
       non-posted queue fills. A peer read of a healthy port A to the
       stuck port then waits at A's push engine, and so does everything
       behind it in A's non-posted queue: host reads, peer reads to other
       ports and the engine's later commands. A's host reads that followed
       such a read took their last R beat only after the containment,
       about 1,776 cycles after arrival where 360 are allowed.
     - medium
     - The push engine holds a peer read until its start beat is taken and
       hands it back, as a peer completion, when it does not fit while
       another TLP of A waits for the engine, another parked read could go
       or A has left normal. A read handed back from the head moves to A's
       park of 16 reads (``cal_order_issue_park``), so the NP handler moves
       on. Reads to one target leave the park in their order, and a read
       whose target has a parked entry follows it there. A parked read is
       dropped when its target leaves normal (its read slot answers it
       with one UR) or when A does. The cost is 16 headers per port, and
       peer reads are pushed at one every second cycle. With the park
       full, a further read to the stuck port holds A's later non-posted
       requests until the containment, as ``interface.rst`` states.
       A second hold remained in ``cal_drd``: a peer read of A waited at
       A's non-posted head for a read slot without a quarantine record,
       when the records of an earlier containment and A's reads open to
       the stuck port held every other slot, and A's host reads waited
       behind it (small build seed 1 in Verilator before this fix, a host
       read took its last R beat 1,161 cycles after it was received, after
       the containment). Such a read,
       one that would open but finds no slot, now moves to the park at
       once without a slot. A parked entry without a slot asks the read
       slots before the engine, sharing the read request with the head in
       turns, and stays parked until it gets a slot. A refusal by a record
       or by a target that is not normal answers it once in ``cal_drd``,
       also when its target leaves normal while it waits, so such an entry
       is not dropped at that flush. A's host reads take the slots that
       hold records and pass it. A's later peer reads that need a slot
       still wait in the park until one frees, after the containment when
       the stuck port's reads hold the slots, and with the park full the
       next such read holds A's non-posted head, as ``interface.rst``
       states.
     - ``tb_order`` phases (a host read, a peer read to another port and a
       peer write pass two reads to a port without non-posted room within
       200 cycles, the two leave in order once there is room, failing on
       the old RTL; parked reads are dropped when their target leaves
       normal); assertions ``park_no_loss``, ``park_no_duplicate``,
       ``park_taken_first``, ``park_ahead_same``,
       ``ingress_np_withdraw_waits``, ``ingress_np_sent_pop`` and
       ``egr_ing_handshake``; for the slot case, ``tb_order`` phases (a
       host read and a peer write pass two peer reads refused a slot
       within 200 cycles, failing on the RTL before the slot park on
       seeds 1 and 2, and the two leave in order once a slot is free; a
       read parked without a slot whose target leaves normal is refused
       once by the read slots and never pushed) and assertions
       ``park_slotless_kept``, ``park_sent_slotted``,
       ``park_slot_one_offer`` and ``ingress_rd_req_one``; top-level
       ``test_stuck_credits`` small build seeds 1 to 3 pass in both
       simulators (slowest host read of a healthy port in the non-posted
       round 69, 89 and 132 cycles after its last beat at the port in
       Verilator, 75, 64 and 80 in the second simulator), with
       ``test_quarantine_end``, every ``test_contain_*``, ``test_peer*``,
       ``test_p2p*`` and ``test_mixed*`` run of the small build in both.
       In the large build, in Verilator only, seeds 1 and 2 pass (slowest
       host read in the non-posted round 168 and 135 cycles) and
       ``test_mixed_random`` seed 1 passes. Seed 3 passes the non-posted
       round (195 cycles) and fails in the completion data round, where
       a CPU read of a healthy port is answered after the containment
       (R6-12, known issue). The large build was not run in the second
       simulator with this fix. Once the park's next offer was picked from
       registered state only (a timing fix), small build seed 2 in
       Verilator passes the non-posted round and fails in the completion
       header round with the same R6-12 symptom, and passes in the second
       simulator.
   * - R6-18
     - A class waits while ``EGRESS_STALL_LIMIT`` is zero, and its timer
       reaches all ones (2^24 - 1 cycles, about 47 ms). The timer used the
       all-ones count also to mark a wait as reported, so a non-zero limit
       written while the wait went on was never met, and the stuck port was
       never contained. The same held for a limit set to zero under a wait
       and restored after the count saturated. A ``tb_tx`` phase on a
       timer with an 8-bit count showed no stall after the limit went from
       zero to 40 at saturation.
     - medium
     - Each class has its own reported flag, cleared when the wait ends,
       and the count only saturates. The compare is one bit wider than the
       count, so a saturated count meets every limit. A non-zero limit
       written under a wait that has not been reported fires at once when
       the class has waited as long, and otherwise when the wait reaches
       it.
     - ``tb_tx`` narrow timer phase (8-bit count: limit written after
       saturation, rewritten after the report, set to zero and restored,
       written as the wait ends, written while the port is not normal,
       lowered below the count, limit of one); assertion
       ``stall_within_written_limit``, which fails on the old timer in
       that phase; top-level
       ``test_egress_stall_enable`` (limit written from zero under a
       1,000-cycle wait, both builds), which does not reach the saturated
       24-bit count
   * - R6-19
     - Found by the ``tb_rx`` header credit guard phase, on the first RTL
       of the completion queue that releases in any order. A completion of
       two or more beats holds a slot from its first beat but takes its
       commit index only at its last. The guard counted its slot as
       committed, so while it was in reception the guard saw one index too
       few in use and could return a held header credit. Once the partner
       used every credit, the commit count wrapped onto the oldest index
       with a completion still parked, so a quarantine record could take a
       new completion for one committed before its end.
     - high
     - The guard counts committed slots only, so the header credit of a
       completion in reception counts as one still at the partner. The
       release candidate was rebuilt with the fix before its regression.
     - ``tb_rx`` header credit guard phase (single-beat, mixed 1 to 64
       dwords, and two-beat completions with the queue nearly empty, both
       simulators), which fails on the RTL before the fix; assertion
       ``cplq_indices_fit``

Faults at the ports after release 1.3
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R7-1
     - An MMIO write whose second or later TLP is a full 512-byte TLP
       (MPS 512, 32 beats from offset 0) hung the CPU slave's W channel,
       because a TLP that ended at the end of a ring row kept that row
       until the next descriptor, so the next 16-row TLP needed 17.
     - high
     - A TLP frees its last row unless the next TLP starts in it. W is
       also held in the cycle in which the fourth TLP is stored, and a
       beat without strobes holds no TLP, as the buffer's room rule
       states.
     - ``test_cpu_write_full_tlp``; ``tb_outb`` room and cut phases
   * - R7-2
     - Completion timeouts of CPU requests and peer reads ran from the
       request's entry into the egress queue or its slot allocation, so a
       request that waited for credits timed out early, and a request
       answered by its timeout was still sent once credits came back.
     - high
     - The timeout restarts when the request's first beat moves on the
       link. A request still waiting at the bound is withdrawn, answered
       as at a timeout and dropped at the head of its queue without
       credits. Its slot is reused only after that.
     - ``test_cpl_timeout_from_send``, ``test_peer_timeout_from_send``;
       ``tb_outb``, ``tb_drd``, ``tb_tx``
   * - R7-3
     - UR completions that the route decided carried 4 x Length as their
       byte count (4 for a one-dword read with first byte enables 0x2).
     - medium
     - Every UR completion takes its byte count from one function: the
       enabled bytes of a read, the operand size of an AtomicOp, 4
       otherwise.
     - ``test_ur_byte_count``; ``tb_order``
   * - R7-4
     - BREADY of the memory masters dropped for a cycle after every error
       B, and was high while the block was in reset.
     - medium
     - BREADY comes from one register that is low in reset and high after
       it. Error Bs are counted per port and reported one a cycle.
     - ``test_mem_bready``; ``tb_dwr``
   * - R7-5
     - A TLP under way at a containment with the link up lost its last
       beats, because the flush emptied the transmit output queue once
       the held beat moved.
     - high
     - While the link is up the TLP under way is sent to its eop beat,
       and the port is not drained before that. Only a link down
       withdraws beats.
     - ``test_contain_tlp_whole``; ``tb_tx`` flush phase
   * - R7-6
     - Completions with a reserved status (3, 5, 6, 7), and CRS to an
       MMIO read, were answered SLVERR and not logged.
     - medium
     - They are handled as UR: logged as ``ErrCplUr`` with the header,
       configuration requests answered OKAY.
     - ``test_cpl_reserved_status``; ``tb_outb`` status phase
   * - R7-7
     - An R error of a host read whose port was contained while the read
       was in flight was never logged.
     - medium
     - A flushed read keeps its slot until its R error is reported, and
       then gets no completion.
     - ``test_contain_axi_r_error``; ``tb_drd`` flush phase
   * - R7-8
     - Peer requests reached a port whose Memory Space Enable was clear,
       because the window decode and the CAM's egress port ignored the
       enable.
     - high
     - A window is open for peer requests only while its port's enable is
       set, and a CAM permit to a port whose enable is clear is an
       Unsupported Request.
     - ``test_peer_mse_clear``; ``tb_rx`` enable phase
   * - R7-9
     - A TLP with a prefix or a reserved format and type was answered
       with a UR built from the wrong dword, which could complete an
       unrelated read of the device.
     - high
     - Such a TLP is dropped and logged as malformed without an answer,
       and its non-posted header credit returns at its last beat.
     - ``test_rx_prefix_malformed``; ``tb_rx`` reserved types phase
   * - R7-10
     - The completion queue assertion ``cplq_route_order_fits`` had lost
       its qualifier and let the take pointer run one past the write
       pointer in every cycle.
     - low
     - The qualified form is restored, with its widths. It did not fire
       in the unit test or the completion-heavy top-level tests.
     - ``tb_rx``; top-level completion tests
   * - R7-11
     - The release of the synchronized reset was timed nowhere: synthesis
       cut every path to an asynchronous pin, and each unit layout took
       its reset port with a fifth of the period.
     - medium
     - Synthesis times recovery from the synchronizer's output through
       its estimate of the reset tree. Removal is timed in the unit
       layouts only (known issue).
     - ``make synth`` (recovery slack), ``make pnr-check-<unit>``
   * - R7-12
     - Unit port budgets overlap: each unit layout leaves a fifth of the
       period at its ports for a neighbour whose own layout takes four
       fifths of the same path.
     - medium
     - None. Paths between units are timed only by synthesis, listed as a
       known issue.
     - ``make synth``
   * - R7-13
     - A peer read that timed out was not counted as ``ErrCplTimeout``
       when its requester was flushed before its Completer Abort was
       taken: three such reads read one in ``ERR_COUNT``.
     - medium
     - A closure with an error keeps its slot at the requester's flush,
       and its error is reported without a completion, as R errors were.
     - ``test_peer_timeout_flush_count``; ``tb_drd``
   * - R7-14
     - A completion that reached the port before its request expired lost
       to the timeout, when the request's first beat had moved just before
       a tick or when the completion waited in the receive queue, because
       the expiry was decided against the completion's arrival at the
       slot.
     - high
     - Each port's receive unit keeps a fence per recent tick, done once
       every completion that the port received by the expiry cycle is
       counted in its read slot or CPU tag. A request that expired is
       answered as timed out only at that fence, or two ticks after the
       expiry at the latest (see R7-16 for completions that wait longer).
     - ``test_cpl_timeout_port_arrival``,
       ``test_peer_timeout_port_arrival``,
       ``test_timeout_bound_held_queue``; ``tb_rx``, ``tb_drd``, ``tb_outb``
   * - R7-15
     - The large build missed 360 MHz by 136.6 ps in synthesis, in the read
       park's next pick, the receive unit's data credit count and the read
       slot table's check stage.
     - medium
     - The paths are split in the RTL.
     - ``make synth``
   * - R7-16
     - A completion that the port received before its request expired lost
       to the timeout when it waited in the block for more than two ticks:
       behind the other completions of its port (100 peer reads answered
       T - 1 cycles after each read left), behind a posted write of its
       port whose B was held past the expiry, or behind completions held
       for a port without credits.
     - high
     - The receive unit reports every completion when it commits and when
       it leaves the queue. Each read slot and CPU tag counts the
       completions received for it and not yet checked, and an expired
       request is answered as timed out only while its count is zero.
     - ``test_peer_timeout_queued_cpl``,
       ``test_peer_timeout_queued_cpl_split``,
       ``test_cpl_timeout_queued_cpl``,
       ``test_timeout_cpl_behind_slow_b``,
       ``test_timeout_cpl_behind_stuck_port``,
       ``test_cpl_timeout_same_cycle``; ``tb_rx``, ``tb_drd``, ``tb_outb``

PTM root
--------

The addition of the PTM root was reviewed on its plan, and PTM-1 to PTM-3
were shown there. The plan was changed before design work, and the
resulting rules are in the Calamine-RC interface specification, section
"Precision Time Measurement". The last column names the top-level tests
that cover each case. PTM-4 is a fault of the first RTL, found by its
tests.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PTM-1
     - A Request arrives in the cycle in which a ``CYCLE_LO`` write loads
       the counter. The load has invalidated every context by the time the
       Request reaches the PTM unit, so it is answered with c2 counted in
       the old base and c3 in the new one. The stored t3 - t2 means
       nothing, and the port's next ResponseD sends it. A c3 taken before a
       load and reported after it also made the context valid again.
     - high
     - The time unit keeps a load epoch that steps at every load. Every c2,
       c3 and conversion carries the epoch of its cycle, and the PTM unit
       drops a Request, a c3 or a result whose epoch is no longer current.
     - Top-level ``test_ptm_counter_load``
   * - PTM-2
     - Two Requests of a port arrive a cycle apart. The c2 conversion of the
       first returns after the second has replaced it and is taken as the
       second's t2, so the ResponseD's master time is early. In the same
       way a c3 conversion that returns after a link down or an ENABLE
       clear made the context valid again, and a Request that was itself a
       containment trigger could still be answered after the release.
     - medium
     - Each port keeps a generation that steps at every replacement and
       every invalidation. It travels with every conversion and answer, and
       a return whose generation is not current is dropped. The receive
       unit passes a Request on only when it passed every receive check
       and is not a trigger.
     - Top-level ``test_ptm_back_to_back``, ``test_ptm_link_events`` and
       ``test_ptm_malformed_trigger``
   * - PTM-3
     - The answer was planned as a slot in the transmit unit, outside the
       egress posted counts that the DR-1 stamps compare with. Counted as
       sent, it let a host read completion pass a posted write that was
       still waiting. Counted as queued and then dropped, it left every
       later read and completion of the port waiting for ever.
     - medium
     - The answer is pushed into the port's egress posted queue as one more
       source, so it takes its place in posted order and in the posted
       counts. Once pushed, it leaves unless the port is flushed.
     - Top-level ``test_ptm_posted_order``
   * - PTM-4
     - A Request replaces the pending one while the previous answer is
       still queued or its t3 is being converted. The replacement stepped
       the one generation that also guarded that t3, so the t3 was dropped
       and the next ResponseD carried the t3 - t2 of the dialog before.
     - medium
     - The queued answer and its t3 conversion are checked against a
       second count that steps at invalidations only, so a replacement
       leaves them alone.
     - ``tb_ptm`` (Requests while an answer is queued), top-level
       ``test_ptm_back_to_back`` (replacement while an answer waits for
       ready)
