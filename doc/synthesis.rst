Synthesis and timing
====================

Both builds are synthesized flat for the ASAP7 PDK at the slow corner (SS
libraries, RVT cells only) against one 360 MHz clock. The RAM wrappers in
``rtl/common`` map arrays of more than 4,096 bits to the PDK's register-file
macros (``fakeregfile_128x64`` and ``fakeregfile_64x64``), which synthesis
reads as Liberty cells. Smaller arrays, the header queues and the FIFOs are
flops. ``make synth`` runs both builds, writes each netlist and its reports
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
     - false path, because the reset tree is not buffered before placement

Only setup is timed. The minimum delays are there for hold after layout.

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

All figures are from ``make synth``. The first two rows are the design as
it stands (commit ``5ddbf6a``, with the per-port CPU path, the per-class
stall timers and the lossless event log). The last two rows were measured
earlier, before those were added, and the row aimed at the full period also
before the two unit changes listed further down. They are kept for
comparison.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - RAM macros
     - Worst setup slack
     - Failing endpoints
   * - Small
     - 580,296
     - 136,894
     - 103,919
     - 66 (56 ``fakeregfile_128x64``, 10 ``fakeregfile_64x64``),
       17,704 um\ :sup:`2`
     - +275 ps
     - 0
   * - Large
     - 2,665,447
     - 569,176
     - 477,991
     - 306 (304 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64``),
       84,116 um\ :sup:`2`
     - -2,125 ps
     - 5,000 or more (the report lists 5,000)
   * - Large, earlier
     - 2,439,696
     - 494,211
     - 436,085
     - 306 (304 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64``),
       84,116 um\ :sup:`2`
     - +109 ps
     - 0
   * - Large, aimed at the full period
     - 2,398,031
     - 494,241
     - 430,974
     - 306 (304 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64``),
       84,116 um\ :sup:`2`
     - -417 ps
     - 1,431

Flops dominate the area. In the large build the header queues of the
receive units (``cal_rx_hdrq``, 24 copies) make about a quarter of the gates.
Sequential cells are 36% of the area in the large build and 42% in the small
one.

Cells by unit
-------------

``make synth-units`` synthesizes both builds again with the same script and
constraints, but with the cells grouped back into the modules of the RTL
after a flat optimization, and ``tools/synth_report.py --units`` adds each
unit up over its own modules. It fails on a missing section, a line it does
not recognize, or units that do not add up to the cells and registers of the
run. In this run a module with several places is built once for all of
them, which costs timing, so its slack is not quoted and ``make synth``
stays flat. Its totals are therefore close to, not equal to, those of
``make synth``: on the same commit the small build came to 571,178 cells by
unit against 580,296 flat (1.6% fewer).

The cells that synthesis leaves in ``cal_top`` itself (buffers and the
logic between units that it moved there) are listed as glue. ``order`` is
the part of ``cal_order`` outside its ingress and egress sides. Cells,
registers and area are for all instances of a unit together.

Small build, ``make synth-units`` on commit ``37382d1`` (571,178 cells,
136,860 registers, 103,152 um\ :sup:`2`):

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Registers
     - Area (um\ :sup:`2`)
     - RAM macros
   * - ``cal_rx``
     - 2
     - 166,626
     - 53,478
     - 33,603
     - 24
   * - ``cal_outb``
     - 1
     - 104,264
     - 23,986
     - 17,928
     - 8
   * - ``cal_drd``
     - 1
     - 71,972
     - 16,391
     - 18,066
     - 24
   * - ``cal_order`` egress
     - 1
     - 60,984
     - 15,140
     - 11,176
     - 8
   * - ``cal_top`` glue
     - 1
     - 58,937
     - 0
     - 4,399
     - 0
   * - ``cal_err``
     - 1
     - 21,772
     - 5,216
     - 3,308
     - 0
   * - ``cal_order`` ingress
     - 2
     - 18,674
     - 4,775
     - 3,149
     - 0
   * - ``cal_dwr``
     - 1
     - 18,627
     - 5,054
     - 2,885
     - 0
   * - ``cal_p2pcam``
     - 1
     - 15,076
     - 3,687
     - 2,581
     - 0
   * - ``cal_tx``
     - 2
     - 14,509
     - 4,734
     - 2,526
     - 0
   * - ``cal_regs``
     - 1
     - 6,037
     - 1,434
     - 1,002
     - 0
   * - ``cal_route``
     - 2
     - 4,919
     - 1,304
     - 803
     - 0
   * - ``cal_cdiv_chan`` and ``cal_cdiv_ns``
     - 3
     - 4,841
     - 594
     - 594
     - 0
   * - ``cal_time``
     - 1
     - 3,930
     - 1,065
     - 1,129
     - 2
   * - ``cal_order``, rest
     - 1
     - 7
     - 0
     - 1
     - 0
   * - ``cal_rst_sync``
     - 1
     - 3
     - 2
     - 1
     - 0

The large build was not run by unit. Its run was stopped unfinished on a
loaded machine, so its table is missing here until ``make synth-units`` is
run again.

Failing paths
-------------

The small build has no failing endpoint. Its worst path runs from the
round-robin pointer of a port's CPU read transactions to their offer
register (+275 ps), and the next ones from ``link_fc_limit_i`` to the
egress queue heads.

The large build fails at 360 MHz on two units, both changed after the
earlier large run:

.. list-table::
   :header-rows: 1

   * - Start to end
     - Worst slack
     - Path
   * - CPU path to CPU path
     - -2,125 ps
     - round-robin pick over the 304 entries of the CPU write table, into
       the B candidate registers (``u_outb.u_wr.rr_q`` to ``cand_id_q``), and
       the write table valid bits into the same-ID order links
   * - CPU path to CPU path
     - -1,702 ps
     - round-robin pick over a port's 36 read transactions, into its offer
       register (``u_rdtxn.rr_q`` to ``offer_q``)
   * - time base to time base
     - -1,664 ps
     - round-robin grant of the event log over its 17 waiting slots, into the
       per-port error type registers (``u_log.u_arb.last_q`` to
       ``error_types_q``)

These need their picks split into two levels over registered group
requests. That has not been done.

In the earlier large run no endpoint failed. Its twenty worst paths (one
for each pair of start and end registers) lay between +109 and +168 ps.
All of them ended in the egress queues, at the eligibility bits, the data
space counters and the class counts. They started at the completion queue
read pointer, or at the descriptor state of the transmit unit, and ran
through the transmit pop and the posted count.

Aimed at the full period, the large build failed at the endpoints below,
grouped by unit (start unit to end unit). Every one of them meets in the
netlist aimed at 85%.

.. list-table::
   :header-rows: 1

   * - Start to end
     - Worst slack
     - Endpoints
     - Path
   * - order egress to order egress
     - -417 ps
     - 472
     - completion queue read pointer, transmit pop, posted count, eligibility
       of every queued entry (66 levels)
   * - CPU path to CPU path
     - -228 ps
     - 29
     - read slot chain to the read result register
   * - host reads to CPU path
     - -210 ps
     - 303
     - read-out FIFO, egress source arbitration, read slot links
   * - route to receive
     - -188 ps
     - 112
     - route write-back, queue head, issue pop, credit counters (59 levels)
   * - route to order issue
     - -123 ps
     - 14
     - the same chain into the posted release FIFO
   * - host reads to host reads
     - -121 ps
     - 437
     - landed-data FIFO head to the slot table
   * - order egress to transmit
     - -113 ps
     - 27
     - queue head to the transmit command registers
   * - time base to divider
     - -67 ps
     - 4
     - divider request select into the first adder stage
   * - receive to receive
     - -61 ps
     - 13
     - queue head, issue pop, credit counters
   * - receive to peer CAM
     - -35 ps
     - 6
     - arrival, route decode, CAM grant, request field select
   * - receive to order issue
     - -22 ps
     - 1
     - queue head to the posted release FIFO
   * - receive to route
     - -11 ps
     - 13
     - arrival, route decode, CAM grant, result buffer write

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
     - owned elsewhere, not converted here
   * - ``rtl/drd/cal_drd_slots.sv``
     - ``quarantine_q``
     - 256 x 51 (small build 32 x 51, below the limit)
     - 1 / 1
     - 13,056 / 1,632
     - flops
     - owned elsewhere, not converted here
   * - ``rtl/p2pcam/cal_p2pcam.sv``
     - ``shadow_q``, ``active_q``
     - 64 x 110 each (small build 16 x 110, below the limit)
     - 1 / 1 each
     - 14,080 / 3,520
     - flops
     - owned elsewhere, not converted here. Every entry is compared in
       parallel
   * - ``rtl/outb/cal_outb_wseg.sv``
     - ``ring_q``
     - 16 x 256
     - 1 / 1
     - 4,096 / 4,096
     - flops
     - at the limit, owned elsewhere, not converted here

No array in ``rtl/dwr``, ``rtl/regs`` or the ingress side of ``rtl/order``
exceeds the limit. The Type 1 header view in ``cal_regs`` (8 x 512 bits) is
combinational.

The receive queues were moved after the results above were taken. ``make
synth`` of the small build with the queues in register files gave 461,684
cells, 108,898 registers and 90,463 um\ :sup:`2`, with 92 macros (60
``fakeregfile_128x64``, 16 ``fakeregfile_64x64``, 16 ``fakeregfile_32x46``,
21,499 um\ :sup:`2`), a worst setup slack of +228 ps and no failing
endpoint. Against the small build row above that is 27,996 registers and
13,456 um\ :sup:`2` less. The large build has not been synthesized since.

Known issues
------------

* Only setup at the slow corner is timed for the full design. Hold, the
  fast corner, placement, the clock tree and routing are run unit by unit
  only (``doc/layout.rst``), and the full netlists have not been checked for
  equivalence with the RTL.
* The slack is that of the netlist with an ideal clock and wire loads by
  fan-out. It leaves no margin for clock skew or long wires beyond what the
  85% aim gives.
* The platform has Liberty for ``fakeram7_64x256`` but no LEF. Neither build
  instantiates the single-port wrapper, so no single-port macro is used.
* A large-build run takes about half an hour on two threads of an idle
  machine.
* The large build misses 360 MHz by 2,125 ps on the CPU path and event
  log picks listed under Failing paths.
* The summary lists the worst paths from the 200 worst endpoints only, so
  where wide buses fill that list it shows fewer than twenty distinct paths.
