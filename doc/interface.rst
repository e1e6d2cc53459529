Calamine-RC interface specification
===================================

Calamine-RC is an eight-port PCIe Gen4 x4 root complex. Each root port
meets its link layer at a 256-bit TLP stream in each direction. On the host
side the block has six AXI4 256-bit memory masters (three in the small
build), an AXI4 256-bit slave for CPU MMIO and ECAM, an AXI4 32-bit master
to the MSI doorbell, an APB4 register port and level interrupts. This
document specifies what is seen at those ports. The register map is in
``registers.rst`` and the split into units in ``microarchitecture.rst``.

Parameters and builds
---------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
   * - ``Build``
     - ``cal_pkg::BuildLarge``
     - ``cal_pkg::BuildSmall``
   * - Root ports (``NumPorts``)
     - 8
     - 2
   * - Host memory channels (``NumChannels``)
     - 6
     - 3
   * - CAM entries
     - 64
     - 16
   * - Inbound read slots per port
     - 32
     - 16
   * - Outbound tags per port
     - 32
     - 16

``CpuIdWidth`` (default 8) sets the ID width of the CPU slave.

Ports
-----

All ports are synchronous to ``clk_i`` (360 MHz in the reference flow).
Struct types are defined in ``rtl/pkg/cal_pkg.sv``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - logic
     - Clock
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous active-low reset, released synchronously inside
   * - ``link_rx_i[p]``
     - in
     - ``tlp_beat_t``
     - Received TLP beats of port p (no ready)
   * - ``link_tx_o[p]``, ``link_tx_ready_i[p]``
     - out, in
     - ``tlp_beat_t``, logic
     - Transmitted TLP beats of port p, with ready from the link layer
   * - ``link_fc_limit_i[p]``
     - in
     - ``fc_limit_t``
     - Partner's credit limits and infinite flags
   * - ``link_fc_return_o[p]``
     - out
     - ``fc_return_t``
     - Initial credit advertisement and released credits
   * - ``link_up_i[p]``
     - in
     - logic
     - Link is up (data link layer active)
   * - ``link_disable_o[p]``
     - out
     - logic
     - Asks the link layer to take the link to Disabled
   * - ``mem_aw*``, ``mem_w*``, ``mem_b*``, ``mem_ar*``, ``mem_r*`` [c]
     - out/in
     - ``axi_ax_t``, ``axi_w_t``, ``axi_r_t``, ``axi_resp_e``, 8-bit IDs
     - AXI4 master to host memory channel c
   * - ``cpu_aw*``, ``cpu_w*``, ``cpu_b*``, ``cpu_ar*``, ``cpu_r*``
     - in/out
     - as above, ``CpuIdWidth``-bit IDs
     - AXI4 slave for CPU MMIO and ECAM
   * - ``dbl_aw*``, ``dbl_w*``, ``dbl_b*``
     - out/in
     - ``axi_ax_t``, ``pcie_id_t`` user, ``axi_w32_t``
     - AXI4 32-bit master to the MSI doorbell (one ID, not driven)
   * - ``apb_i``, ``apb_o``
     - in, out
     - ``apb_req_t``, ``apb_rsp_t``
     - APB4 register port, 16-bit address, 32-bit data
   * - ``irq_error_o``
     - out
     - logic
     - Error summary (level)
   * - ``irq_contain_o``
     - out
     - logic
     - A port is contained or drained (level)
   * - ``irq_event_o``
     - out
     - logic
     - The event log holds entries (level)
   * - ``intx_o[3:0]``
     - out
     - logic
     - INTA..INTD, the OR of every port's INTx state

Reset
-----

``rst_ni`` resets the whole block. The link layers and the AXI and APB
partners are reset with it, and the testbench resets its models at the
same time. While the block is in reset no interface accepts a transfer:
AXI ready outputs and ``pready`` are low, no credits are advertised and
``link_tx_o`` carries no valid beat. The release is synchronized by two
flops, so no transfer is accepted in the two cycles after ``rst_ni``
rises. BREADY of the memory masters and the doorbell rises at the third
rising edge of ``clk_i`` after it, and RREADY within 8 cycles of it. Every root port also has a soft reset in the form of link down and
containment (see below), which flushes that port's state only.

TLP stream
----------

A beat carries ``valid``, ``sop``, ``eop``, ``dw_valid[7:0]``, a 128-bit
header side channel and 256 bits of data.

* The header is valid at ``sop``. Header dword 0 is in bits [31:0], dword 1
  in [63:32], dword 2 in [95:64] and dword 3 in [127:96]. Dword 3 is zero
  for a 3-DW header. Each dword has the bit layout of cocotbext-pcie's
  ``Tlp.pack_header`` with its four bytes read big-endian (``tlp_dw0_t``
  and the other dword structs in ``cal_pkg``).
* Payload dword i of a beat is in data bits [32i+31:32i], with the byte at
  the lowest address in bits [7:0]. Payload starts at dword 0 of the
  ``sop`` beat, and ``dw_valid`` is contiguous from bit 0. Only the last
  beat may be partial.
* A TLP without payload is one beat with ``sop`` and ``eop`` set and
  ``dw_valid`` zero.
* The receive stream has no ready. The partner must respect the credits
  that the port advertises. A received TLP may have idle cycles (``valid``
  low) between its beats. The transmit stream moves a beat when
  ``valid`` and ``link_tx_ready_i`` are both high. While ``link_up_i`` is
  high a beat holds until it moves, also when the port leaves normal. A
  TLP whose first beat has moved, or whose start beat is offered, when the
  port leaves normal is sent to its eop beat while ``link_up_i`` stays high,
  and no other TLP queued then is offered. The port does not become drained
  before that eop beat has moved, and ``link_disable_o`` does not wait for
  it.
* The receive unit takes a beat on ``link_rx_i[p]`` when ``link_up_i[p]``
  is high in the beat's cycle and p is normal in that cycle and in the
  next. Every other beat is dropped without a log entry, and a TLP that
  loses a beat is discarded. At a surprise link down p is normal up to the
  first cycle with ``link_up_i[p]`` low, so a beat in the cycle before it
  is taken and a beat in that cycle or later is not. When p leaves normal
  by containment, a beat in the last normal cycle is dropped too.
* In every cycle that follows a cycle with ``link_up_i[p]`` low,
  ``link_tx_o[p]`` carries no valid beat. A beat that waits for ready when
  the link goes down is therefore withdrawn, and no beat of a TLP started
  before the link went down is offered after it comes back.

Flow control
------------

``link_fc_limit_i`` gives the partner's credit limits as modulo counters
(8-bit header and 12-bit data fields, one data credit is 16 bytes) with an
infinite flag per field. ``infinite[5:0]`` holds the flags of PH, PD, NPH,
NPD, CplH and CplD, from bit 0 up. The block sends a TLP only when the
credits it has consumed plus the TLP's need do not pass the limit in modulo
arithmetic, or the field is infinite. The consumed credits restart from
zero while ``link_up_i[p]`` is low, so after link up the block sends within
the partner's new initial limits.

``link_fc_return_o.init`` pulses for one cycle with the initial
advertisement whenever a port enters the normal state with its link up,
including the end of block reset. In other cycles ``count`` holds the
credits released in that cycle. A zero field in the initial advertisement
means infinite.

.. list-table::
   :header-rows: 1

   * - Field
     - Initial credits
     - Receive buffer
   * - PH / PD
     - 64 / 448
     - 64 headers, 256 beats of 32 bytes
   * - NPH / NPD
     - 32 / infinite
     - 32 headers, payload discarded
   * - CplH / CplD
     - 32 / 224
     - 32 headers, 128 beats of 32 bytes

The data credits are below 16 bytes times the buffer size because every TLP
starts a new 32-byte beat. With N headers and D data credits the worst case
needs (D + N) / 2 beats, which is exactly the buffer size for both classes.

Credits of a queued TLP are released when it leaves the receive queue.
Completions leave their queue in any order and release their credits as
they leave, apart from the header credits held back as "Ports without
credits" states.
Credits of every TLP consumed without being queued (a dropped TLP, a
message handled on receipt, or the payload of a non-posted request that is
answered with UR) are released at its last beat. A TLP that arrives beyond
the advertised credits is a receiver overflow.

Supported TLPs
--------------

The block handles the TLP types and message codes that cocotbext-pcie's TLP
module defines. TLP prefixes are malformed.

.. list-table::
   :header-rows: 1

   * - Received from a device
     - Outcome
   * - MemWr (3 and 4 DW)
     - Routed (see Inbound routing)
   * - MemRd (3 and 4 DW)
     - Routed; completed by the block or by a peer
   * - Cpl, CplD
     - Matched to an outstanding CPU tag or peer read, otherwise dropped
       as unexpected
   * - MemRdLk, IORd, IOWr, CfgRd0/1, CfgWr0/1, FetchAdd, Swap, CAS
     - Unsupported Request
   * - CplLk, CplDLk
     - Dropped as unexpected
   * - Msg ERR_COR, ERR_NONFATAL, ERR_FATAL
     - Logged as errors of the port
   * - Msg ASSERT_INTx, DEASSERT_INTx
     - Update the port's INTx state, in order behind the port's writes
   * - Msg PTM Request (code 0x52, local routing)
     - Answered with a PTM Response or ResponseD while PTM is enabled on
       the port, otherwise counted and discarded (see Precision Time
       Measurement)
   * - Msg or MsgD PTM Response (code 0x53)
     - Counted in ``PTM_RESP_RECEIVED`` and discarded
   * - Other message codes of the module
     - Discarded
   * - Anything else
     - Unsupported Request (a non-posted one) or dropped and logged

A received message is handled by its code, and its routing field (the low
three bits of fmt/type) is not checked, apart from the reserved values 6
and 7, which make it malformed. The exception is the PTM Request, which is
one only with fmt/type 0x34. A message with code 0x52 and another fmt/type
is discarded like the other message codes.

Receive checks
--------------

A TLP is committed to its queue only at its last beat, after every check.
The checks, in order of precedence, are:

.. list-table::
   :header-rows: 1

   * - Error
     - Condition
   * - Receiver overflow
     - The TLP exceeds the credits advertised
   * - Malformed
     - Payload length differs from the dwords received, payload over the
       port's maximum payload size (128, 256 or 512 bytes), a memory
       request crossing 4 KB, a read whose Length field is over 128 dwords
       (512 bytes), a reserved format or
       type, a TLP prefix, or a traffic class other than 0
   * - Poisoned
     - EP set, with or without payload
   * - Source validation
     - A request or message whose requester bus is outside the port's
       secondary to subordinate range, while source validation is enabled

A posted TLP in error is dropped and logged. A non-posted one is logged and
answered with an Unsupported Request completion. A completion in error is
dropped and logged. A TLP with a prefix, or with a reserved format and
type, has no requester or class that the block can trust. It is dropped and
logged as malformed (or as a receiver overflow), and never answered. It
counts against the non-posted header credits, which return at its last
beat.

Inbound routing
---------------

Requests are decoded in this order:

1. MSI window (``MSI_BASE``, ``MSI_PAGES``): the write goes to the doorbell.
   Only 1-DW memory writes are allowed; others are Unsupported Requests.
2. The ingress port's own memory or prefetchable window: treated as an
   unpermitted peer access.
3. Another port's memory or prefetchable window (the lowest port index wins
   where windows overlap): a peer access, checked against the CAM.
4. Host window (``HOST_BASE`` to ``HOST_LIMIT``, 4 KB pages): host memory.
5. Anything else is an Unsupported Request.

While a port's Bus Master Enable is clear every request from it is an
Unsupported Request. Another port's memory or prefetchable window is open
for peer requests while that port's Memory Space Enable is set and the
window's base is not above its limit. An address in a closed window is
decoded as if no peer window held it. A CAM permit whose egress port has
Memory Space Enable clear is answered as an Unsupported Request (a write is
dropped and logged, a read gets UR). The ingress port's own windows are
matched whatever its own Memory Space Enable. The memory window decodes
32-bit addresses only.

Host interleave
~~~~~~~~~~~~~~~

The host physical address is the TLP address. With page = address[47:12]
and C the number of channels:

* channel = page mod C
* channel address = (page div C) x 4096 + address[11:0]

Peer windows and the CAM
~~~~~~~~~~~~~~~~~~~~~~~~

A CAM entry holds a requester ID and mask, a 4 KB-aligned base and an
inclusive limit page, an egress port, a read permit and a write permit. The
lowest-index valid entry whose masked requester ID and page match decides.
Its permit for the access type allows or denies the access, and the TLP
goes to the entry's egress port. An access that no entry matches, that is
denied, or that targets the ingress port's own window never reaches a peer.
It is logged as a CAM denial. A posted one is dropped, and a non-posted
one is answered with Unsupported Request. Software writes shadow entries
and then commits them. Every TLP is decided by either the whole old table
or the whole new one. The commit status reads busy until every TLP looked
up under the previous table has left the receive queues.

Peer requests and their completions are forwarded unchanged and never
split, so software must give ports that exchange peer traffic the same
maximum payload size.

Completions
~~~~~~~~~~~

A completion whose requester ID is the root port's own ID (bus
``PRI_BUS``, device = port number, function 0) goes to the CPU path. One
whose requester bus is inside another port's secondary to subordinate range
goes to that port, but only if it matches an open peer read from that port
(requester ID and tag) whose target is the completion's ingress port.
Anything else is an unexpected completion, which is dropped and logged.
Completions are never checked by completer ID, so a completion that carries
completer ID 0:0.0 completes normally.

Host memory masters
-------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Use
   * - AWID
     - Ingress port number
   * - ARID
     - {port, read slot}
   * - AWADDR
     - Channel address of the first enabled byte (of the first dword when no
       byte of it is enabled). W starts at that byte's lane
   * - ARADDR
     - Channel address of the first byte, rounded down to 32 bytes
   * - AxBURST, AxSIZE, AxLEN
     - INCR, 32 bytes, beats covered minus one
   * - WSTRB
     - The TLP's byte enables on the bytes it writes
   * - AxCACHE
     - 0010 (normal, non-cacheable, non-bufferable), so that every B
       response comes from the final destination, which the write fences
       rely on
   * - AxPROT, AxQOS, AxLOCK
     - Zero

One posted write becomes one AXI write. One host read becomes one AXI read
of at most 512 bytes on one channel. A zero-length read (Length 1, byte
enables 0) is read as one beat and completed with one dword (byte count 1).
RREADY and BREADY are low while the block is in reset and are never dropped
after it (see Reset for the cycle in which they rise). Every SLVERR or DECERR B
counts once as ``ErrAxiB`` on its port, without a header. Error Bs that
arrive together are reported one a cycle, the first 3 cycles after its B. A
posted write has nobody to answer, so its B error is only logged. A read
with SLVERR or DECERR on any R beat is logged once as ``ErrAxiR`` on its
requester's port, also when that port leaves normal while the beats arrive,
and the read ends with a Completer Abort completion for its bytes unless
its port has been flushed.

MSI doorbell
------------

Each MSI (a 1-DW memory write into the MSI window) becomes one 32-bit AXI
write: AWADDR = ``DOORBELL_BASE`` plus the write's offset in the MSI window,
WDATA = the MSI dword, WSTRB = 0xF, AWUSER = the requester ID. Each MSI is
also recorded in the event log, with the MSI's port and the low 16 bits of
WDATA as its detail. A SLVERR or DECERR B of the doorbell is logged as
``ErrAxiB`` (9), without a header, on the MSI's port.

Ordering
--------

These rules hold for every root port p, for the traffic that p receives.

* Within p, no later request or completion passes a posted write, unless
  Relaxed Ordering allows it. ID-based ordering is carried but not used to
  reorder.
* Posted writes of p always pass stalled reads and completions of p.
* A strictly ordered write (RO clear) of p to host channel c becomes
  visible (AW issued) only after every earlier write of p to every other
  destination has completed: a host write at its B, an MSI at its B, a peer
  write when it is queued at the egress port. Writes of p to the same
  channel keep their order through the same AXI ID. An RO write does not
  wait, but a later strictly ordered write still waits for it.
* An MSI of p is issued only after every earlier write of p has its B,
  so one MSI of p is outstanding at a time. INTx messages of p take effect
  under the same rule.
* A host read of p is issued only after every earlier write of p has its
  B, on every channel.
* A completion of p without RO waits for every earlier posted write of p
  to complete. A completion with RO waits only until they are issued.
* At most 127 writes of p to one host channel are issued and still
  waiting for their B. A further write to that channel waits until one of
  them completes. At most 4 MSIs of all ports wait for their doorbell B.

At each egress port q, TLPs from every source are kept in arrival order.
A read or completion sent to q never passes a posted write that was queued
for q before it (a completion with RO set is exempt). The transmit unit
sends the oldest eligible TLP that has credits, so a posted write passes
an older read or completion only while that one lacks credits.

A read or completion keeps its place however many posted writes pass it
while it waits for credits. Once the credits it needs show at
``link_fc_limit_i[q]``, no TLP that joined q's queues after it starts
before it. Ahead of it go the older TLPs of q and what the transmit unit
has already started: up to 4 beats queued for the link and the rest of the
TLP that the unit is reading out. With no older TLP waiting, it starts on
``link_tx_o[q]`` after at most 19 further beats taken by the link on q
(4 queued beats and the rest of a 16-beat TLP).
A read and a completion that have both waited while more than 1,024 later
TLPs joined q's queues may leave in either order.

Posted fan-in into a port therefore delays its reads and completions by a
bounded amount. Take a host read completion (ready when the last R beat of
its read has been accepted) or a CPU request to port q (a read ready at its
AR handshake, a write at the later of its AW handshake and its last W
handshake), while other ports send peer writes to q at any rate.
If q's partner grants the credits the TLP needs, ``link_tx_ready_i[q]`` is
high in at least half of the cycles and every ``WRR_WEIGHT`` is at its
reset value, the TLP starts on ``link_tx_o[q]`` within 360 cycles (1 us)
of being ready. Once it has joined q's egress queue it starts after at most
72 further beats have been taken by the link on q, whatever the weights.

Each egress port queues up to 16 posted, 8 non-posted and 16 completion
TLPs, with 2 KB of posted, 1 KB of non-posted and 1 KB of completion
payload. A host read is queued as one completion entry with all its data,
however many completions it is split into on the link. A TLP that does
not fit waits at its source. For a TLP that port p received, what it holds
back there is as follows.

* A completion for q's requester (a peer completion) keeps its place among
  p's completions. p's later completions, to the CPU and to every peer
  port, wait behind it. p's posted writes and requests pass it, to every
  port, and so do p's host reads.
* A posted write or a request for q holds every later TLP of p that the
  rules above keep behind it, and also p's later peer writes, requests and
  completions for other ports, because they share p's push to the egress
  queues.

When q's partner withholds the credits, the waiting TLP leaves only when q
is contained by the egress stall, which raises ``link_disable_o[q]`` 2 to
4 cycles after the class has waited ``EGRESS_STALL_LIMIT`` cycles. From
then on q's queues take every TLP and drop it, so the TLPs held behind it
move on. A host read completion for q that does not fit holds, until
then, the later host read completions of its memory channel for every
port.

Order that is free: traffic of different ingress ports has no order with
respect to each other, except that writes to one channel from different
ports are ordered by the channel's arbiter in an unspecified way, and the
completion of host reads returning on different channels may be sent in
any order once each is eligible.

Completions sent to a device
----------------------------

Read data from host memory returns to the requester as CplD TLPs. Every
completion but the last ends on a 64-byte boundary and carries at most the
port's maximum payload size. Only the first completion is shortened to
reach a boundary: unless it is also the last, it ends at the last 64-byte
boundary that is at most the maximum payload size after its start. Byte
count and lower address follow the PCIe rules. The completer ID is the root
port's own ID.

A UR completion that the block makes carries the request's byte count: the
bytes from the first to the last enabled byte for a memory read (1 for a
one-dword read with no byte enabled), the operand size for an AtomicOp (4 x
Length for FetchAdd and Swap, 2 x Length for CAS), and 4 for any other
request. Its lower address is address bits 6:2 and the first enabled byte
for a memory read, and 0 otherwise.

Errors and containment
----------------------

Every error is classified per port and type, counted (saturating) and
recorded in a first-error header log until software clears the status. The
register map gives the status, mask, counter and log registers.

Containment triggers are the errors found by a TLP's last beat, each with
an enable per port: malformed, receiver overflow, poisoned, source
validation failure, ERR_NONFATAL and ERR_FATAL. Surprise link down and
egress stall (no TLP sent for ``EGRESS_STALL_LIMIT`` cycles while TLPs
wait) are triggers too. The defaults are malformed, overflow, ERR_FATAL and
egress stall. Routing outcomes (UR, CAM denial, unexpected completion) are
logged and answered but never contain a port.

When port q is contained:

* ``link_disable_o[q]`` is asserted within 4 cycles of the triggering TLP's
  last beat.
* The triggering TLP and everything received after it are discarded.
  Nothing of the discarded traffic reaches an AXI port or a peer.
* Posted TLPs that q committed before the trigger drain normally. Each
  reaches its AXI port, the doorbell or its peer exactly once, in the order
  and under the fences of the Ordering section. Requests and completions
  that q committed before the trigger are discarded without a log entry,
  because no completion can be returned to q and q's own outstanding
  requests are answered as below.
* Every request outstanding to q is answered within 1 us: CPU requests get
  error responses, peer reads of other ports that target q get UR
  completions for their remaining bytes, and non-posted requests of other
  ports that are queued for q get UR completions, also while they wait
  behind fenced writes. Such a queued request is then skipped when it
  reaches the head of its queue. The 1 us holds while the requester's link
  grants completion credits.
* The port moves from normal to contained to drained. It is drained once
  every request to or from it is closed: every CPU request to q is
  answered, every peer read that targets q or was opened by q is closed,
  every queued request of another port for q is answered (including one
  that was still being routed at the flush, and every peer read for q
  that its route pipeline took before the first drained cycle), every peer
  write of another port routed to q while q was normal has reached q's
  egress queues and been discarded, q's posted TLPs committed before the
  trigger have been issued, and q's egress queues are empty. q's receive
  completion queue must also have every completion header credit back,
  which can take up to 256 cycles after its last completion left.
  There is no fixed drain time.
* Software releases a drained port and ``link_disable_o[q]`` drops in the
  next cycle. The release is written in the first access cycle of its
  ``CONTAIN_RELEASE`` transfer, so ``link_disable_o[q]`` is first low in
  the cycle in which PREADY is high. If ``link_up_i[q]`` is high when the
  release is written, the port is normal in that next cycle and a CPU
  request to q is accepted from then on. Otherwise it returns to normal at
  link up. A release written in any other state is ignored. The link layer
  is not expected to keep the link up while ``link_disable_o[q]`` is
  asserted.

While q is not normal, traffic of other ports to q is handled as follows.
None of it is logged as an error.

* TLPs already in q's egress queues at the trigger (peer requests, peer and
  host read completions, CPU requests, synthesized completions) are
  discarded, and so is every TLP that reaches q's egress queues later. A
  peer write to q counts as completed for its port's fences when it is
  discarded.
* A non-posted request of another port p routed to q, whether queued before
  the trigger or received later, gets a UR completion on p. Its byte count
  is the request's byte count and its lower address follows the PCIe rules
  for the request's address and first byte enables.
* A peer read of p that is open to q is closed with one UR completion whose
  byte count is the number of bytes not yet sent and whose lower address is
  that of the first byte not yet sent.
* The completer ID of every such UR completion is p's root port ID, as for
  every completion the block sends to a device.
* A CPU request to q is answered at once (SLVERR, with all-ones data for
  reads).
* A peer write of another port p is routed to q in one cycle, when p's
  route pipeline writes its decision back. A write routed while q is not
  normal is discarded at p. It counts as completed for p's fences at once,
  is not logged, and is never sent to q, also after q is released. A write
  routed while q is normal keeps q from becoming drained until it has
  reached q's egress queues and been discarded there.
* A peer read of another port p is decided in the same cycle as a peer
  write, when p's route pipeline writes its route back. A read routed while
  q is not normal gets a UR completion on p as above and is never sent to
  q, also after q is normal again. A read routed while q is normal is sent
  to q, unless q leaves normal before the read is issued to it, in which
  case it is answered as a queued request.

For these rules q is not normal from the first cycle in which
``link_disable_o[q]`` is high, or at a surprise link down from the cycle
after the first cycle with ``link_up_i[q]`` low. It stays not normal up to
and including the cycle in which the release is written (the last cycle
with ``link_disable_o[q]`` high). A write routed in the cycle of the flush
or in the cycle of the release is therefore discarded, and one routed in
the cycle after a release written with the link up is sent. The same holds
for a read, which gets a UR or is sent. A port
released with its link down, or back from a surprise link down, is normal
from the cycle after the first cycle in which it is drained with
``link_up_i[q]`` high.

When p has no other route in progress, a peer write or read is routed 3
cycles after its first beat on ``link_rx_i[p]``, or 2 cycles after it when
p's last CAM decision (same requester ID, 4 KB page and access type, under
the current table) applies. Routes of p are decided in arrival order, one a
cycle, so a request that waits for the CAM or behind earlier routes is
routed later.

For example, let q come back from a surprise link down, or from a release
written while its link was down, drained by the first cycle U with
``link_up_i[q]`` high, so that q is normal from cycle U+1. A peer read of p
with no other route in progress then gets a UR if its first beat on
``link_rx_i[p]`` is in cycle U-3 or earlier and is sent to q if it is in
cycle U-2 or later. When p's last CAM decision applies, the
boundary moves one cycle later (UR up to U-2, sent from U-1). After a
release written in cycle R with ``link_up_i[q]`` high, the read is sent
if it is routed in cycle R+1 or later, that is, if its first beat is in
cycle R-2 or later (R-1 with the last CAM decision).

Egress stall is timed per class. The timer of a class restarts whenever
the last beat of a TLP of that class is taken by the link, or the class has
nothing queued, so a partner that withholds non-posted credits while it
still takes posted writes is found. A class that has waited
``EGRESS_STALL_LIMIT`` cycles is reported as a stall, and with the trigger
enabled ``link_disable_o`` rises 2 to 4 cycles later.

The timer runs also while the limit is zero, and the limit is a threshold on
the whole wait. A non-zero limit written while a class waits is therefore
met at once when the class has already waited as long, however long that is,
and otherwise when the wait reaches it. A class is reported at most once per
wait, so writing the limit again after a report, or setting it to zero and
back, reports nothing more. A write of zero under a wait holds the report
until a non-zero limit is written. A wait ends, and its count with it, when
the last beat of a TLP of the class is taken in the cycle of the write, or
when the port leaves normal state.

When a peer read is closed early (containment or link down of its target
or of its requester, or a timeout), any of its completions still queued at
the requester's egress port are cancelled, however long they wait there.
A read closed by its target or by a timeout gets one completion (UR for
containment or link down, Completer Abort for a timeout) that covers every
byte not yet sent, and the requester sees no data of that read after it.
Each completion of the read either reaches the requester whole or is not
sent at all, also when the transmit unit took it in the cycles around the
closure. The closing completion covers exactly the bytes not sent. Its byte
count is that of the last completion sent less the bytes that completion
carried (the read's byte count when none was sent), and its lower address
is that of the first byte not sent, so the requester gets each byte of the
read once, as data or within the closing completion. A
read whose last completion was taken from the target but had not reached
the requester's egress queue when the target was flushed is closed in the
same way. A read closed by a flush of its requester gets no completion.
Every completion of it that the block holds at that flush is dropped and
never sent, also when it moves on after the requester is normal again. A
completion that was still in the target's receive queue is logged as
unexpected on the target's port when it leaves that queue. One that had
already left it is dropped without a log entry.

After any early closure, the read's requester ID, tag and target are
quarantined for one timeout period. A late completion that matches them is
dropped as unexpected, and a new peer read that matches them is answered
with a Completer Abort. A matching completion whose last beat the target's
port received before the quarantine ended is dropped as unexpected
whenever it reaches the head of the target's receive queue, also after the
quarantine has ended and after a new read with the same requester ID, tag
and target has opened. Such a new read gets only its own completions. A
completion of the old read can be taken as data of a later read only when
its last beat reaches the target's port after the quarantine has ended,
that is, when the device sends it more than one timeout period after the
closure. Each completion dropped in this way is logged as unexpected on the
target's port.

The quarantine ends at a 250 ns tick. The ticks fall in the cycles that
are a positive multiple of 90 cycles after the cycle in which the cycle
counter reads 0 after reset, and a counter load does not move them. Let C be the cycle in which the read is
closed. At a flush of its requester or its target, C is the first cycle in
which that port is not normal (the first cycle with ``link_disable_o``
high, or the cycle after the first cycle with ``link_up_i`` low). At a
timeout, C is the cycle in which the read is answered as timed out, which
is the cycle after its expiry tick or a later one ("Timeouts and
timestamps"). The quarantine ends at the first tick in cycle
C + 90 x ``CPL_TIMEOUT`` or later, which is that cycle itself when C is a
tick. A completion was received before the quarantine ended when its last
beat is on the target's ``link_rx_i`` in the cycle of that tick or earlier.
One whose last beat is in the next cycle or later is checked like any other
completion. A new peer read reaches the read slots a variable number of
cycles after its first beat, so for a new read of the quarantined triple
the boundary is not given in cycles at the ports.

Each port keeps one quarantine record per read slot. A record stays in use
after its quarantine until every completion that was received before the
end of the quarantine has left the target's receive queue. A new peer read that
needs a slot while every free slot of its port holds a record in use is
parked with the port's peer reads (see "Ports without credits") and takes a
slot once a record is released or a slot without one is freed. The port's
later requests, host reads included, do not wait for it. A read refused by a
record, a peer read to a target that is not normal and a host read do not
wait for a record. They wait, as any read does, only while every slot of
the port is in use.

Surprise link down runs the same flush without ``link_disable_o``. The
port enters down, moves to drained under the same rule as a contained
port, and returns to normal when the link is up, without a release. With
the link down trigger enabled, the port is contained instead and waits for
release.

Ports without credits
---------------------

A port q is stuck for a class when its partner grants none of the header
or data credits that the TLP at the head of that class needs. The TLPs of
that class then wait at q, and so do the TLPs of the table below. Each of
these waits ends in the first cycle in which q is not normal, from which
every TLP for q is discarded and every request to q is answered as under
"Errors and containment". The other rules of this document apply to a
released TLP from that cycle on. The TLPs of the last column meet the
bounds of "Ordering" and "CPU requests" while q is stuck.

Let S be the last cycle in which the withheld class of q had nothing
queued or sent the last beat of a TLP. With the egress stall trigger of q
enabled and ``EGRESS_STALL_LIMIT`` non-zero and not written since cycle S,
q is not normal from cycle S + ``EGRESS_STALL_LIMIT`` + 4 at the latest.
When a non-zero limit L is written after cycle S in a transfer whose PREADY
is high in cycle W, and not written again, q is not normal from the later of
cycles S + L + 4 and W + 4 at the latest.
There is no such bound when the trigger is disabled, when the limit is
zero, or when the partner grants credits for at least one TLP of the class
in every ``EGRESS_STALL_LIMIT`` cycles.

Below, p is any other port, and a TLP of p is one that p received.

.. list-table::
   :header-rows: 1
   :widths: 16 52 32

   * - Credits withheld at q
     - Waits until q is not normal
     - Does not wait
   * - Posted (PH or PD)
     - * q's posted TLPs (peer writes, MMIO writes and PTM answers), and
         every request and completion queued at q after one of them, apart
         from completions with RO.
       * Every later TLP of a port p after a posted write of p that waits
         for room in q's posted queue, as the Ordering rules require. A CPU
         read of p and a peer read of another port to p can therefore wait
         for p's completion.
       * CPU reads and configuration requests to q, which keep behind
         older MMIO writes to q, and later CPU requests with the same AXI
         IDs. Once 4 reads to q wait in this way, AR holds the next read to
         q and every read after it, and W is held for every port while the
         posted write buffer is full (see "CPU requests").
       * Everything of the completion row, because q's completions wait
         behind its posted TLPs.
     - TLPs that are not sent to q, of a port that has no posted write to
       q waiting, apart from the holds of the completion row.
   * - Non-posted (NPH or NPD)
     - * q's non-posted TLPs: CPU reads and configuration requests, and
         peer reads of other ports.
       * Later non-posted requests of a port p to q, after a peer read of
         p that waits for room in q's non-posted queue. A port parks up to
         16 such reads and sends them to q in their order.
       * Peer reads of p that need a read slot while every slot of p
         without a quarantine record in use holds a peer read to q. They
         are parked as well and wait for a slot. When only reads to q
         hold those slots, q's containment closes them and leaves a record
         in each, so the first slot is free for them when a record is
         released, one timeout period or more later (see "Errors and
         containment").
       * Every later non-posted request of p, host reads and peer reads to
         other ports included, behind a peer read of p that arrives while
         16 peer reads of p are parked and that can neither be sent nor
         parked. When the parked reads wait for read slots, this wait
         lasts until one of them has its slot and leaves (third item).
       * Later CPU requests with the same AXI IDs as requests to q. AR or
         AW holds a request to q, and every later request on that channel,
         while q's queue of reads or of configuration writes is full (see
         "CPU requests").
     - Posted TLPs and completions to and from every port, q included.
       Host reads of every port and peer reads of p to other ports, apart
       from the holds of the third and fourth items.
   * - Completion (CplH or CplD)
     - * q's completions: host read data for q's device, peer completions
         for q's reads and completions that the block synthesizes for q.
       * Later completions of a port p for q's requesters, after a
         completion of p to one of q's requesters that waits for room in
         q's completion queue. These include every later completion with
         its transaction ID and every later completion of the same read.
       * Every later completion of p while the completions of p that wait
         for q, and for other ports stuck at the same time, fill p's
         receive completion queue (32 completions or 128 beats of
         payload). Completions that pass them return their credits as
         they leave, so they count only while they are queued.
       * Every later completion of p once 254 completions of p have been
         committed since the oldest completion of p that waits for q. The
         queue numbers its completions modulo 256, and it holds back
         completion header credits before a number could be in use twice.
         No credit is held back before 224 have been committed.
     - Posted and non-posted TLPs of every port, q included. Other
       completions received by p, also while another port is stuck at
       the same time and p holds completions for it. CPU requests to
       every port.

In every case the CAM commit status can stay busy until q is not normal,
because TLPs routed under the old table wait in the receive queues, and a
contained port is not drained while a completion it owes to q waits. A
peer read that needs a read slot while every free slot of its port holds a
quarantine record waits, with the later requests of its port, as long as
the target's completions that the record waits for are held.

Timeouts and timestamps
-----------------------

Completion timeouts of CPU requests and peer reads are programmed in 250 ns
ticks from 50 us to 64 ms. A request's timeout runs from the cycle in which
its first beat moves on the egress link. The request expires at a tick
that is more than the programmed time and at most the programmed time plus
0.5 us after that cycle. Its port's expiry cycle is the cycle after that
tick.

A completion is received by a port when its first beat is on the port's
``link_rx_i`` and it passes the receive checks, so that it is queued. A
completion of the request that its port receives in or before the expiry
cycle completes its request, however long it then waits in the block (behind
posted writes of its port and their B responses, behind other completions,
or behind TLPs for a port whose partner withholds credits). A request for
which its port has received no completion by the expiry cycle is answered
as timed out by the second tick after the expiry, so within 1 us of the
programmed time. A completion of the request that the port receives after
the expiry cycle completes the request if it is checked before that answer,
and is dropped as unexpected otherwise. Which of the two happens is not
specified.

A peer read whose completions received by the expiry cycle carry only part
of its bytes gets those completions, and then one Completer Abort for the
bytes still owed. The Completer Abort follows the last of them, once each
has been checked (at the head of the port's receive queue). A 128-byte piece
of a CPU read is one request, so a piece with only part of its data
received by the expiry cycle is answered as timed out once that part has
reached the CPU path.

Until the port starts to send it, the same period bounds the request's
wait, from its tag grant for a CPU request (a few cycles after its AR or AW
handshake while a tag is free) and from its read slot's allocation for a
peer read. A request still waiting at that bound is withdrawn and
answered as at a timeout (SLVERR for a CPU request, Completer Abort for a
peer read). A withdrawn request is never sent and uses no credits, and it
is answered also when its port never gets credits and its egress stall
trigger is disabled. A request that the port starts to send in the cycle of
its bound is sent, and its timeout runs from its first beat. A timeout
either way is logged as ``ErrCplTimeout`` (8) on the requester's port, with
the request's header for a CPU request and without a header for a peer
read. A peer read's timeout is logged also when its requester is flushed
before its Completer Abort is sent, and then no completion is sent.

Timestamps count cycles from reset. The counter reads 0 in the cycle that
begins with the second rising edge of ``clk_i`` after ``rst_ni`` rises, and
adds one at every edge after it. The nanosecond value read over APB is
floor(cycles x 25 / 9) exactly.

Event log
---------

The block records MSIs, errors, containments and releases in an event log
that software reads over APB (``registers.rst``). Every entry carries the
cycle count of the cycle in which its event happened, and its nanosecond
value follows the rule above. Each event source keeps one waiting event of
its own, so events of different sources in the same cycle are all kept.

.. list-table::
   :header-rows: 1

   * - Source
     - Events
     - Timestamp (cycle count of)
   * - Errors of port p, one source per port
     - One entry per error type reported for p in a cycle
     - The cycle in which the error's ERR_STATUS bit is first set, two
       cycles after the unit's report. The receive unit reports in the
       cycle after the TLP's last beat at ``link_rx_i``, so an error found
       by the receive checks, and an error message, is stamped three
       cycles after that beat
   * - State of port p, one source per port
     - Containment (entering contained) and release
     - The first cycle in which ``link_disable_o[p]`` is high (containment)
       or low again (release)
   * - MSI doorbell
     - One entry per MSI
     - The cycle after the doorbell path accepts the MSI, which is the
       cycle in which its AW is first offered when the doorbell AW channel
       is not stalled

The log loses no event while its RAM has room, with one exception: a
source that raises an event while its previous one still waits loses the
new one, which is flagged and counted (every error type counts). While the
RAM has room, a waiting source has its next entry written within
2 x ``NumPorts`` + 1 cycles (17 in the large build, 5 in the small), so a
source whose events each make one entry and come at least that many cycles
apart loses none.

Entries of one source are logged in the order of their events, with the
error types of one cycle in ascending type order. Entries of different
sources can be interleaved in any order.

Precision Time Measurement
--------------------------

The block is the PTM Root of its hierarchy, and every root port is a PTM
Responder on its link (PCI Express Base Specification, section "Precision
Time Measurement (PTM)"). A device on port p sends a PTM Request, and the
port answers with a PTM ResponseD that carries the PTM Master Time, or with a
PTM Response without data while it has no complete dialog to report. The
block never sends a PTM Request. PTM is enabled per port by ``PTM_CTRL``
bit 0 (ENABLE), which is clear after reset (Registers, section "Precision
Time Measurement"). The Type 1 header has no PTM capability, so software
finds and enables the responder through the register map only.

The master time base is the cycle counter of "Timeouts and timestamps" in
nanoseconds:

   ns(c) = floor(c x 25 / 9) modulo 2^64

where c is the counter value of a cycle. After a load through ``CYCLE_LO``
the counter reads the written value in the cycle in which PREADY of that
write is high (two cycles after its setup cycle) and counts on from it, and
ns follows the loaded value.

Messages
~~~~~~~~

Every PTM message is one beat with ``sop`` and ``eop`` set. Header dwords
use the layout of "TLP stream". In dword 1 the requester ID is in
[31:16] (bus [31:24], device [23:19], function [18:16]), the tag in [15:8]
and the message code in [7:0].

.. list-table::
   :header-rows: 1
   :widths: 14 12 8 8 26 18 14

   * - Message
     - fmt/type
     - Length
     - Code
     - Dword 1
     - Dwords 2 and 3
     - Payload
   * - PTM Request (received)
     - 0x34 (Msg, local)
     - reserved, not checked
     - 0x52
     - the device's requester ID and tag, neither checked
     - ignored
     - none
   * - PTM Response (sent)
     - 0x34 (Msg, local)
     - 0
     - 0x53
     - requester ID = the root port's own ID (bus ``PRI_BUS``, device p,
       function 0), tag 0
     - zero
     - none, ``dw_valid`` 0x00
   * - PTM ResponseD (sent)
     - 0x74 (MsgD, local)
     - 1
     - 0x53
     - as the Response
     - dword 2 = master time [63:32], dword 3 = master time [31:0]
     - one dword, propagation delay [31:0], ``dw_valid`` 0x01

In what the block sends, TC, attributes, TD and EP are zero, and so is every
other field of dword 0. The payload dword is in the link's byte order, as
the header fields are: data[7:0] holds bits 31:24 of the propagation delay,
data[15:8] bits 23:16, data[23:16] bits 15:8 and data[31:24] bits 7:0. A
delay of 0x00000123 therefore appears as data[31:0] = 0x23010000. The rest
of the data bus is don't care.

A PTM Request is a TLP with fmt/type 0x34 and code 0x52. It goes through
the receive checks like any other TLP and is handled at its last beat,
where its credits are released. Bus Master Enable has no effect on it.
Its Length field is reserved, as in every message without data (PCI
Express Base Specification, section "Message Request Rules"), so the
receive checks ignore it and a Request with a non-zero Length is answered
like any other.

Timestamps
~~~~~~~~~~

The reference points of a dialog are taken at the TLP stream:

* c2 is the counter value in the cycle in which the Request's beat is at
  ``link_rx_i[p]``.
* c3 is the counter value in the cycle in which the start beat of the
  Response (or ResponseD) moves at ``link_tx_o[p]``, with ``valid`` and
  ``link_tx_ready_i[p]`` both high.

The port corrects them to its pins with its two delay registers (unsigned
nanoseconds). The receive delay is subtracted and the transmit delay added,
both modulo 2^64:

* t2 = ns(c2) - ``PTM_RX_DELAY``
* t3 = ns(c3) + ``PTM_TX_DELAY``

A dialog is complete when its Response has left and the port has stored
its t3 with its t2 as the last pair (``PTM_LAST_T2``, ``PTM_LAST_T3``). The
port's context is valid when a dialog has completed since the last
invalidation (see below). Reset leaves every context invalid.

The delay registers are meant to be written while ENABLE is clear. For a
write whose PREADY is in cycle E, while ENABLE is set:

* t2 uses the new ``PTM_RX_DELAY`` when the Request's beat is in cycle
  E + 8 or later, and the old one when the Response's start beat moved
  before cycle E. Otherwise either value is used.
* t3 uses the new ``PTM_TX_DELAY`` when the Response's start beat is in
  cycle E + 8 or later, and the old one when the port's next answer after
  this one started before cycle E. Otherwise either value is used.

Whichever value was used, the t2 sent in a ResponseD and the t2 stored for
that dialog are the same number.

Dialogs
~~~~~~~

Each port keeps one dialog context. Below, an answer is a Response or a
ResponseD. A Request that passes every receive
check while the port is normal and ENABLE is set becomes the port's pending
Request. Once its t2 is known, and no earlier Response of the port is
queued or still has its t3 to be stored, the port forms its answer and
pushes it into its egress posted queue:

* If the context is valid, the answer is a ResponseD. Its master time is t2
  of the Request it answers. Its propagation delay is t3 - t2 of the last
  pair stored, taken modulo 2^64 and saturated at 0xFFFFFFFF. Because the
  push waits for the previous t3, the last pair stored is always that of
  the Response the port sent just before this one.
* If the context is invalid, the answer is a Response without data. The
  first answer after reset and after every invalidation is therefore a
  Response without data.

Every answer, with or without data, has its t3 stored when it leaves, as
long as no invalidation comes first. A port that answers Request 1 with a
Response (at c3 = x) and then Request 2 with a ResponseD sends, as the
ResponseD's payload, t3(x) - t2(Request 1), and as its master time,
t2(Request 2).

A port holds one pending Request. A Request that arrives while an older one
is still pending (not yet pushed) replaces it. The older one is counted as
replaced and is never answered, and the answer that follows carries the
newer Request's t2. Two Requests of a port whose beats are up to 4 cycles
apart always give one answer, for the second. Beats 32 or more
cycles apart on an idle port (defined below) give one answer each. Between
the two, either outcome is allowed.

The answer is a posted TLP of the port and follows the egress rules of
"Ordering" as a posted write queued at its push does. It is counted with the
port's posted TLPs, so a read or completion queued after it never passes it
(a completion with RO set is exempt), no later posted TLP passes it, and it
passes no posted TLP queued before it. It needs one posted header credit, and a
ResponseD also one posted data credit. A port has at most one answer in its
egress queue. Once pushed, an answer leaves unless the port is flushed. An
answer that waits for posted credits holds the posted class's egress stall
timer like any other posted TLP.

Latency. A port is idle for a Request when its egress queues are empty, no
beat is offered at ``link_tx_o[p]``, no Request of the port is pending, and
the port's previous answer, if any, started 64 or more cycles before the
Request's beat. On an idle port whose partner grants the posted credits and
holds ``link_tx_ready_i[p]`` high, the answer's start beat moves within 32
cycles of the Request's beat (c3 - c2 <= 32). This holds also when every
port receives a Request in the same cycle while sample reads and the event
log use the nanosecond converter.

Invalidation
~~~~~~~~~~~~

These events invalidate a port's context:

* the port leaving normal (containment or surprise link down, with its
  flush),
* ENABLE of the port being cleared,
* a load of the cycle counter (a ``CYCLE_LO`` write), which invalidates
  every port.

At an invalidation the pending Request, if any, is dropped and counted as
discarded, and the context becomes invalid. A c2 or c3 taken before the
invalidation is never used after it, so no answer and no stored pair mixes
values from both sides of it. An answer already in the egress queue still
leaves (with the values it was formed with), unless the invalidation is a
flush, which discards it as every queued TLP of the port. Its t3 is not
stored. A new answer is pushed only after that one has left or been
flushed, and it is a Response without data.

The deciding cycles are listed below. X is the event's cycle. On a port that
was idle for the Request, a Request whose beat is 40 or more cycles before X
has been answered before the event. Between that and the boundary in the
table, the Request is either answered or dropped and counted as discarded,
and an answer pushed after the event is a Response without data.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Event
     - Cycle X
     - Requests whose beats come later
   * - ENABLE cleared
     - PREADY of the write
     - A beat in X + 8 or later is counted and discarded and never answered.
   * - ENABLE set
     - PREADY of the write
     - A beat in X + 8 or later is handled as enabled. A beat before X - 8
       is counted and discarded. Between, either.
   * - Counter load
     - PREADY of the ``CYCLE_LO`` write (first cycle with the loaded value)
     - Exact: a beat in X or later is handled in the new base. A beat in
       X - 1 or earlier is answered only with values in the old base, or is
       dropped and counted as discarded. No stored pair has its t2 and t3
       in different bases. An answer formed before the load can still
       leave after it, with the values it was formed with, and its t3 is
       not stored.
   * - Containment
     - first cycle with ``link_disable_o[p]`` high
     - No beat in X or later is answered. When a TLP triggered the
       containment, no beat after that TLP's last beat is answered either,
       and neither is the TLP itself if it is a Request.
   * - Surprise link down
     - first cycle with ``link_up_i[p]`` low
     - No beat in X or later is answered.

At a flush the egress queue is discarded, with one exception that holds for
every TLP: with the link up, a start beat offered at ``link_tx_o[p]`` in
the flush cycle stays until it moves, so that answer is sent. At a surprise
link down an offered beat is withdrawn in the cycle after the first cycle
with ``link_up_i[p]`` low and never offered again.

The first answer that a port pushes after an invalidation is a Response
without data. As observed at the link, the first answer to a Request whose
beat is after the table's boundary is a Response without data. After a
counter load, the first dialog to complete has both its Request's beat and
its answer's start beat in cycle X or later.

Discarded messages
~~~~~~~~~~~~~~~~~~

A PTM Request is counted (``PTM_REQUESTS``) and discarded without an answer
when ENABLE is clear, when it fails a receive check, or when it is a
containment trigger. A Request in error is logged and, if its trigger is
enabled, contains the port, like any posted TLP in error. A discarded
Request neither replaces the pending Request nor changes the context. A
Request whose last beat the receive unit does not take (see "TLP stream")
is neither counted nor answered.

A PTM Response or ResponseD received by the root (a Msg or MsgD with code
0x53) is counted in ``PTM_RESP_RECEIVED`` at its last beat, whether or not
it passes the receive checks and whatever ENABLE is, and is discarded. It
has no effect on the port's dialogs. One in error is also logged.

Counters
~~~~~~~~

Each port counts, in 16 bits saturating at 0xFFFF:

.. list-table::
   :header-rows: 1

   * - Register
     - Counts
   * - ``PTM_REQUESTS``
     - every PTM Request whose last beat the receive unit took
   * - ``PTM_RESPONSES``
     - every answer pushed into the egress queue, with or without data,
       counted at the push (also one that is later flushed)
   * - ``PTM_REPLACED``
     - pending Requests replaced by a newer one
   * - ``PTM_DISCARDED``
     - Requests discarded by the receive side (ENABLE clear, receive
       check, trigger), dropped as stale or dropped at an invalidation
   * - ``PTM_RESP_RECEIVED``
     - PTM Responses and ResponseDs received

Every Request counted in ``PTM_REQUESTS`` ends up in exactly one of
``PTM_RESPONSES``, ``PTM_REPLACED`` and ``PTM_DISCARDED``, or is the pending
one. Hence, while none of the four has saturated since reset and no Request
beat has arrived at the port in the 8 cycles before the first read and up
to the last:

   REQUESTS = RESPONSES + REPLACED + DISCARDED + PENDING

where PENDING is ``PTM_STATUS`` bit 1, read with the counters and unchanged
from the first read to the last. A write to any of the counters clears that
counter only, and the invariant then holds for counts that were all cleared
while the port was quiet in this sense.

Always true
~~~~~~~~~~~

Whatever the cycles of events around a dialog:

* A ResponseD's master time is exactly t2 of the Request it answers, and its
  payload is exactly t3 - t2 (saturated) of the answer the port sent just
  before it, with no invalidation between that answer's push and its own.
* A Request that is discarded or replaced never gets an answer.
* A port never has two answers in its egress queue, and its answers leave
  in the order of their Requests.
* After any invalidation, the port's next answer pushed is a Response
  without data.
* ``PTM_LAST_T2`` and ``PTM_LAST_T3`` always hold one dialog's pair, both
  taken in one counter base.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two ports write the same host address
     - Order free. Each write is atomic per AXI burst.
   * - CAM commit while a lookup is in flight
     - The lookup uses either the whole old table or the whole new one.
   * - A commit written while the commit status is busy
     - Ignored.
   * - A completion and its timeout in the same cycle
     - The completion wins, and so does every completion that the port
       received by the expiry cycle, however long it waits in the block.
   * - Containment of q while a peer read to q is split
     - The read's requester gets one UR completion for the bytes not yet
       sent, and nothing after it.
   * - An MSI and writes of the same port on several channels
     - The MSI waits for every B.
   * - A peer write routed in the cycle of its target's flush or release
     - Discarded at its sender, never sent to the target.
   * - The link goes down while a transmit beat waits for ready
     - The beat is withdrawn in the next cycle and never offered again.
   * - Two PTM Requests of a port with beats up to 4 cycles apart
     - The first is replaced and never answered. One answer follows, with
       the second Request's t2.
   * - A PTM Request in the cycles around a cycle-counter load
     - A beat in the first cycle with the loaded value, or later, is
       handled in the new base. An earlier beat is answered in the old base
       or dropped and counted as discarded. The first answer to a Request
       after the load is a Response without data.

CPU requests
------------

The slave decodes each request by its start address, the ECAM window
first. Where bus ranges or windows of several ports overlap, the lowest
port wins. A master abort sends nothing and answers OKAY, with all ones for
a read, and a write is dropped.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Address
     - Condition
     - Outcome
   * - ECAM window
     - more than one beat, or AxSIZE above 4 bytes
     - SLVERR, all ones for reads
   * - ECAM, bus 0
     - device below ``NumPorts``, function 0
     - That root port's Type 1 header (``registers.rst``)
   * - ECAM, bus 0
     - any other device or function
     - Master abort
   * - ECAM, secondary bus of port p
     - device 0
     - CfgRd0 or CfgWr0 to port p
   * - ECAM, secondary bus of port p
     - device other than 0
     - Master abort
   * - ECAM, above the secondary bus of port p up to its subordinate bus
     -
     - CfgRd1 or CfgWr1 to port p
   * - ECAM, bus in no port's range
     -
     - Master abort
   * - Memory window (below 4 GB) or prefetchable window of port p, while
       its Memory Space Enable is set and its base is not above its limit
     - FIXED or WRAP burst of more than one beat, or a burst crossing 4 KB
     - SLVERR, all ones for reads
   * - Memory or prefetchable window of port p, as above
     - any other burst
     - MemRd or MemWr to port p
   * - Anything else
     -
     - DECERR, all ones for reads

A request that would be sent to a port that is not normal is answered with
SLVERR, as below.

An MMIO write is cut into MemWr TLPs at every boundary aligned to the port's
maximum payload size and wherever its strobes would break the PCIe byte
enable rules, so partial enables appear only in a TLP's first and last
dword, and a 1-DW TLP may carry any non-zero enables. A burst narrower than
32 bytes gives one TLP a beat. Dwords without strobes send nothing. A read
asks only for the bytes its burst covers. A memory request takes a 4 DW
header only at or above 4 GB.

Each root port has its own CPU tags (32, or 16 in the small build), a queue
of four AXI reads waiting for tags and a queue of two configuration writes
waiting for tags. A read is cut at 128-byte boundaries and every piece takes
its own tag, so a port holds 32 single-dword reads in flight, and every port
can do so at once. Posted MMIO writes take no tag and are never held behind
a read that waits for one.

The AR and AW channels are shared by all ports. A request to port p is held
there only for the state of p itself:

* AR holds a read to p while the read queue of p is full, which happens only
  while every tag of p is in use, the oldest read in the queue waits for
  an older posted write to p (see below), or a request to p waits for room
  in the egress queue of p (see Requests to a port without room), and
  while p has 36 reads (20 in the small build) accepted and not yet
  answered. The read that waits in the AR register is not among them, so
  while none is answered AR takes 37 reads to p (21 in the small build)
  before it holds.
* AW holds a configuration write to p while two configuration writes to p
  wait for tags, for older posted writes to p or for room in the egress
  queue of p, and while p has 34 configuration writes (18 in the small
  build) accepted and not yet answered. The write that waits in the AW
  register is not among them.

A device that never answers therefore delays only requests to its own port
and requests with the same AXI ID as one of its requests, for up to one
timeout period. The channels are also held for reasons that involve no
port. AR holds while 16 reads answered without a TLP (decode errors, master
aborts, root port headers, requests to a port that is not normal) wait for
R, or while a root port header read waits for its bus. With R not taken, AR
takes 21 one-beat reads of this kind: 16 wait, 4 R beats are queued at the
slave's output and one read waits in the AR register. AW and W hold while
32 writes that hold no tag wait for B, or while the posted write buffer is
full. With B not taken, AW takes 35 such writes and W the data of 34: 32
wait, 2 B responses are queued at the output and one write waits in the AW
register.

The posted write buffer keeps the W data of MMIO writes to every port until
their TLPs have joined their egress queues. It holds 16 W beats and 4 TLPs
cut from them. A beat stays until every TLP with data in it has left, and
beats are given back in W order. A beat without enabled bytes holds no TLP.
A TLP that does not fit its egress queue waits in the buffer, and TLPs of
other ports pass it. A TLP counts from the W handshake of its last beat, or
from the next beat of its write when it ends in lane 7 of a beat that is not
the last of its write. W takes no beat while 4 TLPs are held or 16 beats
are in the buffer, for writes to every port, and takes the next beat at the
latest in the cycle after a TLP leaves (with 16 beats, after every TLP of the
oldest beat has left). AW is held too once three accepted writes wait for W.
A write without any enabled byte sends no TLP, but takes one of the 4 places
until the older TLPs of its port have left. Take one-beat writes to a port p
whose posted queue is empty and whose partner grants no posted credits. The
queue takes the first 16, the buffer holds the next 4, and W holds the beat
of the 21st. The W of every later write to any port waits for p's credits.
A read of another port q waits only when the order rule below puts it
behind a write to q whose W is held in this way.

R and B are returned in order per AXI ID and independent across IDs.

Requests to a port without room
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read or configuration request to port p that does not fit the
non-posted egress queue of p, for example because the partner of p grants
no non-posted credits and the queue holds 8 TLPs, waits in the CPU path
with its tag. At most one such request waits per port, and requests to
other ports pass it. Behind it wait:

* the later reads and configuration writes to p, in the read queue of p
  (four reads) and its configuration write queue (two writes), in order;
* the R or B of every later request with the same AXI ID as a waiting
  request to p, because R and B keep their order per ID (the request itself
  is sent);
* once one of those queues of p is full, AR for a read to p or AW for a
  configuration write to p, and with it every later request on that
  channel to any port.

Posted MMIO writes to p pass a waiting read or configuration request of
p. A posted MMIO write that does not fit the posted egress queue of p waits
in the posted write buffer as described above, and only a full buffer
holds W for other ports. A read or configuration write to p that waits
behind such a write fills the queues of p in the same way.

The wait ends when the credits return, or when p leaves normal, at the
latest when the egress stall limit contains it (see Errors and
containment). When p leaves normal, every request to p that is queued or
waiting is answered at once, as below. Requests to other ports that did not queue behind p on
AR, AW or an AXI ID start at their port within the 360 cycles of the
posted fan-in rule (see Ordering). Take reads of at most 128 bytes to a
port p whose non-posted egress queue is empty and whose partner grants no
non-posted credits. The queue takes the first 8, the ninth waits in the CPU
path, the next four wait in the read queue of p, and a fourteenth waits in
the AR register and holds AR for reads to every port. A longer read needs
one egress queue entry for each 128-byte piece.

Requests to one port keep the PCIe order behind posted writes. A read (MMIO
or configuration) or a configuration write to port p joins the egress queue
of p only after every TLP of every posted MMIO write to p that the slave
accepted before it. Requests are ordered by the cycle of their address
handshake:

* writes among themselves by AW, which is also the order of their W data;
* a write is older than a read when its AW handshake is in an earlier cycle
  than the read's AR handshake. A write and a read accepted in the same
  cycle count the read as the older.

A read to p that is accepted behind a posted write to p therefore also waits
for that write's W beats. Posted MMIO writes are never held by this rule and
pass reads and configuration writes of their port that wait for it or for
tags. Requests to other ports are not held by it.

While a port is not normal, every queued and new CPU request to it is
answered at once without a tag (SLVERR, with all-ones data for reads).
When a 128-byte piece of a CPU read times out, its beats return SLVERR
with all-ones data, and the other beats of a longer read carry their data.
The piece's tag value is quarantined for one more timeout period while its
slot is reused with a fresh value. A completion that the port receives in
the expiry cycle or earlier completes the piece normally however long it
waits in the block, as "Timeouts and timestamps" states, and so can one
received later while the piece still waits to be answered. Otherwise a
completion after the expiry is unexpected.

Completion errors of CPU requests are logged on the port of the request and
counted:

.. list-table::
   :header-rows: 1

   * - Event
     - Error type
     - Logged header
     - AXI answer
   * - Completion status UR or a reserved status (3, 5, 6 or 7), or CRS to
       a memory read
     - ``ErrCplUr`` (17)
     - the completion's
     - SLVERR with all ones for MMIO, OKAY for configuration (with all ones
       for a read)
   * - Completion status CA
     - ``ErrCplAbort`` (16)
     - the completion's
     - SLVERR, all ones for reads
   * - Completion timeout
     - ``ErrCplTimeout`` (8)
     - the request's four header dwords as sent, tag included
     - SLVERR, all ones for reads
   * - Completion for no waiting request
     - ``ErrUnexpCpl`` (7)
     - the completion's
     - none

A configuration completion with status CRS is answered OKAY (with all ones
for a read) and is not logged. CRS is defined for configuration requests
only, so CRS to a memory read is handled as UR. A Cpl without data and with status SC to a memory
read is dropped as unexpected, and the read then times out. A completion's
byte count is not checked against its request.
