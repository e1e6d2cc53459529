CI and regression runs
======================

``.ci/run`` installs what the checks use and runs ``make ci``. The job
counts follow ``nproc``, so the same command runs on a 2-core and on an
8-core machine. ``make ci`` starts the checks, the Verilator tests, the
second simulator, the mutants and the coverage point lists side by side,
and all of them take their jobs from one pool of ``nproc`` cores (lock files
in ``build/cores``, ``scripts/core_pool.py``). The checks hold one core and
run one after the other, so that the proofs are not slowed past their time
limits. The two top-level compiles are served ahead of every other job and
split the cores between them. Last, ``make coverage`` merges the data of the
Verilator runs.

Results
-------

Every check writes one line to ``build/results.txt`` (``PASS``, ``FAIL``,
``KNOWN-PASS`` or ``KNOWN-FAIL`` and its name), and ``.ci/run`` ends with
``N passed, N failed`` counted from it. A check group that wrote no line
counts as one failed check. A run marked ``known`` in ``dv/tests/list.txt``
is recorded as ``KNOWN-FAIL`` only when its test ran and failed. When its
image could not be built, its simulator could not be started, the test
never started, or the run crashed or reached its wall-clock limit, it is
recorded as ``FAIL``, and the runner prints the cause.

Where each run is
-----------------

.. list-table::
   :header-rows: 1

   * - Runs
     - ``make ci``
     - ``make regress``
   * - Lint, elaboration, divider proofs, formal proofs
     - yes
     - no
   * - Every unit test, Verilator with assertions and coverage
     - yes
     - no
   * - Every top-level test of both builds, Verilator with assertions
     - yes
     - no
   * - Coverage check of ``rtl/`` (``make coverage``)
     - yes
     - no
   * - Every row of the mutant table (``make mutants``)
     - yes
     - no
   * - Second simulator, every unit test and every small-build top-level
       test (``make test-alt``)
     - yes
     - no
   * - Second simulator, every large-build top-level test (``make
       test-alt-large``)
     - no
     - yes
   * - Long sizes of ``test_mixed_random`` (``make test-long``)
     - no
     - yes
   * - Seed sweep (``make test-sweep``, 200 seeds a build in Verilator and
       50 in the second simulator)
     - no
     - yes

No run is in both. The split is made for the CI time on two cores alone.
``make regress`` is run on each release commit, with every step run even
when an earlier one fails, and it ends with its own ``N passed, N failed``
line and fails on any failed run.

Verilator images
----------------

Each testbench is compiled once per build, and every test of that build
runs against the one image.

Most of a testbench's C++ is its tests. Verilator inlines every test task
into the coroutine of an initial block, and these coroutines of tens of
thousands of lines take minutes each at ``-O1``, while they mostly wait on
events. So the runner writes the C++ in small files (``--output-groups 0
--output-split 4000 --output-split-cfuncs 1000``), moves every file whose
functions are mostly initial-block coroutines to the list that Verilator's
makefile compiles at ``OPT_SLOW`` (``scripts/verilator_build.py``), and
compiles with ``OPT_FAST=-O1 OPT_SLOW=-O0``. Both lists keep their
precompiled header.

The unit testbenches are built the same way, in files of Verilator's
default size. ``make test`` and the mutant runs build them with the same
commands and options, so that each takes from the compiler cache what the
other compiled, and a mutant takes every file that it shares with the
baseline build of its unit.

Coverage
--------

The coverage figures count a line or a branch arm of a source file once,
over all its instances. Counted that way, every line and branch point of
``rtl/`` in the large build is also a point of the small build, and the
large build adds only cover points. So the small top-level image and the
unit images carry line, branch and cover points, and the large top-level
image carries the cover points alone. Line and branch hits that only a
large-build run reaches are not counted.

``make coverage`` keeps this true. It verilates both top-level testbenches
with full coverage, without compiling them, reads every point from the C++,
and fails (``coverage/points``) when a point of either build is missing
from the merged data of the runs. A point list that could not be written
fails the check too. Points in functions of packages have no instance, and
Verilator writes no data for them, so they are left out of this check and
printed. The line and branch figures and their 90% limit, and the cover
points, are checked on the merged data.

Timing
------

The runs below were made on a clean clone with an empty ``HOME``, pinned to
two cores (``taskset -c 6,7``, so ``nproc`` gives 2). Other work loaded the
machine throughout (a one-minute load average of 4.6 to 16.7 on its 8
cores, some of it on the same two cores), so the figures are pessimistic.
The parts overlap, because they draw on one pool of cores. Wall times are
from the start of ``.ci/run`` to the end of each part, and CPU times are
summed from the wall and CPU line at the end of every compile and run log.
The second run was made the same way on ``taskset -c 4,5``, while other
work kept the one-minute load average between 4 and 10.
The eight-core run shared the machine with synthesis, layout and test
runs of up to four threads.

.. list-table::
   :header-rows: 1

   * - Run
     - Cores
     - Commit
     - Make target
     - Wall time
     - Parts
   * - ``.ci/run``, 365 passed, 0 failed, 12 known-issue runs
     - 2
     - ``fbbe203``
     - ``make ci``
     - 3,314 s (55 min), 6,019 s of CPU time
     - Checks (lint, elaboration, divider and formal proofs) ended at
       216 s. Top-level compiles: large 1,392 s wall and 1,167 s CPU, small
       916 s and 729 s, side by side from the start. Unit compiles 377 s
       CPU. Verilator runs: large 948 s CPU, small 479 s, unit 120 s, all
       ended at 2,832 s. Second simulator, compiles included: small
       top-level 244 s CPU, unit 68 s, ended at 2,785 s. Mutants, 10
       baselines and 40 rows: compiles 1,079 s CPU, runs 163 s, ended at
       3,306 s. Coverage point lists 303 s CPU, ended at 1,447 s.
       ``make coverage`` 8 s
   * - ``.ci/run``, 371 passed, 0 failed, 12 known-issue runs
     - 2
     - ``cd6eed7``
     - ``make ci``
     - 3,238 s (54 min)
     - Parts not summed
   * - ``.ci/run``, 378 passed, 4 failed, 4 known-issue runs
     - 8
     - ``e7048d6``
     - ``make ci``
     - 1,075 s (18 min)
     - Parts not summed. The four failures were the containment proof,
       which did not read the new receive completion queue, and three runs
       of the second simulator on a testbench input left open and a
       credit change at a clock edge, fixed on ``c34cfcd``
   * - ``.ci/run``, 381 passed, 0 failed, 5 known-issue runs
     - 8
     - ``fedaca7``
     - ``make ci``
     - 1,296 s (22 min)
     - Parts not summed. The clone took 6.5 GB of disk at the end, and
       an earlier attempt on this machine stopped when the disk filled
   * - ``.ci/run``, 397 passed, 0 failed, 4 known-issue runs
     - 8
     - ``8fa8a66``
     - ``make ci``
     - about 3,660 s (61 min)
     - Parts not summed. The machine was loaded to 15 to 21 throughout by
       seed sweep runs and synthesis, so the figure is far above the
       8-core aim on an idle machine
   * - ``.ci/run``, 398 passed, 0 failed, 3 known-issue runs
     - 8
     - ``2298b79``
     - ``make ci``
     - 2,286 s (38 min)
     - Parts not summed. The machine was loaded to 9 to 29 by the seed
       sweep of ``make regress`` (eight jobs), unit layouts and unit
       test builds, so the figure is above the 8-core aim on an idle
       machine
   * - ``.ci/run``, 398 passed, 0 failed, 3 known-issue runs
     - 2
     - ``1cf7703``
     - ``make ci``
     - 3,592 s (60 min)
     - Parts not summed. Run on a clean clone under ``taskset -c 6,7``
       with an empty ``HOME``, while unit test and top-level builds of
       up to three jobs ran on the other cores (one-minute load 4 to 7)
