Layout
======

The full design is far past what the router takes in one run (571,178 cells
in the small build), so we lay it out unit by unit, each at the small
build's parameters, or at reduced sizes where a whole unit is past 40,000
cells. Every unit is synthesized alone by the same script as
the full design (``tools/synth.tcl`` with another top module and its
parameters), then placed, given a clock tree and routed by the stock
OpenROAD flow for ASAP7 from its gate netlist. One configuration
(``pnr/config.mk``) and one constraint file (``pnr/unit.sdc``) serve every
unit. The make rules are in ``syn/pnr.mk`` and the tools behind them are
named in ``tools/README.rst``. None of this is part of CI.

``make pnr`` lays out the units of the list below one after the other and
``make pnr-<unit>`` one of them. Each run ends with ``pnr/pnr_report.py``,
which reads the figures of the finished layout and fails on a missing
report, a line it does not recognize, an unrouted net, a violation left by
the router or a negative slack at either corner. ``make pnr-eq`` proves the
routed netlist of each of those units equal to its RTL. ``make
pnr-check-<unit>`` lays out one unit and then proves it, so that several
units can run side by side (``make -j3 pnr-check-rx pnr-check-drd ..``,
then ``make pnr-report``). Each layout still runs the stages of the flow
one at a time.

``make pnr`` takes every unit whole: the dividers, ``cal_p2pcam``,
``cal_dwr``, ``cal_regs``, ``cal_time``, ``cal_err``, the ingress side of
``cal_order``, port 0's ``cal_route`` and ``cal_tx`` at the small build's
parameters, and ``cal_rx``, the egress side of ``cal_order``, ``cal_drd``
and ``cal_outb`` at reduced depths and counts. It also takes the posted
payload RAM of ``cal_rx`` at the build's size, because the reduced
``cal_rx`` holds smaller RAMs. The module layouts of the four large units
came first and stay as targets of their own, outside ``make pnr``.

Constraints and settings
------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk_i``
     - 2778 ps (360 MHz), 20 ps uncertainty, propagated after the clock tree
   * - Input and output delays, every port but the clock
     - maximum 556 ps (a fifth of the period), minimum 20 ps
   * - Input drive and output load
     - ``BUFx4_ASAP7_75t_R``, 2 fF
   * - ``rst_ni``
     - timed as data, so recovery and removal are checked at every
       asynchronous reset pin
   * - Corners
     - WC (SS libraries) for placement and repair, WC and BC (FF) timed
   * - Utilization, placement density
     - 40%, 0.60
   * - Repair margins
     - setup 0 ps, hold 10 ps
   * - Hold buffers
     - up to a fifth of the cells, or the share that a unit sets
       (``PNR_HOLD_BUFFER_PERCENT_<unit>``)
   * - Second hold repair
     - after the clock tree, with a larger share of buffers, where the unit
       sets ``PNR_POST_CTS_HOLD_PERCENT`` (``pnr/hold_repair.tcl``)
   * - Second hold repair after the clock tree on placement parasitics
     - only in a unit that sets ``PNR_CTS_HOLD_PERCENT``
       (``pnr/cts_hold.tcl``), with that buffer allowance
   * - RAM macros
     - through ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` (``PNR_MACROS``
       of the unit), 2 um halo unless the unit sets another
       (``PNR_MACRO_HALO``), and a fence off the die edge where the unit
       sets one (``PNR_MACRO_FENCE``). A unit that sets
       ``PNR_MACRO_COLUMNS`` has its tiles placed by hand instead
       (``pnr/macro_columns.tcl``), and a unit with a script
       ``pnr/macros_<unit>.tcl`` has its macros placed by that script.

Synthesis of a unit uses ``syn/cal_top.sdc``, where the reset pins are not
timed because the reset net is not buffered before placement. In the layout
``rst_ni`` of a unit stands for the output of the reset synchronizer in
``cal_top``, so it is given the same budget as the data inputs.

The slacks are read from the final database with the extracted parasitics
(``6_final.spef``) loaded for both corners.

Units
-----

Figures from ``make pnr-<unit>``. Cells are the logic cells and macros of
the routed netlist, without fill, tap and decap cells. Slacks are in ps.

The release candidate's figures of every unit of ``make pnr`` are in
``Release candidate on commit 8f1fbaf`` below. The rows here keep the
commits they name.

The rows of ``cal_cdiv_chan`` (both builds), ``cal_cdiv_ns``,
``cal_p2pcam``, ``cal_regs`` and ``cal_dwr`` were run again on commit
``abe2289``, together with their proofs below. Their figures came out the
same as in the earlier runs, and the files of these units did not change in
between.

The RTL of the route and transmit units, of the ingress side of the
ordering unit and of the header queues of the receive unit changed with the
discard of peer writes routed to a port that is not normal, the drop of a
held transmit beat at link down and the marking of completions whose
requester is not normal. Their rows were run again on that RTL, together
with their proofs below: the three header queues and ``cal_tx`` on commit
``0f7b762``, ``cal_route`` on ``010e5ae`` and ``cal_order_ingress`` on
``73790fe``. These commits differ only in the layout settings of
``cal_order_ingress``. The completion queue is now laid out with its
requester tracking (``TrackRequester=1``), as ``cal_rx`` builds it. The
last fix of the release (R5-4 in ``design_review.rst``) came after these
runs and adds one register and one input to ``cal_order_ingress``, so its
row and its proof were run once more, on commit ``4f2d5bb``.

The completion queue has since become a module of its own,
``cal_rx_cplq``, which lets completions pass a parked one (R6-12 in
``design_review.rst``), and ``cal_rx_hdrq`` lost its ``TrackRequester``
parameter. The completion queue rows below were run with
``cal_rx_hdrq`` as the completion queue, under the target
``make pnr-rx_hdrq_cpl`` of that RTL, which is now ``make pnr-rx_cplq``.
Neither the new module's layout and proof nor the other units that changed
with it (``cal_rx``, ``cal_order_ingress``, the egress side and ``cal_drd``)
have been run again.

On this RTL ``cal_order_ingress`` missed hold by 28 ps at WC and 34 ps at
BC with the default share of hold buffers. With a cap of 40% the flow
stopped at the clock tree on reaching its cap, with hold still 119 ps short.
It met hold with a cap of 60%, in 5,965 hold buffers.

Three later fixes changed the route, error and host read units and the
target tracking of the header queues. The route reports a read to the
drained decision of ``cal_err`` from the cycle of its take, a peer read is
decided at its route write-back in the non-posted header queue, and a
quarantine record of ``cal_drd_slots`` is held while its target still
queues completions from before its end. The rows of ``cal_route``,
``cal_err``, ``cal_drd_slots`` and the non-posted header queue, and the
whole ``cal_drd`` below, were run again on commit ``7217d07`` [#absent]_,
together with their proofs. The posted and completion header queues were not
run again, because the change to ``cal_rx_hdrq`` lies in its target tracking
(``TrackTarget=1``), which only the non-posted queue has.

On this RTL ``cal_err`` first missed hold by 143.9 ps at WC and 86.9 ps at
BC (``make pnr-err``), with the default cap of hold buffers. The worst ends
we read (the 30 worst at each corner) were all error report registers
(``report_q``), which take the error inputs through one input buffer, with
the minimum input delay of 20 ps against a clock tree of about 149 ps at
WC. With a cap of 40% the flow stopped at the clock tree on reaching its
cap (9,879 hold buffers), with hold still 158.7 ps short.

With a cap of 80% and a second hold repair after the clock tree of up to
100% (``pnr/cts_hold.tcl``), ``cal_err`` met hold on commit ``0d98838``
[#absent]_, whose ``cal_err`` RTL is that of ``7217d07`` [#absent]_. The repair
at the clock tree inserted 10,258 hold buffers for 7,228 ends. The second
repair found no end left short, and the repair after global routing added 1,041
buffers for 490 ends. Its row below is from that run.

The fixes R6-6 to R6-9 (``design_review.rst``) changed ``cal_drd``,
``cal_outb``, the egress side of ``cal_order`` and ``cal_rx``. The four
whole-unit layouts at reduced sizes (``make pnr-rx``, ``make
pnr-order_egress``, ``make pnr-drd`` and ``make pnr-outb``) were run again
on commit ``cb16612`` with their settings unchanged. Each routed every net
with no router violation and met setup and hold at both corners, and their
rows here and in the section on the host read unit and CPU path are from
that run. None of the files of the posted payload RAM (``cal_ram_1r1w``)
changed, and the module layouts of these units were not run again.

The rest of ``make pnr`` ran on the same commit too, unit by unit (``make
pnr-<unit>``, then ``make pnr-report`` over all of them), and every routed
netlist was proved by ``make pnr-eq-<unit>``. Every unit came out with the
figures of its row below, except ``cal_regs``, whose row was of commit
``abe2289``, before the PTM registers.

Against their earlier layouts the WC setup slack of ``cal_outb`` fell by
60 ps to +86.8 ps. Its worst path runs from the completion input
(``cpl_i``) into an error register of port 0 (``err_q``), and 52 hold
buffers make 1,785 ps of the 2,477 ps that it takes after the input delay.
``cal_drd`` lost 60 ps (+216.3 ps, into the slot table) and ``cal_rx`` 38
ps (+384.4 ps, into the data credit counters), and the egress side gained
39 ps (+124.6 ps, from ``ing_push_i`` to the buffer allocation offset of
an egress port). ``make pnr-paths-<unit>`` lists the worst ends and paths
of a finished layout.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Target
   * - ``cal_cdiv_chan``
     - ``NumChannels=3``
     - 821
     - +1,522.9
     - +33.0
     - +1,875.0
     - +10.8
     - 0
     - 0
     - ``make pnr-cdiv_chan``
   * - ``cal_p2pcam``
     - ``Build=1`` (16 entries, 2 ports)
     - 18,642
     - +1,023.8
     - +49.8
     - +1,495.1
     - +11.8
     - 0
     - 0
     - ``make pnr-p2pcam``
   * - ``cal_regs``
     - ``Build=1``, on commit ``cb16612`` (PTM registers)
     - 6,863
     - +1,471.6
     - +73.6
     - +1,564.3
     - +23.2
     - 0
     - 0
     - ``make pnr-regs``
   * - ``cal_dwr``
     - ``Build=1``, 30% utilization for its 3,836 port bits
     - 32,374
     - +343.6
     - +55.1
     - +1,070.7
     - +14.2
     - 0
     - 0
     - ``make pnr-dwr``
   * - ``cal_order_ingress``
     - ``NumPorts=2``, ``PortIndex=0``, hold buffers up to 60% of the cells
     - 18,454
     - +275.4
     - +24.0
     - +987.4
     - +15.3
     - 0
     - 0
     - ``make pnr-order_ingress``
   * - ``cal_cdiv_chan``, large build
     - ``NumChannels=6``
     - 785
     - +1,508.0
     - +50.0
     - +1,868.8
     - +14.9
     - 0
     - 0
     - ``make pnr-cdiv_chan6``
   * - ``cal_cdiv_ns``
     - none
     - 3,385
     - +470.4
     - +38.2
     - +1,370.9
     - +14.2
     - 0
     - 0
     - ``make pnr-cdiv_ns``
   * - ``cal_time``
     - ``Build=1``, two ``fakeregfile_64x64``, on commit ``6b021f2``
       [#absent]_ (PTM converter sharing and load epoch) and again on
       ``cb16612``
     - 8,329
     - +1,149.7
     - +59.6
     - +1,529.8
     - +13.9
     - 0
     - 0
     - ``make pnr-time``
   * - ``cal_err``
     - ``Build=1``, hold buffers up to 80% of the cells, and up to 100%
       in a second repair after the clock tree
     - 34,824
     - +987.1
     - +53.0
     - +1,327.8
     - +13.1
     - 0
     - 0
     - ``make pnr-err``
   * - ``cal_ptm``
     - ``Build=1``, 30% utilization for its port pins, on commit
       ``6b021f2`` [#absent]_ and again on ``cb16612``
     - 13,243
     - +617.8
     - +54.3
     - +1,278.4
     - +14.4
     - 0
     - 0
     - ``make pnr-ptm``
   * - ``cal_tx``
     - ``Build=1``, ``PortIndex=0``, 30% utilization for its 2,932 port
       pins, hold buffers up to 40% of the cells, on commit ``6b021f2``
       [#absent]_ (PTM report) and again on ``cb16612``. At 35% the pins did
       not fit the die edge
     - 18,200
     - +418.0
     - +66.9
     - +1,051.2
     - +18.7
     - 0
     - 0
     - ``make pnr-tx``
   * - ``cal_route``
     - ``Build=1``, ``PortIndex=0``, 30% utilization for its 1,830 port
       pins
     - 5,403
     - +575.8
     - +52.0
     - +1,110.1
     - +14.2
     - 0
     - 0
     - ``make pnr-route``
   * - ``cal_rx_hdrq``, posted queue of ``cal_rx``
     - ``Depth=64``, ``HoldUntilRelease=1``, three ``fakeregfile_64x64``
     - 29,981
     - +985.1
     - +67.3
     - +1,357.9
     - +19.8
     - 0
     - 0
     - ``make pnr-rx_hdrq_posted``
   * - ``cal_rx_hdrq``, non-posted queue of ``cal_rx``
     - ``Depth=32``, ``TrackPosted=1``, ``TrackTarget=1``, four ``fakeregfile_32x46``
     - 29,148
     - +788.3
     - +68.9
     - +1,262.1
     - +21.2
     - 0
     - 0
     - ``make pnr-rx_hdrq_np``
   * - ``cal_rx_hdrq``, completion queue of ``cal_rx``
     - ``Depth=32``, ``TrackPosted=1``, ``TrackRequester=1``, four
       ``fakeregfile_32x46``
     - 16,484
     - +861.4
     - +66.6
     - +1,275.4
     - +19.8
     - 0
     - 0
     - ``make pnr-rx_hdrq_cpl``
   * - ``cal_rx_syn``, in ``cal_rx``
     - ``PortIndex=0``, ``Depth=32``
     - 6,859
     - +910.3
     - +57.7
     - +1,287.8
     - +15.5
     - 0
     - 0
     - ``make pnr-rx_syn``
   * - ``cal_rx_credit``, in ``cal_rx``
     - none
     - 846
     - +1,108.9
     - +34.2
     - +1,681.0
     - +11.1
     - 0
     - 0
     - ``make pnr-rx_credit``
   * - ``cal_rx_parse``, in ``cal_rx``
     - none, no clock (ports timed against a virtual clock)
     - 328
     - +838.0
     - +24.8
     - +1,259.6
     - +22.3
     - 0
     - 0
     - ``make pnr-rx_parse``
   * - ``cal_ram_1r1w_stream``, route order headers of ``cal_rx``
     - ``Width=128``, ``Depth=128``, two ``fakeregfile_128x64``, second hold repair
     - 2,729
     - +1,511.0
     - +47.9
     - +1,881.5
     - +11.7
     - 0
     - 0
     - ``make pnr-rx_order_hdr``
   * - ``cal_ram_1r1w``, posted payload of ``cal_rx``
     - ``Width=256``, ``Depth=256``, eight ``fakeregfile_128x64`` placed in
       columns by ``pnr/macro_columns.tcl``, 15% utilization, second hold
       repair
     - 3,923
     - +1,598.4
     - +108.9
     - +1,862.9
     - +17.4
     - 0
     - 0
     - ``make pnr-rx_posted_data``
   * - ``cal_ram_1r1w``, completion payload of ``cal_rx``
     - ``Width=256``, ``Depth=128``, four ``fakeregfile_128x64``, 10% utilization, 6 um macro halo, macros fenced off the die edge, second hold repair
     - 2,890
     - +1,838.9
     - +94.8
     - +1,905.5
     - +20.0
     - 0
     - 0
     - ``make pnr-rx_cpl_data``
   * - ``cal_order_egress_port``, in ``cal_order_egress``
     - ``NumSources=5``, four ``fakeregfile_128x64``, 30% utilization, 6 um macro halo
     - 47,995
     - +305.4
     - +60.0
     - +1,142.4
     - +16.6
     - 0
     - 0
     - ``make pnr-egress_port``
   * - ``cal_order_egress_queue``, posted and completion queues of an egress port
     - ``Depth=16``
     - 13,289
     - +1,368.1
     - +68.7
     - +1,531.9
     - +20.6
     - 0
     - 0
     - ``make pnr-egress_queue16``
   * - ``cal_order_egress_queue``, non-posted queue of an egress port
     - ``Depth=8``
     - 7,402
     - +1,464.8
     - +68.1
     - +1,562.0
     - +18.6
     - 0
     - 0
     - ``make pnr-egress_queue8``
   * - ``cal_fifo``, peer completion references in ``cal_order_egress``
     - ``Width=9``, ``Depth=8``
     - 414
     - +1,748.4
     - +38.9
     - +1,983.6
     - +17.1
     - 0
     - 0
     - ``make pnr-egress_refs``
   * - ``cal_rx``, whole, at reduced sizes
     - ``Build=1``, ``PortIndex=0``, ``PostedHdrs=8``,
       ``NonPostedHdrs=4``, ``CplHdrs=4``, ``PostedBeats=64``,
       ``CplBeats=64``, eight ``fakeregfile_64x64`` with a 6 um halo, 25%
       utilization for its 3,518 port bits, hold buffers up to 80% of the
       cells, on commit ``cb16612``
     - 50,142
     - +384.4
     - +54.1
     - +1,071.6
     - +14.3
     - 0
     - 0
     - ``make pnr-rx``
   * - ``cal_order_egress``, whole, at reduced sizes
     - ``Build=1``, ``PostedHdrs=4``, ``NonPostedHdrs=4``, ``CplHdrs=4``,
       eight ``fakeregfile_128x64`` with a 6 um halo, 20% utilization for
       its 5,131 port bits, hold buffers up to 80% of the cells, macros
       placed by ``pnr/macros_order_egress.tcl``, on commit ``cb16612``
     - 53,231
     - +124.6
     - +64.3
     - +1,039.9
     - +7.9
     - 0
     - 0
     - ``make pnr-order_egress``
   * - ``cal_drd_slots``
     - ``NumPorts=2``, ``NumChannels=3``, ``NumSlots=16``, 10% utilization
       for its 7,532 port bits
     - 53,557
     - +475.3
     - +68.7
     - +1,429.4
     - +21.5
     - 0
     - 0
     - ``make pnr-drd_slots``
   * - ``cal_drd_chan``
     - ``Chan=0``, ``NumPorts=2``, ``NumSlots=16``, ``RingBeats=256``,
       eight ``fakeregfile_128x64`` with a 6 um halo, 10% utilization for
       its 6,223 port bits
     - 25,331
     - +405.6
     - +52.4
     - +1,228.1
     - +16.3
     - 0
     - 0
     - ``make pnr-drd_chan``
   * - ``cal_fifo``, read queue of ``cal_drd``
     - ``Width=56``, ``Depth=16``
     - 3,715
     - +1,624.3
     - +55.0
     - +1,917.0
     - +18.9
     - 0
     - 0
     - ``make pnr-drd_pending``
   * - ``cal_drd_xbar``
     - ``NumPorts=2``, ``NumChannels=3``, 3% utilization for its 2,080 port
       bits
     - 3,168
     - +1,063.6
     - +24.0
     - +1,364.9
     - +15.1
     - 0
     - 0
     - ``make pnr-drd_xbar``
   * - ``cal_outb_port``
     - ``PortIndex=0``, ``NumSlots=16``, ``NumTxns=20``, ``TxnBase=0``,
       ``CpuIdWidth=8``, four ``fakeregfile_64x64``, hold buffers up to
       50% after the clock tree
     - 41,558
     - +479.9
     - +52.8
     - +1,263.4
     - +13.2
     - 0
     - 0
     - ``make pnr-outb_port``
   * - ``cal_outb_rd``
     - ``NumPorts=2``, ``NumSlots=16``, ``PortTxns=20``, ``CpuIdWidth=8``,
       30% utilization for its 2,839 port bits
     - 30,622
     - +598.9
     - +49.0
     - +1,150.3
     - +11.5
     - 0
     - 0
     - ``make pnr-outb_rd``
   * - ``cal_outb_wr``
     - ``NumPorts=2``, ``CpuIdWidth=8``, ``PortWrites=18``
     - 47,061
     - +489.6
     - +61.2
     - +1,086.0
     - +17.1
     - 0
     - 0
     - ``make pnr-outb_wr``

Receive unit and egress side at reduced sizes
---------------------------------------------

The receive unit (``cal_rx``, 60,026 cells) and the egress side of the
ordering unit (``cal_order_egress``, 62,045 cells) are past 40,000 cells at
the small build's parameters, which the requirements allow to be laid out
at reduced sizes. Each unit takes its queue depths and payload RAM sizes as
parameters, whose defaults are the sizes of both builds, and ``make
pnr-rx`` and ``make pnr-order_egress`` lay out the whole unit, parent logic
included, with smaller values. Only depths and counts change. The RTL is
the same, and the widths that follow from a depth are derived from it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameter
     - Build
     - Layout
   * - ``cal_rx``
     - ``PostedHdrs``, posted header queue
     - 64
     - 8
   * - ``cal_rx``
     - ``NonPostedHdrs``, non-posted header queue and UR completion queue
     - 32
     - 4
   * - ``cal_rx``
     - ``CplHdrs``, completion header queue
     - 32
     - 4
   * - ``cal_rx``
     - ``PostedBeats``, posted payload RAM
     - 256
     - 64
   * - ``cal_rx``
     - ``CplBeats``, completion payload RAM
     - 128
     - 64
   * - ``cal_order_egress``
     - ``PostedHdrs``, posted queue of each egress port
     - 16
     - 4
   * - ``cal_order_egress``
     - ``NonPostedHdrs``, non-posted queue of each egress port
     - 8
     - 4
   * - ``cal_order_egress``
     - ``CplHdrs``, completion queue of each egress port
     - 16
     - 4

The route order queue of ``cal_rx`` holds the sum of the three header
depths (16 entries here, 128 in the builds), and its header RAM is then
small enough for flops. The initial credits of ``cal_rx_credit`` follow the
sizes, so the reduced unit advertises 8 posted headers and 120 posted data
credits, 4 non-posted headers, and 4 completion headers with 124 data
credits. Both payload RAMs are four ``fakeregfile_64x64`` each, so the
eight ``fakeregfile_128x64`` of the posted payload RAM in the builds are not
part of this layout. Unchanged in ``cal_order_egress`` are its two egress
ports (the small build's count), the 128-beat data buffer of each port,
whose class regions are fixed fields of the buffer address, and the peer
completion reference FIFOs, whose depth must hold every completion that an
ingress port has accepted.

At these sizes ``make pnr-synth-rx`` gave 28,981 cells and ``make
pnr-synth-order_egress`` 23,446 on the RTL of commit ``9263315`` [#absent]_,
and 29,814 and 23,945 on commit ``cb16612``. With the default cap of hold
buffers, hold repair after the clock tree stopped at its cap in both units,
with 4,863
ends still short by up to 348 ps in ``cal_rx`` and 7,179 by up to 359 ps in
``cal_order_egress``, most of them paths from input ports into registers.
These first runs were stopped there. With hold buffers allowed up to 80% of
the cells, ``cal_rx`` routed clean. In ``cal_order_egress`` the macro placer
then turned two of the eight data buffer macros so that their pin edges
faced each other across a 12 um channel, and the router left 469 violations
along those pins. Its row above is from a third run, in which
``pnr/macros_order_egress.tcl`` places the macros in two rows of four, all
turned the same way.

The layout of ``cal_order_egress`` ran on commit ``ed7d70b`` [#absent]_ and
that of ``cal_rx`` on ``1a6a5af`` [#absent]_, which differs only in the layout
settings of ``cal_order_egress``. The RTL of both is that of ``9263315``
[#absent]_, which comes before the fixes R6-1 to R6-5. Those fixes added the
completion queue counts to ``cal_rx`` and the write-back record of a read's
target to its non-posted header queue, and only assertions to
``cal_order_egress``. The whole ``cal_rx`` has not been laid out again on that
RTL. Its non-posted header queue alone was (``make pnr-rx_hdrq_np``, commit
``7217d07`` [#absent]_). Their rows in the Units table above and in the
equivalence table below are the release check for these two units. In both
routed netlists every port but the clock has a minimum (20 ps) and a maximum
(555.6 ps) input or output delay in ``6_final.sdc``, which we checked against
the port list of ``6_final.v``.

Units laid out by parts
-----------------------

The module layouts below came before the whole-unit layouts above. They
stay as targets of their own (``make pnr-<part>``) but are not run by
``make pnr`` or ``make pnr-eq``, and they are not the release check of
their units.

The receive unit (``cal_rx``) and the egress side of the ordering unit
(``cal_order_egress``) were past what the router takes in one run at the
small build's parameters, so we laid out each distinct module below them,
alone and at the parameters it has in the small build. A module with
several places (the two egress ports, the posted and completion queues of
an egress port) is laid out once. Each
part is synthesized with all its inputs free, so it can keep logic that the
constant inputs of its place remove, and its cell count is not its share of
the unit. The rows of these parts in the tables above and below name the
unit they belong to.

``make pnr-split-<unit>`` synthesizes a whole unit with its hierarchy kept
and prints the cells of each module. Synthesis optimizes across the module
borders before it groups the cells back, so some cells are counted in a
module other than their own (only 4 cells are counted in ``cal_rx_syn``
outside its FIFO, for example). The split of ``cal_rx`` was run again on
commit ``52491c3``, after the changes to ``cal_rx`` and its header queues,
and that of ``cal_order_egress`` on ``d418b62``. The figures of
``cal_order_egress``, whose files did not change, came out the same.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Laid out
     - Not laid out
   * - ``cal_rx``, ``Build=1``, ``PortIndex=0`` (``make pnr-split-rx``)
     - 60,026
     - The posted and non-posted header queues (``cal_rx_hdrq``), the
       completion queue (``cal_rx_cplq``), the free list of the completion
       payload beats (``cal_rx_beat_list``), the synthesized
       completions (``cal_rx_syn``), the credit counters
       (``cal_rx_credit``), the header RAM of the route order
       (``cal_ram_1r1w_stream``), the posted and completion payload RAMs
       (``cal_ram_1r1w``) and the header decode (``cal_rx_parse``).
     - The 14,147 cells of ``cal_rx`` itself, less the header
       decode, which synthesis does not keep as a module: the input
       register, the reception context with the length and error checks,
       the route order queue, the in-flight route requests and the payload
       write pointers.
   * - ``cal_order_egress``, ``Build=1``
       (``make pnr-split-order_egress``)
     - 62,045
     - The egress port (``cal_order_egress_port``) with its arbiter, class
       queues and data buffer, the class queues alone
       (``cal_order_egress_queue``) and the peer completion reference FIFO
       (``cal_fifo``).
     - The 1,186 cells of ``cal_order_egress`` itself: the steering of
       every source to its egress port, the ready return and the headers of
       the synthesized completions.

The paths between the parts of a unit are timed only against the port
budgets of each part, as are the paths between units.

The egress port has 29,430 cells after synthesis (``make
pnr-synth-egress_port``) and 47,995 in its routed netlist, of which 13,134
are hold buffers and 2,808 port buffers. The other parts are under 20,000
cells after synthesis.

Posted payload RAM
------------------

The posted payload RAM of ``cal_rx`` (``make pnr-rx_posted_data``,
``cal_ram_1r1w`` with ``Width=256`` and ``Depth=256``) is tiled from eight
``fakeregfile_128x64``, in two rows of four columns. Each macro has all
its signal pins on its left edge, on M4 and 0.144 um apart. The macro
placer put them against the die edge or with their pins facing another
macro, and the router left violations at those pins in four runs: 1,025 at
40% utilization, 606 at 20% with a 6 um halo, 2,281 at 15% and 1,669 at
10% with the macros fenced off the die edge and halos of 6 and 10 um.

We now place the tiles by hand with ``pnr/macro_columns.tcl``, which a unit
turns on with ``PNR_MACRO_COLUMNS_<unit>`` in ``syn/pnr.mk``:

* each column of tiles (64 data bits) has a slot across the core, with its
  two rows stacked at the right end, so the pins face a channel of their
  own (17.4 um wide at 15% utilization) that holds the write data, read
  data and row select of those bits;
* the slots keep 10 um from the core edge and the rows 6 um apart;
* M5 is blocked over each pin edge, from 60 nm outside the macro to 120 nm
  inside it.

The first run, with the columns but without the M5 blockage, ended with
2,148 violations, all at the pin edges of the three columns that no M5
power strap covered. There the router reached pins by a via from M5, and
the via's M4 landing ran into the macro's own power stripes, which start
48 nm inside the edge. The first column, whose pin edge lay under a strap,
had none. With M5 blocked, the second run routed clean, on commit
``0801824`` [#absent]_. The script places a single tile array of
``cal_ram_1r1w`` and stops on any other macro, so a unit with several arrays
needs a placement of its own.

Host read unit and CPU path whole
---------------------------------

The host read unit (``cal_drd``) and the CPU path (``cal_outb``) are past
40,000 cells at the small build's sizes (79,630 and 103,540 cells in
``make pnr-split-<unit>``). The specification allows such a unit to be laid
out at reduced sizes, so we lay out each one whole, with its parent logic
and every port and channel, at fewer slots, channels and tags. The RTL is
the same. The sizes are parameters of the two units, and their defaults are
the values that the build gives, so both builds are unchanged.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameter
     - Small build
     - Layout
   * - ``cal_drd``
     - ``NumPorts``
     - 2
     - 2
   * - ``cal_drd``
     - ``NumChannels``
     - 3
     - 2
   * - ``cal_drd``
     - ``NumSlots``, slots a port
     - 16
     - 4
   * - ``cal_drd``
     - ``RingBeats``, completion RAM of a channel
     - 256
     - 128
   * - ``cal_outb``
     - ``NumPorts``
     - 2
     - 2
   * - ``cal_outb``
     - ``NumSlots``, tags a port
     - 16
     - 8
   * - ``cal_outb``
     - ``PortTxns``, reads of a port (tags and 4 waiting)
     - 20
     - 12
   * - ``cal_outb``
     - ``PortWrites``, configuration writes of a port (tags and 2 waiting)
     - 18
     - 10
   * - ``cal_outb``
     - ``CpuIdWidth``, AXI ID bits
     - 8
     - 4

The ring of a channel follows the package's own sizing for the reduced
counts (ports times slots times 512 bytes, shared by the channels and
rounded up to whole rows of 128-entry macros), so each channel has four
``fakeregfile_128x64``. Eight tags is the fewest at which the completion
RAM of a port stays in macros. At four tags it holds 4,096 bits, and the
RAM wrapper builds it from flops. The AXI ID width is the one width that
changes, because each of the two ID order tables holds an entry for every
ID value. At 8 bits and eight tags these tables are 18,931 of the 85,314
cells of the unit (``make pnr-split-outb`` with ``Build=1 NumSlots=8``).

Figures from ``make pnr-drd`` and ``make pnr-outb``, with the synthesized
cells from ``make pnr-synth-<unit>``. Slacks are in ps. Both layouts are of
commit ``cb16612``, ``cal_drd`` with its macros placed by
``pnr/macros_drd.tcl``. The text below describes the earlier layouts of
commits ``ab1bcac`` [#absent]_ (``cal_outb``) and ``0d98838`` [#absent]_
(``cal_drd``), from which these settings came.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Target
   * - ``cal_drd``
     - ``Build=1``, ``NumChannels=2``, ``NumSlots=4``, ``RingBeats=128``,
       eight ``fakeregfile_128x64`` placed by hand, each pin edge facing a
       channel of its own, 10% utilization
     - 32,101
     - 53,482
     - +216.3
     - +47.1
     - +1,029.3
     - +6.6
     - 0
     - 0
     - ``make pnr-drd``
   * - ``cal_outb``
     - ``Build=1``, ``NumSlots=8``, ``CpuIdWidth=4``, twelve
       ``fakeregfile_32x46`` with a 6 um halo, 35% utilization for its
       3,755 port bits, hold buffers up to 50% after the clock tree
     - 71,509
     - 114,504
     - +86.8
     - +24.8
     - +934.2
     - +13.7
     - 0
     - 0
     - ``make pnr-outb``

Every port bit but the clock has both a minimum and a maximum delay in the
final constraints of each layout (``6_final.sdc``). We checked this by
reading that file against the ports of the netlist, which no make target
does, on the earlier layout of ``cal_drd`` and on that of ``cal_outb``.

The first layout of ``cal_drd``, at 30% utilization, placed the four macros
of channel 0 against the die edge and those of channel 1 side by side. The
router still had 600 violations at their pins after six passes, and the run
was stopped there, so whether it would have ended clean is not known. At
10% utilization, as in ``drd_chan``, the macros were placed further apart
and the router ended with none. Its hold repair after the clock tree
stopped at its cap of 8,793 buffers, and the repair after global routing
met hold with 2,178 more. ``cal_outb`` took the settings of ``outb_port``
and routed clean in its first layout. Of its 116,555 cells, 39,610 were
hold buffers. On commit ``cb16612`` 35,063 of its 114,504 cells are.

On the RTL of commit ``7217d07`` [#absent]_ the layout of ``cal_drd`` no longer
routes clean. With the settings above but the fence, the macro placer put every
macro against the die edge, and the router left 858 violations along the
pin edges of two macros of channel 1. With the macros fenced 10 um off the
die edge (``PNR_MACRO_FENCE_drd``) it left 151, all of them along the pin
edge of one macro of channel 1 that faces the next across a 6 um gap. The
router reports them as pins or wires hemmed in by obstructions or supply
wires. In both runs the extraction refused the layout for its shorts (214
and 39), so the flow stopped before its final report and neither layout was
timed. The cell and net figures of the fenced run were read from its final
database by the routing part of ``pnr/report.tcl`` alone, which no make
target does. Its hold repair after the clock tree stopped at its cap of
9,071 buffers, and the repair after global routing added 4,139.

The macros of ``cal_drd`` are now placed by ``pnr/macros_drd.tcl`` before
the macro placer runs, in the manner of ``pnr/macro_columns.tcl``. Each
channel's four macros form one row, the row of channel 0 at a quarter of
the core height and that of channel 1 at three quarters. The core width
less a 10 um margin at each side is split into four slots of about 61 um,
and each macro sits at the right end of its slot with its pin edge facing
the 53 um channel to its left. M5 is blocked over every pin edge, as for
the posted payload RAM. With this placement the router ended with no
violation after six passes on commit ``0d98838`` [#absent]_, whose
``cal_drd_slots`` also holds the later change to the sent report of a peer
read. The hold repair after the clock tree stopped short of the margin with
9,102 buffers, and the repair after global routing met hold with 5,277 more.

``cal_outb`` misses the 40,000 cells of the specification at these sizes
(71,509 cells on commit ``cb16612``).
No choice of depths and counts alone brings it below, and we kept both
ports so that port 1 and the arbitration between the ports are laid out.
``make pnr-split-outb PNR_SPLIT_PARAMETERS_outb="Build=1 NumSlots=8
CpuIdWidth=4"`` gave the parts of its 69,277 cells on commit ``ab1bcac``
[#absent]_:

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
   * - ``cal_outb_port``, port 0
     - 12,992
   * - ``cal_outb_port``, port 1
     - 12,859
   * - ``cal_outb_wr``, with its write segment unit (11,069 cells, most of
       them the ring of sixteen 256-bit rows that holds one largest payload)
     - 17,955
   * - ``cal_outb_rd``
     - 9,101
   * - ``cal_outb`` itself
     - 16,370

With one port (``NumPorts=1``) the unit still has 52,297 cells, and with
both ports and 2-bit IDs it has 67,900 (``make pnr-synth-outb`` with those
parameters and eight tags).

Units laid out by module
------------------------

The host read unit (``cal_drd``) and the CPU path (``cal_outb``) are past
40,000 cells at the small build's parameters, so at those sizes we lay them
out module by module, each module at the parameters it has in the small
build and with the RAM macros that the small build maps for it. A module
placed several times is laid out once: the three channels of ``cal_drd``
differ only in ``Chan`` and the two ports of ``cal_outb`` only in
``PortIndex`` and ``TxnBase``, so channel 0 and port 0 stand for the
others. These module layouts stay as targets of their own, outside ``make
pnr``. The release check of the two units is the layout of each unit whole
(above). Each module layout holds the whole module with
everything below it:

* ``cal_drd_chan`` holds the channel's AR arbiter, completion RAM, landed
  queues and reader (``cal_drd_reader``);
* ``cal_outb_port`` holds the read transaction table (``cal_outb_rdtxn``),
  the completion unit (``cal_outb_cpl``) with its reassembly RAM, the
  header RAM, the configuration write queue and the pickers;
* ``cal_outb_rd`` holds its address decoder, ID order table and R queue;
* ``cal_outb_wr`` holds its address decoder, write segment unit
  (``cal_outb_wseg``), ID order table, command and B queues and pickers.

The layout of ``cal_drd_slots`` is of the RTL of commit ``7217d07`` [#absent]_,
after the quarantine record fix, and the others below of commit ``6ebc3dc``. Of
the files of these modules only ``rtl/drd/cal_drd_slots.sv`` changed in
between, apart from types and fields added to ``cal_pkg`` and
``cal_drd_pkg`` that none of the others uses. ``cal_drd_chan`` has also
gained an elaboration check of its ring size. The modules, with the cells
of their own synthesis (``make pnr-synth-<unit>``) and of their routed
netlist (``make pnr-<unit>``), which adds the clock tree, port buffers and
hold buffers:

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Places
     - Laid out as
     - Synthesized cells
     - Routed cells
   * - ``cal_drd``
     - ``cal_drd_slots``
     - 1
     - ``drd_slots``
     - 30,716
     - 53,557
   * - ``cal_drd``
     - ``cal_drd_chan``
     - 3
     - ``drd_chan``, channel 0, eight ``fakeregfile_128x64``
     - 13,184
     - 25,331
   * - ``cal_drd``
     - ``cal_fifo`` (host reads waiting for a channel, one a port)
     - 2
     - ``drd_pending``
     - 3,201
     - 3,715
   * - ``cal_drd``
     - ``cal_drd_xbar``
     - 1
     - ``drd_xbar``
     - 1,025
     - 3,168
   * - ``cal_outb``
     - ``cal_outb_port``
     - 2
     - ``outb_port``, port 0, four ``fakeregfile_64x64``
     - 24,401
     - 41,558
   * - ``cal_outb``
     - ``cal_outb_rd``
     - 1
     - ``outb_rd``
     - 23,087
     - 30,622
   * - ``cal_outb``
     - ``cal_outb_wr``
     - 1
     - ``outb_wr``
     - 38,932
     - 47,061

Two modules needed settings of their own. With the 2 um halo the eight
macros of ``cal_drd_chan`` were placed 2.4 um apart with their pins facing,
and the router left 749 violations at those pins. A 6 um halo cleared them.
``cal_outb_port`` missed hold by 104.7 ps at WC, because most of its port
bits are inputs, each of which needs about 280 ps of hold buffers behind a
clock tree of 270 ps, and the flow's repair stopped at its buffer count. At
30% utilization and 0.45 density it missed by 110.7 ps. A second hold
repair after the clock tree, allowed buffers up to half the cell count, met
it.

Not laid out at the small build's sizes is the logic that each parent
module holds between its modules. The layouts of the whole units hold it at
reduced sizes. In ``cal_drd`` that is the slot allocation of each port (the
free slot search, the quarantine match and the new slot's fields), the peer
completion check, the synthesized completions, the cancelled reads, the
busy flags and the time base. In ``cal_outb`` it is the tick and epoch
counters, the choice among the configuration write answers, the root port
header bus register and the egress push arbiter. ``make pnr-split-<unit>``
synthesizes a whole unit with its hierarchy kept and gives the share of
each part (``cal_drd`` on commit ``f39228e``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Part
     - Places
     - Cells, all places
   * - ``cal_drd``
     - ``cal_drd_chan``
     - 3
     - 29,285
   * - ``cal_drd``
     - ``cal_drd_slots``
     - 1
     - 26,979
   * - ``cal_drd``
     - own logic, not laid out
     - 1
     - 19,599
   * - ``cal_drd``
     - ``cal_fifo``
     - 2
     - 3,710
   * - ``cal_drd``
     - ``cal_drd_xbar``
     - 1
     - 57
   * - ``cal_drd``
     - total
     -
     - 79,630
   * - ``cal_outb``
     - ``cal_outb_port``
     - 2
     - 39,672
   * - ``cal_outb``
     - ``cal_outb_wr``
     - 1
     - 29,137
   * - ``cal_outb``
     - ``cal_outb_rd``
     - 1
     - 17,934
   * - ``cal_outb``
     - own logic, not laid out
     - 1
     - 16,797
   * - ``cal_outb``
     - total
     -
     - 103,540

That run optimizes across the module borders before it groups the cells
back into the modules, so logic can move between a module and its parent,
and it sees the inputs that the unit ties to constants. A module's own
synthesis has every port free. The crossbar differs most, with 57 cells
here and 1,025 alone, and the parent's share is only an approximate size
of its glue.

Equivalence
-----------

``make pnr-eq-<unit>`` proves the routed netlist of a unit (``6_final.v``)
equal to its RTL at the same parameters, with the steps that its synthesis
kept as hints. Registers are compared free (not one to one), and every
check starts from any power-up state of the RTL. By default it takes an x
of the RTL (a read past the end of an array, say) as a value. Nine units
leave the x open instead, to take any value that serves
(``PNR_EQ_OPTIONS_<unit>`` in ``syn/pnr.mk``). Only a proof passes. An
undecided run is a failure.

Those five units (``cal_dwr``, ``cal_order_ingress``,
``cal_order_egress_port``, ``cal_drd_chan`` and ``cal_drd_xbar``) were
proved before only from reset (``rst_ni`` low for two cycles) with the x
left open, because their checks from any power-up state had no answer (the
runs of ``cal_dwr`` and ``cal_order_ingress`` took the x as values). We
laid them out again (``make pnr-<unit>``), with the same figures as in the
table above, and proved each from any power-up state with the x left open,
on two threads and with a budget of 30 to 45 minutes. Each proof took
under three minutes. These runs were on commits ``563e8c1`` to
``37b1aed`` [#absent]_, which differ only in files that these units do not
read. ``make pnr-eq-<unit>`` now runs this check, and with the settings of
commit ``d760b54`` [#absent]_ and the default 30-minute budget each of the five
passed again.

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
   * - ``cal_p2pcam``
     - proved equal
   * - ``cal_regs``
     - proved equal
   * - ``cal_cdiv_chan``, large build
     - proved equal
   * - ``cal_cdiv_ns``
     - proved equal
   * - ``cal_cdiv_chan``
     - proved equal
   * - ``cal_order_ingress``
     - proved equal with the x of the RTL left open, in 52 s of a
       40-minute budget (``make pnr-eq-order_ingress``). With the x taken
       as values (``PNR_EQ_OPTIONS_order_ingress=``) it ended without an
       answer after 15 minutes on commit ``73790fe`` (exit 2).
   * - ``cal_dwr``
     - proved equal with the x of the RTL left open, in 44 s of a
       45-minute budget (``make pnr-eq-dwr``). With the x taken as values
       (``PNR_EQ_OPTIONS_dwr=``) it gave no answer within a 20-minute
       budget on commit ``abe2289`` (exit 2).
   * - ``cal_time``
     - proved equal, on commit ``6b021f2`` [#absent]_ and again on
       ``cb16612``, with the x of the RTL left open (``make pnr-eq-time``). With the x taken as values it gave no
       answer (exit 2), because the PTM result fields read the queue's
       storage while no result is valid.
   * - ``cal_err``
     - proved equal, on commit ``0d98838`` [#absent]_ and again on
       ``cb16612``, of the layout that meets hold (``make pnr-eq-err``)
   * - ``cal_tx``
     - proved equal, on commit ``6b021f2`` [#absent]_ and again on
       ``cb16612``
   * - ``cal_ptm``
     - proved equal from any power-up state, on commit ``6b021f2``
       [#absent]_ and again on ``cb16612`` (``make pnr-eq-ptm``)
   * - ``cal_route``
     - proved equal, on commit ``7217d07`` [#absent]_ and again on
       ``cb16612``. On commit ``010e5ae`` it was also proved from reset
       with the x of the RTL left open.
   * - ``cal_rx_hdrq``, posted queue of ``cal_rx``
     - proved equal
   * - ``cal_rx_hdrq``, non-posted queue of ``cal_rx``
     - proved equal, on commit ``7217d07`` [#absent]_
   * - ``cal_rx_hdrq``, completion queue of ``cal_rx``
     - proved equal
   * - ``cal_rx_syn``
     - proved equal
   * - ``cal_rx_credit``
     - proved equal
   * - ``cal_rx_parse``
     - proved equal
   * - ``cal_ram_1r1w_stream``, route order headers of ``cal_rx``
     - proved equal
   * - ``cal_ram_1r1w``, posted payload of ``cal_rx``
     - proved equal, on commit ``0801824`` [#absent]_
   * - ``cal_ram_1r1w``, completion payload of ``cal_rx``
     - proved equal
   * - ``cal_order_egress_port``
     - proved equal with the x of the RTL left open, in 138 s of a
       45-minute budget (``make pnr-eq-egress_port``). An earlier run from
       any power-up state gave no answer in 25 minutes (exit 2).
   * - ``cal_order_egress_queue``, ``Depth=16``
     - proved equal
   * - ``cal_order_egress_queue``, ``Depth=8``
     - proved equal
   * - ``cal_fifo``, peer completion references
     - proved equal
   * - ``cal_rx``, whole, at reduced sizes
     - proved equal, from any power-up state, on commit ``cb16612``, in
       31 s. On commit ``1a6a5af`` [#absent]_ it was also proved from reset
       with the x of the RTL left open.
   * - ``cal_order_egress``, whole, at reduced sizes
     - proved equal from any power-up state with the x of the RTL left
       open, on commit ``cb16612``, in 25 s (``make
       pnr-eq-order_egress``). With the x taken as values
       (``make pnr-eq-order_egress PNR_EQ_OPTIONS_order_egress=``) it ended
       without an answer after 24 minutes on commit ``ed7d70b`` [#absent]_
       (exit 2), finding no relation between the registers.
   * - ``cal_drd_slots``
     - proved equal, on commit ``7217d07`` [#absent]_
   * - ``cal_fifo``, read queue of ``cal_drd``
     - proved equal
   * - ``cal_outb_port``
     - proved equal
   * - ``cal_drd_chan``
     - proved equal with the x of the RTL left open, in 135 s of a
       45-minute budget (``make pnr-eq-drd_chan``). An earlier run from any
       power-up state had no answer within its 30-minute budget (exit 2).
   * - ``cal_drd_xbar``
     - proved equal with the x of the RTL left open, in 15 s of a 30-minute
       budget (``make pnr-eq-drd_xbar``). An earlier run from any power-up
       state found no relation between the registers and gave no answer
       (exit 2). Compared register by register on commit ``fcb0823`` [#absent]_
       (``PNR_EQ_OPTIONS_drd_xbar=EQUIV_REGISTERS=paired``, which takes the
       x as values), it found registers that no name pairs and gave no
       answer after about a minute (exit 2).
   * - ``cal_outb_rd``
     - proved equal
   * - ``cal_outb_wr``
     - proved equal
   * - ``cal_drd`` whole, at reduced sizes
     - proved equal from any power-up state with the x of the RTL left
       open, on commit ``cb16612``, in 34 s (``make pnr-eq-drd``). From
       reset with the x left open it took 29 s on the same layout. On
       commit ``ba3db1c`` [#absent]_, with the x taken as values (``make
       pnr-eq-drd PNR_EQ_OPTIONS_drd=``), the check found no relation between
       the registers and gave no answer after 30 minutes (exit 2).
   * - ``cal_outb`` whole, at reduced sizes
     - proved equal from any power-up state with the x of the RTL left
       open, on commit ``cb16612``, in 71 s (``make pnr-eq-outb``). From
       reset with the x left open it took 44 s on the same layout. With the
       x taken as values (``make pnr-eq-outb PNR_EQ_OPTIONS_outb=``) it gave
       no answer within its 30-minute budget on commit ``ba3db1c`` [#absent]_
       (exit 2).

Netlist tests
-------------

``make gatesim`` runs the small build's netlist from ``make synth`` with the
ASAP7 cell models, timing checks off, in the second simulator:

* ``test_posted_smoke`` of the top testbench;
* ``dv/gatesim/tb_gate_reset.sv``, which starts every register unknown, holds
  the inputs idle and the reset low for 16 cycles, and fails if a control
  output (valids, readies, credit returns, link controls, APB ready and
  error, interrupts) is unknown in any cycle from the fifth cycle of reset to
  64 cycles after its release.

Both passed on the netlist of commit ``54a0fb9``, the release commit
(535,840 cells, from ``make synth BUILDS=small SYNTH_THREADS=2``). Both
passed before on the netlist of commit ``c697663`` (538,773 cells, from
``make synth BUILDS=small SYNTH_THREADS=2``), where ``make gatesim`` took
15 s for the two tests with their builds (9 s the smoke test, 6 s the reset
test). Both passed before on the netlist of the release candidate, commit
``8f1fbaf`` (511,222 cells), where ``make gatesim`` took 4.5 s, and on
the netlists of commits ``cb16612`` (482,914 cells) and ``b108827``
(463,883 cells). On commit
``cb16612`` the smoke test took 12 s and the reset test 10 s, each with
its build. The netlist build leaves out the four top-level tests that read signals inside
the design (``test_contain_route_read``, ``test_contain_cpl_cut``,
``test_contain_tx_hold`` and ``test_contain_egress_push``, under
``CAL_GATE_NETLIST``), because a netlist
does not keep them. The smoke test is run with seed 1 only, and no other
top-level test has been run on a netlist.

Run times
---------

The runs of commit ``cb16612``, on two threads each (``SYNTH_THREADS=2``
and ``PNR_CORES=2``, and the proofs capped at two threads), with two to
three of them running beside each other. The layout runs include the synthesis of the unit and
the final report. The machine was shared with other work. Its load was 6
to 8 on eight cores during the first four layouts and up to 42 during the
later ones, from ``cal_err`` on, so the wall times of those runs are far
above their CPU times.

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
     - CPU time
     - Largest resident size
   * - ``make pnr-outb``
     - 246 s
     - 337 s
     - 1.6 GB
   * - ``make pnr-order_egress``
     - 197 s
     - 246 s
     - 1.1 GB
   * - ``make pnr-drd``
     - 138 s
     - 178 s
     - 1.1 GB
   * - ``make pnr-rx``
     - 103 s
     - 130 s
     - 0.8 GB
   * - ``make pnr-err``
     - 451 s
     - 105 s
     - 0.6 GB
   * - ``make pnr-dwr``
     - 489 s
     - 107 s
     - 0.6 GB
   * - ``make pnr-ptm``
     - 462 s
     - 62 s
     - 0.4 GB
   * - ``make pnr-route``
     - 250 s
     - 49 s
     - 0.4 GB
   * - ``make pnr-order_ingress``
     - 235 s
     - 64 s
     - 0.5 GB
   * - ``make pnr-time``
     - 220 s
     - 49 s
     - 0.4 GB
   * - ``make pnr-p2pcam``
     - 217 s
     - 71 s
     - 0.5 GB
   * - ``make pnr-rx_posted_data``
     - 115 s
     - 39 s
     - 0.4 GB
   * - ``make pnr-tx``
     - 46 s
     - 53 s
     - 0.5 GB
   * - ``make pnr-regs``
     - 43 s
     - 38 s
     - 0.4 GB
   * - ``make pnr-cdiv_ns``
     - 39 s
     - 31 s
     - 0.4 GB
   * - ``make pnr-cdiv_chan6``
     - 31 s
     - 26 s
     - 0.4 GB
   * - ``make pnr-cdiv_chan``
     - 25 s
     - 26 s
     - 0.4 GB
   * - ``make pnr-eq-outb``
     - 71 s
     - 61 s
     - 2.3 GB
   * - ``make pnr-eq-order_egress``
     - 25 s
     - 23 s
     - 1.1 GB
   * - ``make pnr-eq-drd``
     - 34 s
     - 26 s
     - 1.3 GB
   * - ``make pnr-eq-rx``
     - 31 s
     - 14 s
     - 0.7 GB
   * - ``make pnr-eq-err``
     - 158 s
     - 26 s
     - 0.6 GB
   * - ``make pnr-eq-dwr``
     - 37 s
     - 10 s
     - 0.7 GB
   * - ``make pnr-eq-ptm``
     - 17 s
     - 5 s
     - 0.2 GB
   * - ``make pnr-eq-route``
     - 10 s
     - 3 s
     - 0.2 GB
   * - ``make pnr-eq-order_ingress``
     - 26 s
     - 7 s
     - 0.3 GB
   * - ``make pnr-eq-time``
     - 13 s
     - 4 s
     - 0.2 GB
   * - ``make pnr-eq-p2pcam``
     - 6 s
     - 7 s
     - 0.4 GB
   * - ``make pnr-eq-rx_posted_data``
     - 2 s
     - 1 s
     - 0.1 GB
   * - ``make pnr-eq-tx``
     - 5 s
     - 8 s
     - 0.3 GB
   * - ``make pnr-eq-regs``
     - 2 s
     - 3 s
     - 0.2 GB
   * - ``make pnr-eq-cdiv_ns``
     - 3 s
     - 2 s
     - 0.1 GB
   * - ``make pnr-eq-cdiv_chan6``
     - 1 s
     - 1 s
     - 0.1 GB
   * - ``make pnr-eq-cdiv_chan``
     - 1 s
     - 1 s
     - 0.1 GB
   * - ``make synth BUILDS=large``
     - 466 s
     - 732 s
     - 6.7 GB
   * - ``make synth BUILDS=small``
     - 77 s
     - 98 s
     - 1.4 GB
   * - ``make gatesim``, smoke test
     - 12 s
     - 5 s
     - 0.8 GB
   * - ``make gatesim``, reset test
     - 10 s
     - 4 s
     - 0.7 GB

Early pass on commit ``bb269b2``
--------------------------------

Four units of ``make pnr`` changed between commits ``cb16612`` and
``bb269b2``. ``cal_drd`` gets the staged read-out (a staging buffer for each
port, the completion RAM in blocks, the closure offers) and, in the small
build, a larger completion RAM. ``cal_outb`` gets the parked CPU requests.
The ingress side of ``cal_order`` gets the peer completion hand-back at its
push engine, and the egress side the fit check that goes with it. We laid
out these four units again, each followed by its proof, before the release
pass. The sizes and settings are those of ``syn/pnr.mk`` on this commit,
except for the macros of ``cal_drd`` (below). The tables above keep the
figures of the commits they name, and this table holds only these runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Proof
     - Target
   * - ``cal_drd``, whole, at reduced sizes, with the staging macros
       listed and placed by a copy of the macro script (below)
     - 36,985
     - 60,822
     - +509.7
     - +47.8
     - +1,204.7
     - +6.2
     - 0
     - 0
     - proved equal
     - ``make pnr-check-drd`` with ``PNR_MACROS_drd`` and
       ``MACRO_PLACEMENT_TCL`` set on the command line
   * - ``cal_outb``, whole, at reduced sizes
     - 72,510
     - 121,495
     - +82.5
     - +41.2
     - +963.7
     - +11.3
     - 0
     - 0
     - proved equal
     - ``make pnr-check-outb``
   * - ``cal_order_egress``, whole, at reduced sizes
     - 23,898
     - 53,981
     - +109.3
     - +67.5
     - +946.1
     - +19.8
     - 0
     - 0
     - proved equal
     - ``make pnr-check-order_egress``
   * - ``cal_order_ingress``
     - 10,245
     - 18,048
     - +318.4
     - +24.0
     - +1,001.0
     - +15.3
     - 0
     - 0
     - proved equal
     - ``make pnr-check-order_ingress``

Slacks are in ps. Every unit routed with no unrouted net and no router
violation, and met setup and hold at both corners. Each proof is that of
``make pnr-eq-<unit>``, from any power-up state with the x of the RTL left
open, and each ended with exit 0. Against the rows of commit ``cb16612``
the WC setup slack of ``cal_outb`` fell by 4.3 ps and that of the egress
side by 15.3 ps, and ``cal_outb`` has 6,991 more routed cells. Against
commit ``4f2d5bb`` ``cal_order_ingress`` gained 43.0 ps. The worst WC
setup paths were read with ``make pnr-paths-<unit>``. In ``cal_outb`` the
path runs from ``cpl_i`` into an error register of port 0 (``err_q``), as
on commit ``cb16612``. In the egress side it runs from ``ing_push_i`` into
the data buffer free count of egress port 1 (``data_free_q``), where on
``cb16612`` it ended in the buffer allocation offset. In ``cal_drd`` it runs
from ``peer_sent_i`` into the slot table.

``make pnr-drd`` stops at its first stage on this commit, before placement.
The staging buffer of each port holds 32 beats of 266 bits, which the RAM
wrapper builds from six ``fakeregfile_32x46``. ``PNR_MACROS_drd`` names only
``fakeregfile_128x64``, so the layout has no view of these twelve macros.
``pnr/macros_drd.tcl`` would stop on them too, because it takes every macro
for a completion RAM tile. The row of ``cal_drd`` is from a run with
``PNR_MACROS_drd="fakeregfile_128x64 fakeregfile_32x46"`` and a copy of
``pnr/macros_drd.tcl`` outside the repository, given as
``MACRO_PLACEMENT_TCL`` on the make command line. The copy places the
completion RAM tiles as the script does and the twelve staging tiles in one
row across the middle of the core. Each staging tile sits at the right end
of a slot of a twelfth of the core width, with its pin edge facing the
channel to its left and M5 blocked over it. Neither ``syn/pnr.mk`` nor the
script was changed, so this row cannot be repeated from this commit.

The reduced ``cal_drd`` has 128 beats of completion RAM in each channel,
which makes 7 blocks. A channel of the small build has 22 blocks and one of
the large build 45. The path that fails in the synthesis of the small build
on this commit counts the returned blocks of each port over every block of
the channel (``doc/synthesis.rst``), so this layout does not show it, and
its setup slack does not stand for the build.

The runs took the times below, two at a time on two cores each, on a
machine loaded to 10 to 15 by other work. Wall and CPU times cover the
layout, its unit synthesis and its proof.

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
     - Of it, the proof
     - CPU time
     - Largest resident size
   * - ``make pnr-check-outb``
     - 607 s
     - 144 s
     - 398 s, with the unit synthesis of the stopped ``cal_drd`` run
     - 2.1 GB
   * - ``make pnr-check-drd``, with the settings above
     - 551 s
     - 73 s
     - 255 s
     - 1.5 GB
   * - ``make pnr-check-order_egress``
     - 468 s
     - 39 s
     - 271 s
     - 1.1 GB
   * - ``make pnr-check-order_ingress``
     - 181 s
     - 11 s
     - 67 s
     - 0.5 GB

Read unit with its staging macros, commit ``f5334c3``
-----------------------------------------------------

Commit ``f5334c3`` lists the staging buffer macros of ``cal_drd`` in
``PNR_MACROS_drd`` and places them in ``pnr/macros_drd.tcl``, so ``make
pnr-drd`` runs from the repository again. The completion RAM tiles keep
their places. The twelve ``fakeregfile_32x46`` of the two staging buffers
take one row across the middle of the core, between the rows of the two
channels, each at the right end of a slot of a twelfth of the core width
with its pin edge facing the channel to its left and M5 blocked over it.
The layout also has the registered block returns of ``cal_drd_chan`` of
commit ``55db700`` (``doc/drd.rst``).

The channel layout (``make pnr-drd_chan``) now takes the build's ring of
384 beats, twelve ``fakeregfile_128x64`` in three rows of four, where it
took 256. Placed by the macro placer with the unit's 6 um halo, the twelve
macros left 1,012 router violations after six rounds, and the flow stopped
at its final report. The tiles are now placed in columns by
``pnr/macro_columns.tcl``, 10 um off the core edge and 6 um between rows, as
for the posted payload RAM. That layout is the second row below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Proof
     - Target
   * - ``cal_drd``, whole, at reduced sizes, commit ``f5334c3``
     - 37,089
     - 62,515
     - +385.8
     - +46.5
     - +1,109.8
     - +4.5
     - 0
     - 0
     - proved equal (exit 0)
     - ``make pnr-check-drd PNR_CORES=2 SYNTH_THREADS=2``
   * - ``cal_drd_chan``, channel 0 at the small build's sizes, tiles in
       columns, commit ``095fab2``
     - 12,223
     - 26,745
     - +97.7
     - +30.2
     - +1,149.4
     - +17.7
     - 0
     - 0
     - proved equal (exit 0)
     - ``make pnr-check-drd_chan PNR_CORES=2 SYNTH_THREADS=2``

Slacks are in ps. Each proof is that of ``make pnr-eq-<unit>``, from any
power-up state with the x of the RTL left open. Against the row of commit
``bb269b2``, which used the same macro settings from outside the
repository, the WC setup slack fell by 123.9 ps and the routed cells rose by
1,693. The worst WC setup path, read with ``make pnr-paths-drd``, runs
from ``cfg_i`` into the slot table (``u_slots.slot_q``), where on commit
``bb269b2`` it started at ``peer_sent_i``. It does not pass the block
returns, and we did not trace why it lost the slack. In the channel layout
the worst WC setup path runs from the read pointer of port 1's landed queue
through the read-out pick and the slot read into the reader's read-out
registers (``u_reader.cur_meta_q``). It too does not pass the block
returns.
The reduced unit has 7 blocks a channel, so its layout still does not show
the block counts at the build's 22 or 45 blocks.

Release candidate on commit ``8f1fbaf``
---------------------------------------

Commit ``8f1fbaf`` is the release candidate. Against commit ``cb16612``,
the last pass over every unit of ``make pnr``, it changes ``cal_drd`` (the
staged read-out and the registered block releases), ``cal_outb`` (the parked
CPU requests), both sides of ``cal_order`` (the peer completion and peer
read hand-back, the read park and the egress eligibility stage), ``cal_tx``
(the stall timer) and ``cal_rx`` (the completion queue ``cal_rx_cplq``). We
laid out and proved every unit of ``make pnr`` again, each with ``make
pnr-check-<unit>``, and then ran ``make pnr-report`` over all of them, which
passed.

The layout of ``cal_tx`` first stopped at the clock tree, on reaching its
cap of hold buffers (40% of the cells) with 2,250 ends short by up to
122 ps. Its row is from a second run with a cap of 80% (commit
``665108c``, which changes only that setting), in which hold repair
inserted 5,475 buffers at the clock tree. Every other row is from commit
``8f1fbaf``, or from a later commit that changes only the settings of
``cal_tx``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Proof
     - Wall time
     - Target
   * - ``cal_outb``, whole, at reduced sizes
     - 72,510
     - 121,495
     - +82.5
     - +41.2
     - +963.7
     - +11.3
     - 0
     - 0
     - exit 0, 40 s
     - 256 s
     - ``make pnr-check-outb``
   * - ``cal_order_egress``, whole, at reduced sizes
     - 24,284
     - 53,419
     - +193.0
     - +67.5
     - +1,032.4
     - +17.5
     - 0
     - 0
     - exit 0, 14 s
     - 179 s
     - ``make pnr-check-order_egress``
   * - ``cal_drd``, whole, at reduced sizes
     - 37,181
     - 62,585
     - +456.9
     - +48.9
     - +1,089.5
     - +6.0
     - 0
     - 0
     - exit 0, 17 s
     - 169 s
     - ``make pnr-check-drd``
   * - ``cal_rx``, whole, at reduced sizes
     - 29,620
     - 51,901
     - +546.6
     - +51.5
     - +1,187.5
     - +12.6
     - 0
     - 0
     - exit 0, 10 s
     - 105 s
     - ``make pnr-check-rx``
   * - ``cal_order_ingress``
     - 19,688
     - 30,566
     - +182.7
     - +24.0
     - +939.5
     - +15.4
     - 0
     - 0
     - exit 0, 10 s
     - 90 s
     - ``make pnr-check-order_ingress``
   * - ``cal_tx``
     - 10,763
     - 18,947
     - +206.8
     - +65.7
     - +953.7
     - +19.8
     - 0
     - 0
     - exit 0, 5 s
     - 60 s
     - ``make pnr-check-tx``
   * - ``cal_err``
     - 20,497
     - 34,824
     - +987.1
     - +53.0
     - +1,327.8
     - +13.1
     - 0
     - 0
     - exit 0, 9 s
     - 85 s
     - ``make pnr-check-err``
   * - ``cal_dwr``
     - 20,866
     - 32,374
     - +343.6
     - +55.1
     - +1,070.7
     - +14.2
     - 0
     - 0
     - exit 0, 4 s
     - 77 s
     - ``make pnr-check-dwr``
   * - ``cal_p2pcam``
     - 15,743
     - 18,642
     - +1,023.8
     - +49.8
     - +1,495.1
     - +11.8
     - 0
     - 0
     - exit 0, 8 s
     - 81 s
     - ``make pnr-check-p2pcam``
   * - ``cal_ptm``
     - 8,461
     - 13,243
     - +617.8
     - +54.3
     - +1,278.4
     - +14.4
     - 0
     - 0
     - exit 0, 4 s
     - 60 s
     - ``make pnr-check-ptm``
   * - ``cal_route``
     - 3,839
     - 5,403
     - +575.8
     - +52.0
     - +1,110.1
     - +14.2
     - 0
     - 0
     - exit 0, 3 s
     - 50 s
     - ``make pnr-check-route``
   * - ``cal_time``
     - 5,322
     - 8,329
     - +1,149.7
     - +59.6
     - +1,529.8
     - +13.9
     - 0
     - 0
     - exit 0, 5 s
     - 54 s
     - ``make pnr-check-time``
   * - ``cal_ram_1r1w``, posted payload of ``cal_rx``
     - 277
     - 3,923
     - +1,598.4
     - +108.9
     - +1,862.9
     - +17.4
     - 0
     - 0
     - exit 0, 1 s
     - 55 s
     - ``make pnr-check-rx_posted_data``
   * - ``cal_regs``
     - 5,178
     - 6,863
     - +1,471.6
     - +73.6
     - +1,564.3
     - +23.2
     - 0
     - 0
     - exit 0, 3 s
     - 59 s
     - ``make pnr-check-regs``
   * - ``cal_cdiv_ns``
     - 3,029
     - 3,385
     - +470.4
     - +38.2
     - +1,370.9
     - +14.2
     - 0
     - 0
     - exit 0, 3 s
     - 46 s
     - ``make pnr-check-cdiv_ns``
   * - ``cal_cdiv_chan``
     - 646
     - 821
     - +1,522.9
     - +33.0
     - +1,875.0
     - +10.8
     - 0
     - 0
     - exit 0, 1 s
     - 36 s
     - ``make pnr-check-cdiv_chan``
   * - ``cal_cdiv_chan``, large build
     - 623
     - 785
     - +1,508.0
     - +50.0
     - +1,868.8
     - +14.9
     - 0
     - 0
     - exit 0, 1 s
     - 39 s
     - ``make pnr-check-cdiv_chan6``

Slacks are in ps. Every unit routed with no unrouted net and no router
violation and met setup and hold at both corners. Each proof is that of
``make pnr-eq-<unit>`` with the unit's options in ``syn/pnr.mk``. The wall
time covers the unit synthesis, the layout and the proof. The units ran on
two cores each (``PNR_CORES=2 SYNTH_THREADS=2`` and two proof threads), but
for ``cal_order_ingress``, ``cal_p2pcam``, ``cal_ptm``, ``cal_route``,
``cal_time``, ``cal_regs``, the dividers and the posted payload RAM, which
ran on one. Up to three ran side by side, beside the synthesis of both
builds, on a machine loaded to 6 to 9 by other work.

The units whose own RTL did not change since commit ``cb16612`` (the
dividers, ``cal_p2pcam``, ``cal_regs``, ``cal_dwr``, ``cal_err``,
``cal_time``, ``cal_ptm``, ``cal_route`` and the posted payload RAM) came
out with exactly the figures of their rows in the Units table, and
``cal_outb``, whose RTL is unchanged since commit ``bb269b2``, with exactly
those of that commit. The shared package ``cal_pkg`` did change. The others moved as follows.

* ``cal_order_ingress`` grew from 18,048 to 30,566 routed cells (10,245 to
  19,688 synthesized) with the read park, and its WC setup slack fell from
  +318.4 ps to +182.7 ps. The worst path runs from ``head_i`` through the
  completion issue (``cal_order_issue_cpl``) to ``pop_o`` in 43 cells, 11
  of them hold buffers that take 352 ps.
* ``cal_tx`` fell from +418.0 ps to +206.8 ps at WC setup, with 747 more
  routed cells. The worst path runs from ``head_i`` to ``data_rd_o``
  through the command address (``cmd_addr`` in ``rtl/tx/cal_tx.sv``) in 38
  cells, 10 of them hold buffers that take 340 ps.
* ``cal_rx`` gained 162 ps (+546.6 ps) and 1,759 routed cells, the egress
  side of ``cal_order`` gained 84 ps against commit ``bb269b2`` (+193.0 ps),
  and ``cal_drd`` gained 71 ps against commit ``f5334c3`` (+456.9 ps).

Both worst paths above go from an input port to an output port, so they
carry both port budgets, and we read them with ``make pnr-paths-<unit>``.
The other worst paths were not read.

We also ran every module layout outside ``make pnr`` (``Units laid out
by parts``) on the release candidate, because several of those modules
changed and the completion queue ``cal_rx_cplq`` had not been laid out.
They are not the release check of their units. ``make pnr-drd_xbar``
stopped at its first stage, because the crossbar now holds the staging
buffer of each port in six ``fakeregfile_32x46`` that its macro list did
not name. With the tiles listed and a 6 um halo (commit ``0182278``) it
routed clean but missed hold by 117.4 ps at WC and 109.5 ps at BC, after
hold repair had stopped at its default cap of buffers at the clock tree and
again after global routing. Its row is from commit ``544e149``, which
allows hold buffers up to 80% of the cells and adds the second repair after
the clock tree. Hold repair then inserted 15,524 buffers at the clock tree,
the second repair found no end left short, and 671 more went in after
global routing.
Every other row has the RTL and settings of commit ``8f1fbaf``.

.. list-table::
   :header-rows: 1

   * - Module
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Proof
     - Wall time
     - Target
   * - ``cal_rx_cplq``, completion queue of ``cal_rx``
     - 12,543
     - 16,631
     - +747.9
     - +63.5
     - +1,281.9
     - +19.9
     - 0
     - 0
     - exit 0
     - 57 s
     - ``make pnr-check-rx_cplq``
   * - ``cal_rx_hdrq``, posted queue
     - 19,495
     - 29,226
     - +1,046.9
     - +68.9
     - +1,372.6
     - +15.3
     - 0
     - 0
     - exit 0
     - 86 s
     - ``make pnr-check-rx_hdrq_posted``
   * - ``cal_rx_hdrq``, non-posted queue
     - 19,141
     - 28,302
     - +889.7
     - +68.8
     - +1,281.5
     - +21.1
     - 0
     - 0
     - exit 0
     - 63 s
     - ``make pnr-check-rx_hdrq_np``
   * - ``cal_rx_syn``
     - 5,990
     - 6,859
     - +910.3
     - +57.7
     - +1,287.8
     - +15.5
     - 0
     - 0
     - exit 0
     - 40 s
     - ``make pnr-check-rx_syn``
   * - ``cal_rx_credit``
     - 530
     - 799
     - +1,135.4
     - +35.4
     - +1,687.6
     - +12.4
     - 0
     - 0
     - exit 0
     - 31 s
     - ``make pnr-check-rx_credit``
   * - ``cal_rx_parse``
     - 211
     - 335
     - +845.1
     - +23.9
     - +1,259.3
     - +21.8
     - 0
     - 0
     - exit 0
     - 30 s
     - ``make pnr-check-rx_parse``
   * - ``cal_ram_1r1w_stream``, route order headers
     - 557
     - 2,729
     - +1,511.0
     - +47.9
     - +1,881.5
     - +11.7
     - 0
     - 0
     - exit 0
     - 37 s
     - ``make pnr-check-rx_order_hdr``
   * - ``cal_ram_1r1w``, completion payload
     - 5
     - 2,890
     - +1,838.9
     - +94.8
     - +1,905.5
     - +20.0
     - 0
     - 0
     - exit 0
     - 45 s
     - ``make pnr-check-rx_cpl_data``
   * - ``cal_order_egress_port``
     - 29,703
     - 46,861
     - +74.9
     - +52.5
     - +1,130.0
     - +13.3
     - 0
     - 0
     - exit 0
     - 141 s
     - ``make pnr-check-egress_port``
   * - ``cal_order_egress_queue``, ``Depth=16``
     - 10,810
     - 13,136
     - +1,275.2
     - +61.8
     - +1,472.0
     - +21.1
     - 0
     - 0
     - exit 0
     - 54 s
     - ``make pnr-check-egress_queue16``
   * - ``cal_order_egress_queue``, ``Depth=8``
     - 5,789
     - 7,446
     - +1,312.0
     - +67.9
     - +1,485.3
     - +19.5
     - 0
     - 0
     - exit 0
     - 42 s
     - ``make pnr-check-egress_queue8``
   * - ``cal_fifo``, peer completion references
     - 317
     - 414
     - +1,748.4
     - +38.9
     - +1,983.6
     - +17.1
     - 0
     - 0
     - exit 0
     - 29 s
     - ``make pnr-check-egress_refs``
   * - ``cal_drd_chan``
     - 12,223
     - 26,745
     - +97.7
     - +30.2
     - +1,149.4
     - +17.7
     - 0
     - 0
     - exit 0
     - 133 s
     - ``make pnr-check-drd_chan``
   * - ``cal_drd_slots``
     - 30,445
     - 58,530
     - +590.0
     - +71.7
     - +1,485.9
     - +23.8
     - 0
     - 0
     - exit 0
     - 117 s
     - ``make pnr-check-drd_slots``
   * - ``cal_drd_xbar``, with hold buffers up to 80% and a second repair after the clock tree (commit ``544e149``)
     - 8,590
     - 28,296
     - +976.6
     - +68.7
     - +1,334.6
     - +21.2
     - 0
     - 0
     - exit 0
     - 73 s
     - ``make pnr-check-drd_xbar``
   * - ``cal_fifo``, read queue of ``cal_drd``
     - 3,201
     - 3,715
     - +1,624.3
     - +55.0
     - +1,917.0
     - +18.9
     - 0
     - 0
     - exit 0
     - 39 s
     - ``make pnr-check-drd_pending``
   * - ``cal_outb_port``
     - 24,864
     - 40,872
     - +540.7
     - +53.4
     - +1,297.5
     - +13.4
     - 0
     - 0
     - exit 0
     - 98 s
     - ``make pnr-check-outb_port``
   * - ``cal_outb_rd``
     - 23,244
     - 31,895
     - +500.9
     - +46.8
     - +1,115.6
     - +10.7
     - 0
     - 0
     - exit 0
     - 95 s
     - ``make pnr-check-outb_rd``
   * - ``cal_outb_wr``
     - 39,726
     - 48,402
     - +402.2
     - +62.4
     - +1,058.1
     - +18.2
     - 0
     - 0
     - exit 0
     - 128 s
     - ``make pnr-check-outb_wr``

Every module routed with no unrouted net and no router violation, met
setup and hold at both corners and was proved equal. ``cal_rx_syn``, both
payload RAMs, the route order headers, the peer completion references, the
read queue of ``cal_drd`` and ``cal_drd_chan`` came out with the figures
of their earlier rows. The WC setup slack of ``cal_order_egress_port`` fell
from +305.4 ps to +74.9 ps. Its worst path, read with ``make
pnr-paths-egress_port``, runs from ``src_beat_i`` into the data buffer free
count (``data_free_q``) in 64 cells, 25 of them hold buffers that take
842 ps.

After the read park on commit ``c34cfcd``
-----------------------------------------

The park of peer reads that find no read slot changes only
``cal_order_ingress`` after the release candidate, so only that unit was
laid out again (``make pnr-check-order_ingress PNR_CORES=2
SYNTH_THREADS=2``). Both runs routed every net with no router violation and
met setup and hold at both corners, and the routed netlist was proved equal
to the RTL (exit 0).

.. list-table::
   :header-rows: 1

   * - Commit
     - Routed cells
     - WC setup / hold
     - BC setup / hold
   * - ``e7048d6`` (slot park)
     - 31,007
     - +145.0 / +23.9 ps
     - +935.4 / +15.5 ps
   * - ``c34cfcd`` (registered park pick)
     - 31,002
     - +95.2 / +24.0 ps
     - +905.4 / +12.6 ps

Completion queue with out-of-order release on commit ``d953b3d``
----------------------------------------------------------------

The completion queue ``cal_rx_cplq`` now frees its slot, its header credit
and its payload beats as each entry leaves, in any order. It keeps the
commit order in an age matrix, gives each new TLP a free slot and numbers
its commits, and it holds back header credits before a commit number could
be in use twice. The payload beats of the completions come from a linked
free list, ``cal_rx_beat_list`` in ``cal_rx``, which keeps 128 links of 7
bits in flops and walks them on a read. We laid out both modules at the small build's parameters, the queue
with ``Depth=32`` and the list with ``Beats=128`` (``make
pnr-check-rx_beat_list``, a new target with the default settings and no
macros).

Both ran on commit ``d953b3d``, whose RTL is that of ``d7d978f``, on two
cores (``PNR_CORES=2 SYNTH_THREADS=2`` and two proof threads), one after
the other, on a machine loaded to 4 to 6 by other work. Each routed every
net with no router violation, met setup and hold at both corners, and its
routed netlist was proved equal to its RTL from any power-up state (``make
pnr-eq-<unit>``). The wall time covers the unit synthesis, the layout and
the proof, and the proof time is that of a second run of ``make
pnr-eq-<unit>`` on the same layout.

.. list-table::
   :header-rows: 1

   * - Module
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Proof
     - Wall time
     - Target
   * - ``cal_rx_cplq``, ``Depth=32``, four ``fakeregfile_32x46``
     - 21,085
     - 30,620
     - +754.0
     - +55.3
     - +1,234.3
     - +14.1
     - 0
     - 0
     - exit 0, 15 s
     - 193 s
     - ``make pnr-check-rx_cplq``
   * - ``cal_rx_beat_list``, ``Beats=128``
     - 4,765
     - 5,293
     - +1,409.3
     - +76.6
     - +1,534.3
     - +23.0
     - 0
     - 0
     - exit 0, 7 s
     - 103 s
     - ``make pnr-check-rx_beat_list``
   * - ``cal_rx_cplq``, ``Depth=32``, four ``fakeregfile_32x46``, commit
       ``54a0fb9``
     - 21,023
     - 31,447
     - +437.9
     - +56.2
     - +1,091.3
     - +14.7
     - 0
     - 0
     - exit 0, 40 s
     - 392 s
     - ``make pnr-check-rx_cplq PNR_CORES=2``

Slacks are in ps. Against its row of the release candidate the queue grew
from 12,543 to 21,085 synthesized cells (5,002 of them registers) and from
16,631 to 30,620 routed cells, and its WC setup slack rose from +747.9 ps to
+754.0 ps. At the clock tree 6,044 ends missed hold, and hold repair stopped
at its default cap of buffers (4,956) with the worst end still 210 ps
short, at a bypass register of the route RAM (``route_bypass_q``). The
repair after global routing met hold with 2,447 more buffers. Read with
``make pnr-paths-rx_cplq``, the worst WC setup path runs from
``wb_valid_i`` through the next head pick into the read register of the
route RAM, which is built from flops (``u_route.gen_flops.rdata_q[59]``).
It has 36 cells, 13 of them hold buffers that take 468 ps. The worst WC setup path of
the beat list (``make pnr-paths-rx_beat_list``) runs from ``take_i`` to
``last_beat_o[1]`` through six cells, one of them a hold buffer.

Commit ``54a0fb9`` changes one line of the queue's logic. Its header
credit guard now counts the committed slots (``queued_count``) instead of
the live ones, because a TLP in reception holds a slot but no index yet. We
laid the queue out again on that commit with the same target and settings
(``SYNTH_THREADS=2`` and two proof threads), on a machine loaded to 17 to 23
by other work. It routed every net with no router violation, met setup and
hold at both corners and was proved equal to its RTL from any power-up
state. The third row above gives its figures.

* Synthesis gave 62 cells fewer (21,023), with the same 5,002 registers.
  The layout has 827 routed cells more (31,447).
* At the clock tree 6,031 ends missed hold. Hold repair again stopped at its
  default cap (4,949 buffers), with the worst end 223 ps short at the last
  pointer register (``last_ptr_q[33]``). The repair after global routing met
  hold with 3,330 more buffers, against 2,447 before.
* The WC setup slack fell from +754.0 ps to +437.9 ps. The worst path now
  starts at ``wb_route_i[8]`` and runs through the next head pick into a
  read register of the same route RAM (``u_route.gen_flops.rdata_q[46]``).
  It has 51 cells, 30 of them hold buffers that take 969 ps, against 13
  buffers and 468 ps before. The guard drives only ``release_hdr_o`` and
  the withheld count, so it is not on this path, and the slack was lost to
  the added hold buffers.
* The BC setup slack fell from +1,234.3 ps to +1,091.3 ps, at the output
  ``head_o[8]``. Both hold slacks are within 1 ps of the earlier run.
* The wall time doubled to 392 s on the busier machine. The proof took
  40 s in a second run of ``make pnr-eq-rx_cplq``.

The whole ``cal_rx`` at reduced sizes (``make pnr-rx``), which now holds
the beat list with 64 beats, was laid out again on commit ``c697663``
(below).

Release flow on commit ``c697663``
----------------------------------

Commit ``c697663`` is the release candidate with the completion queue's
release in any order. Against commit ``c34cfcd`` it rewrites
``cal_rx_cplq``, adds ``cal_rx_beat_list`` and changes ``cal_rx`` and
``cal_rx_credit``. The commit index of a completion (``RxCplCountWidth`` in
``cal_pkg``) grew from 6 to 8 bits, which widens the quarantine records of
``cal_drd``, and ``cal_order_ingress`` has small port changes in its issue
and push stages. We laid out and proved the three units that these changes
reach, each with ``make pnr-check-<unit> PNR_CORES=2 SYNTH_THREADS=2`` and
two proof threads, one after the other, with the settings of
``syn/pnr.mk``. The machine was loaded to about 22 to 24 on eight cores by
other work.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Proof
     - Wall time
     - Target
   * - ``cal_rx``, whole, at reduced sizes
     - 33,476
     - 57,658
     - +423.6
     - +51.4
     - +1,065.2
     - +12.5
     - 0
     - 0
     - exit 0, 34 s
     - 524 s
     - ``make pnr-check-rx``
   * - ``cal_drd``, whole, at reduced sizes
     - 37,545
     - 63,644
     - +247.7
     - +41.2
     - +1,004.4
     - +5.9
     - 0
     - 0
     - exit 0, 110 s
     - 536 s
     - ``make pnr-check-drd``
   * - ``cal_order_ingress``
     - 19,734
     - 32,373
     - +139.3
     - +24.0
     - +922.7
     - +15.4
     - 0
     - 0
     - exit 0, 33 s
     - 331 s
     - ``make pnr-check-order_ingress``

Commit ``54a0fb9``, the release commit, changes only ``cal_rx_cplq`` against
``c697663`` (the header credit guard counts committed slots, R6-19), so
``cal_drd`` and ``cal_order_ingress`` above stand for it. ``cal_rx`` was laid
out again on it with ``make pnr-check-rx PNR_CORES=2 SYNTH_THREADS=2`` and
two proof threads: 59,468 routed cells, WC setup +274.7 ps and hold
+53.4 ps, BC setup +1,026.7 ps and hold +12.9 ps, no DRC violation, no
unrouted net, and the routed netlist proved equal to its RTL (exit 0). The
machine was loaded to about 6 to 10.

Slacks are in ps. Each unit routed every net with no router violation and
met setup and hold at both corners, with the settings it already had, and
each routed netlist was proved equal to its RTL (``make pnr-eq-<unit>``,
``cal_drd`` and ``cal_order_ingress`` with the x of the RTL left open).
The wall time covers the unit synthesis, the layout and the proof.

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
     - Of it, the proof
     - CPU time
     - Largest resident size
   * - ``make pnr-check-rx``
     - 524 s
     - 34 s
     - 399 s
     - 0.9 GB
   * - ``make pnr-check-drd``
     - 536 s
     - 110 s
     - 509 s
     - 1.4 GB
   * - ``make pnr-check-order_ingress``
     - 331 s
     - 33 s
     - 229 s
     - 0.7 GB

The files of ``cal_rx`` and ``cal_drd`` did not change between commits
``8f1fbaf`` and ``c34cfcd``, so we compare them with the release
candidate's rows of ``8f1fbaf``. We read the worst WC setup paths with
``make pnr-paths-<unit>``.

* ``cal_rx`` lost 123.0 ps at WC setup (+546.6 to +423.6 ps) and grew from
  51,901 to 57,658 routed cells. Its worst path runs from the input
  ``route_wb_i`` to the output ``head_o`` in 35 cells, 27 of them hold
  buffers that take 884 ps, so it carries both port budgets.
* ``cal_drd`` lost 209.2 ps (+456.9 to +247.7 ps) and grew by 1,059 routed
  cells. Its worst path runs from ``rd_req_i`` into the slot table
  (``u_slots.slot_q``) in 58 cells, 36 of them hold buffers that take
  1,394 ps.
* ``cal_order_ingress`` gained 44.1 ps against its row of commit
  ``c34cfcd`` (+95.2 to +139.3 ps) and has 1,371 more routed cells. Its
  worst path runs from ``head_i`` to ``pop_o``, as on commit ``8f1fbaf``,
  in 42 cells, 15 of them hold buffers that take 471 ps.

In ``cal_rx`` and ``cal_drd`` the hold buffers behind the input take more
of the worst path than its logic does (see the known issue on hold buffers
below). The paths of the release candidate's layouts of ``cal_rx`` and
``cal_drd`` were not read, so we cannot say how much of each loss is the
new logic and how much is hold repair.

Completion queue and ordering unit on commit ``0c10fd7``
--------------------------------------------------------

Commit ``0c10fd7`` changes three units against their last layouts.

* ``cal_rx_cplq`` keeps its routes in flops and reads them by one-hot slot
  at both next-head picks, the pick with a pop and the pick without, so
  ``pop_i`` only drives the last selects of the head registers and of the
  body read address. The head slot is also held one-hot. Its last layout
  was on commit ``54a0fb9``.
* ``cal_order_issue_cpl`` in ``cal_order_ingress`` parks one completion per
  requester port, each with its own retry timer, and offers the parked
  ones in turn (R6-12 in ``design_review.rst``). Its last layout was on
  commit ``c697663``.
* ``cal_order_egress`` keeps one parked slot reference per source and
  requester port. Its last layout was on commit ``8f1fbaf``.

We laid out and proved the three, each with ``make pnr-check-<unit>
PNR_CORES=2 SYNTH_THREADS=2`` and two proof threads, with the settings of
``syn/pnr.mk`` unchanged. The completion queue and the egress side ran side
by side, and ``cal_order_ingress`` started when the completion queue had
finished, beside the egress side. The machine was loaded to about 10 to 33
on eight cores by other work. ``make pnr-report PNR_UNITS="rx_cplq
order_egress order_ingress"`` then passed over the three (exit 0). Each
layout routed every net with no router violation and met setup and hold at
both corners in its first run, and each routed netlist was proved equal to
its RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Proof
     - Target
   * - ``cal_rx_cplq``, ``Depth=32``, four ``fakeregfile_32x46``
     - 22,454
     - 32,655
     - +540.5
     - +54.7
     - +1,123.5
     - +13.9
     - 0
     - 0
     - exit 0
     - ``make pnr-check-rx_cplq``
   * - ``cal_order_egress``, whole, at reduced sizes
     - 24,253
     - 53,013
     - +319.0
     - +42.9
     - +1,029.5
     - +2.3
     - 0
     - 0
     - exit 0
     - ``make pnr-check-order_egress``
   * - ``cal_order_ingress``
     - 19,663
     - 31,276
     - +296.5
     - +24.0
     - +990.2
     - +15.5
     - 0
     - 0
     - exit 0
     - ``make pnr-check-order_ingress``

Slacks are in ps. Each proof is that of ``make pnr-eq-<unit>`` with the
unit's options, from any power-up state, the egress side and
``cal_order_ingress`` with the x of the RTL left open. Hold buffers are
those that hold repair reported at the clock tree and after global routing.
The wall and CPU times cover the unit synthesis, the layout, the final
report and the proof.

.. list-table::
   :header-rows: 1

   * - Target
     - Hold buffers, clock tree
     - Hold buffers, global routing
     - Wall time
     - Of it, the proof
     - CPU time
     - Largest resident size
   * - ``make pnr-check-rx_cplq``
     - 5,302, stopped at its default cap
     - 2,409
     - 70 s
     - 5 s
     - 105 s
     - 0.6 GB
   * - ``make pnr-check-order_egress``
     - 20,414
     - 1,375
     - 356 s
     - 68 s
     - 243 s
     - 1.1 GB
   * - ``make pnr-check-order_ingress``
     - 7,281
     - 853
     - 244 s
     - 13 s
     - 87 s
     - 0.7 GB

Every unit met timing, so no path had to be read. We still read the worst
paths of all three with ``make pnr-paths-<unit>``, to compare them with
the earlier layouts.

* ``cal_rx_cplq`` has 1,431 synthesized cells more than on commit
  ``54a0fb9`` (5,001 registers, against 5,002) and 1,208 routed cells
  more. Its WC setup slack rose from +437.9 ps to +540.5 ps and its BC
  setup slack from +1,091.3 ps to +1,123.5 ps. Both hold slacks are within
  2 ps of that run. The worst WC setup path no longer ends in the route RAM.
  It runs from ``wb_route_i[6]`` through the head pick to ``head_valid_o``,
  so it carries both port budgets, in 29 cells, 19 of them hold buffers
  that take 627 ps. At the clock tree 5,904 ends missed hold, and hold
  repair stopped at its default cap with the worst end still 221 ps short
  (``last_ptr_q[30]``). The repair after global routing met hold, as on the
  earlier runs.
* The egress side gained 126.0 ps at WC setup against commit ``8f1fbaf``
  (+193.0 to +319.0 ps) and has 406 routed cells fewer. Its worst WC setup
  path runs from ``ptm_push_i[257]`` into the data buffer free count of
  egress port 0 (``data_free_q``) in 54 cells, 16 of them hold buffers that
  take 559 ps. Its BC hold slack fell from +17.5 ps to +2.3 ps and its WC
  hold slack from +67.5 ps to +42.9 ps. The worst BC hold end is the read
  enable of a data buffer macro of egress port 0, reached from
  ``egr_rd_i[7]`` through an input buffer, a rebuffer and four hold buffers
  against the macro's hold time of 50 ps. Its slack is less than the hold
  margin of 10 ps that the repair aims for (``HOLD_SLACK_MARGIN``), and we
  did not trace why the repair left it there.
* ``cal_order_ingress`` gained 157.2 ps at WC setup against commit
  ``c697663`` (+139.3 to +296.5 ps) and has 1,097 routed cells fewer. Its
  worst WC setup path now runs from ``port_down_i[0]`` to ``pop_o[1]`` in
  35 cells, 10 of them hold buffers that take 343 ps, where on
  ``c697663`` it ran from ``head_i``. Its WC hold slack of +24.0 ps, the
  same as in its earlier rows, is that of a wire from ``head_i`` to
  ``rd_req_o`` with no cell on it, so it follows from the port delays
  alone.

Not run on this commit are ``make pnr-rx``, the release check of the
receive unit, which holds the changed completion queue, and the rest of
``make pnr`` and ``make pnr-eq``. The layout of ``cal_rx_cplq`` is a
module layout outside ``make pnr`` and does not stand for the whole
``cal_rx``. ``make synth`` and ``make gatesim`` were not run either, and we
did not check the port delays of ``6_final.sdc`` against the netlists'
ports.

Release layouts on commit ``c7ffa08``
-------------------------------------

Commit ``c7ffa08`` is the release candidate. Against commit ``0c10fd7`` it
changes only ``cal_drd_chan`` (commit ``0874eef``). Each channel now keeps
the oldest landed read of each port in a head register with its beat
count, so the read-out pick starts from flops and no longer from the read
mux of the landed queue and the slot table behind it. The RTL laid out here
is that of ``0874eef`` for ``cal_drd`` and ``cal_drd_chan``, and that of
``0c10fd7`` for ``cal_rx``, which is the same in both commits. The whole
``cal_rx`` had last been laid out on commit ``54a0fb9``, before its
completion queue read its routes at both next-head picks.

We ran ``make pnr-check-drd_chan`` and ``make pnr-check-drd`` side by side,
then ``make pnr-check-rx``, each with ``PNR_CORES=2 SYNTH_THREADS=2`` and
two proof threads, with the settings of ``syn/pnr.mk`` unchanged. The
machine was loaded to about 5 to 15 on eight cores by other work. ``make
pnr-report PNR_UNITS="drd_chan drd rx"`` then passed over the three
(exit 0). Each layout routed every net with no router violation and met
setup and hold at both corners in its first run, and each routed netlist
was proved equal to its RTL. No run was repeated.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Proof
     - Target
   * - ``cal_drd_chan``, channel 0 at the small build's sizes, tiles in
       columns
     - 12,433
     - 27,221
     - +469.4
     - +34.2
     - +1,202.9
     - +18.4
     - 0
     - 0
     - exit 0
     - ``make pnr-check-drd_chan``
   * - ``cal_drd``, whole, at reduced sizes
     - 37,815
     - 63,508
     - +133.0
     - +40.2
     - +983.5
     - +1.9
     - 0
     - 0
     - exit 0
     - ``make pnr-check-drd``
   * - ``cal_rx``, whole, at reduced sizes
     - 33,891
     - 56,907
     - +379.9
     - +52.3
     - +1,077.4
     - +12.9
     - 0
     - 0
     - exit 0
     - ``make pnr-check-rx``

Slacks are in ps. Each proof is that of ``make pnr-eq-<unit>`` with the
unit's options, from any power-up state, ``cal_drd`` and ``cal_drd_chan``
with the x of the RTL left open. Hold buffers are those that hold repair
reported at the clock tree and after global routing. The wall and CPU times
cover the unit synthesis, the layout, the final report and the proof.

.. list-table::
   :header-rows: 1

   * - Target
     - Hold buffers, clock tree
     - Hold buffers, global routing
     - Wall time
     - Of it, the proof
     - CPU time
     - Largest resident size
   * - ``make pnr-check-drd_chan``
     - 5,323, stopped at its default cap
     - 3,371
     - 168 s
     - 16 s
     - 115 s
     - 1.0 GB
   * - ``make pnr-check-drd``
     - 11,255, stopped at its default cap
     - 8,062
     - 242 s
     - 14 s
     - 219 s
     - 1.5 GB
   * - ``make pnr-check-rx``
     - 17,745
     - 609
     - 94 s
     - 11 s
     - 132 s
     - 0.9 GB

Every unit met timing, so no path had to be read. We still read the worst
paths of all three with ``make pnr-paths-<unit>``, to compare them with the
earlier layouts. Cell counts of a path leave out its start and end
registers.

* ``cal_drd_chan`` gained 371.7 ps at WC setup against its last layout, on
  commit ``8f1fbaf`` (+97.7 to +469.4 ps), and has 210 synthesized and 476
  routed cells more. Its own file changed only by the head register since
  then. The worst WC setup path now starts at the head register
  (``head_slot_q``) and runs through the slot read into the reader's
  read-out registers (``u_reader.cur_meta_q``) in 54 cells, 36 of them hold
  buffers that take 1,278 ps. On ``8f1fbaf`` it started at the read pointer
  of port 1's landed queue. At the clock tree 1,001 ends missed hold, and
  hold repair stopped at its default cap with the worst end still 104 ps
  short (``r_q``). The repair after global routing met hold.
* ``cal_drd`` lost 114.7 ps at WC setup against commit ``c697663``
  (+247.7 to +133.0 ps), with 270 synthesized cells more and 136 routed
  cells fewer. Its worst path still runs from ``rd_req_i`` into the slot
  table (``u_slots.slot_q``), now in 60 cells, 38 of them hold buffers that
  take 1,335 ps, against 36 that took 1,394 ps. The slot table is outside
  the changed channel, the flattened netlist does not show whether the path
  passes through it, and we did not trace the loss further. At the clock
  tree 4,868 ends missed hold, and hold repair stopped at its default cap
  with the worst end still 329 ps short (``r_q`` of channel 0).
* The BC hold slack of ``cal_drd`` fell from +5.9 ps to +1.9 ps. The
  worst end is a write data pin of a completion RAM macro of channel 0,
  reached from a register of the channel (``r_q``) through one inverter,
  against the macro's hold time of 50 ps. The repair after global routing
  ended with every end at least 10 ps clear (``HOLD_SLACK_MARGIN``) by the
  estimate of the global route, so the margin was lost between that
  estimate and the extracted final layout. We did not trace it further.
* ``cal_rx`` gained 105.2 ps at WC setup against commit ``54a0fb9``
  (+274.7 to +379.9 ps) and has 2,561 routed cells fewer. Its worst WC
  setup path no longer goes from port to port. It runs from the input beat
  register (``beat_payload_q``) through two adder chains into the data
  credit count of ``cal_rx_credit`` (``u_credit.data_free_q``) in 62 cells,
  15 of them hold buffers that take 388 ps. The next worst ends are the
  head route registers of the completion queue (``head_route_q``, +428.7
  ps). Against commit ``c697663`` it has 415 synthesized cells more. At the
  clock tree 6,527 ends missed hold, and hold repair, with its cap of 80%,
  met hold with 17,745 buffers.

In all three routed netlists every port bit but the clock has a minimum
(20 ps) and a maximum delay in ``6_final.sdc`` (6,175 bits in
``cal_drd_chan``, 3,837 in ``cal_drd`` and 3,724 in ``cal_rx``). We checked
this by reading that file against the ports of the netlist, which no make
target does.

Not run on this commit are the other units of ``make pnr`` and ``make
pnr-eq``, whose RTL is that of commit ``0c10fd7`` or older, the module
layouts of ``cal_drd`` and ``cal_rx`` other than ``cal_drd_chan``, ``make
synth`` and ``make gatesim``.

Port fault mends on commit ``12dc1cb``
--------------------------------------

Commit ``12dc1cb`` mends faults found at the ports after release 1.3, in
eight units: completion timeouts that run from the send, with requests
withdrawn once answered (``cal_outb``, ``cal_drd``, ``cal_tx`` and the
egress side of ``cal_order``), the posted write buffer's freed rows and
completion statuses (``cal_outb``), the transmit flush that sends a TLP
whole (``cal_tx``), B error counts and BREADY (``cal_dwr``), R errors of
flushed reads (``cal_drd``), UR byte counts (``cal_order_ingress`` and
``cal_rx``), Memory Space Enable of peer windows (``cal_route``) and
prefixed TLPs (``cal_rx``). Every unit whose RTL changed since ``0874eef``
was laid out again with its proof, with ``make pnr-check-<unit>``, two at a
time with ``PNR_CORES=2 SYNTH_THREADS=2``, on a machine that tests and
synthesis loaded to 6 to 11 on eight cores. The egress side ran on
``2735f81``, whose RTL differs from ``12dc1cb`` by one cover statement in
``cal_dwr`` that synthesis leaves out. ``make pnr-report`` over the eight
passed (exit 0). The other units of ``make pnr`` are unchanged since their
layouts on ``8f1fbaf``.

The egress side missed hold at BC by 3.2 ps in its first run, with the
settings of ``0c10fd7``. A second hold repair after the clock tree found
nothing to mend, and the same figure came out. With a hold repair margin of
25 ps for this unit (``PNR_HOLD_MARGIN_order_egress``) it met hold. Every
other unit met setup and hold at both corners in its first run. Each
layout routed every net with no router violation, and each routed netlist
was proved equal to its RTL. Recovery and removal at the asynchronous pins
are in the figures (the asynchronous group), the least being +26.4 ps of
removal at BC in ``cal_route``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Proof
     - Target
   * - ``cal_rx``, whole, at reduced sizes
     - 33,941
     - 57,518
     - +390.5
     - +51.2
     - +1,069.3
     - +11.9
     - 0
     - 0
     - exit 0
     - ``make pnr-check-rx``
   * - ``cal_route``, port 0
     - 3,892
     - 5,329
     - +589.1
     - +43.2
     - +1,120.6
     - +14.3
     - 0
     - 0
     - exit 0
     - ``make pnr-check-route``
   * - ``cal_order_ingress``, port 0
     - 19,858
     - 30,960
     - +81.5
     - +24.0
     - +897.8
     - +15.7
     - 0
     - 0
     - exit 0
     - ``make pnr-check-order_ingress``
   * - Egress side of ``cal_order``, whole, at reduced sizes
     - 24,669
     - 57,585
     - +147.5
     - +76.7
     - +1,056.4
     - +16.4
     - 0
     - 0
     - exit 0
     - ``make pnr-check-order_egress``
   * - ``cal_dwr``
     - 20,822
     - 33,325
     - +259.6
     - +55.2
     - +1,132.9
     - +14.3
     - 0
     - 0
     - exit 0
     - ``make pnr-check-dwr``
   * - ``cal_drd``, whole, at reduced sizes
     - 38,473
     - 67,578
     - +245.6
     - +47.1
     - +1,022.4
     - +8.4
     - 0
     - 0
     - exit 0
     - ``make pnr-check-drd``
   * - ``cal_outb``, whole, at reduced sizes
     - 73,120
     - 121,156
     - +210.7
     - +27.2
     - +1,009.8
     - +10.9
     - 0
     - 0
     - exit 0
     - ``make pnr-check-outb``
   * - ``cal_tx``, port 0
     - 11,244
     - 18,620
     - +287.2
     - +68.0
     - +989.9
     - +19.5
     - 0
     - 0
     - exit 0
     - ``make pnr-check-tx``

``cal_order_ingress`` meets WC setup by 81.5 ps, against +296.5 ps on
``0c10fd7``, and ``cal_drd`` meets BC hold by 8.4 ps, under the 10 ps margin
of hold repair. Their worst paths were not read.

Timeouts against the port on commit ``070f42b``
-----------------------------------------------

Commit ``070f42b`` adds the completion fence of the receive unit
(``cal_rx_fence``), the fence waits of the read slots and CPU tags, the
count of CPU completions between the ingress push engine and the CPU path
(``cal_order_ingress``), the timeout reports at a requester's flush and the
registered peer completion match of ``cal_drd``, and the timing mends of
the read park and the receive credit counts. The four units whose RTL
changed were laid out again with their proofs, with ``make -j4
pnr-check-rx pnr-check-drd pnr-check-outb pnr-check-order_ingress
PNR_CORES=2 SYNTH_THREADS=2``, on a machine that tests loaded to about 10
on eight cores. Each met setup and hold at both corners in its first run,
routed every net with no router violation, and was proved equal to its RTL.
The other units keep their layouts of ``12dc1cb`` and ``8f1fbaf``, because
their RTL is unchanged (the ordering unit's top module ``cal_order`` only
passes the new count through and is not laid out on its own).

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Proof
     - Target
   * - ``cal_rx``, whole, at reduced sizes
     - 34,085
     - 53,423
     - +523.4
     - +51.1
     - +1,120.5
     - +12.4
     - 0
     - 0
     - exit 0
     - ``make pnr-check-rx``
   * - ``cal_order_ingress``, port 0
     - 19,813
     - 32,304
     - +128.5
     - +24.0
     - +917.7
     - +15.4
     - 0
     - 0
     - exit 0
     - ``make pnr-check-order_ingress``
   * - ``cal_drd``, whole, at reduced sizes
     - 38,937
     - 67,909
     - +164.8
     - +45.1
     - +996.1
     - +6.1
     - 0
     - 0
     - exit 0
     - ``make pnr-check-drd``
   * - ``cal_outb``, whole, at reduced sizes
     - 73,258
     - 126,332
     - +92.9
     - +33.4
     - +943.8
     - +10.9
     - 0
     - 0
     - exit 0
     - ``make pnr-check-outb``

``cal_drd`` meets BC hold by 6.1 ps, under the 10 ps margin of hold repair,
and ``cal_outb`` meets WC setup by 92.9 ps. Their worst paths were not
read. No ECO or metal change was used, so no such script is kept.

Completion counts, commits ``3409cc7``, ``68d65de`` and ``1ab82da``
--------------------------------------------------------------------

Commit ``3409cc7`` gives the receive unit its completion notes and the
receipt fence and removes the count of CPU completions in flight from
``cal_order_ingress``. Commit ``68d65de`` adds the completion counts of the
read slots (``cal_drd``) and of the CPU tags (``cal_outb``, with the new
``cal_outb_timer``), and changes no RTL of ``cal_rx`` or
``cal_order_ingress``. Commit ``1ab82da`` passes only the receipt and the
tag of each note to the CPU tags and reformats the changed files of
``cal_rx`` and ``cal_outb``. The four units were laid out again with their
proofs, ``cal_rx`` and ``cal_order_ingress`` on ``3409cc7``, ``cal_drd``
on ``68d65de`` and ``cal_outb`` on ``1ab82da``, with ``make -j2
pnr-check-<unit> pnr-check-<unit> PNR_CORES=2 SYNTH_THREADS=2`` (one unit
alone for ``cal_outb``) on a machine that tests loaded to about 5 to 12 on
eight cores. ``cal_outb`` had also met every figure on ``68d65de``
(122,688 routed cells, WC setup +157.9 ps, BC hold +11.3 ps). The routed netlist of ``cal_rx`` from ``3409cc7`` was proved
equal to the reformatted RTL of ``1ab82da`` with ``make pnr-eq-rx``. Each met setup
and hold at both corners in its first run, routed every net with no router
violation, and was proved equal to its RTL. The other units keep their
layouts of ``12dc1cb`` and ``8f1fbaf``, because their RTL is unchanged
(``cal_order`` and ``cal_top`` only lose or carry the changed signals and
are not laid out on their own).

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Proof
     - Target
   * - ``cal_rx``, whole, at reduced sizes (``3409cc7``)
     - 34,506
     - 61,616
     - +519.8
     - +60.4
     - +1,122.3
     - +14.6
     - 0
     - 0
     - exit 0
     - ``make pnr-check-rx``
   * - ``cal_order_ingress``, port 0 (``3409cc7``)
     - 19,744
     - 31,958
     - +88.9
     - +24.0
     - +903.5
     - +15.5
     - 0
     - 0
     - exit 0
     - ``make pnr-check-order_ingress``
   * - ``cal_drd``, whole, at reduced sizes (``68d65de``)
     - 40,174
     - 69,636
     - +35.2
     - +42.9
     - +987.4
     - +5.4
     - 0
     - 0
     - exit 0
     - ``make pnr-check-drd``
   * - ``cal_outb``, whole, at reduced sizes (``1ab82da``)
     - 75,682
     - 123,395
     - +159.9
     - +27.9
     - +994.0
     - +11.0
     - 0
     - 0
     - exit 0
     - ``make pnr-check-outb``

``cal_drd`` meets WC setup by only 35.2 ps. Its worst setup path runs from
the input ``tick_i`` into a quarantine record of the slot table through 56
buffers that hold repair inserted (1,930.5 ps of the path), because the
port's minimum input delay is 20 ps. It meets BC hold by 5.4 ps, under the
10 ps margin of hold repair. ``cal_order_ingress`` meets WC setup by
88.9 ps, on a path not read. No ECO or metal change was used, so no such
script is kept.

Known issues
------------

* The figures of ``cal_drd`` on commit ``bb269b2`` come from a run with
  settings outside the repository, because on that commit ``make pnr-drd``
  stops at its first stage (``Early pass on commit bb269b2``). Commit
  ``f5334c3`` repairs the target.
* The channels of the large build, with eight ports and 32 slots, were not
  laid out. Only one channel at the small build's sizes was, most recently
  on commit ``c7ffa08`` with WC setup slack +469.4 ps.
* ``cal_drd`` and ``cal_outb`` are laid out whole only at reduced sizes:
  ``cal_drd`` with two of its three channels and 4 of its 16 slots a port,
  ``cal_outb`` with 8 of its 16 tags a port and 4-bit AXI IDs instead of
  8-bit ones. At the small build's sizes they are laid out only module by
  module. The AXI ID width of ``cal_outb`` is a port width, not a depth,
  and even so ``cal_outb`` has 71,509 cells at these sizes, past the 40,000
  cells of the specification (``make pnr-synth-outb``). The third channel of
  ``cal_drd``, which differs from the others only in its index, is in no
  layout.
* The route and transmit units are placed once a port, and only the
  instance of port 0 (``PortIndex=0``) is laid out. The instances of port 1
  differ in the port number that they compare with and in the configuration
  fields that they read, and they were not laid out.
* ``cal_rx`` and the egress side of ``cal_order`` are laid out whole only
  at reduced queue and payload RAM sizes (``make pnr-rx``, ``make
  pnr-order_egress``). At the small build's sizes they are laid out only by
  parts, without the logic of their parent modules. The whole ``cal_rx``
  holds its payload RAMs as four ``fakeregfile_64x64`` each, so it does
  not cover the build's posted payload RAM of eight ``fakeregfile_128x64``.
  Only port 0 of ``cal_rx`` is laid out.
* On commit ``070f42b`` the whole ``cal_drd`` meets hold at BC by 6.1 ps,
  below the 10 ps margin of hold repair.
* The units are laid out apart. Paths between units are timed only against
  the port budgets above, and no layout of ``cal_top`` exists.
* The DRC figure is the router's own check. No sign-off DRC or LVS deck is
  run on ASAP7.
* On the release candidate hold buffers on input paths take a large part
  of the worst setup paths: 842 ps of the path of
  ``cal_order_egress_port`` (+74.9 ps) and 340 to 352 ps of those of
  ``cal_tx`` and ``cal_order_ingress``. On commit ``c7ffa08`` they take
  1,335 ps of the worst path of the whole ``cal_drd`` (+133.0 ps). They
  follow from the minimum input delay of 20 ps against the clock tree of
  each unit, which stands for paths between units that no layout times.

.. [#absent] This commit is not in this repository's history, so its tree
   cannot be checked out here. The text that names it came in with commit
   ``baf869b``.
