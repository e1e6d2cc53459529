CPU path (cal_outb)
===================

``cal_outb`` is the AXI4 slave through which the CPU reaches the root ports.
It decodes each request, turns MMIO and configuration accesses into TLPs for
the egress queues, reassembles the completions and answers on R and B. It is
split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cal_outb``
     - Tick count and quarantine epochs, egress push arbiter, header bus
   * - ``cal_outb_decode``
     - Address decode, one instance each for AR and AW
   * - ``cal_outb_rd``
     - AR register and dispatch, immediate answers, R engine and output FIFO
   * - ``cal_outb_wr``
     - AW register, write transaction table and budgets, W routing, B return
   * - ``cal_outb_idorder``
     - Same-ID chains, one instance each for reads and writes
   * - ``cal_outb_pick``
     - Two-level pick over a wide request vector, used for every pick of more
       than 16 requesters
   * - ``cal_outb_wseg``
     - Cuts W beats into MemWr TLPs through a 16-row ring
   * - ``cal_outb_porder``
     - Per port, the posted writes not yet pushed
   * - ``cal_outb_fence``
     - Posted writes ahead of each entry of a read queue or configuration
       write queue
   * - ``cal_outb_port``
     - One per root port: configuration write queue, slots and tag values,
       request headers, error reports
   * - ``cal_outb_timer``
     - One per root port: each slot's deadline, fence wait and count of
       completions received and not yet checked
   * - ``cal_outb_rdtxn``
     - One per root port: the port's read transactions, its read queue, the
       128-byte splitter and the R offer
   * - ``cal_outb_cpl``
     - One per root port: completion match and checks, reassembly RAM

Address decode
--------------

The ECAM window is checked first, then the bridge windows of the ports. Where
windows of several ports overlap, the lowest port index wins.

.. list-table::
   :header-rows: 1

   * - Address
     - Condition
     - Outcome
   * - ECAM, bus 0
     - device < ``NumPorts``, function 0
     - That port's Type 1 header over ``cfgbus`` (read data one cycle after
       the request)
   * - ECAM, bus 0
     - any other device or function
     - Master abort: reads return all ones, writes are dropped, OKAY
   * - ECAM, bus = ``sec_bus`` of port p
     - device 0
     - CfgRd0 or CfgWr0 to port p
   * - ECAM, bus = ``sec_bus`` of port p
     - device other than 0
     - Master abort
   * - ECAM, ``sec_bus`` < bus <= ``sub_bus`` of port p
     -
     - CfgRd1 or CfgWr1 to port p
   * - ECAM, bus in no port's range
     -
     - Master abort
   * - ECAM
     - more than one beat, or size above 4 bytes
     - SLVERR, all ones for reads
   * - Memory window of port p
     - address below 4 GB, ``mem_base`` <= address[31:20] <= ``mem_limit``
     - MemRd or MemWr to port p
   * - Prefetchable window of port p
     - ``pref_base`` <= address[47:20] <= ``pref_limit``
     - MemRd or MemWr to port p
   * - Memory or prefetchable window
     - FIXED or WRAP burst of more than one beat, or a burst crossing 4 KB
     - SLVERR, all ones for reads
   * - Anything else
     -
     - DECERR, all ones for reads

A window is open when its base is not above its limit and the port's memory
space enable is set. A request to a port that is not normal gets SLVERR at
decode. Accesses to a root port's own header are served whatever the port's
state.

TLP formation
-------------

Every CPU TLP carries the root port's own requester ID
{``pri_bus``, device p, function 0}, traffic class 0 and no attributes. A
memory request uses a 4 DW header only when its address is at or above 4 GB.

* Writes are cut into MemWr TLPs at every boundary aligned to the port's
  maximum payload size (which also covers 4 KB) and wherever the strobes would
  break the PCIe byte enable rules. A dword can continue a TLP only when the
  dword before it has its upper bytes enabled contiguously and it has its
  lower bytes enabled contiguously, so partial enables appear only in the
  first and last dword. A 1-DW TLP may carry any non-zero enables. Dwords
  without strobes send nothing.
* Narrow write bursts (size below 32 bytes) give one TLP per beat.
* A whole MemWr is held in the ring before its header is pushed, because the
  length is known only at its last dword. B is returned once the last beat of
  the write's last TLP has been accepted on ``push_o``.
* Reads are cut at 128-byte boundaries. Each piece is a MemRd with the byte
  enables of the bytes the burst covers, so no unrequested byte is read.
* Configuration requests are 1 DW. A read asks for the bytes the AXI access
  covers, and a write carries the strobes of its dword lane as first byte
  enables.

Posted write buffer
-------------------

``cal_outb_wseg`` keeps the W beats of MMIO writes in a ring of 16 rows, one
beat a row, and the TLPs cut from them in a store of 4 entries. W is held
while the ring is full or the store is full, and also in the cycle in which
the beat in the hold register fills the last entry of the store. An entry
that leaves in that same cycle is not counted, to keep the egress ready out
of the W ready path, so W can lag a leaving TLP by one cycle.

A TLP that leaves the store releases the rows of its port up to its last
row, and up to the row before when the next TLP starts in its last row. The
free pointer passes one released row a cycle, so rows are given back in W
order. A beat without strobes takes no entry, and its row is released when
the beat is cut. A write whose last beat has no strobes ends on its last TLP
while that TLP is still the youngest entry. Only a write whose last TLP has
already left, or one without any strobe, takes an entry of its own to end,
and a write without any strobe keeps that entry until every older TLP of
its port has left.

Slots, tags and quarantine
--------------------------

Each port has ``build_tags`` slots (32, or 16 in the small build). A slot owns
128 bytes of reassembly RAM and a timeout deadline. The tag value is
{generation, slot}, with 3 generation bits in the large build and 4 in the
small one.

* A request takes the lowest free slot whose current tag value is not
  quarantined, as seen in the cycle before the push arbiter grants it. A slot
  that frees up can be taken from the second cycle after.
* A completion is matched by tag value only: the slot must be waiting and its
  generation must equal the tag's. The completer ID is never checked, so a
  completion from 0:0.0 completes normally.
* A completion for no waiting slot, for a quarantined value, out of address
  order, past the end of the request, or ending off a 32-byte boundary before
  the last byte is unexpected. It is dropped and reported as ``ErrUnexpCpl``
  with its header.
* A timed-out or flushed slot is answered with SLVERR and all ones at once.
  Its tag value is quarantined and the slot moves to the next generation, so
  the slot itself can be reused as soon as its request has left the egress
  queue (see Timeouts).
* Quarantine works in epochs of one timeout period. A value quarantined in
  one epoch is released when the epoch after next begins, so it stays out of
  use for between one and two timeout periods.

Completions are written to the RAM as whole 32-byte rows. Every completion but
the last of a request ends on a 64-byte boundary, so each row is written by a
single completion and no byte mask is needed. A completion that starts inside
a row needs one extra cycle at its end, during which ``cpl_ready_o`` is low.

Read transactions
-----------------

Every read that reaches a port is kept in that port's own transaction table
of 36 entries (20 in the small build), which is the port's tags plus its
read queue. The read queue holds the reads whose last 128-byte piece has not
yet taken a tag, and the splitter cuts the head of the queue into pieces as
slots free up. A read that has issued its last piece still holds that
piece's slot until its last R beat, so a full table always means a full
queue. A full queue means that every tag of the port is in use or
quarantined, or that the read at its head waits for an older posted write
(see Order behind posted writes). AR is held for a read to port p only in
those cases. A read answered without a TLP takes one of 16 immediate
entries in ``cal_outb_rd`` instead.

Each transaction keeps the chain of slots of its pieces (first slot, last
slot, and a link per slot), so the R engine always returns the pieces in
address order. Each port offers one ready transaction a cycle, picked by
round robin in two levels (see Picks), and the R engine picks among the
ports and the immediate entries by round robin at chunk boundaries. The
offer is read from the transaction table in the cycle the R engine takes
it.

Configuration writes are bounded per port as well. At AW a configuration
write to port p reserves a place in the two-entry queue of p and counts
against the budget of p of 34 (18) unanswered configuration writes, so W
never waits for the queue. Writes that hold no tag (posted, header and
error answers) share 32 places. The write table has room for all of these
at once, so it is never the reason for a held AW.

Ordering and independence
-------------------------

R and B are in order per AXI ID and independent across IDs.
``cal_outb_idorder`` keeps the tail transaction of each ID and, per
transaction, a successor and a has-predecessor bit. A new transaction links
behind the tail of its ID, and a transaction that answers its last beat
clears the bit of its successor. Only a transaction without a predecessor
may answer, so no table is searched. R beats of different IDs can
interleave at 128-byte chunk boundaries, which AXI4 allows.

A read waiting on a silent device therefore delays only reads with its ID
and later reads to its own port once that port is full. Posted writes never
wait for tags.

Order behind posted writes
--------------------------

A read or configuration write to port p may join the egress queue only
after every posted MMIO write to p accepted before it. The posted writes of
all ports go through the AW register, the W channel, the ring and the push
engine in AW order, so the writes of one port finish in order and a count
per port is enough. A write finishes when the last beat of its last TLP is
granted on the push, or when it is dropped or sends no TLP.

``cal_outb_porder`` keeps two counts per port, both lowered when one of the
port's writes finishes:

* writes dispatched from the AW register. A read takes the count of its
  port at AR, plus one for a posted write to that port still in the AW
  register.
* writes whose first W beat was taken. A configuration write takes this
  count at its last W beat, when every beat of an older write is in and no
  beat of a younger one.

The read's port is known only after decode, so the AR register holds the
count of every port and lowers each. At dispatch the count of the read's
port goes with it into the port's read queue. ``cal_outb_fence`` keeps a
count beside each entry of the read queue and of the configuration write
queue, lowered on every finished write of the port and held at zero. Only a
head with no write ahead may take a tag. A configuration write that waits
does not hold a read that has none ahead. No stamp is compared against a
running counter, so nothing wraps. A request has at most 33 writes ahead
(the 32 places of writes without a tag and the AW register), which fits the
6-bit counts.

The finish pulse is registered to keep the push grant out of the counts,
so a request behind a posted write takes its tag at the earliest in the
second cycle after the write's last TLP is granted. A write that waits in
the AW register keeps the decode of its first cycle there. A window change
under it therefore cannot move a write that a read has already counted to
another port.

A read that waits at the head of its queue fills the queue like a read
that waits for tags, after which AR is held for reads to that port. The
wait ends when the writes ahead are pushed, which depends on their W beats
and on the egress queue, never on a device.

``make synth`` has not been run with these counts, so the CPU path figures
in ``doc/synthesis.rst`` do not include them.

Egress push
-----------

One push register feeds ``push_o``. A round robin over the ports and the
write segmenter loads it whenever it is empty or its beat is taken, and a
posted TLP of several beats keeps the register until its last beat. The
egress port raises ``push_full_i`` while the start beat in the register
does not fit its class queue. When another TLP waits, the register hands
such a beat back and loads the next grant in the same cycle:

* a posted start beat goes back to the write segmenter, which offers it
  again later and meanwhile starts the oldest TLP of another port;
* a read or configuration request, which already holds its slot and tag,
  is parked in a register of its port. The parked request stands in for
  the port in the round robin, so the port issues nothing else until it is
  taken.

Only the port whose queue is full therefore waits. Its later reads and
configuration writes stay in its queues, and its posted writes pass the
parked request. A port that leaves normal drops its parked request in the
same cycle as the port answers the request's slot with SLVERR. The parked
registers hold 166 bits a port (header with tag, data dword, write flag and
slot), 1,328 flops in the large build.

The write segmenter's start offer stays the same until the push register
takes it. It changes only in a cycle in which the register hands a posted
start beat back, since the returned TLP may again be its port's oldest, and
it is withdrawn in the flush cycle of its port, from which the segmenter
drops that port's TLPs and answers their writes with SLVERR.

``make synth`` has not been run with the parked registers.

Timeouts
--------

A slot's deadline is a tick count plus ``cpl_timeout`` plus one. It is first
taken when the slot is granted, and bounds the wait of the request to be
sent. It is taken again when the request's first beat moves on the link,
which the transmit unit of the port reports on ``tx_np_i`` one cycle later,
so the timeout runs from the send. Every slot compares its deadline with the
tick count in parallel. The extra tick makes the timeout fire no earlier
than programmed and at most one tick (250 ns) after, plus a few cycles to
reach R. The expiry cycle is the first cycle in which the tick count equals
the deadline.

The transmit unit reports each request of the port when it leaves the head
of its queue, either taken (its credits are spent and it will be sent) or
dropped unsent, and again when its first beat moves. It reads
``tx_live_o`` at the head, one bit per slot, and pops a request whose slot
is not live without sending it and without credits. A slot is live while it
waits and has not been withdrawn.

* A request still queued at its wait bound is withdrawn: its live bit falls,
  and in the next cycle the slot is answered as at a timeout (SLVERR and all
  ones, ``ErrCplTimeout`` with the request header, tag value quarantined),
  unless the transmit unit reported the request taken in that cycle. The
  transmit unit took it while the bit was still high, so the take wins and
  the request is sent and timed from its move. A request is therefore
  either sent or answered early, never both.
* A request taken and not yet moved is not answered by its deadline. It is
  answered after it moved (by its completion or its timeout) or after the
  transmit unit reports that it dropped its output queue with the request in
  it, as at a link down.
* A withdrawn request leaves its queue when it reaches the head, without
  credits, and its slot is given to no other request before that report.
  While the port is not normal its queue is flushed, so every slot counts
  its request as gone.

A sent request is not answered at its expiry cycle. Each slot counts the
completions that its port received for it and whose first beat has not yet
reached ``cal_outb_cpl`` (``cal_outb_timer``). ``cal_outb`` registers the
receive units' notes (``cpl_note_i``) once, and a ``received`` note with
``cpu`` set adds one to the slot named by its tag value while that slot
waits with the same generation. The first beat of a completion for the
waiting slot and generation takes one off, also when the completion then
fails its checks. The request waits until its port's completion fence for
the expiry tick is done (``cpl_fence_i``, done[0] until the next tick pulse
and done[1] until the one after), or until the second tick pulse after the
expiry, and then until its count is zero. A two-bit tick count per slot
selects the fence entry. Once the fence is done or the second tick has
passed, notes are no longer counted for the slot, so a completion received
after the expiry never holds the answer. This relies on the CPU path
taking a port's completions in the order the port received them. A
completion whose first beat is taken while the slot waits wins: it
completes the request normally and no timeout is reported. One whose first
beat comes after the answer finds the tag value quarantined, so it is
dropped as unexpected. A multi-beat completion in progress delays the
answer until its last beat. A request withdrawn before it was sent is
answered without waiting.

Error reports
-------------

Each port has its own report input at ``cal_err``, so reports of different
ports never wait for each other.

.. list-table::
   :header-rows: 1

   * - Event
     - Type
     - Header
     - Answer
   * - Completion for no waiting slot, or failing the checks above
     - ``ErrUnexpCpl``
     - the completion's
     - none
   * - Matched completion with status UR or a reserved status (3, 5, 6
       or 7)
     - ``ErrCplUr``
     - the completion's
     - SLVERR with all ones for an MMIO read, OKAY with all ones for a
       configuration read, OKAY for a configuration write
   * - Matched completion with status CRS to an MMIO read
     - ``ErrCplUr``
     - the completion's
     - SLVERR with all ones
   * - Matched completion with status CA
     - ``ErrCplAbort``
     - the completion's
     - SLVERR, all ones for reads
   * - Timeout
     - ``ErrCplTimeout``
     - the request's, as sent (tag included)
     - SLVERR, all ones for reads

CRS is defined only for configuration requests, so at an MMIO read it is
handled like UR. A configuration completion with status CRS is answered
with all ones and OKAY and is not reported.

The request header of every slot is written to a small RAM when the request
is issued. A timed-out slot is marked for report and is not reused until
its report has been sent, so its header cannot be overwritten first. A
completion error is reported in the cycle after its first beat. A timeout
report waits for a cycle without a completion error and takes two cycles per
slot, so when many requests time out together their reports can come after
their R answers.

Containment
-----------

While a port is not normal, its waiting slots are answered with SLVERR and
their tag values quarantined, its queued requests are dropped and answered
without a tag, and new requests to it get SLVERR at decode. Completions
arriving from it are dropped. A MemWr already in the ring for that port is
dropped at its first beat and its write answered with SLVERR.

Picks
-----

No pick in the unit looks at more than 19 requesters in one cycle. Every
pick over more than 16 goes through ``cal_outb_pick``, which splits the
requests into groups of 16. Each group registers its own pick every cycle,
and a second level picks among the registered group picks. The entry taken
in a cycle is masked out of its group before the group registers, so a
registered pick is never stale. This holds because every request listed
below drops only when its own pick is taken, which the module asserts
(``pick_still_requested``).

.. list-table::
   :header-rows: 1

   * - Pick
     - Requesters (large build)
     - Levels
     - Order
   * - Free entry of the write table
     - 304
     - 19 groups of 16
     - lowest first
   * - B answer of the write table
     - 304
     - 19 groups of 16
     - round robin at both levels
   * - Free read transaction of a port
     - 36
     - 3 groups
     - lowest first
   * - R offer of a port
     - 36
     - 3 groups
     - round robin at both levels
   * - Slot of a port, configuration write answer, timeout report
     - 32 each
     - 2 groups
     - lowest first

For the R offer and the B answer, the group registers stand where the
offer register and the B candidate register used to be, so reads and
writes are answered in the same number of cycles as before. The other
picks see a new request one cycle later than a single-level pick would. A
freed slot or table entry can be taken from the second cycle after it
frees up, and a configuration write is answered one cycle later. Two more
changes keep the B path short. A B goes into a
two-entry output queue, so neither pick sees BREADY. The same-ID links and
the write budgets see an answered write a cycle after its B is queued,
which is safe because its table entry cannot be picked as free before the
cycle after that.

``make synth`` has not been run on this structure yet, so the CPU path
figures in ``doc/synthesis.rst`` are those of the single-level picks.

Picks of 16 or fewer requesters stay single level: the immediate entries
of ``cal_outb_rd`` (16), the R engine over the ports and the immediate
entries (9), the egress push arbiter (9) and the configuration write
answers over the ports (8).

Flop arrays
~~~~~~~~~~~

No flop array in the unit holds more than 4,096 bits. The largest are the
write ring of ``cal_outb_wseg`` (16 rows of 256 bits, exactly 4,096), the
request headers of each port (32 headers of 128 bits, 4,096 behind
``cal_ram_1r1w``, which keeps that size in flops), the successor links of
the read order chains (304 of 9 bits) and the IDs of the write table (304
of 8 bits). The reassembly RAM of each port is a register-file macro.

Verification
------------

The unit test ``dv/unit/outb`` drives the unit from a CPU master model with
random valid and ready, against an egress queue model with random stalls
that reports a stalled start beat as not fitting in half of its cycles, a
model of each port's non-posted queue at the transmit unit that takes the
head one cycle after it joined and reports it taken and moved, or dropped
when its slot is no longer live, a device model per port (memory, configuration space, completions split at
64 bytes with random delay, silent addresses and ports) and a model of the
header bus. It checks every R beat against the device memory and every B,
per ID, every TLP against the formation rules above, and every error report
against its port.

The 64 ms timeout is run with the tick input pulsed every 2 cycles instead
of every 90, so that it takes 512,000 cycles. The timeout logic counts ticks
only, so this shortens the run but not the count. The result is given in
ticks, and 1 us is 4 ticks. At 2 cycles a tick the few cycles from the
expiry to the R beat count as 2 to 3 ticks of the result.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - Root port headers over ECAM, read and write
     - passes
   * - Master aborts on bus 0, outside every bus range, device other than 0
     - passes, nothing reaches a header or a link
   * - Type 0 and Type 1 reads and writes, header fields
     - passes
   * - Configuration completion from completer 0:0.0
     - passes
   * - Configuration UR and CRS (all ones, OKAY), CA (SLVERR), and their
       error reports
     - passes, two ``ErrCplUr`` and two ``ErrCplAbort`` with the completion
       header, none for CRS
   * - DECERR for unclaimed addresses and a closed window, MMIO UR
     - passes, UR logged with its header
   * - 32 reads answered without a TLP (DECERR bursts of 1 to 4 beats,
       master aborts, SLVERR for a contained port, root port headers) on 4
       IDs with R held, so that the 16 immediate entries fill
     - AR held for 100 cycles with 11 to 12 reads not yet presented, then all 32
       answered in order per ID with the right response and data, no TLP
   * - 300 random MMIO reads and writes on all ports, 8 IDs, narrow and
       full bursts, strobe holes
     - passes
   * - Posted write passes reads waiting for tags
     - passes
   * - Reads and configuration writes behind posted writes: 16 rounds over
       all ports. The W beats of a 256-byte write are held while two reads
       of its data and a configuration read to the same port wait, and a
       read to the next port is sent. Then a write with a configuration
       write and a read right behind it. The order monitor also runs in the
       300 random reads and writes
     - passes, 96 requests checked in the phase, the read to the next port
       answered while W is held. The RTL before the counts fails both
       phases with MemRd, CfgRd and CfgWr pushed ahead of older MemWr
   * - 32 single-dword reads on each of the 8 ports, completions held back
     - all 256 MemRd issued 377 to 380 cycles after the first AR, every
       port busy, all answered with the right data
   * - Write table full: 34 configuration writes on every port with their
       completions held, 24 DECERR writes queued behind them on the same 16
       IDs, then 8 posted writes on other IDs. Completions then released in
       a shuffled order, B stalled half the time
     - the 8 posted writes answered 23 to 32 cycles after their AW while
       the table is full and none of the 296 others. All 296 then answered
       in order per ID
   * - 32 reads on every port sharing 8 IDs across the ports, 8 DECERR reads
       among them, completions held and released shuffled, R stalled half
       the time
     - all 264 answered in order per ID with the right data
   * - Port 2 silent with its 32 tags and 4 queue entries in use, then 40
       reads and writes to other ports one at a time
     - longest answer 71 to 75 cycles (device delay up to 60 cycles),
       36 timeouts reported
   * - Port 6 takes no non-posted TLP: three MMIO reads, a configuration
       read and a configuration write to it, then 40 reads, configuration
       reads, MMIO writes and configuration writes to other ports one at a
       time. Then the credits return. In a second round four reads wait
       and port 6 goes down
     - longest answer to another port 71 to 80 cycles (limit 220), every
       request to port 6 answered, after the link down the last 12 to 13 cycles
       after it. The RTL before the parked registers fails with the first
       request to another port unanswered after 2,000 cycles
   * - Timeout at 200 ticks (50 us)
     - R 18,060 to 18,087 cycles after the MemRd reached the device (18,000 to
       18,360 allowed)
   * - Timeout at 1,000 ticks (250 us)
     - R 90,072 to 90,073 cycles after (90,000 to 90,360 allowed)
   * - Timeout at 256,000 ticks (64 ms), tick every 2 cycles
     - R 512,006 to 512,007 cycles after, which is 256,004 ticks
       (256,000 to 256,004 allowed)
   * - Completion in the last cycle before the expiry, in the expiry cycle,
       and one cycle after it
     - the first two complete normally with no report, the third gets one
       SLVERR, one ``ErrCplTimeout`` with the request header and one
       ``ErrUnexpCpl``
   * - Tags exhausted, then link down
     - port no longer busy one cycle after link down, every read answered
       once, the last 228 to 230 cycles after link down (limit 360)
   * - Late completions for flushed tags, unexpected completion
     - reported with their headers, port keeps working
   * - Completion status 3, 5, 6 and 7 to an MMIO read, a configuration
       read and a configuration write on port 4, and CRS to an MMIO read
       and a configuration read
     - MMIO reads SLVERR with all ones, configuration reads OKAY with all
       ones, configuration writes OKAY, each logged once as ``ErrCplUr``
       with the completion header, and nothing logged for CRS to the
       configuration read
   * - Posted write buffer: 12 rounds of 6 writes of 1 to 40 beats to port
       1, each payload size in turn, with full strobes (6 rounds), random
       holes (3) or edge enables (3). In the rounds with edge enables one
       beat in eight has no strobes and one write has none at all. The
       port's posted TLPs are held at the egress queue model and let
       through one at a time
     - after every TLP that leaves, W settles at exactly the beats that
       the rule gives (16 beats given back in W order, 4 TLPs), 1,590
       states with seed 1 and 1,440 with seed 2
   * - TLP cuts: at each payload size 512 writes to port 5 of 1 to 64
       beats at start offsets 0, 2, 480 and one at random, each once with
       full strobes and once with holes or edge enables
     - every write answered OKAY, every MemWr as the cut model gives it
       (56,552 TLPs with seed 1 and 57,240 with seed 2)

   * - A silent read whose port holds its non-posted credits for 9,000
       cycles, then a memory read and a configuration read held past the
       timeout of 200 ticks, then four reads while the credits are still held
     - the first answered 18,069 to 18,070 cycles after it moved (18,000 to 18,360
       allowed). The two held past the timeout answered with SLVERR 18,086 to
       18,087 cycles after AR, two ``ErrCplTimeout``, both withdrawn and never at
       the device. The four later reads take slots only after the withdrawn
       requests left the queue, and complete when the credits return. The
       RTL before the mend answers the first 9,069 cycles after it moved,
       withdraws nothing, gives the slots while the old requests wait and
       sends the withdrawn read

These were run in Verilator and in the second simulator, large build only,
seeds 1 and 2, with the same figures in both. The figures are those of
``dv/run_tests.py --only unit --tests unit/outb`` in both simulators, after
the model of the transmit unit's non-posted queue and the phase of the held
credits were added. The small build is linted but has no unit test run. Reset in
mid-traffic and completions split at 128 bytes are not tested.
