Mutation testing
================

We measure the unit tests by planting one-line faults in the RTL and checking
that the owning unit test fails. Every row of ``dv/mutants/table.csv`` is a
deliberate test fault. It is applied only to a copy of ``rtl/`` and ``dv/``
under ``build/mutants/<id>/`` and never to the working tree, and no switch in
the product turns it on.

The table
---------

The table was drawn with 30 rows, 15 in control logic and 15 in data logic.
``m09``, ``m12`` and ``m27`` left it (see Survivors and What was run), and a
later draw added ``m31`` to ``m34``, two in control logic and two in data
logic, so it holds 31. Rows ``m19`` and ``m34`` left when the two-level picks of the CPU path
replaced their lines, both in control logic. A draw of control lines only
(``--class control``, from commit ``d57444f``) then added ``m35`` and
``m36``, so the table holds 31
rows again, 15 of them in control logic. The script numbers new rows from
the highest id left in the table, so these two were renumbered by hand to
keep every id used once. A draw over the lines added or changed for the PTM
root then added ``m37`` to ``m46``, five in control logic and five in data
logic (see The draw for the PTM root), so the table held 41 rows, 20 of
them in control logic. ``m45`` has left it since (see The draw for the PTM
root), so it held 40 rows, 19 of them in control logic. A draw over the
lines that the rewrite of the receive completion queue added then added
``m47`` to ``m54``, four in control logic and four in data logic (see The
draw for the completion queue), so the table holds 48 rows, 23 of them in
control logic. It is committed as drawn, before any run. Afterwards only the ``status`` column
changes, when a survivor is proved equivalent or waived. A row leaves the
table only when its mutant does not build or its line is gone from the RTL. A
later draw only adds rows, with new ids. When a line moves unchanged into
another file, as in a split of a module, the row's ``file`` column follows it
and its ``line`` column stays as drawn.

.. list-table::
   :header-rows: 1

   * - column
     - meaning
   * - ``id``
     - mutant name, ``m01`` upwards; CI reports it as ``mutants/<id>``
   * - ``unit``
     - the RTL unit folder the line was drawn from
   * - ``file``, ``line``
     - where the fault goes
   * - ``class``
     - ``control`` or ``data``
   * - ``operator``
     - the operator that made the fault
   * - ``old``, ``new``
     - the line before and after, without its indent
   * - ``test``, ``seed``
     - the unit test that must catch the fault, and its seed
   * - ``status``
     - ``not run`` as drawn, ``equivalent: <proof>``, ``waived: <reason>``,
       ``known issue: <reason>`` for a survivor that still needs a check, or
       ``new check: <check>`` for a survivor that a check added later kills

Outcomes are not written into the table. ``make mutants`` writes them to
``build/mutants/outcomes.csv``. The file ``dv/mutants/outcomes.csv`` was
written the same way by ``scripts/mutants.py run`` in the first full run, and
is the table with one more column, ``outcome``.

Candidate lines
---------------

A candidate line is a line of logic in a unit's own source under
``rtl/<unit>/``. That means a statement or condition inside an ``always``
block or a function, or a line of an ``assign`` statement. The script leaves
out comments, blank lines, declarations, module headers and port lists,
instance connections, assertion macros, ``for`` headers, reset conditions and
lines that are only ``begin``, ``end``, ``else`` or ``endcase``. The generated
divider table (``cal_cdiv_lut_pkg.sv``) is left out, and so is any file that
the owning unit test does not compile, because no test could catch a fault
there. The shared ``rtl/pkg`` and ``rtl/common`` belong to no unit and are not
drawn from.

A line is control logic when it is an ``if`` or ``case`` condition or a case
label, when it assigns a single-bit signal or an enumerated state, or when the
assigned name contains a word such as valid, ready, en, enable, state, sel,
grant, push, pop, full, empty, stall, busy, hit, match, drop, flush, commit,
fence, pending, last or timeout. Every other line is data logic. The full word
list is ``CONTROL_WORDS`` in ``scripts/mutants.py``.

The owning test of a file is its unit's test in ``dv/unit/<unit>/``, except
that ``rtl/route`` is tested by ``dv/unit/rx`` and the egress files
``rtl/order/cal_order_egress*.sv`` by ``dv/unit/tx``. The seed is the first one
in the test's ``seeds`` file, or 1 where it has none.

Operators
---------

Each drawn line gets one fault from this fixed list. Only operators that
change the line are offered, and the choice among them, and among several
places on the line, is a hash of the seed, the file and the line number.

.. list-table::
   :header-rows: 1

   * - operator
     - fault
   * - ``invert-condition``
     - an ``if`` condition becomes ``!(...)``, or a control assignment's right
       side becomes ``~(...)``
   * - ``swap-comparison``
     - the operands of ``<``, ``<=``, ``>`` or ``>=`` are exchanged
   * - ``flip-equality``
     - ``==`` becomes ``!=`` or the reverse
   * - ``off-by-one``
     - a constant moves by one: a sized one up, or down where up would
       overflow its width, and an unsized one down, or up from zero
   * - ``stick-value``
     - the right side of a one-line assignment becomes ``1'b0`` or ``1'b1``
       (control) or ``'0`` or ``'1`` (data)
   * - ``and-or``
     - ``&&`` and ``||`` are exchanged, or binary ``&`` and ``|``
   * - ``drop-term``
     - one operand of ``&&``, ``||``, ``&``, ``|``, ``^``, ``+`` or ``-`` is
       removed with its operator
   * - ``swap-arith``
     - binary ``+`` and ``-`` are exchanged

The draw
--------

The candidate lines of each class are counted per unit, and the 15 rows of
the class are split over the units in proportion to those counts (largest
remainder). GNU ``shuf --random-source`` then orders all the candidates of
the class, and each unit takes its share from the front of that order. The
random source is a byte stream that the script derives from the seed with
SHA-256 and writes under ``build/mutants/``. The draw reads the committed RTL
(``git show``), never uncommitted edits, so it can be repeated exactly from
the seed, the commit it read and the script.

Running
-------

``make mutants`` runs the rows of the units listed in ``MUTANT_UNITS``, three
at a time. CI lists every unit whose own unit test passes, which is all
thirteen at present (cdiv and p2pcam have no rows). ptm was added to the list
after its rows had been run by hand. Each mutant gets a fresh copy of
``rtl/`` and ``dv/``. The script checks that the ``old`` text is still exactly
on its line and puts in the ``new`` text. Where lines above it were added or
removed, the line has only moved. When its text occurs exactly once in the
file, the fault goes there and the printed line gives the new line number.
The script then compiles the owning unit test with the same Verilator options
as the test runner and runs it with the row's seed. Before the mutants it
compiles and runs every owning test once unchanged, and a mutant whose test
fails unchanged cannot be judged and fails.

.. list-table::
   :header-rows: 1

   * - outcome
     - meaning
     - result line
   * - killed
     - the test failed, by a check, an assertion or its cycle watchdog
     - ``PASS mutants/<id>``
   * - survived
     - the test passed
     - ``FAIL``, or ``PASS`` when the row's status is ``equivalent: <proof>``,
       or ``KNOWN-FAIL`` when it is ``waived: <reason>``
   * - timeout
     - the wall-clock limit (1,200 s to compile, 600 s to run) ended it;
       this is never a kill
     - ``FAIL``, or ``KNOWN-FAIL`` when waived
   * - no-build
     - the mutant does not compile; this is never a kill, and the row leaves
       the table
     - ``KNOWN-FAIL``
   * - line-gone
     - the ``old`` text is neither on its line nor exactly once elsewhere in
       the file; the row leaves the table
     - ``FAIL`` until the row is removed
   * - baseline-fails
     - the owning test fails without the fault
     - ``FAIL``

A survivor gets a new test, or a proof that it is equivalent. At most two rows
may be waived, each with its reason in the ``status`` column.

``make mutants-prove MUTANT_IDS="..."`` runs the equivalence proof of a row
outside CI. It reads the module that holds the mutated line twice, unchanged
and mutated, with the owning test's RTL files, and has eqy prove the two equal
with its ``sat`` strategy (temporal induction, depth 2). On both sides, flops
whose outputs drive nothing are split off and removed before the proof. A
proof that fails or does not finish within the time limit (one hour) is a
``FAIL``.

eqy pairs the registers of the two sides by name, so it can not prove a
fault that only changes a register in states where nothing reads it.
``MUTANT_PROVE_ARGS`` selects one of two other methods:

- ``--miter`` builds a miter of the module's outputs and proves it with SAT.
  It applies only to a module without state.
- ``--sequential`` builds the same miter of a module with state and has
  SymbiYosys prove it with PDR (``abc pdr``) from the state that reset
  leaves. PDR finds the invariant that relates the two sides' registers
  itself. Registers without a reset start free. Where the two sides' copies
  of one are identical logic and are merged before the proof, they start
  equal, as usual in a sequential equivalence check. An instance of a RAM wrapper (``cal_ram_*``) is cut: its inputs
  are compared like outputs, and its read data is one input shared by both
  sides.

``--top`` compares at a parent module, and ``--parameter NAME=VALUE`` sets a
parameter of that module, for a proof at a reduced size.

The draw of this table
----------------------

The table was drawn once, from commit ``5858e31``, with seed
``calamine-rc-mutants-1`` (``MUTANT_SEED`` in ``dv/mutants/mutants.mk``), by
``make mutants-draw``. That is::

    python3 scripts/mutants.py --table dv/mutants/table.csv draw \
      --seed calamine-rc-mutants-1 --count 30 \
      cdiv p2pcam tx rx route order dwr drd outb err regs time

Every unit was in the draw, because at that commit every unit's RTL was
committed and all eleven unit tests passed unchanged with their first seed.
The candidate lines and drawn rows per unit were:

.. list-table::
   :header-rows: 1

   * - unit
     - control lines
     - data lines
     - rows
   * - cdiv
     - 16
     - 39
     - 0
   * - p2pcam
     - 56
     - 73
     - 0
   * - tx
     - 97
     - 94
     - 2
   * - rx
     - 151
     - 190
     - 2
   * - route
     - 101
     - 89
     - 2
   * - order
     - 278
     - 243
     - 4
   * - dwr
     - 94
     - 92
     - 2
   * - drd
     - 251
     - 243
     - 4
   * - outb
     - 486
     - 488
     - 8
   * - err
     - 153
     - 94
     - 2
   * - regs
     - 67
     - 118
     - 2
   * - time
     - 58
     - 75
     - 2

The cdiv and p2pcam shares rounded to zero. These files were not drawn from:

- ``rtl/cdiv/cal_cdiv_lut_pkg.sv``, the generated divider table;
- ``rtl/cdiv/cal_cdiv_chan_core.sv``, ``cal_cdiv_div3_core.sv`` and
  ``cal_cdiv_ns_core.sv``, which only the equivalence proofs read, not
  ``dv/unit/cdiv``;
- ``rtl/order/cal_order.sv``, the unit wrapper, which ``dv/unit/order`` does
  not compile.

Outcomes
--------

All 30 rows were run at commit ``5858e31``, three at a time, with::

    python3 scripts/mutants.py run --rev 5858e31 --no-baseline \
      --outcomes build/mutants/outcomes.csv

after the eleven unchanged tests had passed at the same commit
(``run --baseline-only``). The outcome of every row is in
``dv/mutants/outcomes.csv``.

.. list-table::
   :header-rows: 1

   * - class
     - rows
     - killed
     - survived
     - no-build or timeout
   * - control
     - 15
     - 12
     - 3
     - 0
   * - data
     - 15
     - 11
     - 4
     - 0
   * - all
     - 30
     - 23
     - 7
     - 0

Survivors
---------

Seven mutants survived the first run. Line numbers below are those of the
table, as drawn. Two of them (``m04`` and ``m27``) were proved equivalent,
and their status column said so. ``m12`` left the table after its run,
because a later change to the ingress push engine removed its line, and
``m27`` left it when the event log's lost-event count was rewritten and its
line went with it. The other four (``m01``, ``m02``, ``m24`` and ``m26``)
got new checks in their owning unit tests, which kill them now (see What
was run). Their status column names the check, and none is waived.

``m01`` (``cal_drd.sv`` line 181, ``&&`` to ``||``)
  The scan for a free slot without a quarantine record then claims slot 0
  whenever no clean slot comes first, and later clean slots overwrite the
  choice. Where a clean slot exists the highest one is taken instead of the
  lowest, which no check can see. Where every free slot still holds a live
  quarantine record, a new read is given slot 0 even when slot 0 is busy.
  ``dv/unit/drd`` never sent a read while every free slot was quarantined.
  ``run_quarantined_slots`` in ``tb_drd`` now fills port 2's slots with peer
  reads whose first and last stay open while the others are closed by
  containment of their target, so that slot 0 is busy under either slot
  order. A new read then lands on an open read, which the slot state
  assertions of ``cal_drd_slots`` report.

``m02`` (``cal_drd.sv`` line 576, ``has_hdr`` set to 1)
  Error reports for synthesized read completions claim a logged header, which
  is all zeros. ``dv/unit/drd`` counted error reports by type but did not
  check ``has_hdr`` or the header. A monitor in ``tb_drd`` now fails any
  report of the unit with ``has_hdr`` set or a non-zero header, and the test
  fails if no report came at all.

``m04`` (``cal_drd_reader.sv`` line 106, ``cur_meta_q.last`` set to 1)
  ``cur_meta_q.last`` is never read, because ``meta_q.last`` is written from
  ``issue_last`` in the same statement that copies ``cur_meta_q``. The mutant
  is equivalent, and its proof is below.

``m12`` (``cal_order_issue_push.sv`` line 115, ``step_d.read`` dropped)
  The completion data RAM is read for steps that carry no payload. The read
  data is not used, because every dword valid of such a step is zero, so no
  output that ``dv/unit/order`` checks changes. The test does not check the
  RAM read enable against the payload.

``m24`` (``cal_route.sv`` line 400, stored CAM route set to zero)
  A CAM answer is then lost unless it arrives while its entry is at the head
  of the route queue, where the head bypass supplies it. In ``dv/unit/rx``
  the CAM answers in order after two cycles, and no answer arrives for an
  entry that waits behind an older one, such as a host write still waiting
  for its channel quotient. By our reading of ``cal_route``, that can not
  happen with any fixed answer time of two cycles or more: every entry is
  ready at most two cycles after its push, one pops each cycle, so an older
  entry has always left the head when a later lookup is answered. With the
  two-cycle answer of ``cal_p2pcam`` the stored answer is therefore never
  read in the full design. ``test_cam_answer_behind_head`` in ``tb_rx``
  answers the CAM after one cycle, as the test already uses 20 cycles
  elsewhere, and sends host writes each followed at once by a peer write.
  The peer write's answer then arrives in the cycle its host write pops.

``m26`` (``cal_rx.sv`` line 534, ``==`` to ``!=``)
  Every failed non-posted request other than a 64-bit locked read is then
  treated as a memory read, so the synthesized completion of a failed IO,
  configuration or atomic request gets a read's byte count and lower address.
  ``dv/unit/rx`` checked the status, requester ID, tag and port of a
  synthesized completion but not its byte count or lower address, and sent
  no failed IO or configuration request. ``test_ur_completion_fields`` in
  ``tb_rx`` sends poisoned IO requests and a configuration read from outside
  the port's bus range, all with a non-zero address and partial byte
  enables, and memory reads with partial first and last bytes. A monitor
  computes byte count and lower address from the header of each failed
  request (by the PCIe rules: a memory read's enabled bytes and first byte
  address, 4 and 0 for any other request) and checks every synthesized
  completion against them.

``m27`` (``cal_time.sv`` line 282, cast width ``LostWidth + 1`` to ``LostWidth``)
  The one-bit operand is zero-extended either way, and the sum is formed at the
  width of its widest operand, so the mutant is equivalent. Its proof is below.
  The row has left the table: the lossless event log adds a multi-bit lost
  count in one term, and the two single-bit terms of the drawn line are gone.

``m36`` (``cal_outb_cpl.sv`` line 210, reset value of ``cpl_extra_q`` set to 1)
  Drawn after the others, it survived its first run. ``cpl_extra_q`` is read
  only in the ``CplData`` state, and the only way into ``CplData`` and
  ``CplTail`` is a take in ``CplIdle``, which loads it from the completion's
  own header. A flush sends the engine to ``CplIdle`` or ``CplDrop``, never
  to ``CplData``. So the reset value never reaches an output, and no test can
  kill the mutant. eqy's sat strategy at depth 2 does not see past the state
  register, and the combinational miter does not apply to a module with
  state, so the row was waived at first. The sequential miter with PDR
  (``prove --sequential m36``) proves the outputs of ``cal_outb_cpl`` equal
  from reset, and the row is now equivalent (see Equivalence proofs).

The draw for the PTM root
-------------------------

The ten rows ``m37`` to ``m46`` were drawn from commit ``4771897`` [#absent]_,
over the units that the PTM root added or changed
(``ptm``, ``rx``, ``order``, ``time``, ``tx`` and ``regs``), taking only
lines added or changed since commit ``d54e5cf`` [#absent]_, the last commit
before the PTM work::

    python3 scripts/mutants.py draw --add --seed 26121 --since d54e5cf \
      --count 10 ptm rx order time tx regs

``--since`` keeps a candidate line only if ``git diff`` of the two commits
shows it as added or changed. ``rtl/order/cal_order.sv`` was left out,
because ``dv/unit/order`` does not compile it. The shares gave eight rows to
``cal_ptm`` and two to ``cal_time``, and none to the other units, whose
changed lines were few. The table was committed before the first run.

The first run (``scripts/mutants.py run --ids m37 ... m46``) killed five
rows and left five:

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - outcome
   * - ``m37``
     - reset value of the conversion offer register set to 1
     - survived. ``tb_ptm`` now fails on a conversion request before any
       Request, which kills it
   * - ``m38``
     - reset value of ``TX_DELAY`` set to all ones
     - survived. ``tb_ptm`` now reads both delays of every port after
       reset, which kills it
   * - ``m39``, ``m40``
     - high-word latch of ``LAST_T2`` taken on any read of the port, and
       that of ``LAST_T3`` on every cycle but its low read
     - survived. ``tb_ptm`` now stores a pair in another counter base
       between the low and high reads, with a read of another register
       between, which kills both
   * - ``m43``
     - reset value of the pending Request's epoch set to all ones
     - survived, and proved equivalent (below)
   * - ``m41``, ``m42``, ``m44``
     - ``cal_ptm_port`` formation, payload and c2
     - killed by ``dv/unit/ptm``
   * - ``m45``, ``m46``
     - ``cal_time`` round robin and the epoch of a PTM request
     - killed by ``dv/unit/time``

The second run, with the new checks, killed ``m37`` to ``m40``.

``m45`` (``cal_time.sv`` line 262, ``end else if (issue_log) begin``
inverted) has left the table. When the byte merge of register writes moved
to ``cal_pkg``, its line moved up, and the same text stands on two lines of
``cal_time.sv`` (the conversion kind register and the converter input
select). The script finds the row's text neither on its line nor exactly
once in the file, so by the table's rule its line is gone. It was killed by
``dv/unit/time`` while it was in the table.

``m43`` (``cal_ptm_port.sv`` line 206, reset value of ``pend_epoch_q`` set
to all ones) was waived at first. The register is read only into the c2
conversion offer, which is valid only after a Request has loaded the
register, and ``cal_ptm`` takes an offer only when it is valid, so the reset
value never reaches an output of ``cal_ptm``. A proof of ``cal_ptm_port``
alone fails, because its offer output shows the field while the offer is not
valid. eqy's sat strategy at depth 2 on ``cal_ptm``
(``scripts/mutants.py prove --top cal_ptm --depth 2 --time-limit 1200 m43``)
was stopped at its 1,200-second limit without an answer. The sequential
miter with PDR proves the outputs of ``cal_ptm`` equal from reset at the
small build's two ports (``--parameter Build=BuildSmall``), and the row is
now equivalent (see Equivalence proofs).

The draw for the completion queue
---------------------------------

The eight rows ``m47`` to ``m54`` were drawn from commit ``529afb8`` over the
lines that the rewrite of the receive completion queue added or changed in
``cal_rx_cplq.sv`` and the new ``cal_rx_beat_list.sv``, with the table's
seed. ``245051a`` is the last commit before the rewrite::

    python3 scripts/mutants.py draw --add --seed calamine-rc-mutants-1 \
      --rev 529afb8 --since 245051a --file rtl/rx/cal_rx_cplq.sv \
      --file rtl/rx/cal_rx_beat_list.sv --count 8 rx

``--file`` keeps a draw to the named files of its units. Without it the few
lines that the rewrite changed in ``cal_rx.sv`` and ``cal_rx_credit.sv``
would have been candidates too. ``dv/unit/rx/files.f`` did not list
``cal_rx_beat_list.sv`` after the rewrite, so the rx test did not compile
and the draw would have left the file out. It was added to the list before
the draw. The candidate lines and drawn rows were:

.. list-table::
   :header-rows: 1

   * - file
     - control lines
     - data lines
     - rows
   * - ``cal_rx_cplq.sv``
     - 53
     - 55
     - ``m50`` to ``m54``
   * - ``cal_rx_beat_list.sv``
     - 29
     - 27
     - ``m47`` to ``m49``

The table was committed before the first run. The rows were run with ``m25``
(``scripts/mutants.py run --jobs 1 --rev 141aace --ids m25 m47 ... m54``).
The unchanged rx test fails at that commit, so every row failed as
``baseline-fails``. The assertion ``cplq_route_order_fits`` of
``cal_rx_cplq`` fires in ``test_cpl_pass``. When the route pipeline takes a
completion in the cycle that it starts, the take pointer is one ahead of
the arrival pointer until the commit, and their difference wraps.

To see what the bench catches, the same rows were run on a copy of the tree
of ``141aace`` under ``build/``, in which the assertion adds
``current_taken_q`` to the difference. There the rx test passed unchanged
with seeds 1 and 2, and the rows gave:

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - outcome on the copy
   * - ``m25``
     - posted payload write pointer set to zero
     - killed
   * - ``m47``
     - reset value of the first beat of the TLP in reception set to 1
     - survived, and proved equivalent (below)
   * - ``m48``
     - reset value of the free list's tail set to beat 0
     - killed
   * - ``m49``
     - take of a free beat inverted
     - killed
   * - ``m50``
     - open write slot kept for one cycle after the start only
     - survived
   * - ``m51``
     - take of the TLP in reception inverted
     - survived
   * - ``m52``
     - oldest commit index output set to all ones
     - killed
   * - ``m53``
     - indices in use counted from zero instead of the oldest index
     - killed
   * - ``m54``
     - indices in use cut to six bits in the header credit guard
     - survived

These outcomes are not those of a committed tree. The rows were then run on
the committed tree of ``54a0fb9``, whose ``tb_rx`` holds the phases of the
release in any order and the assertion fix
(``scripts/mutants.py run --jobs 1 --rev 54a0fb9 --ids m25 m47 ... m54 rx``).
The baseline passed, and every row was killed but ``m47``, which is
equivalent (below), and ``m51``, which survived and is killed by a phase
added afterwards (below). ``m50`` and ``m54`` were killed there by the new
phases of longer completions and of the header credit guard.

``m47`` (``cal_rx_beat_list.sv`` line 58, reset value of ``first_q`` set to 1)
  ``first_q`` is read only when a cancel gives the beats of the TLP in
  reception back, which needs ``taken_q``. The first take after reset, or
  after a commit or cancel, loads ``first_q`` as it sets ``taken_q``, so the
  reset value never reaches an output. ``prove --sequential m47`` proves the
  outputs of ``cal_rx_beat_list`` equal from reset at its full 128 beats,
  and the row is equivalent.

``m50`` (``cal_rx_cplq.sv`` line 107, ``open_q`` term dropped)
  The slot of the TLP in reception is held only in the cycle after its start.
  From its third beat on, the write slot falls back to the lowest free slot,
  so the commit or cancel lands on another slot. Every completion of
  ``tb_rx`` has at most 16 dwords, which is two beats, so it commits while
  the slot is still held. A completion of 17 dwords or more shows it, and
  the phases added for the release in any order send such completions. On a
  trial copy of the bench, with the parked completion of
  ``test_cpl_pass`` lengthened to 24 dwords, the assertion
  ``cplq_commit_live`` killed the mutant, and the unchanged test passed.

``m51`` (``cal_rx_cplq.sv`` line 155, ``take_current`` inverted)
  The queue then reports nearly every cancelled completion as taken by the
  route pipeline. It differs only for a completion that is cancelled before
  the route pipeline took it. ``cal_rx`` then keeps its entry in the arrival
  order and the take pointer jumps to the arrival pointer. When the rows were
  run, the bench cancelled no completion after it had taken a slot (its one
  malformed completion was a single beat, which gets no slot), so the cancel
  path of the queue was not used. A completion of two beats whose length field is larger than its
  payload, sent while the route pipeline waits for a CAM grant, shows it. On
  a trial copy of the bench that sends such a completion behind a window
  write with the CAM grants held off, the assertion ``cplq_take_live``
  killed the mutant, and the unchanged test passed.

  The phase ``test_cpl_cut_around_take`` of ``tb_rx`` now kills it. Each of
  its nine cases cuts a completion of two or three beats by a length error
  at its last beat, after the completion took a slot. In five cases the
  route pipeline has not taken it, because a window write ahead of it waits
  for a CAM grant that is held off or comes in the cut cycle, in two of them
  with an older completion waiting as well. In the other four it is taken at
  its first beat (no write ahead), in its reception or in the cut cycle. A
  monitor compares the queue's taken report at the cut with the take seen on
  the route request, and fails on any take of the completion after its cut.
  Two good completions follow each cut and are checked for route, order and
  payload. With the mutant the first case fails, because its cut completion
  is reported taken although the route pipeline never took it. On a trial
  copy without that comparison and without the phase's count of the headers
  waiting for the route pipeline, the route pipeline took the cut completion
  after its cut and the run failed there too.

``m54`` (``cal_rx_cplq.sv`` line 591, cast width ``CountWidth + 2`` to ``CountWidth - 2``)
  The indices in use from the oldest one are cut to six bits before the
  guard adds the header credits at the partner, so the guard never
  withholds a header credit. The original withholds one once the indices in
  use and the partner's credits would reach 255. With one completion parked,
  that takes about 224 completions passing it, and ``test_cpl_pass`` passes
  four. A test that parks a peer completion for a held port and passes 230
  or more completions behind it, with the header credits taken as the queue
  returns them, shows it. The original stops returning header credits near
  the 224th completion and returns them when the parked one leaves. The
  mutant keeps returning them, and a partner that keeps sending commits a
  completion onto the parked one's index. No trial of this was run then.

  The phase ``test_cpl_guard_busy``, added to ``tb_rx`` after these runs,
  parks one completion and passes 240 behind it. It kills the mutant by the
  guard check of the bench's index monitor, which finds that 256 indices
  could be in use with the partner's header credits counted.

Equivalence proofs
------------------

Both equivalent survivors were proved at commit ``5858e31`` with
``scripts/mutants.py prove --rev 5858e31 --jobs 3 m04 m27``, which is the
command behind ``make mutants-prove`` with the commit added.

.. list-table::
   :header-rows: 1

   * - row
     - module proved
     - result
     - wall clock
   * - ``m04``
     - ``cal_drd_reader``
     - equivalent (``DONE (PASS, rc=0)``)
     - about 1 minute
   * - ``m27``
     - ``cal_time``
     - equivalent (``DONE (PASS, rc=0)``)
     - about 4 minutes

``m36`` and ``m43`` were proved with ``--sequential`` on the RTL of commit
``89966f1``, one job each, side by side, while other work held the machine's
load at about 24 on 8 cores:

.. list-table::
   :header-rows: 1

   * - row
     - command
     - module proved
     - result
     - wall clock (CPU)
   * - ``m36``
     - ``prove --sequential m36``
     - ``cal_outb_cpl``
     - equivalent (``DONE (PASS, rc=0)``)
     - 368 s (233 s)
   * - ``m43``
     - ``prove --sequential --top cal_ptm --parameter Build=BuildSmall m43``
     - ``cal_ptm`` with two ports
     - equivalent (``DONE (PASS, rc=0)``)
     - 947 s (625 s)

Both finish well inside the one-hour limit. PDR closed the ``m36`` proof at
its third frame and the ``m43`` proof at its 52nd. The ``m43`` proof covers
the small build only. The same proof at the large build's eight ports
(``prove --sequential --top cal_ptm m43``) took about 2 minutes to build its
model, and its PDR had reached only frame 2 after about 4 minutes more. It
was stopped there, long before its one-hour limit, to free the machine for
the mutant runs, so no proof at eight ports is claimed.

To check the method, two trial mutants of ``cal_outb_cpl`` that change its
outputs, put in a table under ``build/`` (``cpl_extra_q`` loaded with 0
instead of ``c_extra``, and a reset state of ``CplDrop``), and row ``m44``,
which ``dv/unit/ptm`` kills, were run through ``prove --sequential``, ``m44``
with the arguments of ``m43``. All three failed with a counterexample, the
trials at the first or second cycle and ``m44`` at the fourth.

``m47`` was proved with ``prove --rev 141aace --jobs 1 --sequential m47``,
one job, while other work held the load at about 10 on 8 cores. The outputs
of ``cal_rx_beat_list`` at its full 128 beats are equal
(``DONE (PASS, rc=0)``) in 119 s of wall clock (116 s CPU), and PDR closed
the proof at its fourth frame. Row ``m48``, which the bench kills, failed
the same method with a counterexample at its first step.

The proofs are not part of CI. ``make mutants`` counts a surviving row as
resolved only when its ``status`` reads ``equivalent: <proof>``, which is the
case for ``m04``, ``m33``, ``m36``, ``m43`` and ``m47``. ``m27`` has since left the
table. No row is waived.

What was run
------------

- ``run --baseline-only`` at ``5858e31``: all eleven unit tests passed
  unchanged.
- ``make mutants-draw`` at ``5858e31``: the 30 rows of the table.
- ``run`` of all 30 rows at ``5858e31``: 23 killed, 7 survived, none failed to
  build and none timed out.
- ``run`` of all 30 rows at ``2f8b235``, with the nine owning tests run
  unchanged first (all passed): again 23 killed and the same 7 survived.
  Six rows (``m10``, ``m11``, ``m21``, ``m22``, ``m25``, ``m26``) had moved
  lines and ran at their new place. It took about 25 minutes with three jobs.
- ``prove`` of ``m04`` and ``m27`` at ``5858e31``: both proved equivalent.
  They were not proved again at ``2f8b235``.
- ``run --ids m01 m02`` and ``run --ids m24 m26 m27 m28``, one job each,
  on the tree of ``949eaec`` (the new checks and the lossless event log), after
  the drd, rx and time tests had passed unchanged: ``m01``, ``m02``,
  ``m24``, ``m26`` and ``m28`` killed, ``m27`` line gone. ``m01`` is killed
  by the slot state assertion ``alloc_to_free`` in ``cal_drd_slots``, the
  others by checks of the testbenches. The other rows were not run again.
- After main brought changes to the drd, err, order, outb, rx and tx RTL,
  every row's ``old`` text was looked up in its file. ``m09``
  (``cal_order_fence.sv``) is gone, because the fence counters lost their
  drop input, so the row has left the table. The line of ``m26`` moved
  unchanged into the new ``rtl/rx/cal_rx_syn.sv``, and its ``file`` column
  now names that file. Every other row's text is still once in its file.
- ``run --ids m26 m01 m02`` after that merge, at ``90e4ffa``, with the rx
  and drd tests run unchanged first (both passed): all three killed, ``m26``
  in ``cal_rx_syn.sv``. The other rows of the changed units were not run
  again.
- Trial mutants, drawn with other seeds into ``build/``, were run on cdiv,
  p2pcam, tx, order, outb and rx to check the script, including a row that
  does not build, a row whose line is gone and a waived row. They are not in
  the table.
- ``make mutants-draw MUTANT_ADD=--add MUTANT_COUNT=4`` at ``5ddbf6a``
  (after the containment, CPU path and event log work): rows ``m31`` to
  ``m34``, committed before they were run.
- ``run --ids m31 m32 m33 m34`` on the tree of that commit, with the order
  and outb tests run unchanged first (both passed): ``m31``, ``m32`` and
  ``m34`` killed, ``m33`` survived.
- ``m33`` defaults ``bus_port`` in ``cal_outb_decode`` to all ones instead
  of zero. The value is read only when ``bus_found`` is set, and then the
  loop has assigned it. The eqy proof of ``prove`` fails on that internal
  net, because eqy matches it by name. ``prove --miter`` builds a miter of
  the module's outputs instead and proves it with SAT, which applies
  because the module holds no state: the outputs are equal. The same miter
  finds the difference of ``m13`` (``bus_port`` stuck at zero inside the
  loop), which was run once to check the method.
- ``prove --sequential m36`` and ``prove --sequential --top cal_ptm
  --parameter Build=BuildSmall m43`` on the RTL of ``89966f1``: both
  equivalent (see Equivalence proofs). The ``m43`` proof at eight ports was
  stopped early without an answer. The trial mutants and ``m44`` failed
  the same method, as they must.
- ``run --jobs 1 --ids m43``, then ``run --jobs 1 --no-baseline --ids m37
  m38 m39 m40 m41 m42 m44``, on the same RTL with the new table: the ptm test
  passed unchanged, ``m43`` survived and passed as equivalent, and the other
  seven were killed.
- ``run --jobs 1 --ids m36`` on the same RTL with the new table, first with
  the default limits: the unchanged outb test reached the 600-second run
  limit while other work held the load at about 24 on 8 cores, so the row
  failed as ``baseline-fails``. Again with ``--run-timeout 1800``: the outb
  test passed unchanged (run 613 s wall, 339 s CPU), and ``m36`` survived
  (run 381 s wall, 285 s CPU) and passed as equivalent.
- After the rewrite of the receive completion queue changed ``cal_drd.sv``,
  ``cal_order_ingress.sv`` and ``cal_rx.sv``, the ``old`` text of every row
  on those files (``m01``, ``m02``, ``m10``, ``m11``, ``m25`` and ``m32``)
  was looked up. Each is still exactly once in its file, so no row left.
  The line of ``m25`` moved from 632 to 623 in the rewrite (it was drawn on
  558), and the runner finds its text there and reports the new line. Its
  ``line`` column stays as drawn. The lines of the other five did not move.
- ``draw --add ... --count 8 rx`` at ``529afb8``: rows ``m47`` to ``m54``,
  committed before they were run (see The draw for the completion queue).
- ``run --jobs 1 --rev 141aace --ids m25 m47 m48 m49 m50 m51 m52 m53 m54``:
  the unchanged rx test failed by the assertion ``cplq_route_order_fits``,
  so all nine rows failed as ``baseline-fails``.
- The same run on a copy of that tree with the assertion corrected: the rx
  test passed unchanged, ``m25``, ``m48``, ``m49``, ``m52`` and ``m53``
  killed, ``m47``, ``m50``, ``m51`` and ``m54`` survived.
- Trial copies of the bench under ``build/``, on the same corrected tree,
  each with the rx test run unchanged first (it passed every time). With the
  parked completion of ``test_cpl_pass`` at 24 dwords, ``run --ids m50 m51
  m54`` killed ``m50``, and ``m51`` and ``m54`` survived. With a malformed
  one-beat completion sent straight after a good one as well, ``m51`` still
  survived, because such a completion gets no slot. With a malformed two-beat
  completion sent behind a window write while the CAM grants were held off,
  ``m51`` was killed. The trial benches are not in the repository.
- ``run --jobs 1 --ids m51 m54 rx`` on the tree of ``104bb98``, which holds
  ``test_cpl_cut_around_take``: the rx test passed unchanged, ``m51`` was
  killed by the new phase and ``m54`` in ``test_cpl_guard_busy``. At that
  commit the rx test passed with seeds 1 and 2 in Verilator and in the
  second simulator. The trial copy without the phase's two internal checks
  (``m51`` applied, seeds 1 and 2 in Verilator) is not in the repository.
- ``prove --sequential m47`` at ``141aace``: equivalent. ``prove
  --sequential m48``: not equivalent, as it must be.
- ``make mutants`` runs every row in ``make ci``.

.. [#absent] This commit is not in this repository's history, so its tree
   cannot be checked out here. The text that names it came in with commit
   ``baf869b``.
