Measurements
============

These notes give the checks of the release commit and hold the runs behind
the results table in the README that no other note holds, each with the
make target that measured it and its commit. The release commit is
``0874eef`` (release 1.3). The commits after it change documents, the
address translation model and the synthesis constraints and reports, and no
file in ``rtl/``, ``dv/`` or ``scripts/``.

Release commit
--------------

Each check of the release ran on the commit that the table names.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Commit
     - Outcome
   * - Synthesis of both builds at 360 MHz
     - ``make synth BUILDS=large``, ``BUILDS=small``
     - ``0874eef``
     - Both met, with no failing endpoint (``synthesis.rst``)
   * - Netlist tests of the small build
     - ``make gatesim``
     - ``0874eef``
     - Smoke and reset tests passed (``synthesis.rst``)
   * - Layout and proof of every unit of ``make pnr``
     - ``make pnr-check-<unit>``, then ``make pnr-report``
     - ``8f1fbaf``, and the units changed after it on ``0c10fd7`` and
       ``c7ffa08``
     - Every unit routed with no router violation, met setup and hold at
       WC and BC and was proved equal to its RTL (``layout.rst``)
   * - Regression
     - ``make regress``
     - ``0874eef``
     - Passed whole, 601 runs passed and 0 failed, the known
       ``test_cpl_stuck_dest`` failing as listed (``testplan.rst``, Mixed
       random runs)
   * - CI
     - ``bash .ci/run``
     - ``1cf7703`` on 2 cores, ``2298b79`` on 8
     - Passed, with no failed check (``ci.rst``, Timing)
   * - Coverage
     - ``make coverage``
     - ``2298b79``
     - Met (Coverage below)
   * - Test figures
     - ``make test``
     - ``8ac863b``
     - Test figures below

The RTL of 13 of the 17 units of ``make pnr`` did not change between
``8f1fbaf`` and ``0874eef``: the dividers, ``cal_p2pcam``, ``cal_dwr``,
``cal_regs``, ``cal_time``, ``cal_err``, ``cal_ptm``, port 0's
``cal_route`` and ``cal_tx``, ``cal_outb`` at reduced sizes and the posted
payload RAM of ``cal_rx``. The row of ``cal_tx`` is from commit
``665108c``, which changes only its hold buffer setting. Both sides of
``cal_order`` were laid out again on ``0c10fd7``, and ``cal_rx`` and
``cal_drd`` on ``c7ffa08``, and in both commits these units have the RTL of
``0874eef``. Commits ``1cf7703``, ``2298b79`` and ``8ac863b`` have the
``rtl/``, ``dv/`` and ``scripts/`` of ``0874eef``.

Not run on the release RTL:

* a layout of the full design, and equivalence of the full netlists;
* layouts of ``cal_rx``, the egress side of ``cal_order``, ``cal_drd`` and
  ``cal_outb`` whole at the small build's sizes, which are past the 40,000
  cells of the specification (``layout.rst``, Known issues);
* a netlist test of the large build (``make gatesim`` takes the small
  build's netlist unless ``GATESIM_NETLIST`` names another).

Since commit ``0e46bf6`` the synthesis constraints also time recovery at the
asynchronous reset pins, which the runs of ``0874eef`` left untimed.

After the release
-----------------

Commit ``12dc1cb`` mends faults found at the ports of the release (R7-1 to
R7-10 in ``design_review.rst``). Its checks:

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Commit
     - Outcome
   * - Synthesis of both builds at 360 MHz, recovery timed
     - ``make synth BUILDS=large``, ``BUILDS=small``
     - ``12dc1cb``
     - Small met by +284.4 ps, large missed by 136.6 ps at 191 endpoints,
       recovery met in both (``synthesis.rst``)
   * - Netlist tests of the small build
     - ``make gatesim``
     - ``12dc1cb``
     - Smoke and reset tests passed
   * - Layout and proof of the eight units whose RTL changed
     - ``make pnr-check-<unit>``, then ``make pnr-report``
     - ``12dc1cb`` (the egress side on ``2735f81``)
     - Every unit routed with no router violation, met setup and hold at
       WC and BC and was proved equal to its RTL (``layout.rst``)
   * - CI
     - ``bash .ci/run``
     - ``2735f81`` on 8 cores
     - 427 passed and 1 failed in about 1,550 s, the failure a cover point
       that no test hit (``port_cover_taken_expired``), which ``53e52f5``
       drops and lists in the README. On ``53e52f5``: 428 passed, 0 failed,
       in 1,613 s on 8 cores, with 83 of 83 cover points hit

Commit ``070f42b`` mends R7-13 to R7-15. Its checks:

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Commit
     - Outcome
   * - Synthesis of both builds at 360 MHz, recovery timed
     - ``make synth BUILDS=large``, ``BUILDS=small``
     - ``070f42b``
     - Large met by +146.2 ps, small by +285.7 ps, recovery met in both
       (``synthesis.rst``)
   * - Netlist tests of the small build
     - ``make gatesim``
     - ``070f42b``
     - Smoke and reset tests passed
   * - Layout and proof of the four units whose RTL changed
     - ``make pnr-check-<unit>``
     - ``070f42b``
     - Every unit routed with no router violation, met setup and hold at
       WC and BC and was proved equal to its RTL (``layout.rst``).
       ``make pnr-report`` was not run, because the other units were not
       laid out again in the same folder
   * - Completion timeout at 200 ticks (18,000 cycles), SLVERR after the
       MemRd, reads at four tick phases on the first and last port
     - ``make test`` (``test_cpl_timeout_range``, Verilator, seed 1)
     - ``070f42b``
     - 18,013 to 18,076 cycles small, 18,025 to 18,088 large, and 90,020
       to 90,079 at 1,000 ticks in both builds. The answer now waits for
       the completion fence, three cycles after the expiry cycle over an
       empty queue
   * - CI
     - ``bash .ci/run``
     - ``a5ae08f`` on 8 cores
     - 445 passed and 1 failed in 2,171 s, the failure
       ``test_peer_timeout_queued_cpl`` of the small build in the second
       simulator, which ``a542a6f`` lists as a known issue of that
       simulator. Coverage 99.41% of lines and 97.91% of branch arms, 87 of
       87 cover points

Commit ``68d65de`` mends R7-16 (the completion counts of the read slots
and CPU tags), ``38935a1`` and ``663158f`` add its tests, and ``1ab82da``
narrows the notes that the CPU tags take. Its checks:

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Commit
     - Outcome
   * - Synthesis of both builds at 360 MHz, recovery timed
     - ``make synth BUILDS=large``, ``BUILDS=small``
     - ``1ab82da``
     - Large met by +135.2 ps, small by +287.2 ps, recovery met in both
       (``synthesis.rst``)
   * - Netlist tests of the small build
     - ``make gatesim``
     - ``1ab82da``
     - Smoke and reset tests passed
   * - Layout and proof of the four units whose RTL changed
     - ``make pnr-check-<unit>``
     - ``3409cc7`` (``cal_rx``, ``cal_order_ingress``), ``68d65de``
       (``cal_drd``), ``1ab82da`` (``cal_outb``)
     - Every unit routed with no router violation, met setup and hold at
       WC and BC and was proved equal to its RTL (``layout.rst``).
       ``make pnr-report`` was not run, because the other units were not
       laid out again in the same folder
   * - Completion timeout at 200 ticks (18,000 cycles), SLVERR after the
       MemRd, reads at four tick phases on the first and last port
     - ``make test`` (``test_cpl_timeout_range``, Verilator, seed 1)
     - ``38935a1``
     - 18,014 to 18,077 cycles small, 18,026 to 18,089 large, and 90,020
       to 90,079 at 1,000 ticks in both builds. The answer waits for the
       receipt fence, four cycles after the expiry cycle on an idle link
   * - The timeout tests, both builds
     - ``make test`` (``test_*timeout*``, ``test_quarantine_end``,
       Verilator, seed 1)
     - ``38935a1``, and ``663158f`` for ``test_timeout_cpl_behind_slow_b``
       and the rewritten ``test_cpl_timeout_queued_cpl``
     - 30 runs passed on ``38935a1`` and 4 on ``663158f``, 0 failed
   * - CI
     - ``bash .ci/run``
     - ``1ab82da`` and ``03310d3`` on 8 cores
     - On ``1ab82da``: 453 passed and 1 failed, the failure the cover point
       ``port_cover_report_wait``, which no test hit once the timeout answer
       came one cycle later. ``03310d3`` adds a ``tb_outb`` phase that holds
       a timeout report behind completion errors. On ``03310d3``: 454
       passed, 0 failed, in 2,950 s, with 4 listed known issues run.
       Coverage 99.51% of lines and 98.08% of branch arms, 90 of 90 cover
       points

In the CI run of ``2735f81`` the tests of the figures below printed the
same figures as on ``8ac863b`` in both builds (timeouts, link disable, the
contained port's URs, SLVERRs and drain, throughput, latency and the PTM
answer). Its coverage was 99.43% of lines and 97.72% of branch arms.

Test figures
------------

Each figure is printed by the test named with it, and the test passed in
the run. The runs were made with ``dv/run_tests.py --sim verilator --jobs 2
--tests <labels>``, the step of ``make test`` limited to those tests, with
the ``rtl/``, ``dv/`` and ``scripts/`` of commit ``8ac863b``, the seeds of
``dv/tests/list.txt`` (seed 1 for every top-level test here) and the seeds
of each unit. Only Verilator runs were read. The same tests passed in the
second simulator in the CI run of ``1cf7703`` (small build and units) and in
``make regress`` on ``0874eef`` (large build), and their figures there were
not recorded.

.. list-table::
   :header-rows: 1

   * - Measure
     - Small build
     - Large build
     - Test
   * - Completion timeout at 200 ticks (18,000 cycles), SLVERR after the
       MemRd, reads at four tick phases on the first and last port
     - 18,010 to 18,073 cycles
     - 18,022 to 18,085 cycles
     - ``test_cpl_timeout_range``
   * - Completion timeout at 1,000 ticks (90,000 cycles), the same reads
     - 90,020 to 90,079 cycles
     - 90,020 to 90,079 cycles
     - ``test_cpl_timeout_range``
   * - Link disable after the triggering TLP's last beat
     - 2 cycles
     - 2 cycles
     - ``test_errors``, ``test_contain_drained_time``
   * - Containment of the last port with 16 CPU reads holding its tags and
       the read slots of every other port open or fenced to it, from the
       trigger
     - Last of 15 URs after 22 cycles, last SLVERR after 288, drained
       after 25
     - Last of 217 URs after 176 cycles, last SLVERR after 300, drained
       after 177
     - ``test_contain_drained_time``
   * - CPU reads of a silent port with every tag taken, answered at link
       down
     - Each within 360 cycles of link down or of its AR (the test's check)
     - The same
     - ``test_tag_exhaust_linkdown``
   * - PTM, worst c3 - c2 on an idle port
     - 18 cycles over 48 answers
     - 24 cycles over 192 answers
     - ``test_ptm_budget``
   * - Ordered 256-byte writes on every port
     - Not in the small build's list
     - 20.06 B/cycle drained against 20.02 offered on every port
     - ``test_seq_write_throughput``
   * - CAM-hit posted write, last beat in to first beat out
     - 8 cycles (one dword), 7 cycles (256 bytes)
     - The same
     - ``test_latency_p2p``
   * - One-dword peer writes from every port to one page, no target
     - 0.913 TLP/cycle into each port against 0.912 offered
     - 0.913 to 0.916 against 0.912
     - ``test_p2p_small_writes``
   * - Host read completion and CPU configuration read under peer fan-in
       at twice the link rate, against the specification's 360 cycles
     - Not in the small build's list
     - Completion started 106 cycles after its last R beat, CfgRd 107
       cycles after its AR handshake (R after 139)
     - ``test_egress_fanin``
   * - CPU reads and writes to the other ports while one device is silent
       with its tags and queue full, no target
     - Read 38 cycles, write 11, unloaded and loaded
     - The same on each of ports 0 to 6
     - ``test_cpu_no_cross_block``
   * - CPU reads in flight at once
     - 32, 16 a port
     - 256, 32 a port
     - ``test_cpu_tags_per_port``

The unit tests below run the large build's parameters.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
     - Test
   * - Completion timeout at 256,000 ticks (64 ms), tick every 2 cycles
     - R after 256,004 ticks (512,007 cycles), seeds 1 and 2
     - ``tb_outb``
   * - One port's 256-byte writes to one channel, no target
     - 512 W beats in 512 cycles, seeds 1 and 2
     - ``tb_dwr``
   * - One port's 512-byte reads over the six channels, no target
     - 30.84 to 30.91 B/cycle over seeds 1 to 3
     - ``tb_drd``

Coverage
--------

``make test`` builds the unit testbenches and the small build's top-level
testbench with line, branch and cover-point coverage (``--coverage-line
--coverage-user``), and the large build's top-level testbench with cover
points alone (``ci.rst``, Coverage). ``dv/coverage/scope.vlt`` turns
coverage off in the testbench, so only ``rtl/`` is measured. Verilator puts
line points on procedural code and branch points on ``if`` arms and ``?:``
operands, so continuous assignments are not counted.

``make coverage`` merges the data of every run with ``verilator_coverage``.
It fails when any run's data is missing (a known-issue run that failed is
reported and left out), when line or branch coverage of ``rtl/`` is under
90%, when a cover point was never hit, or when a point of either build is
missing from the data. Every exclusion is a line of
``dv/coverage/exclusions.txt`` with its reason, and over the whole suite a
rule that matches nothing fails too. ``COVERAGE_TESTS`` limits the check to
the runs whose label matches, for a partial ``make test``. The report, with
every line and branch arm never reached and the runs that hit each cover
point, is ``build/coverage/report.txt``. The cover points are listed in
``doc/testplan.rst``.

The figures below were measured by ``make coverage`` in the CI run of
commit ``2298b79``, over every unit and top-level run of ``make test``. The
counts of lines and arms behind the percentages were not recorded.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Line coverage of ``rtl/``
     - 99.54%
   * - Branch coverage of ``rtl/``
     - 97.89%
   * - Cover points
     - 79 of 79 hit
