Measurements
============

These notes keep the runs behind the results table in the README, each with
its commit and the make target or command that measured it. A figure
measured on a commit that was not recorded says so.

Test figures
------------

These figures are printed by the tests of ``make test`` named with them. The
commit of each run was not recorded, and the tests passed in the CI run of
``d740f66`` below.

* Completion timeouts (``test_cpl_timeout_range``): SLVERR 18,022 to 18,085
  cycles after the MemRd at 200 ticks (18,000 cycles) over four tick
  phases, and 90,020 to 90,079 at 1,000 ticks. In ``tb_outb``, with the
  tick every 2 cycles, 256,003 to 256,004 ticks at 256,000 (64 ms).
* Containment (``test_contain_drained_time``, large build): 16 CPU reads
  hold every tag, and every other port's read slots are open or fenced to
  the port. The last UR came after 176 cycles, the last SLVERR after 300,
  and the drained state after 177. At link down every CPU read was answered
  within 360 cycles (``test_tag_exhaust_linkdown``).
* PTM (``test_ptm_budget``, seed 1): worst c3 - c2 of 24 cycles in the
  large build (192 answers, second simulator) and 18 in the small build (48
  answers, both simulators), also with a Request on every port in one cycle
  while the event log and sample reads use the converter.
* Bandwidth, which has no target: one W beat a cycle for one port's writes
  to one channel (``tb_dwr``), 30.8 B/cycle for one port's reads over six
  channels (``tb_drd``), and 0.913 to 0.916 one-dword peer writes a cycle
  from every port to one page against 0.912 offered
  (``test_p2p_small_writes``).
* Egress and CPU path under load, which have no target: 106 cycles for a
  host read completion and 120 for a configuration read under peer fan-in
  at twice the link rate, against the specification's 360
  (``test_egress_fanin``). CPU reads to other ports keep 38 cycles while one
  device is silent with its tags and queue full
  (``test_cpu_no_cross_block``), and 256 one-dword CPU reads, 32 a port, are
  in flight at once (``test_cpu_tags_per_port``).

Coverage
--------

``make test`` builds one Verilator image per build with line, branch and
cover-point coverage (``--coverage-line --coverage-user``) and runs every
test of that build against it, so the top-level testbench is compiled once
per build. ``dv/coverage/scope.vlt`` turns coverage off in the testbench,
so only ``rtl/`` is measured. Verilator puts line points on procedural code
and branch points on ``if`` arms and ``?:`` operands, so continuous
assignments are not counted.

``make coverage`` merges the data of every run with ``verilator_coverage``.
It fails when any run's data is missing (a failing run leaves none), when
line or branch coverage of ``rtl/`` is under 90%, or when a cover point was
never hit. A known-issue run that failed is reported and left out. Every
exclusion is a line of ``dv/coverage/exclusions.txt`` with its reason, and
over the whole suite a rule that matches nothing fails too.
``COVERAGE_TESTS`` limits the check to the runs whose label matches, for a
partial ``make test``. The report, with every line and branch arm never
reached and the runs that hit each cover point, is
``build/coverage/report.txt``. The cover points are listed in
``doc/testplan.rst``.

The figures below were measured with ``make coverage`` (Verilator 5.052) in
a run of ``.ci/run`` on a clean clone of commit ``096ef41``, over every unit
and top-level run of both builds, with every exclusion applied. The known
failing small-build seed 4 of ``test_mixed_random`` left no data and was
left out.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Line coverage of ``rtl/``
     - 99.30% (4,514 of 4,546 lines)
   * - Branch coverage of ``rtl/``
     - 97.27% (1,389 of 1,428 arms)
   * - Cover points
     - 62 of 62 hit

CI run time
-----------

The runs below were made before the arrangement that ``ci.rst`` describes
(one image a build, the design at ``-O1``, the regress target). CI was then
arranged as follows, and a run that differs from it says so. The job counts follow ``nproc``. ``make
ci`` runs the checks (lint, elaboration and the proofs), the Verilator
tests, the second simulator and the mutants side by side, and all four draw
their jobs from one pool of ``nproc`` cores (lock files in ``build/cores``),
so together they never run more jobs than there are cores. The checks hold
one core and run one after the other, so that the proofs are not slowed
past their time limits. The two top-level compiles are served ahead of
every other waiting job and split the cores between them. They run outside
the job server of the calling make, because under it each compile ran one
C++ job at a time.

The Verilator images are compiled with the C++ optimization off
(``OPT_FAST=-O0``), apart from ``tb_outb``, which keeps ``-O1`` because its
runs simulate long stretches of time. The large build's testbench was
compiled at ``-O1`` until the PTM tests were added. With them, two of its
twelve C++ groups (22 to 32 MB each) were still compiling after 38 minutes
at ``-O1`` in a CI run, so it is now compiled at ``-O0`` as well, and its
runs are about 4 times slower (measured before the PTM tests). ``.ci/run``
caches the compiled objects (ccache). A mutant is compiled unoptimized and
one C++ file per part of the model (``--output-groups 0``), so its build
takes from the cache every object that it shares with the baseline build of
its unit. The second simulator compiles a design in its first run and
keeps it in the image folder, where the image's other runs find it. A
compile counts as failed after 90 minutes and a run after 2,400 s (900 s
up to the run of ``9996546``). Every compile and run log ends with its
wall and CPU time.

Full runs
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``.ci/run`` on a clean clone of commit ``096ef41``, 8 cores, no other
       work on the machine
     - 2,040 s wall (34 min), 12,573 s of CPU time. 329 passed, 0 failed,
       3 known-issue runs. The two top-level compiles (4 jobs each, with
       coverage) took 851 s (large) and 403 s (small) of wall time. Spread
       over 2 cores the CPU time is at least 6,287 s (105 min)
   * - ``HOME= taskset -c 6,7 bash .ci/run`` on a clean clone of commit
       ``1212842`` [#absent]_, 2 cores, other work on the other 6 cores
     - 6,405 s wall (1 h 46 min 45 s), 12,433 s of CPU time. 341 passed,
       0 failed, 23 known-issue runs
   * - ``HOME= taskset -c 0-5 bash .ci/run`` on a clean clone of commit
       ``87f5c23`` [#absent]_, 6 cores, with layouts, synthesis and seed sweeps
       at a lower priority beside it for most of the run
     - 5,324 s wall (1 h 28 min 44 s), 13,207 s of CPU time. 365 passed,
       6 failed: ``test_peer_stale_cpl`` in Verilator in both builds, and
       the four coverage checks, which fail when a run leaves no data. The
       test itself was at fault (R6-3 in ``doc/design_review.rst``)
   * - ``HOME= bash .ci/run`` on a clean clone of commit ``9996546``, 8
       cores, with one 4-job testbench compile beside it for its first ten
       minutes
     - 3,278 s wall (54 min 38 s), 21,598 s of CPU time. 404 passed, 6
       failed: the large-build Verilator run of ``test_contain_ur_bytes``
       reached the 900 s run limit at round 74 of 96 in the unoptimized
       image, so the four coverage checks had incomplete data, and the line
       of mutant ``m45`` could no longer be placed (``doc/mutants.rst``).
       The run limit was then raised to 2,400 s and ``m45`` left the table
   * - ``HOME= bash .ci/run`` on a clean clone of commit ``d740f66``, 8
       cores, with one seed sweep and two short test runs beside it for its
       first twenty minutes
     - 3,625 s wall (1 h 0 min 25 s), CPU time not taken. 438 passed,
       0 failed. Eight known-issue runs, all of ``test_stuck_credits``:
       five failed, and the small build's seed 1 in both simulators and
       seed 2 in the second simulator passed

The commits after ``d740f66`` change documents and, in
``test_mixed_random``, the point at which the device models are reset. Its
runs of ``dv/tests/list.txt`` passed in the second simulator in both builds
and in Verilator in the small build, not in Verilator in the large build.

The 2-core run of ``1212842`` [#absent]_, summed from the wall and CPU line at
the end of each compile and run log, spent its CPU time as follows. Compiles:
large testbench 4,580 s (``-O1``, 1 job, 4,765 s wall), small 649 s, unit
testbenches 556 s. Verilator runs: large 852 s, small 459 s, unit 250 s.
Second simulator runs: large 1,560 s, small 334 s, unit 131 s. Mutants:
baselines 544 s compile and 245 s runs, the 31 mutants 1,046 s and 482 s.
The checks ended 6 minutes after the start, beside the large compile.

On two cores the large testbench's C++ is cut into three groups of 53 to
67 MB for ``-O1``, so its compile alone took 79 minutes of wall time on its
one core, close to the 90 minutes after which a compile counts as failed.
The first attempt at the 2-core limit (the shared core pool and the
compiler cache) left it at least 105 minutes by the CPU time of ``096ef41``.
The same build at ``-O0`` compiled in 1,040 s, but its runs were 4.25 times
slower (21 runs, 670 s against 158 s), so by these figures ``-O0`` saves
about 780 s of CPU time in all, which is not enough by itself. On 8 cores
the 21,598 s of CPU time of ``9996546`` are at least 180 minutes on 2
cores. The large-build testbench is now compiled unoptimized, and its
longest containment runs take up to about 20 minutes each.

Parts
~~~~~

These parts were measured from commit ``6ebc3dc`` on, on a machine loaded
by other work, and the rows from ``make lint`` on were measured on two cores
that ran several of these measurements at once, so only their CPU times
compare. A row names its commit where one was recorded.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Small-build testbench with coverage in Verilator, compiled alone
       with a cold compiler cache, then its 55 runs (the ``make test`` step
       ``dv/run_tests.py --tests '^top/small/'``)
     - ``-O1``, 4 jobs: compile 1,713 s of CPU time, runs 110 s.
       ``-O0``, 2 jobs: compile 527 s, runs 306 s. The same runs pass, and
       the coverage of these runs is the same at both levels (96.59% line,
       93.41% branch, 49 of 56 cover points)
   * - Second simulator, the 55 small-build top-level runs on 2 jobs
       (``dv/run_tests.py --sim alt --tests '^top/small/'``)
     - 440 s of CPU time compiling in every run, 237 s with the cache. The
       same runs pass
   * - Second simulator, one run of ``test_posted_smoke``
     - small build 6.4 s of CPU time when it compiles, 2.4 to 2.9 s from
       the cache. Large build 12.8 s and 5.3 s
   * - Mutant builds of ``tb_drd`` (``scripts/mutants.py``'s build, ``-Os``,
       1 job, the compiler cache set as in ``.ci/run``)
     - baseline 297 s of CPU time, grouped or file by file. After it, file
       by file, ``m02`` 34 s and ``m01`` 44 s, with 33 and 32 of 34 objects
       from the cache
   * - ``scripts/mutants.py run dwr`` (baseline, ``m05`` and ``m06``), 2
       jobs, the compiler cache set as in ``.ci/run``
     - 129 s of CPU time grouped, 120 s file by file. Both mutants killed
   * - ``make lint``, ``make elab``, ``make eqy`` and ``make formal``, one
       after the other on commit ``563e8c1``, with the proofs' time limits
       raised to 1,800 s
     - lint 76 s wall and 76 s of CPU time, elaboration 7 s and 7 s, eqy
       240 s and 230 s (longest proof 113 s), formal 78 s and 47 s. All
       pass
   * - Large-build testbench with coverage at ``-O0``, 2 jobs, cold
       compiler cache (``dv/run_tests.py --tests '^top/large/'`` on
       ``563e8c1`` with the optimization changed)
     - compile 1,040 s of CPU time. Its first 21 runs took 670 s, of which
       ``test_cpl_timeout`` took 252 s. The other 44 runs were stopped
       unrun, and ``-O1`` was not measured in this series
   * - ``tb_outb`` as ``scripts/mutants.py run --baseline-only outb``
       builds it, cold compiler cache
     - ``-Os``: compile 252 s of CPU time, run 25 s. ``-O0``: compile 99 s,
       run 219 s
   * - ``tb_outb`` and ``tb_drd`` with coverage at ``-O0`` as ``make test``
       builds them (``dv/run_tests.py --tests '^unit/(drd|outb)'``)
     - ``tb_outb`` compile 92 s of CPU time, run of seed 1 332 s. ``tb_drd``
       compile 135 s, runs 20 to 26 s. The second seed of ``tb_outb`` and
       ``-O1`` were stopped unrun
   * - ``scripts/mutants.py run`` on every unit of ``make mutants`` at
       ``-O0``, 2 jobs, cold compiler cache (commit ``a68c693`` [#absent]_)
     - 2,493 s of CPU time in all. Baselines: compiles 579 s, runs 273 s.
       The 31 mutants: compiles 1,129 s, runs 506 s, of which the two
       survivors in ``tb_outb`` (``m33``, ``m36``) took 417 s. 30 passed,
       and ``m36`` ran as the known issue that the table then waived
   * - Second simulator, every unit test (``dv/run_tests.py --sim alt
       --only unit``), 2 jobs
     - 147 s wall, 132 s of CPU time. 23 passed

A mutant that changes a class header of the model (10 of the 31 rows,
found by comparing each mutant's Verilator output with its baseline's)
misses the cache in every file, because every file includes the
precompiled header that includes all the class headers.

The second simulator runs every unit and top-level test, and no run was
cut.

Unit layouts
------------

Every unit of ``make pnr`` was laid out on commit ``cb16612`` (``make
pnr-<unit>``, then ``make pnr-report``), and each routed every net with no
router violation and no negative setup or hold slack at WC and BC. Each
routed netlist was proved equal to its RTL from any power-up state by ``make
pnr-eq-<unit>``, some with the x of the RTL left open. The per-unit
figures, settings and earlier runs are in ``doc/layout.rst``.

At the small build's parameters, whole: the dividers, ``cal_p2pcam``,
``cal_dwr``, ``cal_regs``, ``cal_time``, ``cal_err``, the ingress side of
``cal_order``, port 0's ``cal_tx`` and ``cal_route``, and ``cal_ptm``.
``cal_ptm`` has 13,243 cells with +617.8 ps setup and +54.3 ps hold slack
at WC. ``cal_err`` meets hold with hold buffers up to 80% of its cells, by
+53.0 ps at WC and +13.1 ps at BC.

Whole at reduced depths and counts, parent logic included:

* port 0's ``cal_rx`` (``make pnr-rx``), with 8, 4 and 4 header entries
  and 64-beat payload RAMs
* the egress side of ``cal_order`` (``make pnr-order_egress``), with 4
  entries a class queue
* ``cal_drd`` (``make pnr-drd``), with two channels and four slots a port,
  which meets hold by +47.1 ps at WC and +6.6 ps at BC with its macros
  placed by hand
* ``cal_outb`` (``make pnr-outb``), with eight tags a port and 4-bit AXI
  IDs, which at 71,509 cells after synthesis is still past the 40,000 of
  the specification

The posted payload RAM of ``cal_rx`` is laid out alone at the build's size
(``make pnr-rx_posted_data``).

Not run: a layout of the full design, of a whole ``cal_drd`` or
``cal_outb``, or of ``cal_rx`` or the egress side of ``cal_order`` at the
small build's sizes, and equivalence of the full netlists. Neither
synthesis nor the layouts were run after R6-10 and R6-12 to R6-16, which
change ``cal_drd``, ``cal_outb``, ``cal_order`` and ``cal_tx``.

Seed sweep
----------

``make test-sweep`` runs ``test_mixed_random`` over many seeds, and its
parts are listed in ``doc/testplan.rst`` (Mixed random runs). On the RTL
with the fixes R6-1 to R6-5, and for the later parts also R6-6 and R6-7,
it has run all 200 small-build seeds in Verilator, all 50 seeds of each
build in the second simulator, and only 8 of the 200 large-build seeds in
Verilator, where a run takes about 10 minutes unoptimized and the optimized
image did not compile in the time there was.

Every run passed except two large-build seeds in the second simulator.
Seed 1031 found the egress ordering fault fixed in release 1.2. Seed 1047
(commit ``89966f1``) failed in the test: a device model skipped a peer read
sent just after its port's release, so the read timed out. The test now
resets the models before the release. No part of the sweep was run after
R6-8 and R6-9, or with that test fix.

.. [#absent] This commit is not in this repository's history, so its tree
   cannot be checked out here. The text that names it came in with commit
   ``baf869b``.
