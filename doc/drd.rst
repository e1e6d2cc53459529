Host read unit (cal_drd)
========================

``cal_drd`` owns the read slots of every port. A host read takes a slot,
is sent to its memory channel as one AXI burst, lands in that channel's
completion RAM and is pushed to the requester port's egress queue as a
single read descriptor. A peer read takes a slot as well, but only to track
the completions that the target returns through the block.

The unit is split into six modules:

* ``cal_drd`` allocates slots, runs the peer completion check and the
  synthesized completion queue.
* ``cal_drd_slots`` holds the slot table and the quarantine records. Every
  slot transition is made in its single update stage.
* ``cal_drd_chan`` (one per channel) arbitrates AR, allocates RAM blocks,
  lands R beats and chooses the next landed read to stream out.
* ``cal_drd_reader`` reads the channel RAM, realigns the data and queues
  the egress beats.
* ``cal_drd_xbar`` binds each port to one channel at a time and moves the
  channel's beats into the port's staging buffer.
* ``cal_drd_stage`` (one per port) holds read data for the port's egress
  push.

Slots
-----

Each port has 32 slots (16 in the small build), and a host read uses
ARID = {port, slot}. A slot holds the request fields needed for the
completion header (requester ID, tag, TC, attributes, length, byte count
and lower address), its channel, RAM base and landed-beat count, and, for
a peer read, the target port, a deadline and two counts of its completions
in transit (see Completions in transit). ``rd_req_ready_o`` is high while
the port has a free slot whose counts are zero, and a read from a port that
is not normal is taken and dropped without a slot.

.. list-table:: Slot states
   :header-rows: 1

   * - State
     - Meaning
   * - Free
     - Available to ``rd_req`` once no completion of the slot is in transit
   * - Wait
     - Host read queued for AR issue, in arrival order per port
   * - Issued
     - AR sent, beats landing
   * - Landed
     - Every beat in the channel RAM, waiting for the crossbar
   * - Pushing
     - Being streamed out. The slot is freed when its last beat is pushed.
   * - Peer
     - Open peer read
   * - Closing
     - Peer read closed early, for one cycle while a late sent report lands
   * - Syn
     - Closed, a synthesized completion waiting for ``syn_o``

Completion RAM sizing and reservation
-------------------------------------

Each channel has its own completion RAM, written by at most one R beat and
read by at most one read-out per cycle. Together the RAMs must hold
ports x slots x 512 B. We give each channel an equal share, but no less
than one block (below) for every slot of a port and one for each other
port, so that a port can have all its reads in flight on one channel, and
round it up to whole 128-deep rows of the register-file macro:

.. list-table::
   :header-rows: 1

   * - Build
     - Beats needed
     - Per channel
     - Total
   * - Large (8 ports, 6 channels)
     - 4096
     - 768 beats (24 KB)
     - 144 KB
   * - Small (2 ports, 3 channels)
     - 512 (289 a channel for the blocks)
     - 384 beats (12 KB)
     - 36 KB

The RAM is split into blocks of 17 beats, the most that a read of up to
128 dwords covers (an unaligned start in its first 32-byte line). That gives
45 blocks a channel in the large build and 22 in the small build. A free map
and a first-free encoder give a read its block at AR issue, and the AR is
only issued when a block is free, so RREADY is held high from the first
cycle after reset and every R beat is written the cycle after it arrives. A
block returns to the map when its read has been streamed out (the last RAM
read), dropped at the landed queue head, or closed by an R error, in any
order. One port's unread data therefore holds only its own blocks.

The three returns of a cycle (stream out, drop, R error) are registered
before they free their blocks and lower the count of blocks that each port
holds. A returned block is therefore still held for one more cycle, which
only delays its reuse, and the landing slot read and the read-out pick do
not lie on the path into the counts. The port of each registered return is
read from the port that the block was given to at AR issue, so the counts
take three compares a port and no pass over every block.

A port holds at most ``Blocks - ports + 1`` blocks of a channel, so every
other port keeps at least one. In both builds that limit is above the
slots of a port and never reached.

AR issue
--------

Each port queues its host reads in arrival order. A channel's arbiter sees
every port whose queue head targets that channel while a block is free and
the port is below its block limit, and
picks one by weighted round robin per request (``wrr_weight`` of the port,
through ``cal_wrr_arb``). The AR is registered:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ARID
     - {port, slot}
   * - ARADDR
     - channel address of the first byte, rounded down to 32 bytes
   * - ARLEN
     - beats covered minus one
   * - ARSIZE, ARBURST
     - 32 bytes, INCR
   * - ARCACHE, ARPROT, ARQOS, ARLOCK
     - 0010, 000, 0, 0

Landing and read-out
--------------------

R beats are registered, then written at the slot's base plus its landed
count. R may interleave and reorder across IDs. When the last beat lands,
the slot enters its channel's landed queue for the requester port (one queue
per channel and port, so a busy port never blocks other ports on the same
channel). The oldest landed read of each port sits in a head register with
its beat count, loaded from the queue or, when the queue is empty, straight
from the landing, so the read-out pick starts from flops and a landed read
can start in the cycle after its last beat as before.

Every cycle a channel whose reader can start proposes one port with a
landed read that fits the port's staging buffer (round robin), and every
port grants one proposing channel (round robin). The grant reserves the
read's beats and one header in the buffer. A granted channel binds the port
until the last beat of that read is in the buffer, so the beats of one
completion are never interleaved with another. The reader streams one RAM
read per cycle, back to back across reads, and shifts each pair of beats so
that payload dword 0 of the request is dword 0 of the first pushed beat. Its
four-entry output queue moves into the staging buffers in every cycle,
because their space was reserved.

Each port's staging buffer holds 32 beats (a RAM behind the streaming
wrapper) and 4 headers with their slots, and pushes to the egress queue as
``push_ready_i`` allows. A port whose egress queue takes nothing fills only
its own buffer. Its later reads stay landed in their blocks, and the
channels pass them over and stream other ports' reads. The slot is freed
when its last beat leaves the buffer.

Read descriptor
---------------

The first beat pushed for a host read carries a CplD header for the whole
request (``cls`` = completion, ``dest_port`` = requester port), and the
transmit unit splits it at the 64-byte read completion boundary.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - Fmt, Type
     - CplD, 3 DW header
   * - TC, attributes
     - from the request
   * - Length
     - request length in dwords
   * - Completer ID
     - {``pri_bus`` of the port, device = port, function 0}
   * - Status, BCM
     - SC, 0
   * - Byte count
     - total bytes of the request, from its length and byte enables
   * - Requester ID, tag
     - from the request
   * - Lower address
     - address[6:2] with bits [1:0] from the first enabled byte

``dw_valid`` marks the request's dwords in each beat. The order stamp of the
request (``p_stamp``) is not used: the egress queue stamps each push on
arrival, which is later than the request's own stamp and therefore safe.

R errors
--------

A SLVERR or DECERR on any beat marks the slot. When the last beat lands,
the slot closes with a Completer Abort for the request's full byte count and
lower address on ``syn_o``, no data is pushed, and ``ErrAxiR`` is reported
for the requester port on ``err_o``.

Every read with an R error is reported once as ``ErrAxiR``, and every
peer read answered as timed out once as ``ErrCplTimeout``, also when its
requester is flushed. A read whose requester was flushed while its beats
were under way gets no completion, but if any beat was in error its slot
goes to the Syn state with ``drop`` set when the last beat lands. A closure
with an error that waits in the Closing or Syn state when its requester is
flushed goes to or stays in the Syn state and gets ``drop`` set too. A read
that waits for its fence at the flush closes without a report. Such a closure is never offered on
``syn_o`` (see Synthesized completions) and is only reported.

Peer slots
----------

A peer read records the requester ID, tag, target port, remaining byte
count, lower address and a deadline of ``cpl_timeout + 1`` ticks of
``tick_i``. Every allocation of a slot also advances its 3-bit allocation
count, so that a completion of an earlier read in the same slot can be told
from one of the current read. The extra tick makes the timeout fire no earlier than
programmed and at most one tick (250 ns) after. No AR is issued. The
deadline taken at allocation bounds the wait of the read's request at its
target, and it is taken again when the request moves on the target's link
(see Requests at the target), so the timeout runs from the send.

A completion arriving from port q is registered from ``peer_chk_i[q]`` and
matched in the next cycle against the open peer slots of its requester
port. It is accepted when requester ID and tag match and the slot's target
is q. The match (slot, allocation count, new remaining count and lower
address) is registered and applied in the slot update stage one cycle
later, only if the slot still holds the same open read and neither port is
being flushed, so the match never feeds the slot table directly. The
answer appears on ``peer_rsp_o[q]`` three cycles after the handshake, in
order, and names the slot and its allocation count (``peer_ref_t``).
``peer_chk_ready_o`` is always high.

* The bytes carried by a completion are its length in dwords times four,
  less the lower address bits [1:0]. The slot's remaining count and lower
  address are advanced by that amount.
* ``last`` is set when the completion carries every remaining byte, or when
  its status is not SC. The slot is then freed.
* A completion that matches no open slot is not accepted (wrong target,
  wrong tag, a slot already closed, or a port being flushed).

A slot is closed only in the slot update stage, by the first of the last
real completion, a synthesized completion or the timeout. Each open peer
read counts the completions that its target received for it and that have
not yet left the target's receive queue (``pending``). ``cal_drd``
registers the receive units' notes (``cpl_note_i``) once, and every slot
compares the requester ID and tag of its own target's notes: a
``received`` note adds one and a ``left`` note takes one off. A peer
completion leaves the queue only after its check was applied to the slot.
A read whose request was sent stays open after its expiry tick until its
target's completion fence for that tick is done (``cpl_fence_i``, done[0]
until the next tick and done[1] until the one after), or until the second
tick after the expiry, and then until its count is zero. A two-bit tick
count per slot selects the fence entry. Once the fence is done or the
second tick has passed, ``received`` notes are no longer counted, so a
completion that arrived after the expiry never holds the timeout. This
relies on one requester port's completions leaving a receive queue in the
order they were received. Completions are still accepted while the read
waits, and one that carries the last bytes frees the slot. A read whose
completions received in time carried only part of its bytes closes with a
Completer Abort for the rest once the last of them has left. A request
withdrawn before it was sent, or dropped unsent, closes without waiting.

* Timeout, or the wait bound of a request not yet sent: Completer Abort for
  the bytes not yet sent, ``ErrCplTimeout``.
* Flush of the target port (containment or link down): Unsupported Request
  for the bytes not yet sent, no error report (containment reports its own
  cause). A new peer read to a target that is not normal gets the same
  answer at once.
* Flush of the requester port: the slot closes without a completion.

Accepted is not the same as sent. An accepted completion can still wait in
the target's ingress or the requester's egress queue when the read is
closed early, and it is then cancelled (see Completions in transit). The
transmit unit of the requester port reports every peer completion it
starts on ``peer_sent_i`` (slot, allocation count, byte count, lower address
and length), one cycle later.
The slot keeps the byte count and lower address of the first byte not yet
sent from these reports, and the synthesized completion uses them, so it
covers every byte that the requester has not seen. An early closure moves
the slot to Closing for one cycle before Syn, because the transmit unit can
start a completion in the cycle of closure, before the closure reaches it.

Completions in transit
~~~~~~~~~~~~~~~~~~~~~~

An accepted completion passes two places before it leaves: the target's
ingress, until its first beat enters the requester's egress queue, and
that queue, until the transmit unit pops it. Each slot counts its
completions in both places:

.. list-table::
   :header-rows: 1

   * - Count
     - Up
     - Down
   * - ``inflight`` (4 bits)
     - Accepted in the slot update stage
     - ``peer_push_i[q]`` names the slot: the egress unit took the
       completion's first beat from target q. Cleared when q is flushed,
       because q's ingress drops the accepted completions it has not started
       to push.
   * - ``queued`` (5 bits)
     - ``peer_push_i[q]`` names the slot
     - ``peer_sent_i[p].popped`` names the slot: the transmit unit popped the
       completion, sent or cancelled, one cycle earlier

While the requester is not normal, ``queued`` is held at zero, because its
egress queue and transmit unit drop everything then. ``inflight`` is kept
through the requester's flush, and pushes still count it down. A target
can hold an accepted completion and push it only after the requester is
normal again, and the slot must not be allocated again before that.
A completion pushed without a slot reference (an orphan of a flushed target)
is not counted and is cancelled by the transmit unit on its own flag.

A slot is allocated only when it is free and both counts are zero. So at
most one allocation of a slot has completions in transit at any time, and a
completion can never be taken for a later read in the same slot, however
long it waits.

A peer read closed early (timeout or flush) sets the slot's cancel bit.
A flush of the requester also sets it on a free slot whose ``inflight`` is
not zero, because the read's last completion can still come from the
target. ``peer_cancel_o[p][s]`` gives that bit and the slot's allocation
count to the transmit unit of port p, which pops a queued completion of
slot s with that count without sending it. The bit is cleared at the next
allocation, which cannot come before the last completion has been popped.

A completion that has not been checked when its requester is flushed is
still in the target's receive queue. The receive unit marks every peer
completion in its completion queue as stale while the completion's
requester port is not normal, and the target's issue logic drops a stale
completion as unexpected without offering it to ``peer_chk``. So such a
completion can never match a read that the requester opens after it is
normal again, however long it waits behind fenced writes. An entry not yet
routed keeps every port that left normal from draining, so none that was
queued at the flush is routed only after its requester has come back.

A read whose last completion was accepted is free, but still counted. If its
target is flushed while ``inflight`` is not zero, those completions are
dropped at the target, so the slot closes as if it were open: Closing, then
a UR for the bytes not yet sent, and the cancel bit set. A sent report that
arrives in the cycle of the flush is applied in that cycle too, because the
transmit unit started that completion in the cycle before and sends it.

Requests at the target
~~~~~~~~~~~~~~~~~~~~~~

An opened peer read is forwarded by its requester's ingress port to the
target's egress queue. The egress port looks the request up on
``peer_find_i[p]`` (target, requester ID and tag) among the slots of
requester p whose request has not yet joined a queue, and the answer comes
on ``peer_found_o[p]`` two cycles later, both registered. The request joins
with the slot and its allocation count, which the egress port reports on
``peer_join_i[q]`` one cycle later. A request found in no slot joins as an
orphan and is dropped unsent at the head of its queue.

The transmit unit of target q shows the peer read at its non-posted head on
``np_head_i[q]`` and reads one cycle later on ``np_live_o[q]`` whether the
read may still be sent: its slot is open, its request has not left and it
has not been withdrawn. It reports on ``np_report_i[q]`` each request that
leaves the head, taken (it will be sent) or dropped unsent, and each whose
first beat moves on the link. Four bits of the slot follow its request:

.. list-table::
   :header-rows: 1

   * - Bit
     - Set
     - Cleared
   * - ``req_queued``
     - Allocation of an opened peer read
     - The request leaves its target's queue head, taken or dropped. A
       flush of the target. Two cycles after a flush of the requester, when
       the request has not joined a queue, because the requester's ingress
       port drops it
   * - ``req_joined``
     - The request joins its target's queue
     - With ``req_queued``
   * - ``req_taken``
     - The request is reported taken
     - Its first beat moves, the transmit unit drops its output queue, or
       the target is flushed
   * - ``withdraw`` (2 bits)
     - The wait bound passes with the request not taken
     - Counts the two cycles of a held closure

* When the request moves, the slot takes a new deadline, so a completion
  timeout never fires earlier than programmed after the send.
* At the wait bound of a request not yet taken, the read is withdrawn: it
  is no longer live, and two cycles later the slot closes as at a timeout.
  The two cycles cover a take that the transmit unit made while it still saw
  the read as live. Such a take wins, the slot stays open and the read is
  timed from its move. A read is therefore either sent or answered early,
  never both.
* A read taken and not yet moved is closed only after it moved, or after
  the transmit unit reported the loss of its output queue.
* A slot is allocated only while ``req_queued`` is clear, so a withdrawn
  request never reaches its target's head with a live slot.

A flush of the requester frees its open slots as before. Their requests that
joined a queue stay there and are dropped at the head, because their slots
are no longer open, and keep the slots until then.

Quarantine
~~~~~~~~~~

After a timeout or a flush closes a peer slot, its (requester ID, tag,
target) triple is quarantined for one timeout period, against completions
that the device sends late. While quarantined:

* A late completion for that triple finds no open slot and is dropped, even
  when a new read with the same tag has opened a slot to another target.
* A new peer read with the same triple is answered at once with a Completer
  Abort for its full byte count, and no slot is opened. ``rd_req_open_o``
  is low when it is taken, so the ordering unit does not forward it. This avoids
  a late completion from the device being taken as the new read's data.

A late completion can wait in the target's completion queue past the end
of the quarantine, for example while the requester grants no completion
credits. The quarantine ends at the tick in which the record's deadline
passes. The receive unit counts a completion in ``cpl_count_i`` two cycles
after its last beat at the port (``RxCommitLatency`` in ``cal_pkg``), so the
record stays live for two more cycles and then reads its target's counts, with the tick
delayed by a two-stage shift register and the deadline compared with
``now_q``. If the queue is empty the record is released. Otherwise it is
held, keeps the commit count of that cycle and is released when the queue's
pop count reaches it. Every completion whose last beat the target's port had
by the ending tick is in the kept count. A held record no longer refuses new
reads, so a new read with the same triple opens, but the check still refuses
a completion of the triple at the target's head while the pop count is short
of the kept count. Every completion received before the end of the
quarantine is therefore dropped, and the new read's own completions, which
arrive after it, are accepted. Ticks are 90 cycles apart, so ``now_q`` does
not move within the two cycles (assertion ``expiry_ticks_apart``).

A record whose slot's request is still queued at its target outlives its
deadline, and expires as above once the request has left. So no read with
the same triple opens while that request waits, and the lookup of the egress
queues finds at most one slot.

The record is kept beside the slot that was closed. Only a read that opens
a peer slot can close early and write a record, so such a read is given a
free slot without a live or held record, and waits (``rd_req_ready_o``
low) while its port has none. A host read, a read refused by a record and a
read to a target that is not normal take a free slot with a record first,
to leave the clean ones to peer reads. A record is therefore never replaced
before it is released. The cancellation of completions already accepted
does not depend on the record.

Containment
-----------

When the requesting port is flushed, its queued host reads are dropped and
its slots close without completions. Its open peer reads are quarantined
and cancelled as above. Reads already sent to memory still
retire: R is always accepted, the data is written and then discarded, and
the RAM block and slot are released, the slot after its ``ErrAxiR`` report
if a beat was in error (see R errors). Beats of a port that is not normal are
discarded at the port's staging buffer. A completion whose first beat the
egress queue has taken is still pushed to its last beat after a flush,
because the queue stays bound to it until then and drops its beats.

Synthesized completions
-----------------------

Several slots can close in one cycle (a target flush closes every slot
aimed at it), so closures wait in their slots in the Syn state. The
registered ``syn_o`` offers one of them (round robin over ports, lowest slot
first), and the slot is freed when ``cal_err`` takes the offer. The error
report for that closure, if any, is given on ``err_o`` in the next cycle.
A closure with ``drop`` set is picked in the same way but loaded quietly:
``syn_valid_o`` stays low, it counts as taken in the cycle after it is
picked, its slot is freed and its error is given on ``err_o`` in the next
cycle. Because every report goes through this one register, at most
one report a cycle leaves the unit, and each waits in its own slot until
then, so none is lost however many reads fail together.

``cal_err`` refuses an offer while the requester's queue is full, which can
last until that port is contained if its partner grants no completion
credits. An offer refused for 4 cycles therefore makes way for another
waiting closure, and the refused one is offered again later. An offer whose
requester is flushed is withdrawn, because the flush frees its slot or,
for a closure with an error, marks it to be reported quietly. An offer taken in the cycle
of its requester's flush frees its slot and is reported. These are the only
cases in which an offer on ``syn_o`` changes before it is taken (assertion
``syn_stable``).

Verification
------------

The unit test ``dv/unit/drd`` runs the large build against AXI memory models
with a fixed latency per phase, cross-ID reordering and interleaving of R,
random ``AR`` and ``push_ready_i`` stalls, and a pseudo-random memory image.
Every pushed header and data beat is checked against a testbench model of
the request. It covers random host reads of 1 to 512 bytes at any alignment
from all ports, small reads with in-order memory, one port's reads over all
channels with equal latency and a check that RREADY never drops, 32 reads in
flight per port, R errors, a port whose egress queue takes nothing while
another port reads on the same channel, a requester whose synthesized
completion queue refuses every offer, peer accept and last, unexpected completions,
timeout with quarantine and its expiry, containment of the target and a
flush of the requester with reads in flight. The early closure phase checks
that the slot named by every accepted answer is the same for one read and
changes its allocation count on reuse, that a read closed normally leaves no
cancel record and one closed early does, and that the synthesized UR and
Completer Abort start at the first unsent byte, with a sent report that
arrives in the cycle after a target flush still counted. A model of the
egress queue pushes every accepted completion two cycles after its answer
and pops it six cycles later, unless a phase holds it. A model of the
targets looks every opened read up, queues it at its target with the
answer, and takes, moves or drops its head as the transmit unit does. The
send-wait phase holds the target of one read for half the timeout and
expects its Completer Abort one timeout after the move, then holds two
reads past the timeout and expects their aborts at the wait bound, both
withdrawn and never sent, and four host reads and four peer reads of the
requester that take no slot whose request still waits. The RTL before the
mend fails each of these checks. The late cancellation
phase holds the requester's queue for three timeout periods after a timeout
and checks that the cancel bit stays set, that a new read with the same
triple takes another slot, and that the slot is released once the
completion has been popped. The dropped-last phase holds the target's
pushes, accepts a read's only completion and flushes the target, and
expects a UR for the whole read. The quarantined-slots phase also checks
that a read refused by a record is answered while every free slot holds a
record, and that a new peer read waits until a record expires. The
requester flush in transit phase holds the target's pushes with one
completion of an open read and the last completion of a finished read
accepted, flushes the requester and makes it normal again. It expects no
completion for either read, both cancel bits set and both slots held, a
Completer Abort for a new read with the open read's triple and a refused
late completion for it, new reads with the same tags in other slots, and
both slots free once the held completions have been pushed and popped.
The sent-at-flush phase holds the target's pushes with a read's last
completion accepted and gives the first completion's sent report in the
cycle of the target's flush, and expects a UR for the second half only. The
held quarantine phase lets a read time out, marks one completion as
committed at the target, waits past the end of the quarantine and opens a
new read with the same triple. It expects the old completion to be refused
and the new read's completion, committed behind it, to be accepted once the
old one has been popped. The quarantine end phase lets four reads time out
and moves the target's commit count as for a late completion whose last beat
is two cycles before, one cycle before, in the cycle of, and one cycle after
the tick that ends the quarantine, which it computes from the read's take and
the tick period. A new read of the same triple follows each. The old
completion must be refused in the first three cases and taken by the new read
in the last. The flushed R error phase flushes a requester with four reads
in error (SLVERR and DECERR, on one beat and on every beat) whose ARs are
out and whose R has not come, and then again with four such reads landed
and waiting behind a full completion queue. It expects no completion for
any of them and exactly one ``ErrAxiR`` per read, and like every phase it
compares the count of each error type with the reads it sent.

``make test`` runs it in Verilator for the seeds listed in
``dv/unit/drd/seeds``, and ``make test-alt`` runs it in the simulator. By
hand:

.. code-block:: sh

   verilator --binary --timing --assert -j 2 -Wno-fatal -f dv/unit/drd/files.f \
     --top-module tb_drd -Mdir build/drd/vl
   build/drd/vl/Vtb_drd +seed=1

It passes for seeds 1, 2 and 3 in Verilator and in the second simulator
(see ``tools/``). The figures below are printed by the test and
are from seed 1 in Verilator. Every port reached 32 reads in flight in the
two throughput runs, and the test fails otherwise.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
   * - One port, 60 reads of 512 B over all six channels, latency 40 cycles
     - 30.8 bytes per cycle pushed
   * - Eight ports, 96 reads of 512 B each, latency 100 cycles, R beats
       interleaved across every ready ID
     - 21.7 to 23.9 bytes per cycle per port
   * - The same with each burst returned whole (reordered across IDs)
     - 21.7 to 23.6 bytes per cycle per port
   * - Port 1 takes nothing while 32 of its 512 B reads wait on channel 0,
       port 0 reads 48 times from 324 to 512 B on channel 0
     - port 0 done in 833 cycles (limit 4,000)

The release stage (above) moved these figures by about as much as a change
of seed does. Summed over the eight ports and seeds 1 to 3, the two eight-port
runs took 0.5% (interleaved) and 0.1% (whole bursts) more cycles than
without it, where the sums of the three seeds without it lie up to 2.2%
apart. In seed 1 the slowest port fell from 22.5 to 21.7 (interleaved) and
from 22.0 to 21.7 bytes per cycle (whole bursts). In seed 3 it rose from 21.8
to 22.4 and from 21.1 to 21.9.

The specification sets no read throughput target. Eight ports share six
channels here, so the memory side allows at most 24 bytes per cycle per port,
and a Gen4 x4 link carries about 21.9 bytes per cycle at 360 MHz.

Lint with Verilator ``-Wall`` and slang is clean for both builds, on the unit
alone and inside ``cal_top`` with the other units at their committed
interface versions, apart from Verilator's SYNCASYNCNET warning on
``rst_ni``, which every module using the shared assertion macros gets.
The small build is linted but not simulated here. Synthesis and layout of
the unit are in ``doc/synthesis.rst`` and ``doc/layout.rst``.

Known weaknesses
----------------

* A port whose egress queue stops taking beats keeps its landed reads in
  their blocks, up to its block limit on each channel, so other ports have
  fewer blocks on that channel until it drains or is flushed. A port's queue
  head that finds no block, or its port at the limit, blocks the port's
  later reads to other channels.
* A read of a few bytes takes a whole block of 17 beats, so at most 45
  reads (22 in the small build) are in flight on one channel. A returned
  block is held one cycle more before it can be given to another read.
* A peer read waits while every free slot of its port holds a live or held
  record, which can last one timeout period after a flush closed every open
  peer read of the port, and longer while the targets' completion queues
  hold completions from before the end of the quarantine. Reads behind it
  in the port's non-posted queue wait with it.
* A completion that the device sends more than one timeout period after
  its read was closed is checked like any other, and matches a new read
  with the same triple.
* The unit test checks the boundary against its own model of the receive
  unit's delay (``RxCommitLatency``, shared with the receive unit, whose
  assertion ``rx_cpl_commit_latency`` holds its commit count to it).
* A slot with completions in transit cannot be allocated, so a requester
  whose egress queue is stalled with peer completions in it has fewer read
  slots until the queue moves or the port is flushed.
* The read-out start path (head register, port pick, slot table and header
  build) is combinational in one cycle. ``make synth`` times it in the
  whole design only (``doc/synthesis.rst``).
