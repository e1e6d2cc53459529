Microarchitecture and unit interfaces
=====================================

Calamine-RC is built as a switch. Each root port has its own receive unit
(``cal_rx``), route pipeline (``cal_route``), interleave divider
(``cal_cdiv_chan``) and transmit unit (``cal_tx``). Shared units sit between
them: the peer CAM (``cal_p2pcam``), the ordering and egress queues
(``cal_order``), host writes and the MSI doorbell (``cal_dwr``), host reads
(``cal_drd``), the CPU path (``cal_outb``), errors and containment
(``cal_err``), the time base (``cal_time``) and the register block
(``cal_regs``). All structs named here are in ``rtl/pkg/cal_pkg.sv``.

This note fixes the contracts between units. What is seen at the block's
ports is specified in ``interface.rst``.

Common rules
------------

* One clock ``clk_i`` and one active-low asynchronous reset. ``cal_top``
  synchronizes the release of ``rst_ni`` and gives every unit the result.
* Every valid/ready pair follows the AXI rule: a transfer happens in a cycle
  where both are high, and a valid payload stays stable until it is taken.
* Arrays indexed by port run over ``NumPorts`` and arrays indexed by channel
  over ``NumChannels``, both taken from the build parameter. Struct fields
  that hold a port, channel or slot are sized for the large build.
* ``cal_ram_1rw``, the single-port RAM wrapper, is in the file list but no
  build instantiates it. A cycle with ``en_i`` high makes one access. A
  write stores ``wdata_i`` at the end of its cycle. A read returns its data
  on ``rdata_o`` in the cycle after it and holds it until the next read. A
  write does not change ``rdata_o``.
* ``port_ctl_t`` comes from ``cal_err``. A unit drops a port's traffic from
  the edge where ``flush`` pulses until the port is normal again, except the
  posted TLPs that the port's receive queues hold at the flush, which drain,
  and the TLP on the port's transmit stream, which ``cal_tx`` sends to its
  last beat while the link is up.

Receive to route
----------------

``cal_rx`` offers each header in arrival order on ``route_req`` (header,
class, queue slot). When the route pipeline is idle the offer is the arrival
register itself, so routing overlaps data reception. ``cal_route`` writes
its result back with ``route_wb`` (class, slot, ``route_t``). The two units
of a port are designed together and may refine this pair.

A peer write whose target port is not normal in the cycle of its write-back
is written back as ``RouteDiscard``. The issue logic pops such an entry as
soon as it is at the head, without a log entry and without touching the
fences, so the write never reaches its target even if the target is
normal again by then.

A peer read keeps its peer route. The non-posted receive queue records for
each entry whether its target was not normal in the cycle of the
write-back, and treats such an entry as one whose target left normal while
it waited: it answers the read with a UR and holds it at the head
(``np_head_doom_o``) from the cycle after the write-back, before the record
is registered, until the issue logic skips it. A read of a target that is
normal again in the cycle after its write-back therefore never reaches it.

Receive queue heads
-------------------

``cal_rx`` presents for each class (index ``tlp_class_e``) the oldest entry
that is both committed (its last beat passed every check) and routed.

* ``head_valid_o[cls]`` and ``head_o[cls]`` show the entry. ``pop_i[cls]``
  removes it. A non-posted or completion pop releases its credits. A posted
  entry keeps its slot, data and credits until ``p_release_i`` pulses for
  it, one pulse per popped posted entry in pop order.
* ``p_stamp`` of a non-posted or completion entry is the count, modulo
  2^8, of posted entries the port committed before it. ``posted_clear`` is
  set, and stays set, once every one of them has been popped.
* Payload beats of an entry are contiguous from ``data_ptr``. A reader adds
  the beat number and the receive unit takes the address modulo the RAM
  depth (256 posted beats, 128 completion beats). ``p_rd_i`` and
  ``cpl_rd_i`` return data on ``p_data_o`` and ``cpl_data_o`` one cycle
  after ``en``.

Issue to host writes
--------------------

For each port, ``cal_order`` offers the head posted write to the host on
``host_wr`` once its fences allow. ``cal_dwr`` takes it when the channel
engine grants the port, then reads the payload through ``data_rd_o[port]``
(``cal_order`` forwards these reads to the port's posted RAM and returns
``data_i`` one cycle later). ``cal_order`` pulses ``rx_p_release_o[port]``
for each popped posted entry, in pop order, after a host write's payload has
been read, and the receive unit frees the entry's data space then. ``wr_done_o[port][dest]`` pulses once for each
write whose B response arrived, with ``dest`` the channel, or
``DoorbellDest`` for an MSI. MSIs are offered on ``msi`` with their data
dword already read.

Issue to reads
--------------

Host reads and peer reads both take a read slot in ``cal_drd`` through
``rd_req``. Ready means a slot was allocated. ``rd_req_open`` is high with
ready when a peer read opened a peer slot, and ``cal_order`` then pushes the
read request to the target's egress queue. A peer read taken with
``rd_req_open`` low (a quarantined triple or a target that is not normal) is
answered by ``cal_drd`` and popped without a push. A completion
arriving from port q for a peer slot is offered on ``peer_chk``. The slot
update stage answers on ``peer_rsp`` in request order, with ``accept`` set
when the completion matches an open slot whose target is q and ``last``
set when it closes the slot. An accepted answer names the slot and its
allocation count, which the egress queues attach to the completion when the
ingress port pushes it. ``cal_tx`` reports each peer completion it starts on
``peer_sent`` and pops, unsent, the completions of a read that
``peer_cancel`` marks as closed early. Only accepted completions are
forwarded. The egress queues report on ``peer_push`` each accepted
completion whose first beat they take, and ``peer_sent`` also names each
completion that ``cal_tx`` pops, sent or cancelled. ``cal_drd`` allocates a
slot again only when every completion it accepted for the slot has been
popped or dropped by a flush. A completion that waited in a receive queue
while its requester port was not normal reaches the issue logic marked as
stale (``rx_entry_t.stale``) and is dropped as unexpected without a check.

``cal_rx`` gives ``cal_drd`` two commit indices of its completion queue on
``cpl_count`` (``rx_cpl_count_t``, modulo 256): the count of commits, and
the index of the oldest completion still queued, which steps by one a cycle
as completions leave in any order. A completion is in the
commit count two cycles after its last beat at ``link_rx_i``, so a
quarantine record reads its target's counts two cycles after the tick that
ends its period. If the queue is not empty then, the record keeps the
commit count and is held until the oldest index reaches it. Each peer
check carries the completion's commit index (``peer_cpl_chk_t.seq``). The
slot update stage refuses a completion that matches a live record, or a
held record whose kept count is above the completion's commit index, so
every completion whose last beat came by the ending tick is refused, in any
order, also when a new read with the same triple is open.
Completions for the root port's own requester ID go to ``cal_outb`` on
``cpu_cpl`` as a stream of ``egr_beat_t`` beats.

Peer CAM
--------

``cal_p2pcam`` grants up to two ports a cycle and answers on ``rsp_o``
exactly two cycles after ``gnt_o``. The commit status ignores ``inuse_i``
for 8 cycles after a commit, which covers the route-to-queue delay of a
lookup taken just before the commit.

Egress pushes
-------------

Egress queues in ``cal_order`` take TLPs from the ingress ports (peer
requests and completions), from ``cal_outb`` (MMIO and configuration
requests on ``outb_push``), from ``cal_drd`` (host read data on
``drd_push[port]``) and from ``cal_err`` (synthesized completions on
``err_syn[port]``). A ``cal_drd`` push is a read descriptor: its header is
a CplD template for the whole request (byte count, lower address, length)
followed by the data beats, and ``cal_tx`` splits it at the 64-byte read
completion boundary. ``cal_tx`` sees the class heads as ``egr_entry_t`` and
reads payload through ``data_rd_o`` with one cycle of latency. Pushes to a
port that is not normal are accepted and dropped.

``drd_push[port]`` and ``err_syn[port]`` have one exception to the
valid/ready rule. An offer that was not taken may be withdrawn in the
port's flush cycle, and only then. ``cal_drd`` stops offering read data
for the port from that cycle unless the egress queue already took the
completion's first beat, in which case it pushes to the last beat.
``cal_err`` clears the port's synthesized completion queue in that cycle.
The egress queue drops every push to the port from the same cycle and
holds nothing for an offer it did not take, so nothing is lost that would
have been sent. The assertions ``egr_drd_handshake`` and
``egr_syn_handshake`` state this exception.

``outb_push`` has a second exception. The egress port raises
``outb_push_full`` while the start beat offered on ``outb_push`` is of a
TLP that does not fit its class queue. In such a cycle ``cal_outb`` may
withdraw the start beat, and does so when another CPU TLP waits. A posted
one goes back to the write segmenter (``cal_outb_wseg``), which keeps the
withdrawn TLP and offers it again later, and meanwhile offers the oldest
TLP of another port. It holds its W beats in a ring of 16 rows and up to 4
cut TLPs in a store from which each port's oldest TLP may start. A TLP of
one beat leaves the store when the egress port takes it, and a longer one
when its last beat enters the push register, because only a start beat can
be withdrawn. A TLP that leaves releases the rows of its port up to its
last row, or up to the row before when the next TLP starts in that row. A
row without strobes is released when its beat is cut, and the ring's free
pointer passes one released row a cycle. A
read or configuration request keeps its tag and is parked beside its port,
one per port, and the parked request is offered in the place of the port's
next request. A port that leaves normal drops its parked request, because
its slot is answered in the same cycle. The assertions
``egr_outb_handshake`` and ``outb_push_handshake`` state this exception.

The segmenter's offer to the push register follows the valid/ready rule
with two exceptions. In a cycle in which the push register hands a posted
start beat back, the offer may change, because the returned TLP may again
be the oldest of its port and the beat after a returned start beat is no
longer due. A start beat whose port leaves normal is withdrawn in that
port's flush cycle, and only then, because the segmenter drops the port's
TLPs from that cycle on, as the egress port does, and answers their writes
with SLVERR. A beat after a taken start beat is never withdrawn, and the
TLP runs to its last beat. Otherwise an offered start beat stays the
segmenter's choice until the push register takes it. The assertion
``wseg_push_handshake`` states these exceptions.

Synthesized completions
-----------------------

``cal_rx`` (a non-posted TLP in error), ``cal_order`` (route outcome UR or a
contained target) and ``cal_drd`` (peer read timeout or containment) hand
``syn_cpl_t`` requests to ``cal_err``. ``cal_err`` queues them per
requester port and offers them to the egress queues. ``drd_syn`` has an
exception to the valid/ready rule: ``cal_drd`` may replace an offer that
``cal_err`` refused for 4 cycles with another waiting closure, because a
requester's full queue must not hold the closures of other ports, and it
withdraws an offer in its requester's flush cycle. The closure stays in its
read slot until it is taken.

Containment tracking
--------------------

A port that left normal becomes drained only when no unit holds a request to
or from it. Each unit reports a busy vector indexed by port, driven from
state it already keeps:

* ``cal_outb`` (``port_busy_o``): a CPU request to the port is queued or its
  tag waits for a completion.
* ``cal_drd`` (``port_busy_o``, registered): a slot opened by the port is not
  free, or a peer read slot of another port that targets it is open or owes
  its UR completion.
* ``cal_rx`` and ``cal_order`` (``ingress_busy``): the port's receive queues
  hold a slot, its issue logic is serving an entry, a non-posted entry of
  another port routed to it is not yet answered, or a peer write of another
  port routed to it (from its write-back, also before its last beat) has
  not yet been pushed. Every port counts as busy while a completion entry
  of any port waits for its route.
* ``cal_route`` (``busy_to_o``, also in ``ingress_busy``): a request or peer
  write between its take and its write-back, counted for its target. A peer
  read counts from the cycle of its take. Until the CAM answers, it counts
  for every port, because a CAM entry can name an egress port other than
  the window owner, and a peer write counts for the lowest port whose
  window holds the address. In the cycle of the answer the CAM's egress
  port is counted. A write needs no more, because it is discarded if its
  target is not normal when it is routed.
* ``cal_route`` (``take_to_o``, unregistered): the ports that a peer read
  taken in this cycle can go to. ``cal_err`` adds it to the registered
  vector for the drained decision of the same cycle, so a read taken in
  any cycle up to the decision holds the port until its write-back, and
  the receive queue holds it from then on.
* ``cal_order`` egress queues (``egress_busy_o``): the port's egress queues
  hold an entry or a push into them is in progress.
* ``cal_tx`` (``busy_o``, registered): the TLP that was on the transmit
  stream when the port left normal is still being sent. ``cal_top`` passes
  it to ``cal_err`` together with the egress queues' flag.
* ``cal_err``: the port's synthesized completion queue is not empty.

``cal_err`` registers the OR of the vectors (apart from ``take_to_o``) and
samples it from the fourth cycle after the flush, so a flag may lag the port
state by up to two cycles.
A unit that adds state owing an answer to a port must add it to its flag.

Shared resources and a stuck port
---------------------------------

A port q is stuck when its link partner grants none of the posted,
non-posted, completion header or completion data credits that the head
TLP of one of its classes needs. That class stops sending, its egress
queue fills, and TLPs for it then wait at their sources. The table lists
every place where the traffic of different ports meets, and what a TLP
waiting for q's credits can hold there. The list describes the design with
the fixes of R6-10, R6-12 and R6-17 in ``design_review.rst``.

"Until contained" means that the hold ends in the first cycle in which q
is not normal. From that cycle every egress queue of q accepts and drops
what is offered to it, ``cal_drd`` and ``cal_err`` drop what they hold for
q, and ``cal_outb`` answers every request to q. The egress stall gives that
cycle a bound, which ``interface.rst`` states in its section "Ports without
credits". A port p whose own TLP waits for q holds, in turn, whatever
waits for p (a CPU read of p whose completion is held, a peer read to p),
and each of these holds ends at the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 18 44 16

   * - Resource
     - Shared by
     - What a TLP waiting for q can hold there
     - How long
   * - Source arbitration of q's egress queues (``cal_order_egress_port``)
     - every ingress port, ``cal_outb``, ``cal_drd``, ``cal_ptm`` and
       ``cal_err`` for q
     - Nothing. A source asks for the port only with a start beat whose
       whole TLP fits, and an owner always finishes its TLP, because its
       space was reserved at the start beat.
     - none
   * - Push engine of ingress port p (``cal_order_issue_push``), the one
       stream from p to every egress queue and to ``cal_outb``
     - every TLP of p
     - A posted write of p to q holds every later TLP of p: posted writes,
       MSIs and INTx through the fences, host reads, and completions (one
       with RO only until the write is issued). A completion of p to q's
       requester is handed back and parked, so it holds nothing here (see
       the receive completion queue). A peer read of p to q that does not
       fit is handed back to p's park and holds nothing here.
     - until contained
   * - Peer read park of p (``cal_order_issue_park``, 16 reads)
     - peer reads of p
     - A parked read to q holds only later peer reads of p to q, which
       follow it into the park. Once the park is full, a later peer read
       of p to q, or one to a port without room or without a read slot,
       waits at the head of p's non-posted queue, and every later
       non-posted request of p waits behind it (host reads and peer reads
       to other ports). A read parked after the egress queue refused it
       keeps its read slot (read slots row). One parked for want of a slot
       has none yet and asks for one from the park.
     - until contained
   * - Receive queues and credit return of p (``cal_rx``, ``cal_order``
       issue logic)
     - p only
     - Entries behind a held TLP keep their credits, so p's own partner
       runs out of credits of that class.
     - as the push engine
   * - Receive completion queue of p (``cal_rx_cplq``,
       ``cal_order_issue_cpl``)
     - every completion that p received
     - A completion of p to q's requester that the push engine hands back
       is parked, and every later completion of p passes it, except p's
       completions for q, which keep their order behind it. p parks one
       completion per requester port, so a completion of p that waits for
       room at a second stuck port r is parked too, and holds only p's
       completions for r. Each parked completion is offered again 32 cycles
       after its own hand-back, or at once when nothing else waits, and the
       engine hands it back while anything else of p waits, a completion
       parked for another port included, so a port that has room again
       takes its completions without waiting for another's containment.
       Completions that pass return their slot and credits as they leave,
       so once the completions for the stuck ports fill the queue (32
       completions or 4 KB), p's partner has no completion credits left.
       Header credits are also held back once 254 completions of p have
       been committed since the oldest one that waits (the queue numbers
       its completions modulo 256).
     - until contained
   * - CPU push register (``cal_outb``)
     - every CPU TLP
     - A CPU request to q holds only requests to q and later requests
       with its AXI ID. A posted start beat that does not fit is handed
       back to the write segmenter.
     - until contained
   * - Posted write buffer (``cal_outb_wseg``, 16 W beats, 4 TLPs)
     - MMIO writes to every port
     - Writes to q that do not fit stay in the buffer. While it is full,
       W is held for writes to every port.
     - until contained
   * - AR and AW channels of the CPU slave (``cal_outb_rd``,
       ``cal_outb_wr``)
     - CPU requests to every port
     - AR holds a read to q while q's read queue is full (4 reads waiting
       for tags or for older posted writes to q, or 36 reads accepted and
       not answered, 20 in the small build), and every later read waits
       behind it. AW does the same for configuration writes (2 waiting, or
       34 accepted, 18 in the small build) and for 32 untagged writes
       waiting for B. R and B keep their order per AXI ID.
     - until contained
   * - CPU completion buffers and tags (``cal_outb_port``)
     - one set per port
     - Nothing of another port.
     - none
   * - Read slots of a port (``cal_drd_slots``)
     - host and peer reads of that port
     - q's reads keep q's slots while their data waits. A peer read of p
       to q keeps p's slot until its completion, its timeout or the UR of
       q's containment, also while it is parked. A peer read needs a slot
       without a quarantine record in use, so once every such slot of p
       holds a read to q, p's next peer reads are parked without a slot
       (park row) and wait there. p's later host reads take the slots
       that hold records and do not wait. Records left by an earlier
       containment of p or q last at least one timeout period, so this can
       happen with few reads to q (``test_stuck_credits`` small build,
       seed 1).
     - p's peer reads until contained and the records it leaves are
       released, or the read's timeout
   * - Memory channel c: AR issue, completion RAM and read-out
       (``cal_drd_chan``, ``cal_drd_reader``)
     - host reads of every port on c
     - Nothing of another port. A read-out starts only when its port's
       staging buffer has room for all of it, so a read-out for q is passed
       over and c's output queue never waits for q. Completion RAM blocks
       are returned in any order, and q holds at most ``Blocks - ports +
       1`` blocks of c (R6-14).
     - none
   * - Channel to port crossbar (``cal_drd_xbar``)
     - read-outs of every channel
     - Nothing beyond the channel's own hold. A port is bound to one
       channel from the start of a completion to its last beat.
     - none
   * - Synthesized completion register of ``cal_drd``
     - peer read closures of every port
     - Nothing of another port. A closure stays in its slot until
       ``cal_err`` takes it, and an offer refused for 4 cycles makes way
       for the closures of other ports (R6-15).
     - none
   * - Synthesized completion queues (``cal_err_syn``, 32 per requester
       port)
     - the receive unit and issue logic of that port, and ``cal_drd``
     - q's queue holds only completions for q. A port's receive unit and
       issue logic hand over only completions for that port.
     - none
   * - Host write channels and the cross-channel fence (``cal_dwr``)
     - host writes of every port
     - Nothing. A peer write counts for its port's fences once it is
       queued, so a peer write to q holds only the later writes of its own
       port (push engine row).
     - none
   * - MSI doorbell (``cal_dwr_bell``)
     - MSIs of every port
     - Nothing. An MSI is offered only once its fences are met.
     - none
   * - Event log (``cal_time``)
     - port events and MSI events
     - Nothing. No source waits for the log, and a source whose event
       still waits loses the new one.
     - none
   * - Nanosecond converter (``cal_time``) and PTM contexts (``cal_ptm``)
     - sample reads, the log head and every port's PTM dialogs
     - Nothing of another port. q's answer waits in q's context for room
       in q's posted queue, and a newer Request of q replaces the pending
       one. Conversion results are taken without a ready, and no context
       needs its push to take one.
     - none
   * - Peer CAM (``cal_p2pcam``)
     - routes of every port
     - Lookups do not depend on any egress queue. The commit status stays
       busy while any receive queue holds an entry routed under the old
       table, so an entry held by q keeps the next commit from being
       taken.
     - until contained
   * - Route pipelines (``cal_route``)
     - one per port
     - Nothing. A route never waits for the issue logic.
     - none
   * - Quarantine records of p's slots (``cal_drd``)
     - peer reads of p
     - A held record waits for its target r's completion pops. When r's
       completions are held by q (push engine row), p's peer reads that
       need a clean slot wait in p's park, and p's later host reads pass
       them.
     - until contained
   * - Error logs, containment and drain (``cal_err``)
     - every port
     - Reports and events have no ready, so nothing waits. A contained
       port r is not drained while a UR it owes to q waits for q's queue.
     - until contained

The egress stall bound rests on the class timers of ``cal_tx_stall``.
Two cases give no bound, and every hold above then lasts while q's credits
stay short: the egress stall trigger of q is disabled or the limit is zero,
or q's partner grants credits for a TLP of the class at least once every
``EGRESS_STALL_LIMIT`` cycles. A limit written below the count that a
waiting class has reached fires at once (R6-16), and a non-zero limit
written under a wait fires within that limit (R6-18).

Register buses
--------------

``cal_regs`` is the APB slave. It owns the global block (0x0000 to 0x0FFF)
and the per-port block (0x1000 + 0x100 x port) and forwards four regions on
``regbus_req_t``: 0x2000 to 0x2FFF to ``cal_p2pcam``, 0x3000 to 0x3FFF to
``cal_err``, 0x4000 to 0x4FFF to ``cal_time`` and 0x5000 to 0x5FFF to
``cal_ptm``. The owner answers with ``regbus_rsp_t`` one cycle after
``valid``, and ``cal_regs`` returns the read data of the region's owner
only, so an owner need not zero its data for other regions. An access above
0x5FFF is answered with PSLVERR. Type 1 header
accesses from ECAM reach ``cal_regs`` on ``cfgbus_req_t`` from ``cal_outb``
and are answered one cycle later.

Time base
---------

``cal_time`` pulses ``tick_250ns_o`` once every 90 cycles (250 ns at
360 MHz). Completion and peer read timeouts count these ticks. Each
``cal_rx`` reports every completion that commits to its queue and every one
that leaves it (``rx_cpl_note_t``), and ``cal_drd`` and ``cal_outb`` count
in each read slot and CPU tag the completions received for it and not yet
checked. ``cal_rx`` also takes the tick and gives them a completion fence
per recent tick (``rx_cpl_fence_t``), which tells when every completion
that the port received by the cycle after that tick is counted. A request
that expired at the tick is answered as timed out once its fence is done,
or two ticks later at the latest, and only while its count is zero. A
request with a completion received in time therefore waits for that
completion however long it stays in the block.

``cal_err`` hands each port's events to ``cal_time`` on ``port_event_t``
(error types, containment, release and cause) in the cycle they happen, and
``cal_dwr`` hands over one MSI event a cycle on ``event_t``. ``cal_time``
stamps them on arrival and keeps one waiting event per source.

Cycle counter and load epoch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cal_time`` drives its 64-bit cycle counter on ``cycles_o`` to every
``cal_rx`` and ``cal_tx``, and the load epoch on ``epoch_o`` to the same
units and to ``cal_ptm``. The epoch is ``TimeEpochWidth`` (8) bits wide,
resets to zero and steps by one in the edge in which a CYCLE_LO write loads
the counter, so a counter value and its epoch always belong together. Its
users treat a value of another epoch as stale.

The epoch wraps after 256 loads. A value held across a multiple of 256
loads would be taken as current. A load is a register write and an APB
transfer takes at least three cycles, so this needs at least 768 cycles of
back-to-back loads while the value is held.

Converter sharing
~~~~~~~~~~~~~~~~~

One ``cal_cdiv_ns`` (latency 5, results in order) serves three users: sample
reads, the event log head and ``cal_ptm``. ``cal_time`` picks one request a
cycle by round robin, with the last winner placed last. A queue of
6 entries (``cal_fifo``, the latency plus one) records the kind of each
request in flight with the epoch and tag of a PTM request, and is popped by
each result. At most 5 requests are in flight, so the queue never fills and
the converter can take a request every cycle (assertion
``time_conv_queue_room``).

The PTM request port is a valid/ready pair into a two-entry skid buffer
(``cal_skid``), so ``ptm_conv_ready_o`` comes from a register and the pick
does not wait for logic in ``cal_ptm``. The result comes back on
``ptm_conv_rsp_o``, valid for one cycle, with the low 64 bits of the
nanosecond value and the epoch and tag of the request.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - hand-over at ``ptm_conv_valid_i``/``ptm_conv_ready_o`` to the pick
     - 1
   * - wait at the pick, behind a sample and a log conversion
     - 0 to 2
   * - converter
     - 5
   * - hand-over to ``ptm_conv_rsp_o``, with no earlier PTM request held
     - 6 to 8

A PTM request at the pick loses at most once to each other user, so it
waits at most 2 cycles (assertion ``time_ptm_wait_bound``). A sample or log
conversion waits at most 2 cycles in the same way. Sample and log results
are unchanged in value. The unit test ``dv/unit/time`` (run by
``make test``) offers a PTM request in up to every cycle while samples and
log entries are converted, and checks each result against
floor(c x 25 / 9) with its tag and epoch within 8 cycles, or 11 cycles when
another PTM request was ahead of it.

PTM Response report
~~~~~~~~~~~~~~~~~~~

``cal_tx`` marks the start beat of a PTM Response or ResponseD (fmt/type
0x34 or 0x74 with message code 0x53) as it enters the output queue. In the
cycle after the link takes that beat (valid and ready), ``ptm_tx_o`` is
valid for one cycle with the counter and epoch of the cycle in which it was
taken. A beat that is flushed or dropped at link down is not reported.

PTM root (cal_ptm)
------------------

``cal_ptm`` answers PTM Requests on every root port. It holds one context
per port in ``cal_ptm_port`` and, in the top, the round robin that sends
conversion requests to ``cal_time``, the registered result that fans out
to the contexts, and the registers of region 0x5000.

A context holds:

* the pending Request (c2, its epoch, t2 once converted, whether its
  conversion was taken),
* the generation, which steps on every invalidation and replacement,
* the push offer and, once taken, the queued Response (its generation and
  t2, and whether its c3 conversion is outstanding),
* the last pair (t2, t3), the propagation delay of that pair saturated to
  32 bits, the context valid flag and the five counters.

A Request offered on ``push_o`` but not yet taken still counts as pending.
When a newer Request replaces it, or the context is invalidated, the offer
is withdrawn in that cycle, because its generation is no longer current.
This is an exception to the valid/ready rule on the PTM push, like the
withdrawal of ``drd_push`` and ``err_syn`` in a flush cycle. The egress
queue holds nothing for an offer it did not take.

Pipeline and latency:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - ``ptm_rx_i`` valid to ``conv_valid_o`` (context update, then the
       round robin loads the output register)
     - 2
   * - ``conv_rsp_i`` to ``push_valid_o`` (result registered with its port
       decoded, then t2 = ns - RX_DELAY and the beat formed in one stage)
     - 2
   * - ``conv_rsp_i`` of a c3 conversion to the stored pair (t3 = ns +
       TX_DELAY, then t3 - t2 and its saturation)
     - 3

The figures are those of an idle port with the converter and the egress
queue ready, checked by ``tb_ptm`` in the unit tests (``make test``). A
port offers its c3 conversion ahead of its c2 conversion, because the next
Response waits for the stored pair. With every port requesting in the same
cycle, the last port's request leaves the output register NumPorts - 1
cycles after the first one.

Replacement steps the generation, so a Request replaced while the previous
Response's t3 is still being converted drops that t3, and the next
ResponseD carries the delay of the pair stored before it.
