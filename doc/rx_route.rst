Receive unit and route pipeline
===============================

Each root port has one ``cal_rx`` and one ``cal_route``. ``cal_rx`` checks
every TLP that arrives from the link, stores the ones it accepts in three
class queues (posted, non-posted, completion) and returns credits.
``cal_route`` decides where each queued request or completion goes. The two
units are designed as a pair, and the ``rx_route_req_t``/``rx_route_wb_t``
pair in ``cal_pkg`` is used as it stands.

The files are:

===================================== ==================================================
File                                  Contents
===================================== ==================================================
``rtl/rx/cal_rx_pkg.sv``              parse record, route cache and result entry types
``rtl/rx/cal_rx_parse.sv``            header decode and header-only checks
``rtl/rx/cal_rx_hdrq.sv``             header queue of the posted and non-posted
                                      classes, entries in register files, with the
                                      peer target compare of the non-posted queue
``rtl/rx/cal_rx_cplq.sv``             completion queue, whose entries leave in any
                                      order, with the pass of parked completions,
                                      the commit indices and the stale requester
                                      marks
``rtl/rx/cal_rx_beat_list.sv``        linked free list of the completion payload
                                      beats
``rtl/rx/cal_rx_syn.sv``              UR completion requests and their queue
``rtl/rx/cal_rx_credit.sv``           credit counters and the credit return
``rtl/rx/cal_rx.sv``                  input register, checks, route order and its header
                                      file, data RAMs
``rtl/common/cal_ram_1r1w_stream.sv`` register file read at a queue pointer, with a head
                                      register
``rtl/route/cal_route.sv``            window decode, CAM request, route result buffer
===================================== ==================================================

Pipeline and latency
--------------------

We count cycles from the cycle in which a beat is on ``link_rx_i``.

#. Input register. The beat is registered, and the header of a sop beat is
   decoded into a parse record (class, payload size, credits, header-only
   check results) in the same cycle.
#. Arrival register. The header checks, credit check and length check are
   finished, ``err_o`` is driven for a TLP in error, and the header is
   written into its queue slot. When the route pipeline is idle the arrival
   register itself is offered on ``route_req``. ``cal_route`` decodes the
   windows and, for a peer window, requests the CAM in this same cycle. A
   grant and the route request are taken together.
#. The CAM compares. A host route has its channel from the divider.
#. The CAM response, or the channel page from the divider, is folded into the
   head of the route result buffer and written back. The write-back is passed
   straight to ``head_o`` of the class queue in the same cycle.

The unit test (``tb_rx``, run by ``make test``) measured the posted head
valid 3 cycles after the last beat for a one-beat peer write that needs a CAM lookup (CAM response two
cycles after grant), 3 cycles for a one-beat host write and 2 cycles for a
peer write decided by the kept CAM decision. ``err_o`` was valid in the cycle
after the last beat for every error case of the test.

A TLP is committed at its last beat, so a multi-beat TLP is routed while its
data is still arriving. The route result buffer holds 4 entries and writes
back strictly in request order, one a cycle. A route waiting for the CAM
holds back the routes behind it. The link is back-pressured only through
credits.

Queues
------

A slot is written at sop, taken by the route pipeline, committed at the last
beat and popped by the issue logic. The head of a class is valid when the
oldest slot is both committed and routed.

The entries are kept in 1R1W register files behind ``cal_ram_1r1w``, which
puts an array of more than 4,096 bits into the PDK's register-file macros.
Only the fields that a compare over every entry needs stay in flops.

.. list-table::
   :header-rows: 1

   * - Array
     - Written
     - Read
     - Kept in
   * - Body: header, ``data_ptr``, stamp
     - sop
     - issue head, through a head register
     - register file, 145 bits wide
   * - Route result
     - write-back
     - issue head, through a head register
     - register file, 63 bits wide
   * - Route backlog headers (one file a port, in ``cal_rx``)
     - sop, unless taken at once
     - route pipeline, oldest first
     - register file, 128 x 128
   * - Live, committed and routed bits
     - sop, last beat, pop
     - every entry
     - flops
   * - CAM version
     - write-back
     - every entry (``cam_inuse_o``)
     - flops
   * - Stamp and posted clear bit (NP and Cpl)
     - sop, posted pops
     - every entry
     - flops
   * - Peer bit, egress port, doomed and answered bits (NP)
     - write-back, compare
     - every entry (target compare)
     - flops
   * - Peer bit, egress port and stale bit (Cpl)
     - write-back, compare
     - every entry (requester compare), the head
     - flops
   * - UR completion fields (NP)
     - sop
     - the entry offered for an answer
     - flops, 69 bits
   * - Payload credits (posted)
     - sop
     - the entry released
     - flops, 9 bits

A register file is read one cycle after its address, so each read side
follows its pointer with ``cal_ram_1r1w_stream``. The register file always
reads the entry after the pointer. A pop finds the next entry in the read
register, and without a pop the current entry waits in a head register. A
write to the entry that is shown next is taken into the head register
directly, because a read of the same cycle returns the old contents. The
queue head is therefore available in the cycle after its sop, as from flops,
and a pop in every cycle is served. The route write-back to the head slot
still reaches ``head_o`` in the same cycle, past the register file.

The route pipeline takes headers in arrival order across the classes, so
their copy for the route side is one file per port, indexed by the position
in the route backlog, with one write and one read port. The issue heads of
the three classes are read in the same cycle and each class has its own
body file.

The UR answer of a doomed non-posted entry can be needed for any slot while
the head is read, so the fields it needs (dwords 0 and 1 and address bits
6:2) are kept in flops. The posted release needs only the payload credits of
its slot, which are kept in flops as well.

========== ======= =========== =============================================
Class      Headers Data beats  Notes
========== ======= =========== =============================================
Posted     64      256 x 32 B  MemWr and the INTx messages
Non-posted 32      none        payload of IO, configuration and atomic writes
                               is discarded, their route is UR
Completion 32      128 x 32 B
========== ======= =========== =============================================

Payload goes to a ``cal_ram_1r1w`` per class, starting on a new beat for
every TLP. A reader adds the beat number to ``data_ptr`` and the unit takes
the address modulo the RAM depth. Read data returns one cycle after ``en``.

Popping a non-posted or completion entry releases its credits, and the
partner may then reuse the space. The issue side must therefore finish
reading a completion's payload before it pops it. A posted entry keeps its
header slot, its header credit and its data credits after the pop, until
``p_release_i`` pulses for it. The issue logic raises one release per popped
posted entry, in pop order, once its payload has been read, because a host
write is popped when it is offered and read only after its channel grant.
Header credits are held as well, so that popped and queued posted entries
together never exceed the 64 headers that the data RAM size assumes. The
release reads the slot's header to find the data credits it frees.

The route backlog is a FIFO of the classes and headers not yet taken, 128
deep, with a per-class route pointer. A small FIFO of route requests in
flight (8 entries) matches write-backs to slots. When a TLP whose route was
already taken is cancelled at its last beat (length error or flush), its
in-flight request is marked void and its write-back is dropped, because the
slot is handed to the next TLP. A write-back that arrives in the very cycle of
the cancel is let through, because the cancel clears the slot's routed bit at
the same edge and the slot is never committed.

``p_stamp`` of a non-posted or completion entry is the count, modulo 256, of
posted commits before it. It is written at sop, because no posted TLP can
commit while another TLP is in reception (assertion ``rx_stamp_stable``). Each queued non-posted and completion entry also
keeps a sticky ``posted_clear`` bit. It is set at commit when every posted
entry committed before has been popped, or later by the pop that brings the
count of posted pops to the stamp. Pops move by one a cycle and an entry is
at most 64 pops ahead, so the equality is exact however many posted writes
pass the entry while it waits. ``cam_inuse_o[v]`` is high while any live slot
holds a route taken under CAM table version ``v``. Every routed slot counts,
not only the peer ones, which keeps the commit busy at most until the entries
queued before the commit have left.

Credits
-------

================ ===== ==============================================
Credit           Value Reason
================ ===== ==============================================
PH               64    posted headers
PD               448   (448 + 64) / 2 = 256 beats, the posted RAM
NPH              32    non-posted headers
NPD              0     infinite, non-posted payload is discarded
CplH             32    completion headers
CplD             224   (224 + 32) / 2 = 128 beats, the completion RAM
================ ===== ==============================================

Because each TLP starts a new 32-byte beat, N headers and D data credits
need at most (D + N) / 2 beats, so the data credits are below 16 B times the
RAM size.

The initial credits are advertised (``fc_return_o.init`` for one cycle) when
the port enters normal with its link up, including the end of block reset.
TLPs are accepted from the cycle after the advertisement. The receive side
keeps its own copy of the credits it has granted, and a TLP that needs more
than remains is a receiver overflow. Released credits appear on
``fc_return_o.count`` one cycle after the pop or the last beat, because the
output is registered.

* A popped entry releases its header and data credits.
* A TLP consumed without commit (a dropped TLP, a message handled here)
  releases its credits at its last beat. The payload credits of a non-posted
  TLP are released at its last beat.
* The header credit of a non-posted TLP answered here with UR returns when
  ``cal_err`` takes the completion request. The 32-entry request queue can
  therefore never overflow.
* A TLP prefix or a reserved format and type takes a non-posted header
  credit, and that credit returns at its last beat.
* An overflowing TLP consumed no credit and releases none.
* TLPs cut by a flush release nothing.

Checks and outcomes
-------------------

The header-only checks run in the input register. The dword count is added
up beat by beat and compared at the last beat.

* Malformed: reserved fmt/type values and TLP prefixes, TC other than 0,
  payload over the port's MPS, a memory request crossing 4 KB, a read over
  512 B, and a dword count that does not match the length (a TLP without
  payload must be one beat with no dword valid).
* Poisoned: EP set on a TLP with payload. EP on a TLP without payload is not
  checked.
* Source validation: the requester bus of a request or message outside the
  port's secondary to subordinate range, when ``src_valid_en`` is set.
  Completions are not checked by completer ID.
* Overflow: more headers or data than the credits granted.

Precedence is overflow, malformed, poisoned, source validation. Then an
undefined message code gives ``ErrUnsupported`` and ERR_COR, ERR_NONFATAL and
ERR_FATAL give ``ErrMsgCor``, ``ErrMsgNonFatal`` and ``ErrMsgFatal``.

=============== ==================================================================
TLP in error    Outcome
=============== ==================================================================
Posted          dropped, reported on ``err_o`` with its header
Non-posted      reported, and a UR request is queued on ``syn_o`` for ``cal_err``
Completion      dropped and reported
Reserved        dropped and reported as malformed (or as an overflow), never
                answered
=============== ==================================================================

A UR completion is formed from the requester ID and tag in header dword 1.
A TLP prefix or a reserved format and type carries neither there, and its
class is not known, so ``cal_rx_parse`` marks it ``reserved`` and no UR
request is queued for it.

ERR messages are reported and not queued. INTx messages are committed to the
posted queue and routed ``RouteLocal``. The other messages that cocotbext-pcie
defines are consumed without a report.

On ``ctl_i.flush`` the TLP in reception is cancelled and its remaining beats
are ignored. Entries committed before stay and drain. While the port is not
normal, or its link is down, no TLP is accepted. ``busy_o`` is high while any
header slot is live (a posted slot until its release), a route request is in
flight or a TLP is in reception, and ``cal_err`` holds a contained port out of
drained until it falls.

PTM messages
------------

A PTM Request (fmt/type 0x34, code 0x52) is one beat without payload. It is
decoded at its last beat like any other message, never queued, and its
credits are released there. We register the beat together with
``cycles_i`` and ``epoch_i`` of the cycle in which it is at ``link_rx_i``,
and report it on ``ptm_rx_o`` two cycles after that cycle.

==================== ===========================================================
Field                Set when
==================== ===========================================================
``seen``             the last beat of a PTM Request arrived, whatever its outcome
``valid``            the Request also passed every receive check, the port is
                     normal without a flush, and ``ptm_enable_i`` is set
``cycles``/``epoch`` counter and load epoch of the beat's cycle
``resp_seen``        the last beat of a Msg or MsgD with code 0x53 arrived
==================== ===========================================================

A Request in error is logged like any other TLP and is reported with
``seen`` alone. With ``ptm_enable_i`` clear the Request is consumed like the
other message codes. A message with code 0x52 but another routing is not a PTM
Request. A Response from the device is consumed as well.

Requests for a port that left normal
------------------------------------

A non-posted entry routed to a peer port can wait in the queue behind fenced
writes for much longer than the 1 us in which a contained port's requests
must be answered. The non-posted queue therefore compares every committed
and routed entry's kept route with ``port_down_i`` (the ports that are not
normal) in every cycle. A match sets the entry's doomed bit. A read is
decided in the cycle of its write-back, so the queue also records for each
entry whether its target was not normal in that cycle, and such an entry is
doomed even when its target is normal from the next cycle on. The doomed
entries are answered lowest slot first: one is registered as an offer, its UR
completion is built from the kept header, and ``cal_rx_syn`` shows it on
``syn_o`` whenever its own queue of error completions is empty. When the
completion is taken the entry's answered bit is set.

The issue logic sees the head's bits on ``np_head_doom_o`` and
``np_head_skip_o``. ``np_head_doom_o`` includes the compare of the current
cycle, so a head is held from the first cycle it matches, before its doomed
bit is registered. The issue logic holds a doomed head that is not yet answered and pops
an answered head without serving it, so the request never reaches
``cal_drd``. The head is left out of the compare while ``np_held_i`` says the
issue logic is serving it, because the read slot of such a request answers
it. ``busy_to_o[q]`` is high while a committed entry routed to peer port q is
not answered, or while a posted entry routed to q is not popped, and
``cal_err`` counts it as a request open to q. A posted entry counts from its
write-back, before its last beat, so that a write routed while q was normal
holds q until it is pushed. A ``RouteDiscard`` entry does not count.

The answer does not take a slot of the error completion queue, because an
answered entry returns its header credit only when it is popped, and the
queue could otherwise fill behind credits the partner has reused.

Completions past a port without room
------------------------------------

The completion queue (``cal_rx_cplq``) lets every completion pass a peer
completion that the push engine handed back because its requester's egress
queue has no room. Completions for that requester port keep their arrival
order behind it, and every completion keeps its posted stamp and its fence,
so only the ordering that the PCI Express rules allow to be relaxed is
relaxed: a completion passes completions with other transaction IDs, and
the completions of one split read and of one transaction ID keep their
order, because they all go to the same requester port.

A completion leaves its queue in any order and frees what it holds at its
pop, so completions that pass a waiting one return their credits at once:

* Slots. A TLP takes the lowest free slot at its start beat and keeps it to
  its commit or cancel. A small ring of slot numbers in arrival order gives
  the route pipeline its next slot to take.
* Payload beats. The 128 beats of the completion RAM form a linked list
  (``cal_rx_beat_list``, 7-bit links in flops). A TLP takes beats from the
  head of the free list as its data beats arrive, so its own beats are
  linked in order. A cancelled TLP puts its beats back ahead of the head,
  and a completion that leaves appends its beats behind the tail, both in
  one cycle. When the list runs empty, the tail register keeps the last beat
  taken, so the next beats appended are linked behind it. The issue logic
  reads the first beat of a completion at its data pointer and every later
  beat by following the link of the beat read before (``rx_cpl_rd_t``).
* Credits. The payload credits return at the pop. The header credit
  returns at the pop too, unless the commit index guard below holds it
  back.

The head is the oldest committed entry by an age matrix (a bit per pair of
slots, written at each commit), past the routed peer entries whose
requester port the issue logic holds (``hold_ports_i``). An entry committed
in the same cycle is the youngest and is picked only when nothing else can
be. The pick is registered, and the head slot moves only at a pop or while
the head is not valid, so the fence snapshot and the peer check always see
one entry. The body register file is read at the next head slot, with a
bypass for a write to that slot in the same cycle. The routes sit in flops
and are read by one-hot slot at two next-head picks in every cycle, the one
that follows a pop and the one that keeps the head, each with a bypass for
a route written back in that cycle. The pop (``pop_i``) then only selects
between the two reads and the body read address, so it stays off the route
reads. The head slot is held one-hot too.
``passable_o`` tells the issue logic, one cycle late, that a routed entry
waits that is not for a port of ``pass_ports_i`` (the held ports and the
port of the completion in service).

Each entry keeps its commit index, the commit count at its commit, modulo
256. The oldest index (``cpl_count.oldest``) steps up by one a cycle while
the entry it names has left, so it passes every index in turn and trails
the queue by a few cycles. The indices in use, from the oldest to the last
one that the partner's header credits allow, must stay below 256. A header
credit that would break this is held back and returned once the oldest
index has moved on. Nothing is held back while completions leave in about
their arrival order. A completion that waits for a port without room keeps
the oldest index, so the guard takes effect after about 224 completions
have passed it. The port is not drained until the oldest index has caught
up and every held credit is back, so its next initial credits are exact.

The issue logic parks a peer completion that the push engine hands back.
It keeps the peer check's accept and the requester port, asks the queue to
skip that port's entries, and lets every other completion pass. Once a
retry count of 32 cycles has run out or nothing else waits, the hold ends,
and the next head for that port is the parked completion, which goes
straight back to the push engine without a second check. The engine hands
a completion back while a posted or non-posted TLP or a passable
completion waits, so a parked completion alone keeps its offer until its
queue takes it. One completion is parked per requester port, each with
its own retry count, so two requester ports out of room hold only their
own completions. A parked completion stays parked until its start beat is
taken, so a hand-back after it was offered again parks it once more
without a new slot reference.

Reordering peer completions touches three other mechanisms, each of which
we checked:

* The egress side gives each peer completion of an ingress port the slot
  reference at the head of that port's reference FIFO, filled in peer check
  order. A parked completion takes its reference out of the FIFO into a
  register of its port and requester port (``ing_cpl_park_i``) and gets it
  back at its start beat, which the egress side tells by its requester
  port. Every other
  completion of the port is checked and started in the same order, so the
  FIFO order holds for them. At a park the FIFO holds exactly the parked
  completion's reference, which ``egr_park_one`` asserts.
* The read unit's held quarantine records compared the pop count with the
  commit count kept at the quarantine's end, which says whether the head was
  committed before that end only while completions leave in order. Each
  head now carries its commit index (``cpl_seq``), the peer check passes it
  on, and a
  held record refuses a completion whose index lies before the kept count.
  The oldest index reaches the kept count only once every completion
  committed before it has left, and it steps by one, so the record's end
  test is an equality.
* Stale marks and posted stamps are kept per entry and read at the head,
  so they hold in any order. The parked completion is not checked again, so
  a stale mark that it gets while parked is not read, and the egress side
  drops it if its requester has left normal.

Completion notes and fence
--------------------------

``cal_rx`` reports each completion twice on ``cpl_note_o``
(``rx_cpl_note_t``), from registers. ``received`` is valid two cycles
after the last beat of a completion that commits to the queue, and
``left`` one cycle after a completion is popped, for any destination.
Both carry the requester ID and tag, and ``cpu`` tells a completion that
the CPU path can match (requester ID {``PRI_BUS``, device = port, function
0}, Cpl or CplD, tag bits 8 and 9 clear). ``cal_drd`` and ``cal_outb``
register the notes once more and count each completion in the read slot
or CPU tag that it names, from ``RxReceiptLatency`` (4) cycles after its
last beat until it is checked.

``cal_rx_fence`` keeps one entry per recent tick (``cpl_fence_o``, done[0]
for the newest tick). An entry is made at each tick pulse and covers every
TLP whose first beat is on the link in the cycle after the pulse (the
expiry cycle) or earlier. It is done ``RxReceiptLatency`` cycles after the
first cycle from the expiry cycle on that ends with no TLP open, when every
covered completion that committed is counted in its slot. A link down or a
port leaving normal ends an open TLP at once. An entry stays done until it
is dropped at the second tick after its own. On an idle link done[0] rises
four cycles after the expiry cycle. The fence does not wait for the queue,
so a completion that stays queued, for example behind posted writes, is
held in its slot's count instead.

Completions for a port that left normal
---------------------------------------

A flush of a requester port closes its peer reads, and their completions
can still wait in another port's completion queue after the requester is
normal again. The completion queue compares every routed peer completion's
requester port with ``port_down_i`` in every cycle, and at its write-back.
A match sets the entry's stale bit, which stays set until the entry is
popped and reaches the issue logic as ``head_o.stale``. The issue logic
drops a stale head as unexpected without a peer check, so the completion
never matches a read that the requester opened later with the same tag.

An entry's requester is known only once its route is written back.
``busy_to_o`` is therefore high for every port while a completion entry
waits for its route, so a port that left normal is not drained, and cannot
be normal again, before every completion that arrived while it was not
normal has been compared. A completion is routed within a few cycles of
its sop.

``cpl_count_o`` gives the number of completions committed to the completion
queue and the number released from it, both modulo 64. The read unit holds
a quarantine record past its end until the release count reaches the commit
count of that moment, and refuses a completion of its triple whose commit
index is below that count, so a completion of a read closed by a timeout
that waits here past the quarantine is still refused when it is checked.
Every drain phase of the unit test checks that the two counts agree, and
outside the passing phase that the count follows ``pop_i``.

Route decode
------------

Requests are decoded in this order:

#. MSI window, pages ``[msi_base, msi_base + msi_pages)``. A 1-DW MemWr goes
   to ``RouteMsi``, anything else is ``RouteUr``/``ErrUnsupported``.
#. The ingress port's own memory window (32-bit addresses, 1 MB granularity)
   or prefetchable window. It is ``RouteUr``/``ErrCamDeny``.
#. Another port's memory or prefetchable window, while that port's
   ``mem_space_en`` is set. The CAM decides.
   A hit with permit for the access type is ``RoutePeer`` with the CAM's
   egress port, anything else is ``RouteUr``/``ErrCamDeny``. A posted write
   whose egress port is not normal (``port_down_i``) in the cycle of its
   write-back becomes ``RouteDiscard``.
#. Host window, pages ``[host_base, host_limit]``. ``RouteHost`` with
   ``chan`` = page % channels and ``chan_addr`` = {page / channels,
   address[11:0]}, both from ``cal_cdiv_chan``.
#. Otherwise ``RouteUr``/``ErrUnsupported``.

A window is open when its base is not above its limit. Another port's
window with ``mem_space_en`` clear holds no address, so its range is decoded
further down the list (host memory or UR). The ingress port's own windows
are checked whatever its own ``mem_space_en``. Addresses above 48
bits match only a prefetchable window. IO, configuration, locked and atomic
requests, and every request while ``bus_master_en`` is clear, are
``RouteUr``/``ErrUnsupported``. Completions go by requester ID: the root
port's own ID ({``pri_bus``, device = port index, function 0}) is
``RouteCpu``, a bus inside another port's secondary to subordinate range is
``RoutePeer`` to that port (lowest index first), and anything else is
``RouteDrop``/``ErrUnexpCpl``.

The route pipeline keeps the last CAM decision, keyed by requester ID, page,
access type and table version, so a run of writes to one page costs one
lookup. A change of ``cam_version_i`` makes it miss, and a flush clears it.
Lookups that are still in flight are not shared, so a burst of back-to-back
writes to a new page can take a few lookups before the decision is kept.

A CAM request that is not granted is held with its payload until the grant.
If the receive unit withdraws the offer meanwhile (the TLP was cancelled),
the granted lookup becomes a ghost entry in the result buffer. Its response
only refreshes the kept decision.

CAM responses return in grant order. The index of every entry pushed while
it waits for the CAM goes into a 4-deep queue, and the queue head names the
entry that takes the next response. This keeps a search over the result
buffer off the write-back path.

``busy_to_o`` names the target of every request and peer write between its
take and its write-back. While an entry waits for the CAM its target is not
known. A peer read then counts for every port, because the CAM entry can
name any egress port, and a peer write counts for the lowest port whose
window holds the address (the owner that the decode order gives). In the
cycle of the answer the entry counts for the CAM's egress port instead. A
peer read also counts in the cycle of its take: for every port when it is
looked up, for the kept decision's port when that permits it.
``take_to_o`` shows the take-cycle part alone, and ``cal_err`` adds it to
the drained decision of the same cycle without a register. A write needs no
more, because one routed while its target is not normal is discarded.

The ``RouteDiscard`` decision is taken on the write-back, after the CAM
answer is folded into the head entry. It adds the selection of one
``port_down_i`` bit by the egress port and a 3-bit multiplexer to the
write-back path.

Unit test
---------

``dv/unit/rx/tb_rx.sv`` drives one port (index 2 of the large build) with the
real ``cal_cdiv_chan``, a CAM responder that answers two cycles after a
random grant, an issue model that pops heads at random, reads their payload
and checks header, route, payload, ``p_stamp`` and ``posted_clear``, a
release model that pulses ``p_release_i`` in pop order, and a
completion-request
consumer with random ready. Headers are
built in the testbench from the cocotbext-pcie dword layouts, and the
expected routes come from a reference decode that uses plain ``/`` and ``%``.
The testbench tracks the partner's credits from ``fc_return_o`` and sends
only within them, except where overflow is the point.

============================= =================================================================
Phase                         Checked
============================= =================================================================
Reset and link up             no credits while the link is down, one advertisement after it
Posted host writes            200 writes of random length, alignment and 32/64-bit address:
                              header, route, channel, channel address and payload
Error outcomes                every malformed case, poisoned, source validation, precedence,
                              ERR messages, consumed and undefined messages, UR requests,
                              report in the cycle after the last beat
Reserved formats and types    a read behind a TLP prefix and seven reserved formats and
                              types, one with payload, are reported as malformed with no
                              UR request, and each returns one non-posted header credit
                              within 4 cycles of its last beat. One sent beyond the
                              non-posted credits is an overflow with no UR request.
Dropped run                   150 poisoned writes and 75 source-invalid reads, then good
                              traffic, within the partner's credits
Overflow                      65th posted header with the queue full
Decode                        MSI, own windows, peer hit/deny/miss, unclaimed, closed window,
                              IO/config/locked/atomic, INTx, completions, bus master clear
Memory Space Enable           with the enable of ports 3 and 4 clear, writes and reads into
                              their windows go to host memory (also on the page of a kept
                              CAM decision), or are UR outside the host window. The own
                              windows stay CAM denials with the port's own enable clear.
                              Set again, the windows take peer requests.
Kept decision                 12 writes to one page take one lookup, and a version change
                              makes it miss
Withdrawn CAM request         ghost lookup, routes held behind it, decision kept from it
Slow lookup                   a 20-cycle lookup outlives its cancelled TLP, whose slot is
                              reused by the next TLP before the write-back
Latency and table use         unloaded head latency, ``cam_inuse_o`` with one entry queued
Late release                  300 posted writes whose payload is read 200 to 300 cycles after
                              the pop, while the partner sends on the returned credits
Posted pass                   320 posted writes pass a held read and a held completion, a
                              second pair queued behind them halfway, ``posted_clear`` of
                              both heads set afterwards
Target left normal            two of five held reads route to port 3, which leaves normal:
                              both answered from the queue with byte count and lower
                              address, skip flags at the head, ``busy_to_o`` per port,
                              ``busy_o`` low once drained
Writes to a port not normal   peer writes routed while port 3 is not normal are
                              ``RouteDiscard`` and hold no busy flag, a write routed
                              while it is normal holds it through its leaving normal,
                              and a 16-beat write holds it from its write-back, before
                              its last beat
Write-back boundary           port 3 leaves or returns to normal 0 to 4 cycles after a
                              one-beat write decided by the kept decision: discarded
                              exactly when port 3 is not normal in the cycle of the
                              write-back, 2 cycles after the beat
Window stand-in               ports 1, 3 and 5 open the same window and the CAM names
                              port 3: a read counts for every port from its take
                              (``take_to_o`` in the take cycle) and a write for port 1
                              alone while the answer is awaited, both for port 3 in the
                              cycle of the answer
Read write-back boundary      port 3 returns to normal 0 to 4 cycles after a one-beat
                              read decided by the kept decision: the read is answered
                              with a UR and skipped exactly when port 3 is not normal in
                              the cycle of its write-back, and ``np_head_doom_o`` is
                              high at the head from then on
Requester left normal         peer completions queued while their requester port is not
                              normal are stale at the head, also after it is normal again,
                              one queued afterwards and one for a CPU tag are not,
                              ``busy_to_o`` low once every completion is routed
Flush                         a TLP cut mid-way is discarded, later traffic is ignored,
                              credits advertised again after link down and up
PTM                           good Requests across epochs are valid with the beat's counter
                              and epoch two cycles after the beat, ENABLE clear, malformed,
                              poisoned and source-invalid Requests are seen only (and
                              logged), Requests while the port is contained are seen only,
                              both Responses set ``resp_seen``, one posted header credit
                              returns with each accepted report
============================= =================================================================

After every phase the testbench waits for the queues to drain and checks that
the partner holds exactly the initial credits again. At the end it checks
one release for each posted commit.

The test passed in Verilator 5 with assertions on for seeds 1 to 7, and in
the second simulator for seeds 1 and 2, with the queue entries in register
files. With the read write-back decision and the read busy counting it was
run again for seeds 1 and 2 in both simulators, and passed. The head latencies above are from that run. In the
target-left-normal phase both reads were answered 4 to 7 cycles after the
port left normal, with the completion consumer ready 70% of the time
(``make test``, unit/rx). With the posted credits returned at the pop
instead (the earlier receive unit, in a copy), the late release phase fails
on overwritten payload. The whole top was linted with Verilator
``-Wall`` and slang in both builds with no warning from these files.

The PTM phase passed in Verilator 5 and in the second simulator for seeds 1
and 2 (``make test``, unit/rx). A Request whose last beat falls in the flush
cycle itself is not covered by the test.
With the counter captured one cycle late (in a copy of the RTL) the phase
failed on the reported counter.

The reserved-format and Memory Space Enable phases passed in Verilator 5
and in the second simulator for seeds 1 and 2 (``dv/run_tests.py``, unit/rx).

Known weaknesses:

* Both units meet 360 MHz at the slow corner in ``make synth``
  (``doc/synthesis.rst``), but only with synthesis aimed at 85% of the
  period. The arrival stage (window compares of every port, kept-decision
  compare, CAM request and grant, then the take in ``cal_rx``) and the
  route write-back through the queue head and the issue pop into the credit
  counters are the deepest logic of the two units.
* The non-posted and completion body files are 32 x 145 bits and take four
  32 x 46 macros each, so 39 bits of every entry are unused.
* The route result files stay in flops, because 64 x 63 bits is below the
  macro limit of the wrapper.
* Released credits leave through a register, one cycle after the pop, the
  release or the last beat.
* The release of the oldest popped posted entry holds the releases of every
  later one, so a host write waiting for its channel also holds the credits
  of later peer writes and drops.
* The initial credits reset the receive side's credit copy, so the queues
  must be empty when a port returns to normal. An assertion
  (``rx_release_before_init``) checks that no posted release is pending then.
* A non-posted TLP beyond the credits is answered only while the completion
  request queue has room.
* Framing is taken from the link layer as correct. A sop inside a TLP is not
  checked.
* A non-posted entry for a port that left normal is found only once its route
  has been written back. Until then the receive queue does not count it in
  its ``busy_to_o``, and the route pipeline counts it from its take.
* The peer target compare covers 32 entries against the port-down vector in
  one cycle and has not been through synthesis.
