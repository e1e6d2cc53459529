Synthesis and timing
====================

Both builds are synthesized flat for the ASAP7 PDK at the slow corner (SS
libraries, RVT cells only) against one 360 MHz clock. The RAM wrappers in
``rtl/common`` map arrays of more than 4,096 bits to the PDK's register-file
macros (``fakeregfile_128x64``, ``fakeregfile_64x64`` and
``fakeregfile_32x46``), which synthesis reads as Liberty cells. The bodies
of the receive header queues sit in such register files. Smaller arrays,
the fields that are compared per entry and the FIFOs are flops. ``make synth`` runs both builds, writes each netlist and its reports
under ``build/synth/<build>/`` and prints the summary that every figure below
is taken from. It is not part of CI. The tool behind it is named in
``tools/README.rst``.

Constraints
-----------

``syn/cal_top.sdc`` holds the constraints and ``syn/asap7.mk`` the library
set.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk_i``
     - 2778 ps (360 MHz), ideal, no uncertainty
   * - Input and output delays, every port but the clock
     - maximum 556 ps (a fifth of the period), minimum 20 ps
   * - Input drive and output load
     - ``BUFx4_ASAP7_75t_R``, 2 fF
   * - ``rst_ni``
     - false path (it only reaches the synchronizer)
   * - Asynchronous reset pins
     - recovery timed from the reset synchronizer's output, through the
       estimate of the reset buffer tree

Setup and recovery are timed, and hold and removal are not. The minimum
delays are there for hold after layout. Each summary gives the worst
recovery slack apart.

Synthesis aims at 85% of the period and the reports time against the full
period. Aimed at the full period, the synthesis estimate of the layout called
both builds met, while the netlists it wrote missed the clock by 74 ps
(small) and 417 ps (large) when they were timed. The logic had been built
for area on paths that needed speed. Aimed at 85%, the small build gained
307 ps of slack for 0.6% more area.

Slack figures
-------------

Two figures come out of each run, and we quote the first:

* the worst setup slack of the written netlist, timed with an ideal clock
  and wire loads by fan-out, including the buffer trees synthesis puts in;
* the synthesis tool's own estimate of the layout (wires, clock tree and
  port buffers), which has proved optimistic.

Neither is a sign-off figure. No placement, clock tree or routing has been
run, and the fast corner has not been timed.

Results
-------

All figures are from ``make synth``. The first two rows are both builds on
commit ``cb16612``, which adds the fixes R6-6 to R6-9 (``design_review.rst``)
to ``cal_drd``, ``cal_outb``, the egress side of ``cal_order`` and
``cal_rx``. The small build ran alone (``make synth BUILDS=small``) and the
large build alone (``make synth BUILDS=large``), beside each other on two
threads each. Both met the clock with no failing endpoint. The worst paths
still run from ``link_fc_limit_i`` into the eligibility flags and heads of
the egress class queues (+53.3 ps large, +164.5 ps small). The large build
lost 81 ps there against commit ``6b021f2`` [#absent]_ and the small build 21
ps. We did not trace which change moved them. In the worst path of the large
build (the posted queue of egress port 7) two inverters in a row drive 42 and
41 loads and take 411 ps, because synthesis did not buffer that net. Of the 200
worst endpoints of the large build (+53.3 to +221.2 ps), 182 are egress
queue registers, 14 are receive data credit counters, two are a pick
register of the CPU path (+206.9 ps), one is in the time divider and one
in a target record of a receive header queue. None is in ``cal_drd``.

The rows of commit ``6b021f2`` [#absent]_ are both builds with the PTM root
(``cal_ptm``, the time base epoch and the shared converter, the PTM decode
in ``cal_rx``, the PTM source of the egress ports and the report of
``cal_tx``) and the egress fix that lets a request become eligible in the
cycle after the posted pop that frees it. Both met the clock with no failing
endpoint. In both the worst paths ran from ``link_fc_limit_i`` into the
eligibility flags of the egress class queues, through the posted count of
the current cycle that the egress fix compares with (+134 ps large, +185 ps
small). No path into ``cal_ptm`` was among the worst paths that the report
lists (20 pairs of buses in the large build, 12 in the small). The two
builds ran as on commit ``cb16612``.

The row of commit ``7217d07`` [#absent]_ is the small build alone, after the
fixes that take a route read into the drained decision of ``cal_err`` in the
cycle of its take, flag a read routed to a port that is not normal at the
head of the non-posted receive queue, and compare a quarantine record of
``cal_drd`` with its target's completion count. It met the clock with no
failing endpoint, so every path of these fixes meets it in synthesis. None
of the 200 worst endpoints (+259.5 to +408.2 ps) is a register of
``cal_err`` or ``cal_drd``. We did not trace the paths through the new
logic one by one. The large build was not run on this commit.

The small build of commit ``b108827`` and the large build of commit
``a89acdb`` were the released design of that time. Commit ``a89acdb`` has
every fix of that release but the last one (R5-4 in ``design_review.rst``,
one register in the ordering ingress and one output of the read unit), and
the large build was not run again after it. The rows of commit ``66c07e9``
are the design before the R5 fixes, with the two-level picks of the CPU
path and the event log, the receive queues in register files, the egress
aged bit, the route busy report and the containment fixes R4-1 to R4-4.
Synthesis still aims at 85% of the period, and the netlist is timed at the
full period. The rows of commit ``1116515`` come from the run that the unit
table below was taken from, before the containment fixes, and the last two
rows are the runs before this work, kept for comparison.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - RAM macros
     - Worst setup slack
     - Failing endpoints
   * - Small, commit ``cb16612``
     - 482,914
     - 113,017
     - 93,593
     - 92, 21,499 um\ :sup:`2`
     - +164 ps
     - 0
   * - Large, commit ``cb16612``
     - 2,420,724
     - 477,207
     - 451,973
     - 410, 99,297 um\ :sup:`2`
     - +53 ps
     - 0
   * - Small, commit ``6b021f2`` [#absent]_
     - 479,198
     - 112,769
     - 93,167
     - 92, 21,499 um\ :sup:`2`
     - +185 ps
     - 0
   * - Large, commit ``6b021f2`` [#absent]_
     - 2,417,998
     - 476,553
     - 451,497
     - 410, 99,297 um\ :sup:`2`
     - +134 ps
     - 0
   * - Small, commit ``7217d07`` [#absent]_
     - 469,427
     - 110,006
     - 91,555
     - 92 (60 ``fakeregfile_128x64``, 16 ``fakeregfile_64x64``, 16
       ``fakeregfile_32x46``), 21,499 um\ :sup:`2`
     - +260 ps
     - 0
   * - Small, commit ``b108827``
     - 463,883
     - 109,695
     - 90,807
     - 92 (60 ``fakeregfile_128x64``, 16 ``fakeregfile_64x64``, 16
       ``fakeregfile_32x46``), 21,499 um\ :sup:`2`
     - +275 ps
     - 0
   * - Large, commit ``a89acdb``
     - 2,289,308
     - 464,615
     - 433,769
     - 410 (320 ``fakeregfile_128x64``, 26 ``fakeregfile_64x64``, 64
       ``fakeregfile_32x46``), 99,297 um\ :sup:`2`
     - +114 ps
     - 0
   * - Small, commit ``66c07e9``
     - 461,768
     - 109,565
     - 90,633
     - 92, 21,499 um\ :sup:`2`
     - +252 ps
     - 0
   * - Large, commit ``66c07e9``
     - 2,278,354
     - 463,343
     - 432,674
     - 410, 99,297 um\ :sup:`2`
     - +115 ps
     - 0
   * - Small, commit ``1116515``
     - 460,083
     - 109,433
     - 90,417
     - 92, 21,499 um\ :sup:`2`
     - +273 ps
     - 0
   * - Large, commit ``1116515``
     - 2,265,555
     - 461,271
     - 431,015
     - 410, 99,297 um\ :sup:`2`
     - +155 ps
     - 0
   * - Small, commit ``5ddbf6a``
     - 580,296
     - 136,894
     - 103,919
     - 66, 17,704 um\ :sup:`2`
     - +275 ps
     - 0
   * - Large, commit ``5ddbf6a``
     - 2,665,447
     - 569,176
     - 477,991
     - 306, 84,116 um\ :sup:`2`
     - -2,125 ps
     - 5,000 or more

The synthesis estimate of the layout gives +451 ps (small) and +439 ps
(large) on commit ``cb16612``, +507 ps (small) and +407 ps (large) on the
design released with commits ``b108827`` and ``a89acdb``, and +455 ps for
the small build on commit ``7217d07`` [#absent]_. Against commit ``5ddbf6a``
the large build lost about 390,000 cells and 106,000 registers, most of them
from the receive queues and from the division circuits that the old round
robins of the CPU path indexed with ``%``.

Release candidate on commit ``8f1fbaf``
---------------------------------------

Commit ``8f1fbaf`` is the release candidate. Against commit ``cb16612`` it
adds the staged read-out and registered block releases of ``cal_drd``, the
parked CPU requests of ``cal_outb``, the peer completion and peer read
hand-back with the read park in the ingress side of ``cal_order``, the
egress eligibility stage, the stall timer of ``cal_tx`` and the completion
queue of ``cal_rx`` that lets completions pass a parked one
(``cal_rx_cplq``). Both builds ran on two threads each, beside each other
and beside unit layouts, on a machine loaded to 6 to 9 by other work.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - RAM macros
     - Worst setup slack
     - Failing endpoints
     - Wall time
     - Target
   * - Small
     - 511,222
     - 119,394
     - 102,207
     - 116 (72 ``fakeregfile_128x64``, 16 ``fakeregfile_64x64``, 28
       ``fakeregfile_32x46``), 25,790 um\ :sup:`2`
     - +240.7 ps
     - 0
     - 67 s
     - ``make synth BUILDS=small SYNTH_THREADS=2``
   * - Large
     - 2,538,461
     - 496,848
     - 472,841
     - 458 (320 ``fakeregfile_128x64``, 26 ``fakeregfile_64x64``, 112
       ``fakeregfile_32x46``), 103,253 um\ :sup:`2`
     - +129.4 ps
     - 0
     - 474 s
     - ``make synth BUILDS=large SYNTH_THREADS=2``

Both builds meet the clock with no failing endpoint. The synthesis estimate
of the layout gives +483 ps (small) and +372 ps (large).

* In the small build the worst path runs from ``link_fc_limit_i`` into the
  completion queue head of egress port 1 (``u_cpl.head_q``) in 44 cells.
  Of the 200 worst endpoints (+240.7 to +347.7 ps), 186 are egress class
  queue registers, 5 are receive data credit counters and 4 are the pick
  register of the read park (``u_park.pick_q``, from +286.5 ps), on paths
  from the parked port of the ingress completion issue
  (``u_cpl.parked_port_q``) and from a receive header queue.
* In the large build the worst path runs from the sequence count of egress
  port 2 (``seq_q``) into its non-posted queue head, in 40 cells. The
  sequence count bit drives 45 loads and then an inverter drives 90, which
  together take 742 ps, because synthesis did not buffer that net. Of the
  200 worst endpoints (+129.4 to +186.3 ps), 190 are egress class queue
  registers. The new receive completion queue appears from +167.3 ps, on
  paths from its head slot (``u_cplq.head_slot_q``) of port 6 into the read
  park, the release FIFO of the ingress side and the receive data credit
  counters.

No endpoint of ``cal_drd`` is among the 200 worst of either build, so the
block counts that failed on commits ``bb269b2`` and ``7d05c57`` now meet
the clock with room. Against commit ``cb16612`` the small build has 28,308
more cells and the large build 117,737.

After the read park on commit ``c34cfcd``
-----------------------------------------

Commit ``e7048d6`` adds the park of peer reads that find no read slot to
the release candidate. The large build missed the clock there by 68.7 ps
with 5 failing endpoints, from the receive completion queue's head
(``u_cplq.head_slot_q``) through the leave terms of the engine and the
read slots into the park's next pick (``u_park.pick_q``), and by 12.0 ps on
one path into the receive credit count. Commit ``57ffc80`` picks the park's
next offer from registered state only. Commit ``c34cfcd`` has the same RTL.

.. list-table::
   :header-rows: 1

   * - Build (commit)
     - Cells
     - Worst setup slack
     - Failing endpoints
     - Make target
   * - Small (``e7048d6``)
     - 509,519
     - +299.8 ps
     - 0
     - ``make synth BUILDS=small SYNTH_THREADS=2``
   * - Large (``e7048d6``)
     - 2,541,417
     - -68.7 ps
     - 5
     - ``make synth BUILDS=large SYNTH_THREADS=2``
   * - Small (``c34cfcd``)
     - 510,368
     - +244.9 ps
     - 0
     - ``make synth BUILDS=small SYNTH_THREADS=2``
   * - Large (``57ffc80``)
     - 2,533,223
     - +88.2 ps
     - 0
     - ``make synth BUILDS=large SYNTH_THREADS=2``

The worst path of the large build now runs from a landed queue pointer of a
read channel into the read slot table (``u_drd.u_slots.slot_q``). The
netlist of ``c34cfcd`` passed ``make gatesim`` (smoke and reset tests).

Completion queue with out-of-order release
------------------------------------------

Commit ``aac722d`` lets the receive completion queue (``cal_rx_cplq``) free
its slots, header credits and payload beats in any order, and adds the
linked free list of completion payload beats (``cal_rx_beat_list``) to
``cal_rx``. The small build ran on commit ``d0b10ae`` and the large build
on ``13b668e``, both with the RTL of ``d7d978f``, one after the other on
two threads each, on a machine loaded to 7 to 10 by other work.

.. list-table::
   :header-rows: 1

   * - Build (commit)
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - RAM macros
     - Worst setup slack
     - Failing endpoints
     - Wall time
     - Make target
   * - Small (``d0b10ae``)
     - 538,773
     - 125,094
     - 106,544
     - 116 (72 ``fakeregfile_128x64``, 16 ``fakeregfile_64x64``, 28
       ``fakeregfile_32x46``), 25,790 um\ :sup:`2`
     - +183.6 ps
     - 0
     - 176 s
     - ``make synth BUILDS=small SYNTH_THREADS=2``
   * - Large (``13b668e``)
     - 2,668,135
     - 519,913
     - 490,995
     - 458 (320 ``fakeregfile_128x64``, 26 ``fakeregfile_64x64``, 112
       ``fakeregfile_32x46``), 103,253 um\ :sup:`2`
     - +26.2 ps
     - 0
     - 1,392 s
     - ``make synth BUILDS=large SYNTH_THREADS=2``
   * - Small (``54a0fb9``)
     - 535,840
     - 125,094
     - 106,363
     - 116 (72 ``fakeregfile_128x64``, 16 ``fakeregfile_64x64``, 28
       ``fakeregfile_32x46``), 25,790 um\ :sup:`2`
     - +267.6 ps
     - 0
     - 205 s
     - ``make synth BUILDS=small SYNTH_THREADS=2``
   * - Large (``54a0fb9``)
     - 2,644,532
     - 516,361
     - 488,529
     - 458 (320 ``fakeregfile_128x64``, 26 ``fakeregfile_64x64``, 112
       ``fakeregfile_32x46``), 103,253 um\ :sup:`2`
     - -224.6 ps
     - 57
     - 1,168 s
     - ``make synth BUILDS=large SYNTH_THREADS=2``

The small build meets the clock with no failing endpoint, and the synthesis
estimate of the layout gives +418 ps. Against commit ``c34cfcd`` it has
28,405 more cells and 61 ps less slack. The worst path runs from the park
pointer of ingress port 1 (``u_park.ptr_q``) into the park's next pick
(``u_park.pick_q``) in 34 cells, of which two inverters in a row drive 81
and 82 loads and take 627 ps. The park's own file
(``rtl/order/cal_order_issue_park.sv``) did not change after commit
``c34cfcd``, and we did not trace why this path lost slack. Of the 200 worst
endpoints (+183.6 to +384.6 ps), 176 are egress class queue heads, 16 are
read registers of the route RAM of the receive completion queue
(``u_cplq.u_route.gen_flops.rdata_q``, from +343.5 ps) and 8 are park picks.
No endpoint of the beat list is among them.

The large build also meets the clock with no failing endpoint, by +26.2 ps,
and the synthesis estimate of the layout gives +280 ps. Against commit
``57ffc80`` it has 134,912 more cells and 62 ps less slack. The worst path
now runs from the head slot of the receive completion queue of port 4
(``u_cplq.head_slot_q``) through the next head pick into the read register
of its route RAM (``u_cplq.u_route.gen_flops.rdata_q``) in 59 cells. The
route RAM read registers of all eight completion queues are reached with
less than +100 ps, that of port 0 from the read pointer of its posted header
queue. Of the 200 worst endpoints (+26.2 to +139.8 ps), 119 are in the read
slot table (``u_drd.u_slots.slot_q``), 72 are route RAM read registers of
the completion queues and 9 are free flags of the read crossbar stages. The
large build took 23 minutes, three times its earlier wall time, on the
loaded machine (1,919 s of CPU time, 7.8 GB).

The small build ran again on commit ``c697663``, whose RTL differs from
that of ``d7d978f`` only in an assertion, and gave the figures of its row
above (538,773 cells, +183.6 ps). It took 262 s (240 s of CPU time,
1.6 GB) on two threads, on a machine loaded to about 23 by other work. Its
netlist passed ``make gatesim`` (smoke and reset tests).

Commit ``54a0fb9`` changes one line of logic against these runs. The
header credit guard of ``cal_rx_cplq`` now sums the committed slots
(``queued_count``) instead of the live ones. Both builds ran on that commit,
small first, on two threads each, on a machine loaded to 6 to 23 by other
work. The last two rows above give their figures.

The small build meets the clock with no failing endpoint, and the synthesis
estimate of the layout gives +417 ps. Against ``d0b10ae`` it has 2,933
cells fewer, the same registers and 84 ps more slack. The worst path is
again the park's next pick, now of ingress port 0, from its park pointer
(``u_park.ptr_q``) through 32 gates, of which two inverters in a row drive
71 loads each and take 555 ps. Of the 200 worst endpoints (+267.6 to
+421.8 ps), 157 are egress class queue heads, 13 are read registers of the
route RAMs of the receive completion queues (9 of port 0 from +335.2 ps and
4 of port 1 from +410.2 ps, each from the read pointer of its port's posted
header queue), 8 are park picks and 22 are in the CPU path, the transmit
unit, a read channel and the time divider.

The large build misses the clock by 224.6 ps with 57 failing endpoints,
while the synthesis estimate of the layout still gives +124 ps. The worst
path starts at the head slot of the receive completion queue of port 1
(``gen_port[1].u_rx.gen_class[2].gen_cpl.u_cplq.head_slot_q[3]``) and ends
at the read register of its route RAM
(``gen_port[1].u_rx.gen_class[2].gen_cpl.u_cplq.u_route.gen_flops.rdata_q[1]``),
through 59 gates. The same path, of port 4, was the worst on ``13b668e``
with +26.2 ps. Inverters on it drive 57, 17 and 25 loads and take 186, 160
and 160 ps.
Every failing endpoint lies in a completion queue of ports 0 to 5:

* 53 are read registers of the route RAM, the worst of each port at
  -224.6 ps (port 1), -197.0 ps (4), -184.0 ps (3), -157.1 ps (0),
  -120.2 ps (5) and -21.1 ps (2);
* 4 are the bypass selects of the route and body RAMs
  (``route_bypass_sel_q``, ``body_bypass_sel_q``) of ports 1, 3 and 4, the
  worst at -66.7 ps.

The paths start at the queue's own head slot (ports 1 and 4), at the read
pointer of the posted header queue (ports 0 and 3), at the port encoder of
the peer CAM (``u_p2pcam.enc_port_q``, port 5) and at the head of the route
unit (port 2). The changed sum feeds only the header credit return
(``release_hdr_o``, registered in ``cal_rx_credit``) and the withheld count,
both through registers, so it is on none of these paths. The RTL of the
head pick did not change, and synthesis built it 251 ps slower this time.
We did not trace why. Against ``13b668e`` the large build has 23,603 cells
and 3,552 registers fewer. Of its 200 worst endpoints (-224.6 to
+125.2 ps), 197 are in ``cal_rx``: 72 route RAM read registers, 76 read
address pins of the header body macros of the completion queues (from
+20.7 ps), 18 head slots, 10 bypass selects and one passed flag of those
queues, 9 heads of the completion beat list, 9 credit counters and 2
registers of the route stage of a posted header queue. The other 3 are in
the read slot table (``u_drd.u_slots.slot_q``, from +107.6 ps). The large
build took 19.5 minutes (1,796 s of CPU time, a peak of 7.4 GiB).

Release candidate on commit ``0874eef``
---------------------------------------

Commit ``0c10fd7`` holds the per-port completion parks of ``cal_order``
and reads the routes of the receive completion queue at both next-head
picks, so that the pop only selects (``doc/rx_route.rst``). Its large build
missed the clock by 126.7 ps with 161 failing endpoints (2,659,740 cells,
synthesis estimate of the layout +317 ps). Every failing path ran inside
``cal_drd``, the worst from the read pointer of a landed-read queue of a
read channel (``u_drd.gen_chan[2].u_chan.gen_landed[1].u_landed.read_ptr_q``)
through the queue's read mux, the slot table, the port pick and the start
event into the read slot table (``u_drd.u_slots.slot_q``). No path of the
completion queues failed. The build folder of that run was lost with its
machine, so only these figures of its summary are kept.

Commit ``0874eef`` keeps each port's oldest landed read of a channel in a
head register with its beat count (``doc/drd.rst``), so the read-out pick
starts from flops. Both builds ran on it, large first, on two threads each,
on a machine loaded to 14 to 19 by other work.

.. list-table::
   :header-rows: 1

   * - Build (commit)
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - RAM macros
     - Worst setup slack
     - Failing endpoints
     - Wall time
     - Make target
   * - Large (``0874eef``)
     - 2,655,594
     - 521,863
     - 490,089
     - 458 (320 ``fakeregfile_128x64``, 26 ``fakeregfile_64x64``, 112
       ``fakeregfile_32x46``), 103,253 um\ :sup:`2`
     - +117.4 ps
     - 0
     - about 690 s
     - ``make synth BUILDS=large``
   * - Small (``0874eef``)
     - 539,004
     - 125,286
     - 106,663
     - 116 (72 ``fakeregfile_128x64``, 16 ``fakeregfile_64x64``, 28
       ``fakeregfile_32x46``), 25,790 um\ :sup:`2`
     - +157.4 ps
     - 0
     - 229 s
     - ``make synth BUILDS=small``

Both builds meet the clock, and the synthesis estimates of the layout give
+399 ps (large) and +530 ps (small). In both the worst path is the park's
next pick in the ingress side of ``cal_order`` (``u_park.ptr_q`` to
``u_park.pick_q``, of port 4 in the large build and port 0 in the small
one), which also led the small build on ``54a0fb9``. In the large build
the next worst pairs of units are the arbiter of synthesized completions in
``cal_err`` into the doomed-slot register of non-posted header queues
(+121.7 ps), the time divider (+151.8 ps), the head slot of a receive
completion queue into the completion beat list (+154.0 ps), and the read
channels' new head registers into the read slot table, from +196.5 ps. In
the small build every other listed path has +314 ps or more. The small
build's netlist passed ``make gatesim`` (smoke and reset tests).

Completion counts of the read slots and CPU tags, commits ``68d65de`` and ``1ab82da``
--------------------------------------------------------------------------------------

Commit ``68d65de`` adds the receive units' completion notes, the count of
received and unchecked completions in every read slot and CPU tag
(``cal_outb_timer`` holds the CPU tags' timeout state), and the receipt
fence, and removes the ingress side's count of CPU completions in flight.
Commit ``1ab82da`` passes only the receipt and tag of each note to the CPU
tags and reformats the changed files. ``make synth SYN_DIR=...
SYNTH_THREADS=3`` ran both builds on each commit, large first, on a
machine loaded to about 5 to 10 by tests and layouts.

.. list-table::
   :header-rows: 1

   * - Build (commit)
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - Worst setup slack
     - Failing endpoints
     - Worst recovery slack
     - Make target
   * - Large (``1ab82da``)
     - 2,833,171
     - 527,689
     - 513,498
     - +135.2 ps
     - 0
     - +2,308.5 ps
     - ``make synth BUILDS=large``
   * - Small (``1ab82da``)
     - 551,395
     - 126,450
     - 108,217
     - +287.2 ps
     - 0
     - +2,422.5 ps
     - ``make synth BUILDS=small``
   * - Large (``68d65de``)
     - 2,825,601
     - 527,892
     - 514,533
     - +190.6 ps
     - 0
     - +2,308.5 ps
     - ``make synth BUILDS=large``
   * - Small (``68d65de``)
     - 549,852
     - 126,266
     - 108,187
     - +353.2 ps
     - 0
     - +2,422.5 ps
     - ``make synth BUILDS=small``

Both builds meet the clock on both commits. The counts add about 80,000
cells to the large build (2.8%). On ``1ab82da`` the large build's worst
paths run from a receive header queue's read register into the completion
beat list's head (+135.2 ps), a path whose RTL only changed in format, and
on ``68d65de`` from a port's credit limit input into the transmit unit's
command registers (+190.6 ps). In neither run is an endpoint of the read
slot table among the 200 worst of the path report. The small build's worst
path on ``1ab82da`` runs from the route's target read pointer into the same
head register (+287.2 ps). The estimates of the layout give +417 ps (large)
and +418 ps (small) on ``1ab82da``. The small build's netlist of
``1ab82da`` passed ``make gatesim`` (smoke and reset tests), as did that of
``68d65de``.

Timeouts against the port and the large build's paths, commit ``070f42b``
--------------------------------------------------------------------------

Commit ``070f42b`` adds the completion fence of the receive unit and the
waits of the read slots and CPU tags on it, reports peer read timeouts at a
requester's flush, and mends the three groups of failing paths of
``12dc1cb`` in the RTL:

* the read park's next pick (``u_park.ptr_q`` to ``u_park.pick_q``) now
  takes the lowest ready entry at or after the pointer, else the lowest
  one, from two parallel searches, so the pointer only masks the
  candidates;
* the receive unit's free credit counts add the credits of the return
  register instead of those released in the same cycle, so the late pops
  end at that register;
* ``cal_drd`` registers the match of a peer completion and applies it to
  the slot table one cycle later, after a check that the slot still holds
  the same open read. The answer to the ordering unit comes one cycle
  later.

``make synth SYN_DIR=... SYNTH_THREADS=3`` ran both builds, large first, on
a machine loaded to 8 to 11 by tests and layouts.

.. list-table::
   :header-rows: 1

   * - Build (commit)
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - Worst setup slack
     - Failing endpoints
     - Worst recovery slack
     - Make target
   * - Large (``070f42b``)
     - 2,748,088
     - 524,560
     - 502,804
     - +146.2 ps
     - 0
     - +2,308.5 ps
     - ``make synth BUILDS=large``
   * - Small (``070f42b``)
     - 545,999
     - 126,008
     - 107,315
     - +285.7 ps
     - 0
     - +2,422.5 ps
     - ``make synth BUILDS=small``

Both builds meet the clock. The large build's worst paths now run from the
egress side's sequence register into its queue counts and the transmit
unit's command registers (+146.2 ps to +232 ps). The three groups of
``12dc1cb`` and the new apply stage of ``cal_drd`` are not among the
200 worst endpoints of the path report, whose last has +256.2 ps. The small build's worst path runs from the CPU read
register into the read queues of ``cal_outb``. The estimates of the layout
give +410 ps (large) and +481 ps (small). The small build's netlist passed
``make gatesim`` (smoke and reset tests).

Port faults mended after release 1.3, commit ``12dc1cb``
---------------------------------------------------------

Commit ``12dc1cb`` holds the mends of the faults at the ports found after
release 1.3 (completion timeouts from the send with withdrawn requests, the
posted write buffer's freed rows, the transmit flush that sends a TLP
whole, B error counts, R errors of flushed reads, UR byte counts, Memory
Space Enable of peer windows, prefixed TLPs and reserved completion
statuses), and the constraints that time recovery at the asynchronous
pins. ``make synth SYNTH_THREADS=2`` ran both builds on its RTL, large
first, on a machine loaded to 6 to 9 by layouts and tests. Commit
``2735f81`` changes that RTL only by one cover statement, which synthesis
leaves out.

.. list-table::
   :header-rows: 1

   * - Build (commit)
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - Worst setup slack
     - Failing endpoints
     - Worst recovery slack
     - Wall time
     - Make target
   * - Large (``12dc1cb``)
     - 2,733,762
     - 526,477
     - 501,122
     - -136.6 ps
     - 191
     - +2,370.2 ps
     - about 600 s
     - ``make synth BUILDS=large``
   * - Small (``12dc1cb``)
     - 545,496
     - 125,641
     - 107,333
     - +284.4 ps
     - 0
     - +2,422.5 ps
     - about 100 s
     - ``make synth BUILDS=small``

The RAM macros are those of ``0874eef`` in both builds. The synthesis
estimates of the layout give +81 ps (large) and +480 ps (small).

The large build misses the clock. The failing endpoints fall in four
groups:

* the read park's next pick in the ingress side of ``cal_order``
  (``u_park.ptr_q`` to ``u_park.pick_q``), -136.6 ps worst, 17 endpoints,
  where two inverters in a row drive 69 and 65 loads. Its RTL is unchanged
  since ``0874eef``, where the same path led the build at +117.4 ps;
* the route's head register into the receive unit's data credit count
  (``u_route.head_q`` to ``u_rx.u_credit.data_free_q``), -105.1 ps, and the
  completion and header queues into the same count, -88.1 ps;
* the check stage of ``cal_drd`` into the read slot table (``u_drd.chk_q``
  to ``u_drd.u_slots.slot_q``), -69.4 ps, 154 endpoints. The slot table
  gained the send, withdrawal and flushed R error terms of this commit.

No attempt to mend these paths was made on this commit. The small build
meets the clock with no failing endpoint, and its worst path runs from the
time base into the nanosecond divider. Recovery is met in both builds by
more than 2.3 ns, the worst path ending in a receive unit. The small
build's netlist passed ``make gatesim`` (smoke and reset tests).

Early pass on commit ``bb269b2``
--------------------------------

Against commit ``cb16612``, commit ``bb269b2`` adds the staged read-out of
``cal_drd`` (the staging buffer of each port, the completion RAM in blocks
and the closure offers), the parked CPU requests of ``cal_outb``, the peer
completion hand-back at the ingress push engine with its fit check at the
egress side, and the larger read completion RAM of the small build. We
synthesized the small build on it before the release pass. The table above
keeps the rows of the commits it names, and this table holds only this run.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - RAM macros
     - Worst setup slack
     - Failing endpoints
     - Target
   * - Small, commit ``bb269b2``
     - 488,884
     - 113,831
     - 98,599
     - 116 (72 ``fakeregfile_128x64``, 16 ``fakeregfile_64x64``, 28
       ``fakeregfile_32x46``), 25,790 um\ :sup:`2`
     - -356 ps
     - 44
     - ``make synth BUILDS=small``

The small build misses the clock on this commit. The synthesis estimate of
the layout gives -88 ps. The 44 failing endpoints fall in two groups.

* 17 are the counts of completion RAM blocks that each port holds in a read
  channel (``held_q`` in ``cal_drd_chan``), down to -356.0 ps in channel 1,
  -287.6 ps in channel 0 and -12.6 ps in channel 2. The worst path starts
  at the read pointer of port 0's landed-read FIFO in channel 1 and passes
  75 cells. It reads the slot of the FIFO head, picks the port that starts a
  read-out and takes the block of its read (``start_entry``, lines 354 to
  408 of ``rtl/drd/cal_drd_chan.sv``). It then decodes the returned blocks
  and counts them for each port (lines 121 to 138) before the count update
  (lines 154 to 157). The RTL builds that count as a chain over every block
  of the channel, 22 in the small build and 45 in the large one. In channel
  0 the worst path starts at the ID register of the AXI read data
  (``r_id_q``) and reaches the same count through the slot of the landing
  read (lines 254 to 276), in 63 cells.
* 27 are eligibility flags of the egress class queues of port 0, down to
  -75.8 ps, from ``link_fc_limit_i``. This is the path of the earlier rows,
  through the credit check of ``cal_tx``, the posted pop, the posted count
  of the cycle (``posted_sent_d`` in ``cal_order_egress_port``) and the
  stamp compare of every queue entry. It passes 40 cells and lost 240 ps
  against commit ``cb16612``. Two inverters in a row drive 47 and 39 loads
  and take 344 ps, because synthesis did not buffer that net. We did not
  trace which change moved this path.

Synthesized alone at the small build's sizes (``make pnr-synth-drd
PNR_PARAMETERS_drd=Build=1``, with 89,201 cells), ``cal_drd`` met the clock
by +312.5 ps on the same commit. Its worst path ends in the same block
counts (channel 2) but starts at ``ctl_i`` and passes 49 cells, where the
flat run of the build built this logic in up to 75. The logic into these
counts therefore meets the clock in one synthesis and misses it by 356 ps in
the other. We did not find what makes the flat run build it deeper.

The 24 added macros are the completion RAM of each of the three channels,
now 384 beats in three rows of four ``fakeregfile_128x64`` instead of two,
and the staging buffer of each port, 32 beats of 266 bits in six
``fakeregfile_32x46``. The run took 2 min 19 s (122 s of CPU time, 1.4 GB)
on two threads, beside one unit layout on a machine loaded to 2 to 10 by
other work. The large build was not run on this commit, because that load
stayed at 7 to 10 for 25 minutes after these runs and a large build
needs 6.7 GB and about two cores for eight minutes or more.

Egress eligibility on commit ``7d05c57``
-----------------------------------------

Commit ``7d05c57`` takes the posted pop out of the stamp compare of every
egress queue entry. The entries compare the registered posted count, the
head compares its own stamp with that count for the cycle after a pop, and
the entry that loads the head is picked from the queue pointers, so the pop
only enables the load (``Order stamps`` in ``doc/p2pcam_tx.rst``). A request
or completion becomes eligible in the same cycle as before.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - RAM macros
     - Worst setup slack
     - Failing endpoints
     - Target
   * - Small, commit ``7d05c57``
     - 486,439
     - 113,879
     - 98,547
     - 116, 25,790 um\ :sup:`2`
     - -161 ps
     - 10
     - ``make synth BUILDS=small``
   * - Large, commit ``7d05c57``
     - 2,368,097
     - 474,853
     - 449,612
     - 458 (320 ``fakeregfile_128x64``, 26 ``fakeregfile_64x64``, 112
       ``fakeregfile_32x46``), 103,253 um\ :sup:`2`
     - -7,673 ps
     - 5,000 or more
     - ``make synth BUILDS=large``

The 10 failing endpoints are all block counts of ``cal_drd_chan`` (``held_q``),
down to -161.2 ps in channel 2 from its ``r_id_q``, which this commit does not
touch. On commit ``bb269b2`` the same logic gave -356.0 ps, so these figures
move by about 200 ps between runs of unchanged RTL. No endpoint of the egress
side fails. Its worst path runs from the sequence count of port 0
(``seq_q``) through the age compare, choice and pop of ``cal_tx`` into the
count of the completion queue (+160.3 ps). From ``link_fc_limit_i`` the worst
path reaches the completion queue head of port 0 (``u_cpl.head_q``) at
+185.0 ps, and no eligibility flag is among the 200 worst endpoints
(+200.9 ps and below). The synthesis estimate of the layout
gives +58 ps. The run took 98 s of CPU time and 1.4 GB on two threads, and
it was started with the machine loaded to 8.7 by other work.

An intermediate step, which changed the compares but still picked the head
entry through the pop, moved the failures onto the completion queue heads of
port 0 (-233.8 ps, 65 endpoints). There a net after the pop that selects the
head entry drove 39 and then 66 loads through two unbuffered inverters,
which took 573 ps.

We did not find the change that cost this path 240 ps against commit
``cb16612``. Between that commit and ``bb269b2`` the RTL of ``cal_tx``, the
egress port and the egress queue is unchanged, apart from the fit report
of the egress port (``src_full_o``), which reads the registered occupancy
and ends in registers of the ingress push engine. We did not compare the two
netlists.

The unit run ``make pnr-synth-order_egress`` does not contain this path,
because ``cal_tx`` is outside the unit and the pop arrives at an input with
a fifth of the period as its delay. It met the clock by +280.3 ps on commit
``bb269b2`` and by +236.1 ps on commit ``7d05c57``, both on paths from the
source pushes into the write side of port 0 (``data_free_q`` and then
``wr_offset_q``), and in neither run does a path
from the pop appear among the 200 worst endpoints.

The large build of commit ``7d05c57`` misses the clock by 7.7 ns in the
block counts of every read channel (``held_q`` in ``cal_drd_chan``, 288
endpoints down to -7,672.8 ps, from the read pointers of the landed-read
FIFOs). Synthesis reported that the clock was out of reach and relaxed its
aim for every path, so the other failures (receive to route paths down to
-3,478.3 ps, ordering issue to ``cal_outb`` and the receive units) say
little about their own logic. The report stops at 5,000 failing endpoints,
and none of them is in ``cal_order_egress`` or ``cal_tx``. The egress paths
of the large build are therefore not known to meet the clock from this run,
because endpoints past the first 5,000 are not listed. The run took 15
minutes (750 s of CPU time, 6.6 GB at its peak) on two threads, started with
the machine loaded to 7.8.

Cells by unit
-------------

``make synth-units`` synthesizes both builds again with the same script and
constraints, but with the cells grouped back into the modules of the RTL
after a flat optimization, and ``tools/synth_report.py --units`` adds each
unit up over its own modules. It fails on a missing section, a line it does
not recognize, or units that do not add up to the cells and registers of the
run. Its slack is not quoted, because ``make synth`` is the timing run. On
commit ``1116515`` both builds came to the same totals as ``make synth``.

The cells that synthesis leaves in ``cal_top`` itself (buffers and the
logic between units that it moved there) are listed as glue. Cells,
registers and area are for all instances of a unit together. The table is
from commit ``1116515``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances (large / small)
     - Cells, large
     - Registers, large
     - Area, large (um\ :sup:`2`)
     - Cells, small
     - Registers, small
     - Area, small (um\ :sup:`2`)
   * - ``cal_drd``
     - 1 / 1
     - 696,431
     - 98,709
     - 139,319
     - 73,061
     - 16,615
     - 18,127
   * - ``cal_outb``
     - 1 / 1
     - 395,791
     - 93,471
     - 70,134
     - 99,979
     - 24,019
     - 17,352
   * - ``cal_rx``
     - 8 / 2
     - 336,110
     - 103,495
     - 94,407
     - 83,135
     - 25,672
     - 23,471
   * - ``cal_order`` egress
     - 1 / 1
     - 270,270
     - 61,112
     - 48,036
     - 62,306
     - 15,220
     - 11,433
   * - ``cal_top`` glue
     - 1 / 1
     - 168,828
     - 0
     - 13,439
     - 39,356
     - 0
     - 2,882
   * - ``cal_err``
     - 1 / 1
     - 97,549
     - 21,232
     - 14,706
     - 21,297
     - 5,217
     - 3,271
   * - ``cal_dwr``
     - 1 / 1
     - 66,624
     - 15,150
     - 9,962
     - 18,888
     - 5,054
     - 2,905
   * - ``cal_order`` ingress
     - 8 / 2
     - 62,746
     - 20,940
     - 11,202
     - 13,892
     - 4,777
     - 2,497
   * - ``cal_p2pcam``
     - 1 / 1
     - 58,207
     - 14,575
     - 10,294
     - 15,523
     - 3,687
     - 2,610
   * - ``cal_tx``
     - 8 / 2
     - 57,548
     - 18,968
     - 10,095
     - 14,675
     - 4,738
     - 2,545
   * - ``cal_regs``
     - 1 / 1
     - 21,684
     - 4,629
     - 3,554
     - 5,964
     - 1,464
     - 999
   * - ``cal_route``
     - 8 / 2
     - 16,937
     - 5,744
     - 2,962
     - 3,488
     - 1,308
     - 623
   * - ``cal_cdiv_chan`` and ``cal_cdiv_ns``
     - 9 / 3
     - 8,450
     - 1,132
     - 1,067
     - 4,598
     - 594
     - 576
   * - ``cal_time``
     - 1 / 1
     - 8,172
     - 2,112
     - 1,826
     - 3,910
     - 1,066
     - 1,127
   * - ``cal_order``, rest, and ``cal_rst_sync``
     - 1 / 1
     - 208
     - 2
     - 10
     - 11
     - 2
     - 1

The read unit is now the largest in the large build. Its per-channel
landed-data FIFOs and the indexed reads of the 256-entry slot table (5,248
of 41,984 bits in each of six channels) make most of it.

Worst paths
-----------

No endpoint fails in either build. The worst paths of the large build run
inside the read unit, from a channel's landed-data FIFO read pointer to the
landed counts of other channels and to the slot table (+115 to +155 ps),
from the route's CAM target queue to the receive data credit counters
(+137 ps), and from the posted queue's read pointer to the same counters
(+143 ps). In the small build they run from ``link_fc_limit_i`` to the
egress queue heads and the transmit command registers (+252 to +369 ps).
The round robins that failed at commit ``5ddbf6a`` (the CPU write table, a
port's read transactions and the event log grant) no longer appear among
the 200 worst endpoints.

Changes made for timing
-----------------------

* Synthesis aims at 85% of the period, as described above.
* ``cal_p2pcam`` registers every port's request fields each cycle and picks
  the granted ones after the edge, so the field select is off the grant
  path. The priority encode moved into the compare cycle, so responses reach
  the route units from registers. The response still comes two cycles after
  the grant.
* ``cal_route`` takes the target of each CAM response from a queue of the
  waiting entries' indexes instead of a search over its result buffer. This
  shortens the write-back at the start of the path from the route unit
  through the receive queue head and the issue pop into the credit counters.
* Every pick of the CPU path over more than 16 requesters is split in two
  levels: a registered pick in each group of 16, then one over the groups
  (``cal_outb_pick``, ``doc/outb.rst``). This covers the write table's free
  search and B pick (304 entries), a port's read transactions (36) and its
  slot choice (32).
* The event log grant finds the first waiting slot in groups of nine, then
  among the groups, in the same round-robin order as before
  (``cal_time_log_arb``).

A fan-out limit was tried on commit ``cb16612`` and is not applied. With
``set_max_fanout 24`` on the design, added to a copy of the constraints,
the large build met the clock by +178.2 ps instead of +53.3 ps for 2.9%
more cells (2,491,930) and 0.6% more area. The small build gained nothing
(+164.3 ps, 495,153 cells). Of the unit layouts, ``cal_outb`` gained 36 ps
of WC setup slack (+122.5 ps) and the egress side of ``cal_order`` lost
61 ps (+63.2 ps). The limit is a choice for a large build that misses the
clock, and every unit layout would then need to be run again.

Arrays over the macro limit
---------------------------

We list every flop array of more than 4,096 bits, with entries and width from
the parameters of each build and the instances counted through the
hierarchy. Arrays of exactly 4,096 bits are listed too, because they sit at
the limit. The list was taken from the elaborated design of both builds
(every variable of array type), leaving out combinational arrays and the
macro simulation models. Figures give the large build first, then the small
one.

.. list-table::
   :header-rows: 1

   * - File
     - Array
     - Entries x bits
     - Instances
     - Total bits
     - Kept in
     - Reason
   * - ``rtl/rx/cal_rx_hdrq.sv``
     - ``hdr_q``, posted
     - 64 x 128
     - 8 / 2
     - 65,536 / 16,384
     - register file
     - moved, with ``data_ptr`` and the stamp, to a 64 x 145 body file
   * - ``rtl/rx/cal_rx_hdrq.sv``
     - ``hdr_q``, non-posted and completion
     - 32 x 128
     - 16 / 4
     - 65,536 / 16,384
     - register file
     - moved, with ``data_ptr`` and the stamp, to a 32 x 145 body file
   * - ``rtl/rx/cal_rx_hdrq.sv``
     - ``route_result_q``, posted
     - 64 x 63
     - 8 / 2
     - 32,256 / 8,064
     - flops
     - behind the wrapper in its own file, which stays in flops below the
       limit. The CAM version, peer bit and egress port of each entry stay
       in flops for the compares
   * - ``rtl/rx/cal_rx.sv``
     - route backlog headers (new, replaces the route read of ``hdr_q``)
     - 128 x 128
     - 8 / 2
     - 131,072 / 32,768
     - register file
     - one write and one read in arrival order
   * - ``rtl/drd/cal_drd_slots.sv``
     - ``slot_q``
     - 256 x 154 / 32 x 154
     - 1 / 1
     - 39,424 / 4,928
     - flops
     - every slot compares its deadline with the tick count and its target
       with the flushed ports in every cycle
   * - ``rtl/drd/cal_drd_slots.sv``
     - ``quarantine_q``
     - 256 x 51 (small build 32 x 51, below the limit)
     - 1 / 1
     - 13,056 / 1,632
     - flops
     - every record compares its deadline with the tick count in every
       cycle
   * - ``rtl/p2pcam/cal_p2pcam.sv``
     - ``shadow_q``, ``active_q``
     - 64 x 110 each (small build 16 x 110, below the limit)
     - 1 / 1 each
     - 14,080 / 3,520
     - flops
     - every entry is compared in parallel
   * - ``rtl/outb/cal_outb_wseg.sv``
     - ``ring_q``
     - 16 x 256
     - 1 / 1
     - 4,096 / 4,096
     - flops
     - at the limit, which the wrapper keeps in flops

Read channel release stage, commit ``f5334c3``
----------------------------------------------

Commit ``55db700`` registers the three block returns of each read channel
for one cycle before they free the block and lower the port's count
(``doc/drd.rst``), which takes the landed queue head, the read-out pick and
the landing slot read off the path into ``held_q``. No other RTL changed
against commit ``bb269b2``. The runs below are on commit ``f5334c3``, which
adds only layout settings to it.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - RAM macros
     - Worst setup slack
     - Failing endpoints
     - Target
   * - Small, commit ``f5334c3``
     - 486,107
     - 113,917
     - 98,392
     - 116, 25,790 um\ :sup:`2`
     - +233.5 ps
     - 0
     - ``make synth BUILDS=small SYNTH_THREADS=2``

The synthesis estimate of the layout gives +419 ps. The worst path runs
from ``link_fc_limit_i`` into the command registers of port 1's transmit
unit (``gen_port[1].u_tx.cmd_beats_q``), and the next ten run from the same
input into the egress class queues. No endpoint of the read unit is among
the 200 worst, of which the last has +354.4 ps. The egress paths that
missed by up to 75.8 ps on commit ``bb269b2`` now meet by 273.6 ps or
more, although this commit does not touch them. We did not trace why. The
large build was not run.

The read unit was also synthesized alone, before the change and after it.
The runs before take the RTL of commit ``bb269b2``. At the large build's
sizes they were made with a file list outside the repository that gives
that commit's ``cal_drd_chan``.

.. list-table::
   :header-rows: 1

   * - Unit and sizes
     - Before
     - After
     - Target
   * - ``cal_drd``, small build
     - +312.5 ps, into ``held_q``
     - +261.8 ps, into the slot table
     - ``make pnr-synth-drd PNR_PARAMETERS_drd=Build=1``
   * - ``cal_drd``, large build
     - -7,773.1 ps, into ``held_q``, 5,000 or more failing endpoints
     - +204.9 ps, into the slot table
     - ``make pnr-synth-drd PNR_PARAMETERS_drd=Build=0``
   * - ``cal_drd_chan``, large build's sizes (8 ports, 32 slots, 768 beats)
     - +265.9 ps, into ``held_q``
     - +376.3 ps, into the reader's read-out registers
     - ``make pnr-synth-drd_chan PNR_PARAMETERS_drd_chan="Chan=0 NumPorts=8
       NumSlots=32 RingBeats=768"``

At the large build's sizes the whole unit missed the clock by 7.8 ns
before the change, with 784,013 cells, and met it after, with 813,132.
Where one path misses by that much, synthesis no longer aims at the clock
elsewhere, so the other failing paths of the run before (down to -3,473 ps,
into the slot table) do not measure their own logic.

Alone at the small build's sizes the unit met the clock before the change
as well. Its slack fell by 50.7 ps, and its worst path now runs from the
landed queue read pointer of channel 2 through the read-out pick into the
slot table. We did not trace why it fell. A unit that meets the clock with
room is not built for its least delay, so these figures are not the margin
of the logic. In none of the runs after the change is ``held_q``
among the 200 worst endpoints.

No array in ``rtl/dwr``, ``rtl/regs`` or the ingress side of ``rtl/order``
exceeds the limit. The Type 1 header view in ``cal_regs`` (8 x 512 bits) is
combinational.

Known issues
------------

* The small build of commit ``bb269b2`` missed the clock by 356 ps and
  the large build of commit ``7d05c57`` by 7.7 ns, in the block counts of
  ``cal_drd_chan``. On the release candidate (commit ``8f1fbaf``), which
  registers the block releases, both builds meet the clock (``Release
  candidate on commit 8f1fbaf``).
* The large build of commit ``54a0fb9`` missed the clock by 224.6 ps in
  the receive completion queues, and that of ``0c10fd7`` by 126.7 ps in
  the read channels. Both builds meet the clock on ``0874eef`` (``Release
  candidate on commit 0874eef``).
* Only setup at the slow corner is timed for the full design. Hold, the
  fast corner, placement, the clock tree and routing are run unit by unit
  only (``doc/layout.rst``), and the full netlists have not been checked for
  equivalence with the RTL.
* The slack is that of the netlist with an ideal clock and wire loads by
  fan-out. It leaves no margin for clock skew or long wires beyond what the
  85% aim gives.
* The platform has Liberty for ``fakeram7_64x256`` but no LEF. Neither build
  instantiates the single-port wrapper, so no single-port macro is used.
* On commit ``cb16612`` a large-build run took 7 min 46 s (12 min of CPU
  time, 6.7 GB at its peak) on two threads, and a small-build run 77 s
  (1.4 GB), beside each other on a machine loaded by other work. An
  earlier large-build run on an idle machine took about half an hour.
* The summary lists the worst paths from the 200 worst endpoints only, so
  where wide buses fill that list it shows fewer than twenty distinct paths.

.. [#absent] This commit is not in this repository's history, so its tree
   cannot be checked out here. The text that names it came in with commit
   ``baf869b``.
