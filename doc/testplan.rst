Top-level test plan
===================

The top-level testbench checks the block at its ports against a reference
model that was written from ``interface.rst`` and ``registers.rst`` alone.
Expected values come from the model, never from the design. Each test is a
task in ``dv/tests`` that ``tb_top`` runs by name (``+test=NAME``,
``+seed=N``, ``+max_cycles=N``, ``+verbose`` to print every TLP sent, and
``+trace`` to print every TLP at both sides of each link port with the
cycle of its beats, and every change of link up and link disable).
A test ends with ``TEST PASSED`` as its last
line, or with ``$error`` and ``$fatal``. A cycle watchdog fails a test that
does not finish. ``dv/tests/list.txt`` lists every run with its build and
seed, and marks known issues.

Property proofs of the egress order, the write fence, the read slots, the
CPU tags, the peer CAM gate and the containment gate (``make formal``) are
described in ``formal.rst``.

Environment
-----------

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Role
   * - Link model, one per root port
     - ``dv/tb/cal_link_bfm.sv``
     - Sends TLPs within the credits that the port advertises, paced at
       the Gen4 x4 rate (21.9 bytes a cycle with 8 bytes of framing per
       TLP, about 20 bytes a cycle of payload for 256-byte writes). Drives
       the partner credit limits (finite, infinite or frozen), stalls TX
       ready, takes the link down and up, drops the link while link
       disable is asserted, and can send malformed, poisoned and
       over-credit TLPs. Records every TLP that leaves the port.
   * - Host memory model, one per channel
     - ``dv/tb/cal_axi_mem_model.sv``
     - Byte-accurate sparse memory with AR-to-R and last-W-to-B latencies,
       reordering of R and B across IDs, random READY stalls, held AWREADY
       and SLVERR or DECERR on chosen pages, in R on every beat or on one
       chosen beat.
   * - Doorbell model
     - ``dv/tb/cal_doorbell_model.sv``
     - Records every MSI (address, data, AWUSER) in arrival order and
       answers B after a set latency, with a response that a test can
       choose for each B.
   * - APB and CPU masters
     - ``dv/tb/cal_apb_master.sv``, ``dv/tb/cal_cpu_master.sv``
     - Register access tasks. The CPU master also issues AR and AW with W
       without waiting, and records every R beat and B with its cycle.
   * - Reference model
     - ``dv/ref/cal_ref_pkg.sv``
     - Receive checks, decode order, host interleave with plain ``/`` and
       ``%``, MSI window, peer windows, CAM lookup (lowest index wins),
       expected AXI write from a posted TLP, MSI doorbell write, completion
       split at the 64-byte RCB, timestamp ``floor(cycles x 25 / 9)``.
       It decodes the same APB writes that the tests send to the block.
   * - Scoreboard and ordering checker
     - ``dv/ref/cal_scoreboard_pkg.sv``
     - Checks every AXI write (channel, AWID, address, beats, data,
       strobes), every MSI, every TLP that leaves a port and every host
       read. Checks the ordering rules at the moment a transfer becomes
       visible (see below). Error counters and the first-error log of
       every port are read over APB and compared with the errors that the
       model expects.
   * - Golden headers
     - ``dv/scripts/gen_golden_tlp.py``, ``dv/tests/cases/golden_tlp.hex``
     - Headers packed by cocotbext-pcie, one per supported TLP kind, read
       by ``test_golden_tlp`` and compared with the testbench's own packing.

The ordering checker works per ingress port on the send order of its TLPs:

* When the AW of a strictly ordered write appears on channel c, every
  earlier write of the port to any other channel or to the doorbell must
  already have its B.
* When an MSI appears at the doorbell (AW), or a host read appears (AR),
  every earlier write of the port must have its B.
* At an egress port, a read or completion without RO must not pass a
  posted TLP from the same source that was queued before it, and posted
  TLPs of one source keep their order.

Peer writes complete when they are queued at the egress port, which is not
visible at the ports, so the checker leaves them out of the first two rules.

CPU requests follow the same rule at the egress queue, in the order of
their AXI address handshakes (interface specification, CPU requests). The
unit test ``tb_outb`` checks it before the egress queue. Its order monitor
takes, at the AR or AW handshake of every read or configuration write to
port p, the number of posted dwords that writes to p accepted in earlier
cycles will send, and fails when the request's first TLP is pushed before
that many MemWr dwords to p have been. The monitor runs in the random MMIO
phase and in a phase of 16 rounds over all ports. Each round holds the W
beats of a 256-byte write while two reads of its data and a configuration
read to the same port wait, and checks that a read to the next port is
answered meanwhile. It then sends a write with a configuration write and a
read right behind it. The phase checks 96 requests (review case R6-7).
The egress model of ``tb_outb`` reports a stalled start beat as not
fitting in about half of its stalled cycles, so the CPU path hands such
beats back and pushes other ports' TLPs past them (R6-9). A phase of
``tb_outb`` has one port take no non-posted TLP while three MMIO reads, a
configuration read and a configuration write to it wait, and sends 40
requests to the other ports one at a time, each of which must be answered
within 220 cycles. The credits then return, and in a second round the port
goes down and every request to it must be answered within 360 cycles
(R6-10).

Checks made at the end of every test:

* every expected AXI write, MSI, read and outgoing TLP was seen;
* every credit that the link model consumed has been returned;
* the error counters, status and first-error log of every port match the
  model (types 16 and 17 have no outcome in the specification and are not
  compared);
* no interface accepts a transfer or drives a valid during reset.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 32 30 20

   * - Test
     - Stimulus
     - Checks and cover points
     - Review case
   * - ``test_posted_smoke``
     - APB set-up (host window, Type 1 bus numbers and command register
       through the per-port alias), one 64-byte write from port 0.
     - The write on the expected channel and channel address, data and
       strobes. Credits returned, empty error log.
     -
   * - ``test_posted_random``
     - 200 writes per port, random length (1 to 512 bytes), alignment,
       byte enables and RO, 30% AWREADY and WREADY stalls, random B
       latency with reordering across IDs.
     - Every write, strict-order rule at each AW. Cover: every channel,
       one-beat and 17-beat bursts, first and last byte enables.
     -
   * - ``test_msi``
     - Eight rounds per port of one write on every channel, then an MSI.
       Channels answer B at different latencies.
     - MSI address, data and AWUSER. Each MSI appears only after every B
       of its port.
     - MSI queued behind writes on all six channels
   * - ``test_unclaimed``
     - Writes and reads outside every window, non-1-DW accesses to the MSI
       window, requests with Bus Master Enable clear.
     - UR completions for reads, dropped writes, error counts and logs.
     -
   * - ``test_host_read``
     - 16 reads per port of 4 to 512 bytes over all channels with
       reordered R.
     - AR after every earlier B of the port, CplD split at 64-byte
       boundaries, byte count, lower address and data from the model's
       memory.
     - DR-3 (reads of one port on every channel)
   * - ``test_errors``
     - Malformed (length, MPS, 4 KB crossing, TC), poisoned, source-invalid
       and unexpected TLPs, error messages; 300 poisoned writes followed by
       good ones; a malformed TLP with containment enabled followed by
       traffic, release and new traffic; a receiver overflow with AWREADY
       held.
     - Error counts and logs, UR for non-posted errors, credits returned
       after the dropped run, link disable within 4 cycles of the trigger's
       last beat, nothing sent behind the trigger reaches AXI, drained
       state, initial credits after release.
     - DR-7
   * - ``test_reset_mid_traffic``
     - Block reset while every port streams writes, asserted in a cycle in
       which a W beat waits for WREADY, with every model reset.
     - APB read in the first cycle after reset ends returns the ID, initial
       credits are advertised again, traffic after reset is correct.
     -
   * - ``test_seq_write_throughput``
     - Large build. Every port sends 384 strictly ordered 256-byte
       sequential writes, buffers 1 MB apart, B after 64 cycles.
     - Each port's drained rate from its 64th to its last B against 95% of
       the link's offered rate. The figures are printed.
     - Budget of the sequential write target
   * - ``test_peer``
     - CAM entries for a permitted range, a lower-index deny over a
       higher-index permit, a write-only entry, an unmatched window and the
       ingress port's own window. A forwarded peer read is answered by the
       target, and the completion is sent twice.
     - Forwarded TLPs unchanged at the target port, CAM denial logs, UR
       for denied reads, the completion forwarded to the requester once
       and the second one logged as unexpected.
     -
   * - ``test_latency_p2p``
     - Unloaded CAM-hit posted writes of one dword and 256 bytes, each to a
       new page.
     - Cycles from the last beat in to the first beat out, at most 10. The
       figures are printed.
     - DR-9
   * - ``test_cam_commit_inflight``
     - A stream of 200 one-dword peer writes; the permitting entry is
       rewritten to deny and committed mid-stream.
     - Every write is forwarded or denied as a whole; once one is denied,
       no later one is forwarded; the commit status clears; everything
       after the commit is denied.
     - CAM entry rewritten during a lookup
   * - ``test_p2p_small_writes``
     - Every port streams 400 one-dword peer writes into one page of the
       next port's window.
     - Each egress port's rate from its 64th to its last TLP against 95% of
       the offered link rate (4 bytes of payload, a 3-DW header and 8 bytes
       of framing per TLP). The review case asks for link rate and gives no
       figure, so the test uses the margin of the sequential write target.
       The decision cache missing after a commit is covered by
       ``test_cam_commit_inflight``, whose stream stays on four pages.
     - DR-11
   * - ``test_timestamp``
     - Counter sampled free running and after loads at word boundaries and
       random 64-bit values; one MSI per port.
     - Nanoseconds equal ``floor(cycles x 25 / 9)``; MSI events in the
       event log with timestamps that follow the same rule.
     -
   * - ``test_rx_credit_fill``
     - AW held on every channel while port 0 sends 144-byte writes until
       its posted credits run out, then AW released.
     - The link spent every credit it was given; every write lands with
       its data; every credit comes back.
     - R2-2
   * - ``test_golden_tlp``
     - Reads the golden header file; LTR messages from every port.
     - Every testbench header equals its golden line; messages are
       consumed and their credits returned.
     -
   * - ``test_cpu_reset``
     - Reset only.
     - CPU slave ready and response valids stay low.
     -
   * - ``test_cpu_mmio``
     - ECAM base set over APB, peer windows and memory space enable set
       through the Type 1 alias. Three single-beat CPU writes per port with
       full, inner and two-byte strobes, then reads of one, two and four
       beats, each with its own AXI ID. The link model acts as the device,
       keeps a memory image and answers every memory read with completions
       split at each 64-byte boundary.
     - B is OKAY. Each posted MemWr at its port in order with header
       dword 0, requester ID (the root port's own ID), byte enables,
       address and payload as the strobes give (tag not compared). Every
       request is a memory read inside the port's windows. R data, RRESP
       and RLAST of every beat against the device image.
     - DR-4
   * - ``test_cpl_timeout``
     - CPL_TIMEOUT written below the minimum, then set to 200 and 347
       ticks. A CPU read to a device that never answers, then a read after
       the device answers again.
     - The register clamps to 200. SLVERR with all-ones data, exactly
       once, no earlier than the programmed time after the AR handshake
       and within 1 us after the MemRd left the port. The read after the
       timeouts returns OKAY. The error log is not compared.
     - DR-1 (completion timeout)
   * - ``test_intx``
     - One 128-byte write per channel with B latencies of 200 to 400
       cycles, then ASSERT_INTA from the last port; the same with
       DEASSERT_INTA.
     - ``intx_o[0]`` changes only after every earlier write of the port
       has its B. The INTX register shows the port's state.
     - DR-6, DR-8
   * - ``test_contain_fenced_reads``
     - Every other port opens two peer reads to the last port, then queues
       host writes that AW holds and four peer reads to it behind them. A
       malformed TLP contains the last port.
     - Link disable within 4 cycles of the trigger's last beat. Every
       read, open or fenced, gets one UR for its bytes within 360 cycles of
       the trigger. Drained, release, and the fenced writes and a host read
       behind them complete once AW is released.
     - DR-10
   * - ``test_contain_drained_time``
     - As ``test_contain_fenced_reads`` under the worst load: 16 CPU reads
       of 512 bytes hold every outbound tag of the silent port, and every
       read slot of every other port is used by peer reads to it, open or
       fenced.
     - Every UR and every SLVERR within 360 cycles of the trigger. The
       trigger-to-drained time (``PORT_STATE`` polled over APB) and the
       last answer are printed.
     - DR-10
   * - ``test_contain_split_read``
     - A 512-byte peer read answered in 128-byte completions. Two reach the
       requester, the third is held at the target behind a host write with
       AW held, then the target sends a malformed TLP and the fourth.
     - The requester gets one UR for 256 bytes within 360 cycles of the
       trigger and nothing after it. The held write lands once.
     - DR-5
   * - ``test_contain_queued_cpl``
     - The requester's transmit is paced at the link rate with 2 KB of
       host read data queued when the first 256 bytes of a 512-byte peer
       read arrive, then the target is contained.
     - No completion of the read leaves after the trigger, one UR covers
       every byte not sent, within 360 cycles of the trigger.
     - R2-5
   * - ``test_contain_route_read``
     - Peer reads of port 0 for the last port around the last port's
       malformed trigger, one containment and release per round. First
       one read reaches port 0's route in each cycle from 6 before to 6
       after the trigger. Then a stream of 2, 8 or 16 reads, one a cycle,
       starts at the trigger, and one more read follows the stream 0 to 7
       cycles after its last, around the drained decision. In the large
       build every round runs again with reads to a page of port 3's
       window whose CAM entry (ahead of the window's own) names the last
       port as egress. The small build has no third port, so it runs only
       the first half.
     - Each read gets exactly one UR for its 64 bytes and leaves no port
       once the link disable is up. For every read that the route took
       before the port was drained, the error unit takes its UR before the
       port is drained. The flush, the route take, the hand-off and the
       drained state are sampled inside the design. ``PORT_STATE`` is
       polled over APB and must not read drained before the state inside
       the design does.
     - R3-2, R6-4
   * - ``test_contain_cpl_cut``
     - The last port's device reads 512 bytes of host memory, and its link
       goes down with the trigger enabled 0 to 9 cycles after the first
       beat of a completion is taken by its egress queue (seen inside the
       design). Port 0 then sends a 128-byte peer write to it and a
       strictly ordered host write.
     - In every round the host write gets its AW within 2,000 cycles, the
       port is drained within the drained bound, and the peer write never
       leaves it.
     - R4-1
   * - ``test_contain_fenced_write``
     - Port 0's strictly ordered host write waits with AW held. The last
       port is contained (link down with the trigger enabled, then a
       malformed TLP), and port 0 then sends a peer write to it, which
       waits behind the host write. AW is released after 600 cycles.
     - The peer write is routed after the flush, so the contained port may
       drain while it waits, and the test then releases the port at once.
       The peer write never leaves it, before or after the release.
     - R4-2, R5-2
   * - ``test_contain_last_cpl_held``
     - A 512-byte peer read answered in 128-byte completions. Three reach
       the requester, then the requester's partner withholds completion
       credits while the fourth arrives. The target's link goes down with
       its trigger disabled, and the credits come back 200 cycles later.
     - The requester gets the read's 512 bytes exactly once: the held
       completion, or one UR for its bytes.
     - R4-3
   * - ``test_contain_last_cpl_flush``
     - A 64-byte peer read of port 0 to the last port, answered in one
       completion. The target's link goes down with its trigger disabled
       0 to 24 cycles after the completion's last beat, one offset a round,
       so that the flush meets the completion before its slot check, after
       its acceptance and before its push, or after its push.
     - The requester gets the 64 bytes or one UR for them in every round,
       and both outcomes are seen.
     - R4-3
   * - ``test_contain_return_read``
     - The last port is flushed by link down with its trigger disabled and
       reads drained, then its link comes up in cycle U. Port 0 sends a
       one-dword peer read to it whose only beat is on ``link_rx_i`` 6
       cycles before to 4 cycles after U, one offset per flush. Each offset
       runs cold (a page that port 0 has not looked up before) and warm
       (the page of a read that port 0 sent 20 cycles earlier).
     - The port is normal from U+1, and a read is decided when its route
       writes back, 3 cycles after its first beat, or 2 for a warm read. A
       read routed in U+1 or later reaches the target and is completed by
       its device. An earlier one gets one UR and never reaches the target.
       The scoreboard predicts the same outcome for every offset.
     - R6-2
   * - ``test_contain_ur_bytes``
     - Three 512-byte peer reads of port 0 to the last port, answered by
       the test in 64-byte completions interleaved across the reads. Port
       0's partner withholds completion credits, so 16 completions fill its
       egress queue and the rest wait at the target. The credits come back
       and the target is contained by a malformed TLP or flushed by link
       down 0 to 79 cycles later, in 160 rounds. A round's reads may wait
       up to one timeout period for read slots, which the quarantine
       records of earlier rounds hold.
     - Each read gets the device's completions for the start of its bytes,
       each exactly once, in order and with its data, so no byte arrives
       twice. Each completion carries the byte count of the bytes not yet
       received. Then at most one UR follows, a Cpl without data whose byte
       count is the bytes not received and whose lower address is that of
       the first of them, and nothing after it. At least one read is closed
       after some of its data was sent.
     - R6-1
   * - ``test_contain_tx_hold``
     - Port 0 streams 256-byte peer writes into the last port, whose TX
       ready is low in 70% of cycles. The last port is contained 12 times
       during the stream, by a malformed TLP and by link down in turn, and
       released each time.
     - A beat offered when ready is low holds until it moves while the
       link is up, also at the flush (link model and
       ``tx_link_handshake``), and no beat is offered in the cycle after one
       with the link down (link model and ``tx_link_down_withdraws``). At
       least one round flushes while a beat waits for ready (seen inside
       the design).
     - R4-4
   * - ``test_contain_egress_push``
     - The last port's TX ready is held low while its device sends six
       512-byte host reads and 24 one-dword reads outside every window, so
       its completion queue fills and read data and URs wait for it. The
       port is then contained by a malformed TLP or link down, in four
       rounds, drained and released.
     - In every round a read data push and a synthesized completion that
       wait in the cycle before the flush may only be withdrawn in the
       flush cycle (``egr_drd_handshake`` and ``egr_syn_handshake``). At
       least one round flushes while each of them waits (seen inside the
       design), and the port drains and returns to normal each time.
     - R6-5
   * - ``test_peer_requester_flush``
     - Port 0 reads 128 bytes of port 1, whose completion waits in its
       receive queue behind a host write of port 1 with AW held. Port 0 is
       flushed (link down, or a malformed TLP and a release), and then
       reads again with the same tag and address, inside the quarantine
       and, in other rounds, after it, where port 1 answers with new data
       before AW is released.
     - Inside the quarantine the new read never reaches port 1 and gets one
       Completer Abort for 128 bytes. After it, port 0 gets exactly the new
       data. The old completion never leaves port 0.
     -
   * - ``test_contain_write_after_drain``
     - The last port is contained (link following link disable, or kept
       up) or its link goes down, and drains. Port 0 then sends a peer
       write to it behind a host write with AW held, and the port is
       released. With the link kept up, a one-dword peer write starts on
       port 0's link in the cycle after the release is written.
     - The write routed while the port was drained never leaves it. Peer
       writes routed after the release leave it once, and port 0's later
       strictly ordered host write is issued.
     -
   * - ``test_tx_link_down_hold``
     - The last port's link layer keeps TX ready low while 256-byte peer
       writes are offered and for the whole time its link is down. First a
       malformed TLP contains the port with its link kept up. Then the
       link goes down with the first beat or a later beat held, with the
       link-down trigger off and on, and comes back.
     - With only link disable high, the held beat stays offered for 200
       cycles. After link up, the first beat offered has sop and a header,
       no beat of a TLP offered before the flush appears, and none of
       those TLPs leaves. The link model accepts a fall of valid without
       ready only while the link is down.
     -
   * - ``test_peer_late_cpl``
     - Port 0's partner withholds completion credits. Port 0 reads 64 bytes
       of host memory and 128 bytes of port 1, whose device sends the first
       64 bytes and then nothing. After the timeout and a further period,
       port 0 reads port 1 again with the same tag, and the device answers
       it in full. The credits come back after about two timeout periods.
     - The stale first completion never reaches port 0. The first read gets
       one Completer Abort for 128 bytes, the second its completion, the
       host read one completion, in that order for the reused tag.
     - R3-1
   * - ``test_peer_stale_cpl``
     - ``CPL_TIMEOUT`` of 200. Port 0 reads 64 bytes of port 1, which does
       not answer, and the read ends in a Completer Abort. Halfway through
       the quarantine port 0's partner stops granting completion credits,
       six 256-byte reads of port 0 to port 1 are answered in 64-byte
       completions, which fill port 0's egress queue, and port 1's device
       then sends the late answer to the first read. Past the quarantine
       (one timeout period and 1 us after the abort) port 0 reads the same
       64 bytes with the same requester ID and tag. Port 1 answers with new
       data once a new transmit record shows the read, because the first
       read's record has the same header, and the credits come back.
     - The late completion is still in port 1's receive queue when the new
       read is sent (port 1's completion credits have not all come back).
       It is dropped and logged once as unexpected on port 1. The new read
       gets exactly one completion, with its own data, and nothing of the
       first read's. The filling reads get all their bytes.
     -
   * - ``test_quarantine_end``
     - ``CPL_TIMEOUT`` of 300. Port 0 reads 64 bytes of port 1 eight times,
       1,500 cycles apart and with different tags, and port 1 does not
       answer. From each Completer Abort the test takes the closing tick C
       and the end of the quarantine E = C + 90 x 300. Port 1's device then
       sends the late answer to the read with its last beat in one of the
       cycles E - 4 to E + 3, one round per cycle. Nothing waits ahead of it
       in port 1's receive queue, and port 0 reads the same 64 bytes again
       with the same tag once port 1's completion credits are all back.
       Eight more rounds (reads 2,500 cycles apart) do the same while port
       0's partner withholds completion credits, with six 256-byte reads of
       port 0 answered ahead of the late completion as in
       ``test_peer_stale_cpl``, and the credits come back after the new read
       has been answered. Port 1 answers the new read with new data once a
       new transmit record shows it.
     - The late completion's last beat is in the cycle intended. In the
       held rounds the completion ahead of it has not left port 1's receive
       queue when the new read reaches port 1. The new read gets exactly
       one completion and no abort. It carries the new data, except in the
       held rounds with the last beat in E + 1 or later, where the late
       completion is the new read's data. Each round logs exactly one
       unexpected completion on port 1, the first-error log holds its
       header, and port 0 logs none.
     - R6-6
   * - ``test_contain_tag_reuse``
     - Port 0 reads 256 bytes of the last port, the test answers the first
       128, and a malformed write contains the last port, so the read
       closes with a UR. Port 0 then sends new reads with the same
       requester ID and tag, one at a time, each after the previous one
       is answered: a host read, a read of an unclaimed address, a peer
       read of port 1 (large build), a peer read of the contained port,
       then, after the release, a peer read of it inside the quarantine
       and one after the quarantine, which the port's device answers.
     - The old read gets 128 bytes and one UR for the other 128 within
       360 cycles, and nothing after the UR. Each new read gets exactly
       its own outcome, with the bytes it asked for: host data, a UR, the
       peer's data, a UR, a Completer Abort and the target's data. The
       scoreboard expects every one of these completions and still fails a
       completion of the closed read that leaves after its UR.
     - R6-13
   * - ``test_egress_stall_np``
     - ``EGRESS_STALL_LIMIT`` of 200. The target's partner withholds
       non-posted credits while peer writes to it flow, with four peer
       reads waiting. Then a partner withholds posted credits while the
       target's relaxed-order host read completions flow.
     - Containment with cause egress stall no earlier than the limit after
       the blocked TLP's last beat and at most 16 cycles later (forwarding
       and link disable). The other class sent TLPs in the meantime. The
       waiting reads get UR within 360 cycles.
     - R2-3
   * - ``test_egress_stall_enable``
     - ``EGRESS_STALL_LIMIT`` of zero while the target's partner withholds
       non-posted credits and a peer read waits. The limit is written to
       200 after 1,000 cycles of the wait, and in a second round to 600
       after 300 cycles.
     - Containment with cause egress stall at most 4 cycles after the
       PREADY cycle of the first write, and after the second write no
       earlier than 600 cycles after the read's last beat and at most 16
       cycles later. The read gets UR within 360 cycles.
     - R6-18
   * - ``test_contain_release_random``
     - One port is contained and released once per trigger (malformed,
       overflow, poisoned, source validation, ERR_NONFATAL, ERR_FATAL, link
       down, egress stall) and flushed once by link down without its
       trigger, while every other port sends host writes and reads, peer
       writes and reads and MSIs. In half the rounds the link stays up, the
       port is released with its link up and a CPU read to it is issued in
       the cycle after the release.
     - Every TLP of every other port once and unchanged, every read
       completed once, the contained port's posted TLPs ahead of the trigger
       once, nothing behind it. Link disable delay, cause, drained state,
       OKAY for the read after release, normal at link up after the flush
       without release. Credits and error logs after each round.
     -
   * - ``test_mixed_random``
     - Rounds of traffic on every port at once. Each port sends host writes
       (1 to 512 bytes, random alignment and RO) and host reads, peer writes
       and reads under a random CAM program (requester ID masks, read and
       write permits, deny rules ahead of open ones, the port's own
       window, unmatched pages), MSIs, INTx messages, ERR_COR and
       ERR_NONFATAL messages, and poisoned, source validation and
       unclaimed requests. A CPU thread issues MMIO reads and writes to
       every port, configuration reads and writes (Type 0 and Type 1) to
       the devices, and reads and writes of the root ports' own headers.
       Random partner credit windows with frozen periods, TX ready stalls,
       AXI READY stalls, B and R reordering across IDs and doorbell
       stalls. In each round one CAM group is rewritten and committed
       while lookups are in flight, and one random port is contained by a
       malformed, ERR_FATAL, poisoned or source validation TLP or by link
       down and released, or flushed by link down, while the other ports
       run on.
     - Every check of the scoreboard (data of every AXI write and of every
       TLP that leaves a port, every completion once, order rules at AW, AR
       and the doorbell, nothing of a contained port from its trigger on,
       URs owed by closed peer reads). One R or B for every CPU request,
       with device, header or all-ones SLVERR data. MMIO and configuration
       writes leave their port in order with their data. Every port normal
       with the expected INTx state at the end of each round. Every event
       log entry has ns = floor(cycles x 25 / 9), errors found by the
       receive checks are stamped three cycles after their last beat, and
       MSIs at their first doorbell offer in rounds without doorbell
       stalls. Credits and error counters after each round.
     -
   * - ``test_egress_fanin``
     - Large build. Ports 0 and 1 stream 256-byte peer writes into port 2,
       whose transmit is paced at the link rate. A host read of port 2 and
       a CPU configuration read to its device are issued under that load.
     - Both start on port 2's link within the specification's fan-in bound
       of 360 cycles of being ready, and their latency is printed.
     - DR-2

   * - ``test_cpu_tags_per_port``
     - One-dword MMIO reads to every port, as many as the port has tags,
       eight AXI IDs per port. The device holds every completion until all
       tags are out, then answers in a shuffled order.
     - Every tag of every port is out at once with no tag value used
       twice. Each read gets OKAY and its own dword, and R keeps AR order
       per ID.
     -
   * - ``test_cpu_no_cross_block``
     - The last port's device never answers. One-dword reads and one-beat
       writes to every other port, one at a time, before and after the
       CPU fills the silent port's tags and read queue (36 reads, 20 in the
       small build). Link down then ends the silent port's reads.
     - Read and write latency of every other port does not grow while the
       silent port is full. Every read of the silent port gets one SLVERR
       with all ones.
     -
   * - ``test_cpl_timeout_same_cycle``
     - CPL_TIMEOUT of 200 ticks. A read answered early measures completion
       to R, a read to the silent device measures the SLVERR time, and nine
       reads leave at whole ticks after it. Each gets one completion whose
       beat is placed from four cycles before the calibrated expiry to four
       after.
     - One R beat per read, data for every completion placed by the expiry
       cycle (the cycle after the last tick at or before the calibrated
       estimate), data up to one placement and SLVERR after it. Timeouts counted equal SLVERR answers plus the calibration read,
       and each late completion is counted as unexpected. The log holds the
       calibration read's header.
     - Completion timeout
   * - ``test_cpl_timeout_range``
     - CPL_TIMEOUT of 200 and 1000 ticks, four silent reads on the first
       and last port at different tick phases.
     - SLVERR with all ones, no earlier than the programmed time after the
       MemRd's first beat and within 1 us after it. One timeout counted per
       read.
     - Completion timeout
   * - ``test_cpu_error_log``
     - Device answers with UR and CA to an MMIO read and to a configuration
       read, CRS to a configuration read, and not at all to one MMIO read.
     - AXI answer as the CPU requests section gives it. ``ErrCplUr``,
       ``ErrCplAbort`` and ``ErrCplTimeout`` counted once on the request's
       port with the completion's or the request's header in the log. CRS
       logs nothing, and no other counter moves.
     -
   * - ``test_event_burst``
     - One MSI alone, then seven rounds in which every port sends an error
       TLP whose last beat is in the same cycle and one MSI is timed to be
       stamped in the cycle the errors are. Error types found by the
       receive checks (ERR_COR, ERR_NONFATAL, poisoned, source validation).
     - No event lost. Every entry matched by kind, port and detail, stamped
       with the cycle the event log rule gives (error status set three
       cycles after the last beat, MSI when its doorbell AW is offered),
       and nanoseconds equal ``floor(cycles x 25 / 9)``.
     -
   * - ``test_order_msi_after_writes``
     - Two rounds from port 0 of one RO and one strict 256-byte write per
       channel, then an MSI. B latency 64 on channel 0 and 300 on the
       others, then a different latency on every channel.
     - At the doorbell AW every channel has returned the Bs of the writes
       before it and the memory models hold their data.
     - MSI queued behind writes on all six channels
   * - ``test_order_egress_np_behind_posted``
     - Port 3 (port 1 in the small build) grants no posted credits. A CPU
       write to it, a host read by its device and a CPU read of the
       written address.
     - Nothing leaves the port before the grant. The write leaves first,
       and the CPU read returns the written data.
     - DR-1
   * - ``test_cpu_np_after_mmio``
     - The partner withholds posted credits of the last port or port 0 for
       600 cycles after the CPU has issued 1 to 24 one-beat MMIO writes to
       it, followed by a configuration write, a configuration read or an
       MMIO read of the last written address. The AR is offered 0 to 3
       cycles after the last write's AW, the configuration write right
       after the last write or up to 3 cycles later. Then the CPU writes
       to another port and reads the configuration space below it. In six
       more rounds the partner withholds non-posted credits, and 1, 4 or
       16 MMIO writes follow a configuration write or read.
     - Every MMIO write and request leaves its port once, the writes in
       order. A request whose address handshake comes after a write's AW
       and last W never leaves before that write. One accepted no later
       than that may leave in either order, and an MMIO read that does
       so returns the old data. Writes behind a request that waits for
       non-posted credits leave before the credits return. At the other
       port the read starts within 360 cycles of its AR and the write
       within 360 cycles of the later of its AW and last W, and the read
       does not pass the write. That write's last W comes before the
       posted credits return in rounds of up to 19 writes, and after them
       from 20 writes on, when the posted write buffer is full. B and R
       OKAY with the written data or the device's configuration dword.
     - R6-9
   * - ``test_stuck_credits``
     - ``EGRESS_STALL_LIMIT`` of 2,000, ``CPL_TIMEOUT`` of 200 and PTM
       enabled on every port. Five rounds, each with a random stuck port
       whose partner grants no more posted (PH and PD), then non-posted
       (NPH and NPD), then completion header (CplH) only, then completion
       data (CplD) only, then no credits at all. At the start of a round
       another port sends one peer write and one peer read to the stuck
       port and the stuck port's device reads host memory, so that each
       withheld class has a TLP waiting. Until 400 cycles before the stall
       limit the stuck port's device keeps sending host writes and reads,
       MSIs, peer writes and 512-byte peer reads of the other ports, and
       PTM Requests. Every other port sends host writes and reads, MSIs,
       PTM Requests at least 64 cycles apart, and peer writes and reads to
       the stuck port and (large build) between healthy ports, before,
       during and after the containment. The CPU issues MMIO reads and
       writes and Type 0 and Type 1 configuration reads and writes to
       every port, one at a time. While the stuck port is normal, the CPU
       sends it at most 8 MMIO writes, 3 reads and one configuration write
       in a round, so that its read and configuration write queues never
       fill, and it keeps at most 6 reads and configuration writes open to
       each healthy port. The other ports' partners grant every credit and
       hold ready high in at least 75% of the cycles. The stuck port is
       released once drained, and its device sends a write, a read and PTM
       Requests after the release.
     - Every host write, MSI, read, TLP and PTM answer of every port once
       and unchanged, through the scoreboard, and the PTM counters of
       every port after each round. Containment with cause egress stall
       no earlier than the limit after the last beat of every class at
       the stuck port (or the hold, if later), and no later than the limit
       plus 16 cycles after a withheld probe's last beat (posted or
       non-posted) or the limit plus 364 cycles after the probe read's
       last R beat (completion). Peer reads open to the stuck port at the
       containment get UR within 360 cycles. CPU requests to the stuck
       port that are outstanding at the containment are answered within
       360 cycles, later ones before the release with SLVERR within 360
       cycles, and ones after the release with OKAY. Every CPU request
       gets exactly one answer. Every CPU request to a healthy port starts
       at its port within 360 cycles of being ready (its AR handshake, or
       the later of its AW and last W handshakes), and every host read
       completion of a healthy port within 360 cycles of the read's last
       R beat, before and after the containment. While only non-posted
       credits are withheld, a host read of a healthy port received at
       least 360 cycles before the containment takes its last R beat
       before it. In the other rounds how long host reads wait for their
       AXI read is printed and not checked. A CPU request to a
       healthy port offered before the containment completes its AXI
       handshakes within 360 cycles, or, for a write in a round that
       withholds posted credits, within 360 cycles of the containment,
       because W may wait for the full posted write buffer. In rounds
       that withhold posted credits, a host read that its port sent after
       one of its writes to the stuck port may start its completion up to
       360 cycles after the later of its last R beat and the containment.
       In every round but the non-posted one, so may a host read
       completion that misses the 360 cycles after its last R beat while
       its channel had returned a host read of the stuck port before the
       completion started and before the containment, which stands for a
       read-out for the stuck port on that channel. Their number and
       worst delays are printed. A late host read completion is reported
       with whether its channel had returned a host read of the stuck
       port. A CPU read of a healthy port whose completion reached the
       port 1,000 cycles or more before the containment and that is
       answered only after it has waited for the stuck port, which fails
       in the non-posted and completion rounds and is counted in the
       others. The worst start after ready at healthy
       ports before the containment is printed per round and kind
       (``stuck figures``). Credits and error logs after every round.
       Known in both builds (``dv/tests/list.txt``, small seeds 1 and 3
       in Verilator only): while non-posted credits are withheld, host
       reads and CPU reads of healthy ports behind their port's peer read
       to the stuck port wait for its containment (R6-12). In the second
       simulator the small build's completion rounds pass.
     - R6-12
   * - ``test_cpl_stuck_dest``
     - Both builds. Port 0's partner withholds completion credits, and
       port 0's device sends six 512-byte peer reads to port 1, whose
       device answers them in 64-byte completions, so port 0's egress
       completion queue fills and the rest wait at port 1. Then, in eight
       rounds 80 cycles apart, the CPU sends two MMIO reads to port 1's
       device and port 1's device sends two 64-byte host reads, each
       behind a posted write to port 0. In the large build port 2's
       device also sends one 64-byte peer read to port 1 in every round,
       and its completion must start at port 2 within twice the fan-in
       bound of the read. ``test_cpl_stuck_pass`` runs the same with three
       peer reads of port 0, so the completions for port 0 that wait at
       port 1 (8 of 64 bytes) leave room in port 1's receive completion
       queue for every completion of the rounds (16 CPU reads and, in the
       large build, 8 peer reads). In ``test_cpl_stuck_dest`` the 32
       completions for port 0 that wait fill that queue.
     - Before port 0 is contained by the egress stall, each host read's
       last R beat comes within 360 cycles of the read's arrival (the
       memory answers in 16 cycles) and its completion starts within 360
       cycles of that beat, and each CPU read is answered within 720
       cycles of its handshake (its request starts within the fan-in
       bound and the completion returns within the same bound). Each CPU
       read is answered once, port 0 drains and is released, and every
       credit comes back. ``test_cpl_stuck_dest`` is known in both builds
       (``dv/tests/list.txt``): port 1's completions for port 0 fill its
       receive completion queue, so the CPU reads wait for the containment
       (R6-12). On the RTL before the R6-12 hand-back the host reads also
       waited, 1,644 cycles in the small build.
     - R6-12
   * - ``test_cpl_stuck_many_pass``
     - Both builds, ``EGRESS_STALL_LIMIT`` of 2,000. Port 0's partner
       withholds completion credits and port 0's device sends three
       512-byte peer reads to port 1, whose device answers in 64-byte
       completions, so 16 fill port 0's egress completion queue and 8
       wait at port 1. Then, in ten rounds 60 cycles apart, port 1's
       device answers six one-beat CPU reads of port 1 a round (small
       build), or four CPU reads and two 64-byte peer reads of port 2
       (large build). The 60 completions are almost twice what port 1's
       receive completion queue holds.
     - Port 1 holds exactly 8 completion header and 32 data credits once
       the completions for port 0 have settled. Before port 0 is
       contained by the egress stall, each CPU read is answered once with
       OKAY and the device's data within 720 cycles of its handshake, and
       each completion for port 2 starts within 720 cycles of its read.
       Port 0 drains and is released, every credit comes back, and the
       error log holds the egress stall only. Passes in both builds in
       Verilator and in the small build in the second simulator. On the
       RTL that returns completion credits in arrival order it fails from
       the 25th CPU read on (small build, second simulator).
     - R6-12
   * - ``test_cpl_two_stuck``
     - Large build only, because it needs two stuck ports, a healthy one
       and a third. ``EGRESS_STALL_LIMIT`` of 3,000. The partners of
       ports 0 and 2 withhold completion credits, and each of their
       devices sends three 512-byte peer reads to port 1, so that 8
       completions of 64 bytes for each wait at port 1. In six rounds 60
       cycles apart the CPU sends three one-beat reads to port 1's device
       and port 3's device two 64-byte peer reads of port 1. Port 2's
       partner then grants credits again, 1,200 cycles after the hold and
       before port 2's own stall limit, and six more rounds follow, each
       also with a 64-byte peer read of port 1 by port 2.
     - Port 1 holds 16 completion header and 64 data credits once the
       completions for both stuck ports have settled. Before port 0 is
       contained, each CPU read is answered once with OKAY and the
       device's data within 720 cycles of its handshake, and each
       completion for port 3, and for port 2's later reads, starts within
       720 cycles of its read. None of port 2's 1,536 bytes of completions
       from the first reads leaves before its credits come back, and every
       one leaves within 360 cycles of that. Port 2 is never contained.
       Port 0 drains and is released, and every credit comes back. It
       failed on the RTL that parks one completion at a time, because port
       1's completions that arrived after the ones waiting for port 2
       waited with them until port 2's credits returned, and passes with
       one parked completion per requester port.
     - R6-12
   * - ``test_cpl_stuck_hold_back``
     - Both builds, ``EGRESS_STALL_LIMIT`` of 6,000. As in
       ``test_cpl_stuck_many_pass``, 8 completions for port 0 wait at port
       1. The CPU then sends 280 one-beat reads to port 1's device, with at
       most 12 open (24 in the large build), so that port 1 takes more
       than 254 completions after the oldest one waiting unless it holds
       back completion header credits.
     - No more than 254 and no fewer than 224 completions are committed at
       port 1 after the oldest one waiting for port 0 before its
       containment. Before the 224th of them is committed, the header
       credit of every completion that has left (its last R beat) is back
       at the partner within 8 cycles. Some credit is held back after
       that, and the test prints after how many completions. Every read
       is answered once with OKAY and the device's data, port 0 drains
       and is released, and every credit comes back. Passes in both builds
       in Verilator (first credit held back after 235 completions in the
       small build and 236 in the large) and in the small build in the
       second simulator.
     - R6-12
   * - ``test_cpu_np_stuck``
     - ``EGRESS_STALL_LIMIT`` of 3,000. The last port's partner grants no
       non-posted credits. The CPU sends it nine one-beat MMIO reads, a
       configuration read and a configuration write, so that its
       non-posted egress queue fills, one request waits in the CPU path
       and two in the port's queues. Then four rounds with an MMIO read, a
       configuration read, a configuration write and an MMIO write, each
       round one request to every other port. The egress stall contains
       the port, which is then released and read once more.
     - No request leaves the stuck port before its containment. Every
       request to another port starts at its port within 360 cycles of
       the cycle in which its address was first offered, and is answered
       once, before the containment, with OKAY and the device's data.
       Every request to the stuck port is answered once with SLVERR, all
       ones for reads, within 360 cycles of its link disable. The port
       drains, returns to normal and answers a read with its data. Fails
       on the RTL before the parked requests in both builds (second
       simulator), where the other ports' requests start 2,940 to 2,950
       cycles after their offer, just after the containment.
     - R6-10
   * - ``test_stuck_posted_hold``
     - Both builds, ``EGRESS_STALL_LIMIT`` of 2,000. The last port's
       partner grants no posted credits. Port 0's device sends it twelve
       256-byte peer writes, so that the first eight fill its 2 KB of
       posted egress payload and the rest wait at port 0. Behind them port
       0 receives four host writes, four 64-byte host reads, two MSIs, two
       peer reads to the stuck port and (large build) two peer writes and
       two peer reads to port 1. The CPU then sends four MMIO reads to
       port 0's device. The stuck port is contained by the egress stall,
       drained, released, and takes one more write from port 0.
     - Containment 2,000 to 2,016 cycles after the first write's last
       beat. No host memory AW or AR, doorbell AW, peer TLP of port 0 at
       port 1 or R beat of the CPU reads before the containment. The CPU
       reads start at port 0 within 360 cycles of their AR. After the
       containment both peer reads to the stuck port get UR within 360
       cycles, each host read completion starts within 360 cycles of its
       last R beat, each CPU read is answered once with OKAY, and
       everything else is delivered once through the scoreboard. Credits
       and error logs at the end.
     -
   * - ``test_order_serial_wrap``
     - Channel 0 holds B. 65 one-dword writes to channel 0, a strict write
       to channel 1, then B released one a cycle.
     - The channel 1 AW follows the 65th channel 0 B.
     -
   * - ``test_order_unsigned_wrap``
     - 126 answered writes to channel 0, then 3 with B held, then a strict
       write to channel 1.
     - The channel 1 AW follows the last 3 channel 0 Bs.
     -
   * - ``test_order_outstanding_limit``
     - Channel 0 holds B for 2,000 cycles while port 0 sends 130 one-dword
       writes to it and a strict write to channel 1.
     - At most 127 writes open on channel 0 at any cycle, write 128 after
       the first B, the channel 1 AW after the last channel 0 B.
     -
   * - ``test_order_fence_met_then_held``
     - Port 0's read slots filled by reads with R held, then a write, a
       host read and 200 one-dword writes on channel 0. R released.
     - The 201 writes complete while the read is held. The read issues
       within 100 cycles of the first completion of a held read.
     -
   * - ``test_order_cpl_fence_met_then_held``
     - Port 2 (port 1 small) grants no Cpl credits and holds completions of
       two of its own 512-byte host reads. It reads port 0's device, which writes
       host memory, answers and writes 200 more times. Credits granted.
     - Nothing leaves port 2 as a completion before the grant. The peer
       completion is sent within 100 cycles of the grant.
     -
   * - ``test_order_stamp_passed``
     - Port 0's read slots filled as above, then a host write, a host read
       and 200 one-dword peer writes to port 1. R released.
     - Every peer write leaves port 1 while the read is held, the last
       within 64 cycles of its last beat. The read issues within 100
       cycles of the first completion of a held read.
     -
   * - ``test_order_egress_stamp_passed``
     - Port 3 (port 1 small) grants no NP credits. A CPU write, a CPU read
       of it and 200 more CPU writes. NP credits granted.
     - All 201 writes leave while the read waits. The read leaves within
       100 cycles of the grant and returns the first write's data.
     -
   * - ``test_order_egress_np_not_starved``
     - Large build. Ports 1 and 2 stream 150 256-byte peer writes each into
       port 4, whose TX drains at the link rate. Four CPU reads of port 4
       and four host reads by its device during the stream.
     - At most two younger posted writes leave ahead of each read and
       completion (see ``ordering_model.rst`` for how younger is decided),
       and each starts within 360 cycles of being ready. CPU read data
       from the device.
     - DR-2 (the egress choice only)
   * - ``test_order_egress_long_hold``
     - Port 3 (port 1 small) grants no NP credits while a CPU read waits and
       2,100 one-dword peer writes pass it, with TX paced at the link rate
       (half of it in the small build). Credits granted while 300 more
       writes queue.
     - With one-beat writes, at most 5 beats (those already in the transmit
       unit's output queue and read stage) are taken by the link after the
       credits show at the block's input and ahead of the read. CPU read answered.
     - EGR-1
   * - ``test_order_egress_long_hold_cpl``
     - Port 3 (port 1 small) grants no Cpl credits while its own 64-byte
       host read's completion waits and 2,100 one-dword peer writes from
       one port pass it, with TX paced at half the link rate. Credits
       granted while 300 more writes queue.
     - With one-beat writes, at most 5 beats (those already in the transmit
       unit's output queue and read stage) are taken by the link after the
       credits show at the block's input and ahead of the completion.
     - EGR-1
   * - ``test_order_egress_long_hold_sources``
     - Large build. Port 3 grants no NP credits while a CPU read waits and
       2,100 one-dword peer writes from the seven other ports pass it, with
       TX paced at half the link rate. Credits granted while 350 more
       writes queue.
     - With one-beat writes, at most 5 beats (those already in the transmit
       unit's output queue and read stage) are taken by the link after the
       credits show at the block's input and ahead of the read. CPU read answered.
     - EGR-1
   * - ``test_ptm_dialog``
     - PTM dialogs one after another on every port with the delays at zero
       and at 1, 37, 250 and 0xFFFF ns; ENABLE cleared and set; counter
       loads just below the nanosecond wrap at 2^64, just below the counter
       wrap, and to zero with RX_DELAY 0xFFFF.
     - The first answer after reset, ENABLE and each load is a Response
       without data; every ResponseD carries t2 of its Request and t3 - t2
       of the previous dialog. LAST_T2 and LAST_T3, PTM_STATUS and the
       counts. With TX ready held low, RESPONSE_QUEUED and then PENDING
       for a second Request. A load while an answer is queued: the answer
       leaves with its old values, its pair is not stored and the next
       answer has no data. The registers of a port beyond the build's
       count read zero.
     -
   * - ``test_ptm_budget``
     - 24 rounds of one Request on every port in the same cycle, just after
       MSIs and ERR_COR messages, while sample reads and event log pops run
       over APB. Links unpaced, infinite partner credits.
     - c3 - c2 of every Response at most 32 cycles; the worst is printed as
       ``PTM budget: worst c3 - c2 = N cycles``. Every field as above.
     -
   * - ``test_ptm_back_to_back``
     - On every port, after one dialog: two Requests 1 to 40 cycles apart,
       and three a cycle apart. Then an answer held by TX ready while two
       more Requests arrive a cycle apart.
     - Up to 4 cycles apart, one ResponseD with the last Request's t2, the
       others counted as replaced (PTM-2). 32 or more apart, two answers.
       Between, one or two, the last with the last Request's t2. The
       answer after the held one carries the held answer's pair.
       PTM_REPLACED exact.
     - PTM-2
   * - ``test_ptm_disabled``
     - Requests with ENABLE clear (after reset, and after a dialog), a
       Request from a bus outside the secondary range, and a Response and
       a ResponseD sent by the device.
     - No answer; PTM_REQUESTS and PTM_DISCARDED count the Requests, the
       source validation error is logged, PTM_RESP_RECEIVED counts the
       Responses. The count of discarded messages that ENABLE clear also
       adds to is not read.
     -
   * - ``test_ptm_posted_order``
     - The last port's partner grants no posted credits while peer writes,
       CPU writes or both wait for it. A PTM Request follows, then two host
       reads of the port's device, and the credits are granted.
     - At the link the writes, then the ResponseD, then the completions.
       RESPONSE_QUEUED while the writes wait. The ResponseD is exact, its
       c3 later than on an idle port, and the next ResponseD carries its
       t3 - t2.
     - PTM-3
   * - ``test_ptm_link_events``
     - A Request on the last port with a surprise link down, a containment
       by a malformed write or an ENABLE clear from 9 cycles after its beat
       to 8 cycles after its answer's start beat, and 38 to 41 cycles
       after the beat. Two dialogs after the port is back.
     - Each outcome that the invalidation table allows for the beat's
       cycle and no other: an answer is exact as formed before the event,
       the next answer has no data and the one after is exact.
       PTM_STATUS, LAST_T2 and LAST_T3, and the counts of each round. A
       Request whose beat is in the first cycle with link up low or later,
       or after the trigger's last beat, must not be counted.
     - PTM-2
   * - ``test_ptm_malformed_trigger``
     - A PTM Request with TC 1, one with a payload dword and one with both,
       each on the last port with its malformed trigger enabled.
     - Contained with the malformed cause and link disable 2 cycles after
       the beat. No answer, also 400 cycles after the release. The next
       Request gets a Response without data, the one after an exact
       ResponseD. The malformed Request counted and discarded.
     - PTM-2
   * - ``test_ptm_counter_load``
     - ``CYCLE_LO`` loads from 9 cycles after a Request's beat to 8 cycles
       after its answer's start beat, and 38 to 41 cycles after the beat,
       to values in both directions and across the 2^32 nanosecond word.
     - A beat in the PREADY cycle or later is answered without data and
       its pair stored in the new base. An earlier beat is dropped or
       answered exactly in the old base, and its pair is not stored. The
       next ResponseD is exact in the new base.
     - PTM-1
   * - ``test_ptm_request_length``
     - On the first and the last port, dialogs whose Requests carry Length
       0x3FF, 1 to 4, 0x3FE, 0x200, 0x155, 0x2AA, 0x100, 0x080 and 0.
     - Every Request answered as with Length 0: the first without data,
       the others with an exact ResponseD and every header field as
       specified. LAST_T2, LAST_T3, the counts, no error logged and every
       credit returned.
     -
   * - ``test_ptm_enable_window``
     - On the last port, a PTM_CTRL write with PREADY in cycle E and a
       Request's beat in one cycle of E - 24 to E + 10 a round, clearing
       ENABLE with TX ready high and (from E - 16) held, then setting it
       (E - 12 to E + 10). ENABLE cleared while an answer is held by TX
       ready and a second Request waits behind it, the held answer's start
       beat in E - 24 to E + 2. PTM_RX_DELAY written with the Request's
       beat in E + 5 to E + 10 or the answer's start beat in E - 2 and
       E - 1, PTM_TX_DELAY with the start beat in E - 14 to E + 9, and
       with the port's next answer starting in E - 3 to E - 1.
     - The outcome that the specification gives for the cycle, and one of
       those it allows where it leaves a choice. A Request 100 cycles
       after a clear is never answered. Every ResponseD exact, t2 and t3
       with the old or new delay as specified (the old t3 read from the
       next answer's payload), the t2 sent and stored the same, and the
       next answer following the context and pair as the round left them. PTM_STATUS, LAST_T2, LAST_T3 and the counts of
       every round. The outcomes taken are printed.
     - PTM-2
   * - ``test_ur_byte_count``
     - Memory reads of port 0 of 1 to 32 dwords with every byte-enable
       pattern that PCIe allows (any first enables for one dword, any pair
       for a quadword-aligned two-dword read, contiguous enables otherwise),
       at every dword of the first 128 bytes of a page. Each is answered
       with UR: no CAM entry, a CAM entry without read permit, port 0's own
       window, no window (3 and 4 DW), and Bus Master Enable clear, 737
       reads each.
     - Every UR is a Cpl without data with the read's byte count (from
       Length and both byte enables, ``ref_byte_count``) and the lower
       address of its first enabled byte (byte 0 when none is enabled).
       Wrong and missing URs are counted per kind. Error counts and logs.
     -
   * - ``test_mem_bready``
     - Host writes of every port to SLVERR and DECERR pages on every
       channel among OKAY writes and reads, MSIs whose doorbell Bs are
       SLVERR or DECERR, and a block reset while an error B is offered,
       with writes of every port in flight.
     - A monitor over the whole test: BREADY and RREADY of every channel
       and the doorbell's BREADY low in every cycle with ``rst_ni`` low
       and in the two cycles after it rises. The specification gives no
       cycle by which a ready must rise, so each must be high by the
       eighth cycle after ``rst_ni`` rises and in every cycle from its
       first high one until the next reset. ErrAxiB of every port equals
       the error Bs of its host writes. The count after doorbell error Bs
       is printed only, because the specification does not say whether
       they are logged.
     -
   * - ``test_contain_tlp_whole``
     - 20 rounds on the last port with TX ready high in half the cycles
       and the link kept up through containment and release: a 512-byte
       peer write of port 0 or the 512-byte completion of the port's own
       host read, 16 beats, and ERR_FATAL from the port's device once 2 to
       6 of them have moved.
     - Link disable within 4 cycles of the ERR_FATAL's last beat, the TLP
       sent to its eop beat within 400 cycles, no other TLP started before
       the release, and the first beat after the release the sop of the
       next write.
     -
   * - ``test_contain_axi_r_error``
     - Four 256-byte host reads of the last port answered 300 cycles after
       their AR with SLVERR or DECERR on every beat or on one beat. In four
       rounds the port's device sends ERR_FATAL once the four ARs have
       been issued, in the other four the port stays normal.
     - ErrAxiR of the port counts exactly one per read in every round, and
       every other counter only the ERR_FATAL. In the normal rounds each
       read ends with one Completer Abort, a Cpl for all its bytes.
     -
   * - ``test_peer_mse_clear``
     - The last port's Command register with Bus Master Enable alone, its
       memory window and a 64-bit prefetchable window open and permitted
       by the CAM. Port 0 sends four writes and four reads into the two
       windows, then the same after Memory Space Enable is set again.
     - With the enable clear no request leaves the port, each write is
       logged as Unsupported Request and each read gets a UR. With the
       enable set every request leaves the port and the reads complete.
     -
   * - ``test_rx_prefix_malformed``
     - Port 0 sends local and end-to-end TLP prefixes in front of a read, a
       configuration read and a write, the reserved formats 101, 110 and
       111 and reserved types of the 3 and 4 DW formats, then a host write
       and read, with the malformed trigger clear. Then a prefix and a
       reserved type with the trigger set.
     - No completion for any of them, one malformed error each, the port
       normal and the write and read behind them complete. With the
       trigger set, link disable within 4 cycles of the TLP's last beat,
       cause malformed, and nothing answered. The link model takes some
       reserved codes as posted or completion TLPs for its credits, so the
       port's credit returns are checked only after it advertises them
       anew.
     -
   * - ``test_cpu_write_full_tlp``
     - Both builds, the last port. MMIO writes of 16, 17, 31, 32, 33 and
       64 beats (AWSIZE 5, INCR) at offsets 0, 2 and 480 of a 4 KB block,
       with every strobe set (none below the start address) and with a
       random sparse pattern of holes and partial dwords, at a maximum
       payload size of 128, 256 and 512 bytes. Then a one-beat write to
       every port. A write whose W waits 2,000 cycles is reported and the
       block is reset before the next one.
     - W takes every beat, and one B with OKAY follows. The MemWr TLPs
       at the port match the reference model's cut
       (``ref_mmio_write_tlps``) in number, header (tag aside) and the
       enabled bytes of their payload.
     -
   * - ``test_cpl_timeout_from_send``
     - Both builds, CPL_TIMEOUT of 200 ticks, silent devices. On a port
       whose partner grants half as many non-posted header credits as the
       port has tags and returns none, that many MMIO reads leave, then an
       MMIO read, a configuration read and a configuration write wait in
       the egress queue. Rounds: (a) on the last port, the credits come
       back 6,000 cycles after the first waiting request, while on port 0
       they come back 2,000 cycles after its requests have all been
       answered, with ``EGRESS_STALL_LIMIT`` of 8,000 and port 0's stall
       trigger disabled. (b) On the last port, the credits come back as
       soon as its requests have all been answered. Then a read, a
       configuration read and a configuration write to each of the two
       ports, which their devices answer.
     - Every request answered once with SLVERR (all ones for reads). A
       request that left is answered 18,000 to 18,360 cycles after its
       first beat moved on the link, and in (a) the waiting requests
       leave. In the other rounds the waiting requests are answered
       18,000 to 18,360 cycles after their AR or AW handshake and never
       leave, also after the credits come back. Port 0 stays normal, and
       the last requests get OKAY and the devices' data.
     -
   * - ``test_peer_timeout_from_send``
     - Both builds, CPL_TIMEOUT of 200 ticks, silent devices. A 64-byte
       peer read arrives while its target's partner withholds non-posted
       credits. Rounds: (a) port 0 reads port 1, whose credits come back
       6,000 cycles after the read's arrival, while port 1 reads port 0,
       whose credits come back 2,000 cycles after the latest allowed
       abort, with ``EGRESS_STALL_LIMIT`` of 8,000 and port 0's stall
       trigger disabled. (b) Port 0 reads port 1, whose credits come back
       19,500 cycles after the read's arrival. Then a read of port 0 that
       port 1's device answers.
     - One Completer Abort Cpl for 64 bytes on the requester's port per
       read. In (a) port 0's read reaches port 1 and the abort starts
       18,000 to 18,360 cycles after the read's first beat moved on port
       1's link. In the other rounds the abort starts 18,000 to 18,360
       cycles after the read's arrival and the read never reaches its
       target. Port 0 stays normal, and the last read is completed.
     -
   * - ``test_cpl_reserved_status``
     - Both builds. The device on the first or last port answers an MMIO
       read, a configuration read and a configuration write with a Cpl of
       status 3, 5, 6 and 7, an MMIO read on each of the two ports with
       CRS, and two requests in a row with status 5 and 6.
     - SLVERR for MMIO reads, OKAY with all ones for configuration reads,
       OKAY for configuration writes, each once. ``ErrCplUr`` counted once
       per completion on the request's port, its ``ERR_STATUS`` bit set,
       the first one logged with the completion's header, and no other
       counter moves.
     -

   * - ``test_peer_timeout_flush_count``
     - Both builds, CPL_TIMEOUT of 200 ticks. Port 0's partner returns no
       completion credits after its initial grant. Three one-dword peer
       reads of port 0 to port 1, which port 1's device never answers, then
       unsupported reads of port 0 every 10 cycles until ``SYN_FULL``
       counts. Port 0's link goes down 1,000 cycles after the last read's
       latest timeout, with the link down trigger disabled, and comes back.
     - ``ERR_COUNT`` of ``ErrCplTimeout`` on port 0 reads 3, no Completer
       Abort is sent, and port 0 drains and returns to normal.
     -
   * - ``test_cpl_timeout_port_arrival``
     - Both builds, CPL_TIMEOUT of 200 ticks. One-dword MMIO reads whose
       MemRd leaves at every tick phase (the 16 phases around the tick in
       the small build), each answered by one CplD that starts 17,999 or
       18,000 cycles after the MemRd's first beat.
     - OKAY with the device's data for every read, no timeout and no
       unexpected completion logged.
     -
   * - ``test_peer_timeout_port_arrival``
     - Both builds, CPL_TIMEOUT of 200 ticks. 90 one-dword peer reads to
       port 1, one every 97 cycles, so that they leave port 1's link at
       every tick phase, each answered by one CplD that starts 17,999
       cycles after the read's first beat on port 1's link.
     - Every read gets its data at its requester, no Completer Abort and
       nothing logged.
     -
   * - ``test_peer_timeout_queued_cpl``
     - Both builds, CPL_TIMEOUT of 200 ticks. 100 one-dword peer reads to
       one port, 3 to 9 cycles apart, each answered 17,999 cycles after its
       first beat on the target's link.
     - Every read whose completion arrived by its expiry cycle gets its
       data exactly once, with no Completer Abort, timeout or unexpected
       completion logged. The largest time from a completion's arrival to
       its first beat at the requester is printed.
     -
   * - ``test_peer_timeout_queued_cpl_split``
     - Both builds, CPL_TIMEOUT of 200 ticks. 20 peer reads of 128 bytes to
       one port, each answered by two 64-byte CplDs, the first 17,999
       cycles after the read's first beat and the second 20,000 cycles
       after it.
     - The first CplD reaches the requester, then one Completer Abort for
       the remaining 64 bytes. Each read logs a timeout on its requester's
       port, and each second CplD is unexpected at the target.
     -
   * - ``test_cpl_timeout_queued_cpl``
     - Both builds, CPL_TIMEOUT of 200 ticks. Six MMIO reads whose CplD
       starts 17,999 cycles after the MemRd, two cycles behind a posted
       write of the same device whose B the memory model delays, each
       later than the one before, from about the expiry tick to far past
       the second tick after it.
     - OKAY with the device's data for every read, no timeout and no
       unexpected completion logged.
     -
   * - ``test_timeout_cpl_behind_slow_b``
     - Both builds, CPL_TIMEOUT of 200 ticks. One-dword MMIO reads to one
       port and peer reads between two others, whose device sends a
       64-byte write to host memory and then the CplD 1, 40 or 1,000
       cycles before the programmed time. The memory model holds every B
       until 600 cycles past the programmed time. One read of each kind is
       never answered.
     - OKAY with the data for every answered MMIO read and the data at the
       requester for every answered peer read. The unanswered reads get
       SLVERR or a Completer Abort within 1 us of the programmed time.
     -
   * - ``test_timeout_cpl_behind_stuck_port``
     - Both builds, CPL_TIMEOUT of 200 ticks. Port q's receive queue holds
       completions for the peer reads of a port whose partner grants no
       completion credits when the CplD of each of four MMIO reads to q
       arrives, 17,999 cycles after the MemRd. Then a configuration read
       and an MMIO read to q's device, each answered 17,999 cycles after
       its request, one beat behind a posted write whose B the memory
       model holds until 600 cycles after the programmed time.
     - OKAY with the device's data for every CPU read, the configuration
       data for the configuration read, and every peer read's data once
       credits return.
     -
   * - ``test_timeout_bound_held_queue``
     - Both builds, CPL_TIMEOUT of 200 ticks. A port withholds completion
       credits, with its stall trigger disabled, while its peer read's
       completion waits at the target. Peer reads of another port (large
       build) and MMIO reads to the same target are never answered.
     - Each unanswered read gets its Completer Abort or SLVERR 18,000 to
       18,360 cycles after its first beat on the target's link. The held
       completion, checked before its read expired, reaches its requester
       with its data once credits return, and no unexpected completion is
       logged.
     -
PTM model
---------

The scoreboard passes every PTM Request and every PTM Response at the link
to a dialog model per port in ``cal_ref_pkg``. c2 and c3 come from a
mirror of the cycle counter. It starts from the reset release, and the APB
master moves it at every ``CYCLE_LO`` write, whose PREADY cycle is the
first with the loaded value. ``time_load`` in ``dv/tests/cal_ptm_lib.svh``
also reads ``CYCLE_LO`` before and after the load. The cycle that a read
samples is not specified, so the check is that both reads sit at the same
offset from the mirror.

Each Response must answer an unanswered Request received before its start
beat, a ResponseD the one whose t2 it carries. The Requests before it count
as replaced. Its kind follows the context, its payload is t3 - t2 of the
last stored pair, and every Response stores its own pair unless an
invalidation comes first. Where the specification leaves the outcome to the
design's latency, the model keeps every outcome allowed and narrows them as
later Responses arrive:

* a Response without data with several Requests before it may answer any
  of them, and the later ones may still be pending;
* after an invalidation, one answer to a Request held then may still leave,
  either formed before the event or without data, and its t3 is not stored;
* a Request within 8 cycles of an ENABLE write may be taken either way;
* a Request at a contained port is never answered and may or may not be
  counted, and one just after a release may be taken either way.

Where a delay register is written while ENABLE is set, the model does not
know which value the block takes in the cycles that the specification
leaves open. ``test_ptm_enable_window`` gives it the value read from the
offered answer (t2) or from ``PTM_LAST_T3`` (t3), after checking that it is
one of the two. Where an answer pushed after an ENABLE clear has its pair
stored, the test gives the model that pair.

PTM_REPLACED follows from the other counts. It is compared exactly only
where none of these cases occurred, and the identity REQUESTS = RESPONSES +
REPLACED + DISCARDED + PENDING is checked always.

``test_mixed_random`` sends PTM Requests from a process of its own with its
own random stream, so that the test's other traffic keeps the choices of
its seeds: one Request (now and then two or three back to back) to a random
normal port every 30 to 330 cycles while a round's traffic runs, with PTM
enabled on every port at random delays. The scoreboard checks every
Response, and the counts of every port are read at the end. ``+no_mixed_ptm``
leaves the Requests out.

Cover points
------------

The cover points are SVA ``cover property`` statements. Those of the plan
above are in ``dv/coverage/cal_covers.sv``, bound into the design at the
ports of the modules named below, so that no RTL line changes. The RTL's
own ``CAL_COVER`` points, at the end of the modules, are counted with them.
Verilator writes the hits of each point into the coverage data of every
run (``--coverage-user``), and ``make coverage`` fails on a point that no
run of the suite hit. A point in a module with several instances counts as
hit when any instance hits it. Verilator merges the iterations of a
generate loop into one point, so ``cal_covers.sv`` names one block per
channel (``g_chan0`` to ``g_chan5``, as many as the build has).

The last column names up to three runs seen to hit each point, from every
unit test run and every small-build run of the list (``make coverage
COVERAGE_TESTS='^unit/|^top/small/'``). The large build has not been run
with coverage. In those runs the channel points still came from one
generate loop, so they show a write and a read on some channel, not on
each. ``c_reset_mid_traffic`` and ``rd_cover_imm_full`` were not hit in
those runs. Their tests were changed afterwards, and the entries for the two
points come from the new ``tb_outb`` runs (seeds 1 and 2) and the new
runs of ``test_reset_mid_traffic`` in both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Where
     - Hit by
   * - ``g_chan<c>.c_write``: a write on channel c, for every channel of the build
     - ``cal_top`` ports
     - ``test_posted_smoke`` (small), ``test_posted_random`` (small), ``test_msi`` (small) and others
   * - ``g_chan<c>.c_read``: a read on channel c, for every channel of the build
     - ``cal_top`` ports
     - ``test_host_read`` (small), ``test_cpl_behind_mmio`` (small), ``test_peer_timeout`` (small) and others
   * - ``c_write_one_beat``: one-beat AXI write burst
     - ``cal_top`` ports
     - ``test_posted_random`` (small), ``test_errors`` (small), ``test_contain_release_random`` (small) and others
   * - ``c_write_17_beats``: 17-beat AXI write burst
     - ``cal_top`` ports
     - ``test_posted_random`` (small)
   * - ``c_write_aw_held``: AWVALID waits for AWREADY
     - ``cal_top`` ports
     - ``test_posted_random`` (small), ``test_errors`` (small), ``test_rx_credit_fill`` (small) and others
   * - ``c_write_first_partial``: first W beat of a burst with the lowest byte strobe clear
     - ``cal_top`` ports
     - ``test_posted_smoke`` (small), ``test_posted_random`` (small), ``test_rx_credit_fill`` (small) and others
   * - ``c_write_last_partial``: last W beat with the highest byte strobe clear
     - ``cal_top`` ports
     - ``test_posted_smoke`` (small), ``test_posted_random`` (small), ``test_reset_mid_traffic`` (small) and others
   * - ``c_msi_after_every_channel``: doorbell AW after a B on every channel since the previous doorbell AW
     - ``cal_top`` ports
     - ``test_msi`` (small), ``test_contain_release_random`` (small), ``test_order_msi_after_writes`` (small)
   * - ``c_cpl_split``: CplD sent with a byte count above its own length (split completion)
     - ``cal_top`` ports
     - ``test_host_read`` (small), ``test_contain_split_read`` (small)
   * - ``c_cpl_ur``: completion with UR status sent on a link
     - ``cal_top`` ports
     - ``test_unclaimed`` (small), ``test_errors`` (small), ``test_peer`` (small) and others
   * - ``c_tx_held``: a link holds TX ready low under a valid beat
     - ``cal_top`` ports
     - ``test_contain_queued_cpl`` (small)
   * - ``c_link_disable``: link disable asserted
     - ``cal_top`` ports
     - ``test_errors`` (small), ``test_contain_fenced_reads`` (small), ``test_contain_drained_time`` (small) and others
   * - ``c_cpu_read_burst``: CPU read of more than one beat
     - ``cal_top`` ports
     - ``test_cpu_mmio`` (small), ``test_tag_exhaust_linkdown`` (small), ``test_contain_fenced_reads`` (small) and others
   * - ``c_cpu_read_slverr``: CPU R beat with SLVERR
     - ``cal_top`` ports
     - ``test_cpl_timeout`` (small), ``test_tag_exhaust_linkdown`` (small), ``test_contain_fenced_reads`` (small) and others
   * - ``c_intx``: an INTx output asserted
     - ``cal_top`` ports
     - ``test_intx`` (small)
   * - ``c_reset_mid_traffic``: reset in the cycle after a W beat
     - ``cal_top`` ports
     - ``test_reset_mid_traffic`` (small, large)
   * - ``c_cause_malformed``, ``c_cause_overflow``, ``c_cause_poisoned``, ``c_cause_src_valid``, ``c_cause_nonfatal``, ``c_cause_fatal``, ``c_cause_link_down``, ``c_cause_egress_stall``: containment with each cause
     - ``cal_err_contain`` ports
     - ``c_cause_malformed``: ``test_errors`` (small), ``test_contain_fenced_reads`` (small), ``test_contain_drained_time`` (small) and others; ``c_cause_overflow``: ``test_errors`` (small), ``test_contain_release_random`` (small); ``c_cause_poisoned``: ``test_contain_release_random`` (small); ``c_cause_src_valid``: ``test_contain_release_random`` (small); ``c_cause_nonfatal``: ``test_contain_release_random`` (small); ``c_cause_fatal``: ``test_contain_release_random`` (small); ``c_cause_link_down``: ``test_contain_release_random`` (small); ``c_cause_egress_stall``: ``test_egress_stall_np`` (small), ``test_contain_release_random`` (small)
   * - ``c_drained``: a contained port reaches drained
     - ``cal_err_contain`` ports
     - ``test_errors`` (small), ``test_tag_exhaust_linkdown`` (small), ``test_contain_fenced_reads`` (small) and others
   * - ``c_errors_same_cycle``: new errors of two ports in one cycle
     - ``cal_err_event`` ports
     - ``test_unclaimed`` (small), ``test_errors`` (small), ``test_event_burst`` (small)
   * - ``c_outstanding_limit``: a destination has no room for another write
     - ``cal_order_fence`` ports
     - ``test_order_outstanding_limit`` (small)
   * - ``c_snapshot_waits``: an entry waits for its fence snapshot
     - ``cal_order_fence`` ports
     - ``test_contain_fenced_reads`` (small), ``test_contain_drained_time`` (small), ``test_contain_split_read`` (small) and others
   * - ``c_commit_in_lookup``: a CAM commit in a cycle with a lookup granted
     - ``cal_p2pcam`` ports
     - ``test_cam_commit_inflight`` (small)
   * - ``cpl_cover_tail``, ``cpl_cover_status_error``
     - ``rtl/outb/cal_outb_cpl.sv``
     - ``cpl_cover_tail``: ``tb_outb``; ``cpl_cover_status_error``: ``tb_outb``, ``test_cpu_error_log`` (small)
   * - ``rd_cover_err_chunk``, ``rd_cover_imm_full``
     - ``rtl/outb/cal_outb_rd.sv``
     - ``rd_cover_err_chunk``: ``tb_outb``, ``test_tag_exhaust_linkdown`` (small), ``test_contain_drained_time`` (small) and others; ``rd_cover_imm_full``: ``tb_outb``
   * - ``port_cover_timeout``, ``port_cover_report_wait``
     - ``rtl/outb/cal_outb_port.sv``
     - ``port_cover_timeout``: ``tb_outb``, ``test_cpl_timeout`` (small), ``test_cpl_timeout_same_cycle`` (small) and others; ``port_cover_report_wait``: ``test_cpl_timeout_same_cycle`` (small)
   * - ``wseg_cover_split_beat``
     - ``rtl/outb/cal_outb_wseg.sv``
     - ``tb_outb``
   * - ``wseg_cover_bounce``, ``wseg_cover_pass``
     - ``rtl/outb/cal_outb_wseg.sv``
     - ``tb_outb``
   * - ``outb_cover_bounce``
     - ``rtl/outb/cal_outb.sv``
     - ``tb_outb``
   * - ``outb_cover_park``, ``outb_cover_park_grant``
     - ``rtl/outb/cal_outb.sv``
     - ``tb_outb``, ``test_cpu_np_stuck`` (small)
   * - ``chan_idle_grant``, ``chan_run_limit``
     - ``rtl/dwr/cal_dwr_chan.sv``
     - ``chan_idle_grant``: ``tb_dwr``, ``test_posted_random`` (small), ``test_msi`` (small) and others; ``chan_run_limit``: ``tb_dwr``, ``test_rx_credit_fill`` (small), ``test_order_unsigned_wrap`` (small) and others
   * - ``route_cover_ghost``, ``route_cover_cache_hit``
     - ``rtl/route/cal_route.sv``
     - ``route_cover_ghost``: ``tb_rx``; ``route_cover_cache_hit``: ``tb_rx``, ``test_cam_commit_inflight`` (small), ``test_p2p_small_writes`` (small) and others
   * - ``syn_cover_full``
     - ``rtl/err/cal_err_syn.sv``
     - ``tb_err``
   * - ``err_cover_contain``
     - ``rtl/err/cal_err.sv``
     - ``tb_err``, ``test_errors`` (small), ``test_contain_fenced_reads`` (small) and others
   * - ``contain_cover_release``, ``contain_cover_down``
     - ``rtl/err/cal_err_contain.sv``
     - ``contain_cover_release``: ``tb_err``, ``test_errors`` (small), ``test_contain_fenced_reads`` (small) and others; ``contain_cover_down``: ``tb_err``, ``test_tag_exhaust_linkdown`` (small), ``test_contain_release_random`` (small) and others
   * - ``regs_cover_error``
     - ``rtl/regs/cal_regs.sv``
     - ``tb_regs``
   * - ``rx_cover_cancel_taken``, ``rx_cover_overflow``
     - ``rtl/rx/cal_rx.sv``
     - ``rx_cover_cancel_taken``: ``tb_rx``, ``test_errors`` (small), ``test_contain_fenced_reads`` (small) and others; ``rx_cover_overflow``: ``tb_rx``, ``test_errors`` (small), ``test_contain_release_random`` (small)
   * - ``time_cover_sample``, ``time_cover_lost``
     - ``rtl/time/cal_time.sv``
     - ``time_cover_sample``: ``tb_time``, ``test_timestamp`` (small); ``time_cover_lost``: ``tb_time``, ``test_unclaimed`` (small), ``test_errors`` (small) and others
   * - ``ptm_cover_replace``, ``ptm_cover_withdraw``,
       ``ptm_cover_response_data``: a Request replacing a pending one, an
       offer withdrawn, a ResponseD pushed
     - ``rtl/ptm/cal_ptm_port.sv``
     - ``tb_ptm`` (all three, seed 1 in Verilator)
   * - ``time_cover_all_want``, ``time_cover_conv_back_to_back``: sample,
       log and PTM asking for the converter in one cycle, conversions in
       back-to-back cycles
     - ``rtl/time/cal_time.sv``
     - ``tb_time`` (both, seed 1 in Verilator)
   * - ``tx_cover_ptm_held``: a PTM Response's start beat waiting for ready
     - ``rtl/tx/cal_tx.sv``
     - ``tb_tx`` (seed 1 in Verilator)
   * - ``log_cover_all_pending``, ``log_cover_lost``, ``log_cover_full``
     - ``rtl/time/cal_time_log.sv``
     - ``log_cover_all_pending``: ``tb_time``; ``log_cover_lost``: ``tb_time``, ``test_unclaimed`` (small), ``test_errors`` (small) and others; ``log_cover_full``: ``tb_time``, ``test_errors`` (small), ``test_cam_commit_inflight`` (small) and others

Mixed random runs
-----------------

``test_mixed_random`` takes three plusargs: ``+mixed_txns=N`` sets the TLPs
that each port sends over the whole test (160 by default), ``+mixed_rounds=N``
the number of rounds (4), and ``+mixed_stage=N`` how much of the traffic runs
(4 by default):

#. host and peer traffic on every port, with every stall;
#. adds CPU and configuration requests, MSIs, INTx and error messages;
#. adds the CAM group rewrite under traffic;
#. adds the bad TLPs, containment, release and link down and up.

CI runs seeds 1 to 4 of each build from ``list.txt`` with the defaults.
``make test-long`` runs the seeds in ``dv/tests/long.txt`` through
``dv/run_tests.py`` with 800 TLPs a port in 10 rounds (``LONG_TXNS``,
``LONG_ROUNDS``, ``LONG_SIM`` and ``LONG_JOBS`` change this). It is not part
of CI.

``make test-sweep`` runs a seed sweep of ``test_mixed_random`` at the same
long size, also outside CI. It takes ``SWEEP_VERILATOR_SEEDS`` seeds (200)
of each build in Verilator and ``SWEEP_ALT_SEEDS`` seeds (50) of each build
in the second simulator, counting up from ``SWEEP_FIRST_SEED`` (1001). The
target writes the runs files ``verilator.txt`` and ``alt.txt`` into
``SWEEP_DIR`` (``build/sweep``) and hands each to ``dv/run_tests.py`` with
``--runs``, so the seeds are not listed in the repository. The Verilator
images are built once for each build, without coverage, in ``SWEEP_DIR``,
and ``SWEEP_JOBS`` cores (2) share the compiles and the runs. Every run is
judged on its own log and written to ``results.txt`` in ``SWEEP_DIR``. One
failed run, or no run at all, fails the target, after both simulators have
run. Smaller sweeps are run by lowering the two counts, for example
``make test-sweep SWEEP_VERILATOR_SEEDS=2 SWEEP_ALT_SEEDS=2``, and
``SWEEP_BUILDS`` takes one build alone.

On the release candidate ``0874eef`` the whole of ``make regress`` ran
once, with ``JOBS=8`` on an eight-core machine that other builds, layouts
and a CI run also loaded (one-minute load 5 to 29). It passed with 601
runs passed and 0 failed in 5,893 s:

* ``make test-alt-large``: 91 passed, and the known ``test_cpl_stuck_dest``
  failed as listed;
* ``make test-long``: 10 passed;
* ``make test-sweep``: seeds 1001 to 1200 of each build in Verilator (400
  passed) and seeds 1001 to 1050 of each build in the second simulator (100
  passed).

Earlier commits ran the sweep in parts, with ``make test-sweep`` and the
counts and builds below, and it was not finished on any of them:

.. list-table::
   :header-rows: 1

   * - Part
     - Seeds run
     - Result
   * - Verilator, small build (commit ``7217d07`` [#absent]_)
     - 1001 to 1054
     - 54 passed
   * - Verilator, small build (commit ``1b59103`` [#absent]_,
       ``SWEEP_FIRST_SEED=1055``)
     - 1055 to 1144, of 1055 to 1200
     - 90 passed, the rest not run
   * - Second simulator, small build (commit ``1b59103`` [#absent]_)
     - 1001 to 1050
     - 50 passed
   * - Second simulator, large build (commit ``1b59103`` [#absent]_)
     - 1001 to 1035, of 1001 to 1050
     - 34 passed, seed 1031 failed, the rest not run
   * - Verilator, small build (commit ``baf869b``, ``SWEEP_FIRST_SEED=1145``)
     - 1145 to 1162, of 1145 to 1200
     - 18 passed, the rest not run
   * - Second simulator, large build (commit ``baf869b``,
       ``SWEEP_FIRST_SEED=1031``)
     - 1031 to 1037, of 1031 to 1050
     - 7 passed (seed 1031 with the egress fix), the rest not run
   * - Second simulator, large build (commit ``89966f1``,
       ``SWEEP_FIRST_SEED=1038``)
     - 1038 to 1050
     - 12 passed, seed 1047 failed
   * - Verilator, small build (images of commit ``9996546``)
     - 1163 to 1200
     - 38 passed
   * - Verilator, large build (images of commit ``9996546``)
     - 1001 to 1006 and 1101 to 1102, of 1001 to 1200
     - 8 passed, the rest not run
   * - Verilator, small build (commit ``54a0fb9``)
     - 1001 to 1200
     - 200 passed
   * - Verilator, large build (commit ``54a0fb9``)
     - 1001 to 1035, of 1001 to 1200
     - 35 passed, the rest not run
   * - Second simulator, small build (commit ``54a0fb9``)
     - 1001 to 1050
     - 50 passed
   * - Second simulator, large build (commit ``54a0fb9``)
     - 1001 to 1038, of 1001 to 1050
     - 38 passed, the rest not run

The parts of ``54a0fb9`` ran after ``make regress`` had passed its other
steps on that commit (``make test-alt-large``: 88 passed and the known
``test_cpl_stuck_dest``; ``make test-long``: 10 passed). Its sweep step
was stopped after its images were built, and the runs of the two Verilator
builds and of the second simulator were then made side by side with the
runner command of ``make test-sweep`` on the runs files it had written
(``--runs`` of the large-build seeds, of the small-build seeds, and
``SWEEP_VERILATOR_SEEDS=0`` for the second simulator), each with its own
results file. The large-build runs took about 90 s each on an idle core
and three times that on the loaded machine, so the large-build parts were
stopped for lack of time, as the table says. Every run that ended passed.

The first two commits differ in the RTL only by parameters whose defaults
keep the old values and by one equivalent rewrite of the slot update in
``cal_drd_slots``. Commit ``baf869b`` holds the fixes R6-1 to R6-5 and the
PTM root, and commits ``9996546`` and ``89966f1`` also hold R6-6 and R6-7,
with the same RTL and testbench. The two parts of ``baf869b`` were stopped
before their last seed, so the target wrote no ``results.txt``, and their
counts come from the log of every run, each of which ends with ``TEST
PASSED``. Seed 1047 of the second simulator was stopped once by mistake
and then run alone with the target, which failed it.

The Verilator parts of ``89966f1`` were started with ``make test-sweep``,
whose images are built at ``-O1``. On the loaded machine the two top
testbench compiles had not finished after an hour, and they were stopped.
The runs were then made with the unoptimized images of ``make test``
(with coverage) that a clean-clone run of ``.ci/run`` had built from commit
``9996546``, whose RTL and testbench are those of ``89966f1``. Each image
was called with the sweep's seed and plusargs, and a run passed when it
exited with 0 and its log held ``TEST PASSED``, the rule of
``dv/run_tests.py``. A large-build run took 510 to 746 s there, and a
small-build run about 100 s. The large build in Verilator stopped at 8 of
its 200 seeds, for lack of time. No part of the sweep was run after the
fixes R6-8 and R6-9, which change ``cal_rx``, ``cal_outb`` and
``cal_order``.

Large seed 1047 (second simulator, commit ``89966f1``) failed, and the
fault was in the test. In round 2 port 5 goes down with its link-down
trigger enabled and is released. A peer read from port 1 (requester
``0x211d``, tag ``0xab``, 128 bytes) was routed in the first cycles after
port 5 was normal again and left port 5 correctly, but the test reset the
point from which port 5's device model answers only after it had polled
the port state, released the port and written its register, so the model
skipped that read. The read timed out after 18,012 cycles, and the design
answered it with a Completer Abort and logged the timeout, as the
specification requires. The scoreboard does not model a peer read that
times out, so it took the abort as unexpected and later, at port 5's
containment in round 5, waited for a UR for the read. The test now resets
the device models' marks once the port is drained, before its release,
because nothing leaves the port until it is normal again. The seed is in
``dv/tests/long.txt`` for ``make test-long``. A test added to the testbench
changes the random streams of the second simulator, so on later commits
the seed gives other traffic, and its passes there do not show the fix.

Large seed 1031 failed in round 2 at port 1 (``not seen in order``). A CPU
configuration write (CfgWr1) waited at the head of port 1's non-posted
queue behind an older peer write, with the credits it needed. The peer
write started, and the configuration write became eligible only two
cycles after that pop, because the egress queues compared their order
stamps with the registered posted pop count. In the cycle between, a
younger CPU memory write from the posted queue was the only candidate and
started first. The specification lets a posted write pass an older request
only while that one lacks credits, so the design was wrong. The queues now
compare with the count that includes the current cycle's pop
(``cal_order_egress_port``), and the seed passes in the second simulator.
It is run by ``make test-long`` from ``dv/tests/long.txt``, because
``list.txt`` carries no run length. The sweep itself was not rerun.

The lost completion R4-3 was traced in the run that showed it (small
build, seed 101 at the long size, commit ``d8386ea``, second simulator).
The last completion of a peer read of port 0 passed its slot check, which
freed the slot, and the target's link-down flush came in the cycle after
the check's answer, while the completion waited for the target's push
engine, so it was dropped at the target and no UR was made. The R3-1 fix
(commit ``9b4a2b3``) closes such a read with a UR. In the second simulator,
``test_contain_last_cpl_flush`` (small build) loses the completion when the
link goes down 3 to 5 cycles after its last beat on ``d8386ea`` and on
``486647c``, the parent of ``9b4a2b3``, and passes on ``9b4a2b3``, on the
fix commits of R4-1, R4-2 and R4-4 and on the current RTL. A test added to
the testbench changes the random streams, so seed 101 gives other traffic
on later commits, and its passes there say nothing about this fault.

The scoreboard check of this test is stricter than the specification. It
expects every MMIO and configuration write of a port at the link in AW
order, while a posted write may pass an older configuration write that
waits for a tag or for non-posted credits. No seed has shown such a pass
yet.

The test keeps the model exact where the specification leaves a choice
open:

* Each round's peer requesters use their own device number, and the CAM
  group that is rewritten during a round holds only entries for the next
  round's device number, so no decision that the model has already taken
  can change. ``test_cam_commit_inflight`` covers a TLP that meets either
  table.
* Peer reads and the reads that are answered with UR start on a 128-byte
  boundary, because the lower address of a UR is not specified (see the
  weaknesses below).
* Configuration requests of Type 0 go to device 0 only. The specification
  does not say what happens to a Type 0 request for another device.
* The first-error log may hold any of the port's expected errors, because
  errors found by different units have no order in the specification. A
  completion that another port forwards to a port that is then contained
  may be logged as unexpected on its own port, or not, depending on whether
  the flush came before its match. The counters allow one such error for
  each completion that the model had forwarded to the contained port.
* MSI event stamps are compared with the first doorbell offer only in
  rounds without doorbell stalls, where the specification makes the two
  the same cycle.
* Receiver overflow and egress stall are not among the round events. They
  are run by ``test_contain_release_random``.
* The INTx state is compared at the end of each round, over APB and at
  ``intx_o``, not at the moment each message takes effect.
* Peer reads and writes are decided in their routing cycle, as the
  specification names it. The model takes it as 3 cycles after the first
  beat, or 2 when the port's last CAM decision (same requester ID, page
  and access type, under the current table) applies. When another route of
  the port is in progress the specification only says that the request is
  routed later. The model then takes the earliest cycle and marks the
  request loose.
* A port released with its link up is normal from the first cycle with
  ``link_disable_o`` low. A port released while its link was down, or back
  from a flush, is normal from the cycle after its link comes up, because
  the tests bring the link up only after the port reads drained. A peer
  read routed from then on reaches the port, and one routed earlier gets
  its UR. A peer write routed from then on is sent, and one routed earlier
  is discarded. A loose request routed within 64 cycles before may do
  either. Where the link model has not seen the return (a test that calls
  the release itself), a peer write during the 64 cycles after the release
  may still be sent or discarded.
* At a containment the model closes a port to peer requests when the
  trigger reaches it, a few cycles before the flush. A request routed
  before the flush, which the link model sees as the rise of
  ``link_disable_o`` or the cycle after link up falls, may still leave the
  port, and a read gets its UR either way.

Not written yet
---------------

* R6-3, a completion taken by the target's port before the end of a
  timeout's quarantine and still in its receive queue after it. Port 0
  reads a peer and the read times out. The peer's device then sends a
  completion for it, which waits in the peer's receive queue past the end
  of the quarantine (behind a host write of the peer with AW held, or
  behind completions that fill port 0's egress queue while its partner
  withholds completion credits). Port 0 then reads the peer again with the
  same requester ID, tag and address, the device answers it with new data,
  and the queue is let go. Port 0 must get one
  Completer Abort for the first read and exactly one completion, with the
  new data, for the second, and the old completion must be logged as
  unexpected on the peer's port. Until it is written, the fix is checked by
  the ``tb_drd`` held quarantine phases and the ``tb_rx`` completion counts.
* R6-3 with R6-12, the same case where the old completion waits at the
  peer's receive queue behind a completion parked for a port without
  completion credits, and the new read's completion passes it. The
  ``tb_drd`` phase with a passing completion and the ``tb_rx`` passing
  phase check the two halves apart.

Known weaknesses of the environment
-----------------------------------

* AWADDR is compared on bits [47:2]. The specification names the address
  of the first byte, and the model accepts bits [1:0] as zero or as the
  first byte enable offset, because the text does not settle which.
* Expected UR completions are compared on all header fields, with lower
  address zero and a byte count of the request's bytes (4 for anything but
  a memory read). The specification does not state these two fields for UR.
* Read completion data outside the enabled bytes of the first and last
  dwords is compared with the memory contents.
* Writes of different ports to one address are avoided, because their order
  is free and the model's memory image would not know the winner.
* The CPU path tests check the root port's own requests and their
  completions themselves. The scoreboard leaves them out while
  ``cpu_path_test`` is set, and ``test_peer_timeout`` checks Completer
  Aborts itself.
* A UR that closes a peer read after a containment is compared on its
  type, status, requester ID, tag and byte count (the bytes not yet sent).
  Its completer ID and lower address are not compared by the scoreboard.
  ``test_contain_ur_bytes`` compares the lower address itself.
* Peer traffic to a port that is not normal is sent ahead of the
  containment by ``test_contain_fenced_reads``, ``test_contain_drained_time``
  and the stall test. ``test_contain_write_after_drain`` sends peer writes to
  a drained port, and ``test_mixed_random`` sends peer reads and writes to
  such a port after the containment, from its random traffic.
* The model quarantines a peer read closed by a flush of its requester or
  its target until one timeout period and 1 us after the flush, and
  predicts a Completer Abort for a new read that matches it. A read of
  the requester that was still on its way to the target at the flush is
  not quarantined. Tests keep new reads at least 1 us from the end of the
  period, where the outcome is not exact.
* The model knows the cycle in which a port is normal again only when the
  port was drained before its link came up, or was released with its link
  up. A test that brings a link up before the port is drained would get
  predictions that are a few cycles off. A peer request routed behind
  another route of its port is loose (see the mixed random runs), and so is
  one routed while a CAM commit is in flight.
* The model counts a request as a route of its port only when it passes the
  receive checks and is not a message. If messages or dropped TLPs also
  hold the route, a peer request right behind one is routed later than the
  model takes it, and is not marked loose.
* ``test_peer_stale_cpl`` expects the new read with the old read's
  requester ID, tag and target to reach the target once the quarantine
  (one timeout period) has ended, also while the late completion still
  waits in the target's receive queue.
* The link-disable delay counts from the cycle in which the trigger's last
  beat is on the link to the first cycle with ``link_disable_o`` high.
* The tick at which a peer read times out is not visible at the ports.
  ``test_quarantine_end`` takes the latest tick before its Completer Abort
  starts on the requester's link. This holds while the abort leaves less
  than 90 cycles after the tick, and the test prints the ticks it took.
  An abort slower than that would move E one tick late and fail the held
  rounds with a last beat in E or earlier.
* The expiry cycle of a completion timeout is not visible at the ports.
  ``test_cpl_timeout_same_cycle`` takes it from a calibration read and
  assumes that R leaves as many cycles after the expiry as after a
  completion that reaches its tag in that cycle.
* A free read slot is not visible at the ports. The read slot tests count
  their 100 cycles from the first completion of a held read leaving the
  port, which is no earlier than the slot freeing.
* ``test_order_egress_np_not_starved`` takes a posted write as younger than
  a read or completion only when its last beat came in more than 48 cycles
  after the read or completion was ready. Writes inside that margin are
  not counted, so the check is looser than the rule by up to that margin.
* After an invalidation that dropped a Request, the PTM model takes the
  next Response without data as a possible answer to that Request, however
  long after its beat it leaves, because the model does not apply the
  32-cycle bound of an idle port. Until the next answer it does not know
  whether that Response's pair was stored, so ``ptm_check_counts`` does not
  compare ``CONTEXT_VALID`` and ``PTM_LAST_T2`` and ``PTM_LAST_T3`` may
  match either pair.
* Of the ordering tests, only the five host-fence tests were run against a
  fault copy of the RTL (the fence's completed counter counting down, in
  the second simulator), and all five failed on it. It has not been shown
  that each other test fails on the fault it was written for.
* The specification does not say how a multi-beat MMIO write is cut into
  MemWr TLPs. ``ref_mmio_write_tlps`` cuts at every boundary aligned to
  the maximum payload size and wherever the strobes break the byte enable
  rules, as ``outb.rst`` describes the CPU slave, and
  ``test_cpu_write_full_tlp`` compares the TLPs with that cut.
* The specification gives no error type for a CPU request answered by its
  wait bound before it left, so ``test_cpl_timeout_from_send`` does not
  compare the error counters.
* The specification does not say whether a CPU write is accepted at its
  AW or at its last W, nor how an AR and an AW taken in one cycle are
  ordered. ``test_cpu_np_after_mmio`` takes a write as accepted at the
  later of its AW and last W, and lets a request whose address handshake
  is no later than that leave in either order. A read whose AR is taken
  after the write's AW but before its last W is therefore not checked for
  order.

.. [#absent] This commit is not in this repository's history, so its tree
   cannot be checked out here. The text that names it came in with commit
   ``baf869b``.
