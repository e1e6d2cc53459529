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

No run is in both. The split holds CI inside its time on two cores. ``make
regress`` is run on each release commit, with every step run even when an
earlier one fails, and it ends with its own ``N passed, N failed`` line and
fails on any failed run.

Verilator images
----------------

Each testbench is compiled once per build, and every test of that build
runs against the one image.

Most of a testbench's C++ is its tests. Verilator inlines every test task
into the coroutine of an initial block, and in the small build these
coroutines are 120 of the 150 MB of C++. At ``-O1`` the largest of them
(``test_errors``, 48,000 lines) took 176 s of CPU time alone, 79% of it in
GCC's SSA update, while the 141 files of the design's evaluation (17 MB)
took 100 s together. So the runner writes the C++ in small files
(``--output-groups 0 --output-split 4000 --output-split-cfuncs 1000``),
moves every file whose functions are mostly initial-block coroutines to the
list that Verilator's makefile compiles at ``OPT_SLOW``
(``scripts/verilator_build.py``), and compiles with ``OPT_FAST=-O1
OPT_SLOW=-O0``. Both lists keep their precompiled header. In a profile of
the small build's ``test_contain_ur_bytes``, the longest small-build run,
the unoptimized coroutines took 2.2% of the run and the design 88%.

The unit testbenches are built the same way, in files of Verilator's
default size. ``make test`` and the mutant runs build them with the same
commands and options, so that each takes
from the compiler cache what the other compiled, and a mutant takes every
file that it shares with the baseline build of its unit.

.. list-table:: Compiles and runs, CPU time on the loaded machine
   :header-rows: 1

   * - Image
     - Before
     - Now
   * - Small-build ``tb_top`` with coverage, 2 jobs, cold cache
     - ``-O1`` throughout: 73 of 391 files took 765 s (stopped there).
       ``-O0`` throughout: 527 s, with runs 2.8 times slower than at
       ``-O1`` (README figures of an older suite)
     - verilation 75 s, compile 558 s; its 84 runs 413 s, one after the
       other
   * - Large-build ``tb_top``, 2 jobs, cold cache
     - ``-O1`` in 3 groups: 4,580 s. ``-O0``: 1,040 s, runs 4.25 times
       slower
     - verilation 130 s. The design (356 files, 65 MB) 314 s at ``-O1``;
       the tests (173 MB at ``-O0``) were stopped after half of them, which
       took 328 s
   * - ``tb_outb`` (mutant baseline), 1 job
     - ``-O0``: compile 99 s, run 219 s. ``-Os``: compile 252 s, run 25 s
     - compile 72 s, run 12 s
   * - ``tb_drd`` with coverage (``make test``), 1 job
     - ``-O0``: compile 135 s, runs 20 to 26 s
     - compile 96 s, runs 2.8 s. Without coverage: compile 63 s, runs
       1.5 s
   * - ``tb_cdiv`` as a mutant baseline after ``make test`` built it
     - a second compile from the mutant's copy
     - 19 of 19 objects from the compiler cache, 3.4 s

The figures before the change are those that earlier commits recorded,
apart from the small build at ``-O1`` throughout, which was measured on
this commit's C++.

Coverage
--------

The coverage figures count a line or a branch arm of a source file once,
over all its instances. Counted that way, every line and branch point of
``rtl/`` in the large build is also a point of the small build (5,119 lines
and 1,639 branch arms in each), and the large build adds only six cover
points, the reads and writes of memory channels 3 to 5. So the small
top-level image and the unit images carry line, branch and cover points,
and the large top-level image carries the cover points alone. Line and
branch hits that only a large-build run reaches are not counted.

``make coverage`` keeps this true. It verilates both top-level testbenches
with full coverage, without compiling them, reads every point from the C++,
and fails (``coverage/points``) when a point of either build is missing
from the merged data of the runs. A point list that could not be written
fails the check too. The line and branch figures and their 90% limit, and
the cover points, are checked as before.

Timing
------

The figures were taken on a machine that the other work on it kept loaded,
so they are pessimistic, and the CPU times compare better than the wall
times.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
