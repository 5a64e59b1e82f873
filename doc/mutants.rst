Mutants
=======

Forty-eight one-line faults are planted in copies of the RTL to check that the
tests notice them. These are deliberate test bugs: each is applied only to a
copy of the tree in ``build/mutants``, never to the design itself.

How the table is made
---------------------

``dv/mutants/draw.py`` reads every RTL file of the units, keeps the lines that
one of its fixed operators applies to and splits them into control lines
(conditions, valid, ready, state, stall, flush and similar) and datapath lines.
It shuffles each group with ``shuf`` from a fixed random source and takes half
of the rows from each. A control line gets the first logical operator that
applies to it (``&&`` and ``||`` swapped, ``==`` and ``!=`` swapped, a ``!``
dropped, a ``1'b0`` or ``1'b1`` flipped), a datapath line the first arithmetic
or bitwise one (``+`` and ``-``, ``&`` and ``|``, ``^`` to ``|``, ``<`` to
``<=``, ``>=`` to ``>``, shifts reversed), starting from an offset that depends
on the line. Existing rows are never drawn again, and later draws only add
rows with new IDs. New rows are drawn with ``make mutant-draw``, for example
``make mutant-draw MUTANT_DRAW_UNITS=fpu=mutant-fpu MUTANT_DRAW_COUNT=44``,
which adds rows for the units named (each with the test that must catch its
faults) until the table holds the count given.

``dv/mutants/mutants.tsv`` is the table: ID, unit, file, line, kind, operator,
old text, new text, and the test that must catch the fault. Units with a smoke
test of their own are caught by it; the bus interface, which has none, by five
top-level programs with random latency and snoops (``mutant-top``). FPU rows
are caught by ``mutant-fpu``, the two design runs of ``make fpu-test`` (every
SoftFloat vector, then the shorter run with eight resets in traffic) without
its self-test of the testbench, which does not use the RTL. Unlike
``fpu-test``, ``mutant-fpu`` does not read the known-failures list, so a listed
failure of the FPU testbench still kills a mutant. Rows in the trigger logic,
single step and ``dret`` are caught by ``mutant-debug``, which runs every
self-checking debug and ``trig_`` program with the testbench's debug module and
ROM under the exclusive policy, and the three that must fail an epoch on the
way also under the simultaneous one. ``mutant-mlp`` runs the four-loads kernel
with speculation off and under the exclusive policy and holds it to the limits
of ``target-mlp``. It catches faults that leave every result right but make
speculation fail where it should not. The table was committed before any run.

How a mutant is run
-------------------

Every test of the table gets one copy of the tree in ``build/mutants/TEST``,
and every row of that test is planted in it as an alternative of the
statement that holds the row's line. The copy picks one alternative at time
0 from the environment variable ``MLN_MUTANT``, which holds the row's number
(32 for M32). Its models are therefore built once, with ``make TEST-build``,
and the test is run once per row. With no number set, the copy runs the
design unchanged. The design itself carries no alternative and no switch,
only the copies do.

``dv/mutants/run.py`` finds the row's line by its text. A line whose text
occurs once in the file is found wherever it has moved to. A line whose text
repeats must be within ten lines of the recorded number, and the nearest one
is taken. The script then finds the whole statement around the line, back to
the line after the previous statement's end and forward to the semicolon or
the closing parenthesis of the condition, so that a row on a continuation
line (M52, for example) or on a line that continues below (M14, M15) changes
the statement it belongs to. It rewrites three kinds of statement:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Statement
     - Rewritten as
   * - Procedural assignment or ``return``, with or without a case label
     - ``LABEL: if (mutant_select == N) begin NEW end else begin OLD end``
   * - Continuous assignment
     - ``assign LHS = (mutant_select == N) ? (NEW) : (OLD);``
   * - ``if`` or ``else if`` condition
     - ``if ((mutant_select == N) ? (NEW) : (OLD)) begin``

For example, M27 becomes ``CsrMedeleg: if (mutant_select == 27) begin
medeleg_d = csr_new[NumExcCauses-1:0] | MedelegWritable; end else begin
medeleg_d = csr_new[NumExcCauses-1:0] & MedelegWritable; end``. Rows on the
same statement are chained, one alternative per row, and each alternative
is the old statement with only that row's line replaced. ``run.py --plan``
prints the route of every row and every rewritten statement.

Every mutated module gets a variable ``mutant_select`` that an ``initial``
block reads from ``MLN_MUTANT`` through Verilator's ``$c32``. The block stops
the simulation with ``$fatal`` when the number is set but names no row of
the copy, and a value that is not a positive decimal number reads as -1, so
a wrong selection can never run the design unmutated. Make passes the
environment to every simulation it starts, so the selection reaches every
model of a test without a change to the testbenches or makefiles.

A row that the script cannot rewrite safely gets a copy of its own with the
line replaced, the route every row took before. That is the case for a
declaration, a loop or case header, a change outside the condition or the
right-hand side, a statement that overlaps another row's without being the
same one, and a file without a module to hold the selection. When a shared
copy does not build, every row of it falls back in the same way. The summary
lists the rows that ran in a copy of their own.

A copy first runs its test with no mutant selected, and that run must pass.
A failure there means the copy no longer behaves as the design, so its rows
are reported as ``no-baseline`` and fail ``make mutants`` rather than count
as kills. Then each row runs in turn, one after another, because their logs
share the copy's build folder. A copy whose rows were all killed is removed
afterwards, and any other copy is kept for its logs. Each copy is a make job of its own
(``build/mutants/results/TEST.result``), longest test first (``mutant-spec``,
``mutant-mlp``, ``mutant-top``, ``mutant-debug``, ``unit-lsu``,
``unit-spec``, ``mutant-fpu``, ``unit-fetch``, ``unit-pipe``, then the short
unit tests), so ``make -j`` runs the copies in parallel next to the other CI
targets. The programs of the top-level rows, the debug programs and ROM and
the FPU vectors do not depend on the RTL, so the first job to start makes
them in ``build/mutants`` while the others wait, and every copy gets them
from there. The copies link the tree's build of Verilator's run-time library
(``VERILATED_DIR`` on the copy's make command line), so none compiles its
own.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - Meaning
   * - ``killed``
     - The test failed with the row selected.
   * - ``equivalent``
     - The row's equivalence proof passed (see below).
   * - ``survived``
     - The test passed with the row selected.
   * - ``build-error``, ``timeout``
     - The row's own copy did not build, or a build or test did not finish
       within ``MUTANT_TIMEOUT`` seconds of wall-clock time (1800 by
       default). Neither is a kill.
   * - ``no-baseline``
     - The unmutated run of the shared copy failed.
   * - ``gone``
     - The row's line is no longer in its file.
   * - ``not-proved``
     - The proof failed, ended without a result or did not run.

Only ``killed`` and ``equivalent`` pass. A row that is neither and is not
waived in ``dv/mutants/waivers.tsv`` fails the target, and so does a row
that writes no result and a copy whose unmutated run failed. The summary
prints one line per copy with its build time, its build CPU and its
unmutated run, and one line per row with its verdict, its route (``shared``,
``own`` or ``proof``) and the seconds of its build and its test.

Rows proved equivalent
~~~~~~~~~~~~~~~~~~~~~~

A row whose line cannot change any output is proved equivalent instead of
simulated. ``waivers.tsv`` gives it the kind ``equivalent``, and
``make mutants`` runs ``dv/mutants/equivalence/prove.py ID`` as a job of
its own. The script applies the row's line to a copy of its file, renames
the module with a ``_mutant`` suffix, and runs SymbiYosys on a miter that
drives the original and the mutant from reset with the same inputs and
asserts that their outputs are equal. The proof passes only when every
configuration ends with ``PASS``. A failed assertion, an error, an unknown
result or a time-out fails the row.

M39 changes a line that only feeds ``unused_cpf``, a lint sink of the small
build with no load. Its miter (``mln_regstate_control_miter.sv``) compares
every output of ``mln_regstate_control`` for four configurations: the
integer file (four read ports, two write ports, register 0 hard-wired) and
the FP file (three read ports, one write port), each with one and with two
checkpoints. The NA bits and producer tags of the WRF and CPF are outputs,
so equal outputs also mean equal state, and k-induction with smtbmc and
bitwuzla proves the miter at depth 2. The large build does not elaborate the
line, and its two configurations are proved as well. To check that the miter
can fail, we ran it once on a mutation of the read NA output (``&&`` to
``||``), and every configuration failed at step 1.

History of the table
--------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Change
   * - M04
     - Survived its first run. It removed a one-cycle dead time of the snoop
       port after each acknowledge that served no purpose, so the line was
       taken out of the design and the row left the table. M31 was drawn in
       its place.
   * - M05
     - Survived its first run because the fetch smoke test ended without an
       error code when it gave up after too many errors. The test now fails
       in that case and kills M05.
   * - M18
     - Survived: a wrong return-stack repair after a mispredicted call costs
       only predictions, which the smoke test did not check. The fetch smoke
       test gained a return-stack phase that checks every trained return's
       prediction against its own call stack, and kills M18.
   * - M10, M11
     - Their lines left the design when the store queue and the W stage were
       rewritten for speculation, so both rows left the table. M32 (issue)
       and M33 (load-store unit) were drawn in their place. Rows whose text
       only moved past the runner's ten-line window had their line numbers
       updated.
   * - M34 to M41
     - Drawn for speculation control and the checkpointed register state
       when their tests first passed. In their first run M34, M35, M37, M38
       and M40 were killed by ``unit-spec`` and M36 by ``mutant-spec``, M39
       survived and is waived, and M41 survived ``unit-spec``. M41 changes
       the read address of the DQ bank that holds the entry after the replay
       head, which replay does not consume while it takes one entry per
       cycle, so it is probably equivalent. Until a test or an equivalence
       proof settles it, ``make mutants`` leaves the speculation-control
       unit out (``MUTANT_UNITS``) and so does not run M34 to M41 except
       M36 and M39. Speculation-control rows are caught by
       its unit test (``unit-spec``). Register-state and new issue rows are
       caught by ``mutant-spec``, which runs eight programs under the exclusive
       and simultaneous policies with random latency and snoops.
   * - M26
     - Survived ``unit-fetch``. It moves the ``tval`` of a fault on the second
       half of a 32-bit instruction in fetch slot 1 back by one halfword. Such
       a fault comes from a PMP-denied word inside the fetch block, and random
       traffic reached it only in slot 0. The fetch smoke test gained a PMP
       phase that puts a 32-bit instruction with its second half in a denied
       word in each slot, at three positions of the block, and checks the
       slot and ``tval`` of every fault. It kills M26. The slot-0 line has no
       row of its own.
   * - M42 to M48
     - Drawn for the FPU with ``mutant-fpu`` as their test. M45 widened the
       zero padding of the single-precision quotient, which Verilator rejects
       as a width error, so the row does not build and left the table. M48 was
       drawn in its place, which made it a control row where M45 was a
       datapath row.
   * - M41
     - Its line left the design: the DQ now reads only the bank that holds
       the entry at the replay pointer, because the other bank's read was
       never used. The row left the table, and the speculation-control unit
       is back in ``MUTANT_UNITS``, where M34, M35, M37, M38 and M40 were
       killed again by ``unit-spec``.
   * - M49, M50
     - Added by hand for the debug-mode decisions in ``mln_priv_debug``
       (the interrupt mask during a step and the entry condition), with
       ``unit-priv`` as their test; both were killed in their first run.
   * - M36, M51, M52
     - M36's line left the design when the register state was split into a
       control part and bit slices, so the row left the table. M51 (control
       part) and M52 (slice) were drawn in its place with ``mutant-spec``
       as their test. M39's line moved to the control part unchanged and
       its waiver stands.
   * - M53 to M58
     - Added by hand for the at-least compare of the trigger comparator,
       ``mte`` in the trigger unit, the NAPOT mask, the ``icount``
       decrement, the single-step issue limit and the legality of
       ``dret``, with ``mutant-debug`` as their test. The single-step row
       turns ``debug_step_i && step_issued_q`` into ``||``, which stops
       issue for the whole step (``step_issued_q`` is only set during a
       step), the same as dropping the second term. All six were killed in
       their first run.
   * - M32
     - Survived ``mutant-spec`` and was waived on the grounds that a
       faulting memory op left unpoisoned faults again at replay. That is
       the opposite fault. The row's mutation marks every deferred memory
       op poisoned, so each epoch that defers a load fails when the op
       reaches the head of its DQ, and the program re-executes without
       speculation. Results still match the reference, but the four-loads
       kernel loses its speedup (cycle ratio 1.007 and 1.94 MSHRs busy,
       against 0.303 and 7.15 unmutated). Its test is now ``mutant-mlp``,
       which kills it, and its waiver was withdrawn.
   * - M09, M20
     - M09's line left the design when decode became a four-entry buffer
       that pops by its registered room, so the row was drawn again on the
       pop of the second instruction (``&&`` to ``||``). M20's line moved
       with the E3 control into ``mln_lsu_e3_control.sv`` unchanged. Both
       were killed by their unit tests (``unit-decode``, ``unit-lsu``) in a
       run of the two rows alone.
   * - M02, M08, M14, M32, M57, M58
     - The registered flush split the issue stage and moved the E1 register
       into the execution unit. M02's line went into ``mln_issue_entry.sv``
       with the issuing uop renamed to the module's input (``uop_i``), and
       M08's line now reads the execution unit's own E1 register
       (``e1_entry``), so neither text is left in the design and both rows
       left the table. M14, M32, M57 and M58 kept their text and follow it
       to its new file and line. The moved rows have not been run since.

   * - M37
     - Its line left the design when the W decision stopped comparing the
       failing branch's sequence number with the one saved at the second
       checkpoint. That compare now happens when the branch resolves in E1,
       and W reads the result from a flop. The row left the table, and no
       row was drawn in its place. The lines of M34, M35, M38 and M40 moved
       with the registered flush and the DQ head buffer, and their numbers
       were updated.
   * - M57
     - Its line left the design when the replayed-load stop of the issue
       stage moved from a replayed store in E3 to one in E1 and the stop
       gained the head-ready term of the registered thread choice. The
       single-step term now stands on a line of its own, so the row's text is
       gone and the row left the table. No row was drawn in its place. The
       lines of M14, M20, M32 and M35 moved and their numbers were updated.

   * - M39
     - Its waiver was replaced by an equivalence proof of the register
       state control (see "Rows proved equivalent"), so the row no longer
       runs the programs of ``mutant-spec``.

Results
-------

The closing summary of ``make mutants`` gives the verdict of every row of a
run. One ``make -j4 mutants`` of revision ec11325, from an empty
``build/mutants``, ran all 48 rows of the table: 47 were killed and M39 was
proved equivalent, no row fell back to a copy of its own, and every copy
passed its unmutated run, so the target passed. The shared machine had a
load average of 30 to 38 from other work during the run, which inflates
wall times more than CPU times.

.. list-table:: Copies of ``make -j4 mutants`` (seconds)
   :header-rows: 1
   :widths: 16 10 10 12 52

   * - Copy
     - Build
     - Build CPU
     - Unmutated run
     - Rows (test seconds), all killed
   * - ``mutant-spec``
     - 452
     - 275
     - 392
     - M51 (4), M52 (5)
   * - ``mutant-mlp``
     - 441
     - 269
     - 151
     - M32 (185)
   * - ``mutant-top``
     - 443
     - 268
     - 132
     - M07 (6), M13 (5), M29 (3)
   * - ``mutant-debug``
     - 460
     - 277
     - 75
     - M53 (4), M54 (4), M55 (3), M56 (7), M58 (7)
   * - ``unit-lsu``
     - 258
     - 160
     - 56
     - M20 (2), M33 (5)
   * - ``unit-spec``
     - 158
     - 97
     - 23
     - M34 (2), M35 (1), M38 (2), M40 (1)
   * - ``mutant-fpu``
     - 136
     - 82
     - 38
     - M42 (29), M43 (12), M44 (10), M46 (14), M47 (14), M48 (11)
   * - ``unit-fetch``
     - 264
     - 163
     - 12
     - M01 (5), M05 (4), M12 (3), M17 (2), M18 (2), M19 (2), M23 (3),
       M26 (6), M28 (2), M31 (7)
   * - ``unit-pipe``
     - 723
     - 483
     - 5
     - M06 (1), M14 (29), M16 (2), M21 (2), M22 (4), M25 (1), M30 (2)
   * - ``unit-mmu``
     - 264
     - 157
     - 11
     - M03 (11), M15 (10)
   * - ``unit-priv``
     - 224
     - 125
     - 2
     - M24 (2), M27 (2), M49 (2), M50 (2)
   * - ``unit-decode``
     - 219
     - 130
     - 12
     - M09 (8)

The proof of M39 took 106 s of wall time and 57 s of CPU for its four
configurations.

Before the copies were shared, the last ``make -j8 ci`` (test plan, "CI
time") ran the 49 rows then in the table: 47 were killed, M39 survived and
was waived, and M57's line was gone, so M57 left the table. In the
``.ci/run`` before, 44 of the 46 rows then in the table were killed, and M32
and M39 survived and were waived. After the registered flush, M34, M35, M38
and M40 were run alone against ``unit-spec`` and killed.

Two rows on one statement were checked in a trial copy of ``unit-fetch``
with M12 and M61, a row of a later draw that changes the same ITLB flush
statement. Both were killed, and the unmutated run passed. A probe row in the
same trial on the header of the flush loop (``index < Entries`` to
``index < Entries - 1``), which the script cannot rewrite, ran in a copy of
its own as intended. It survived ``unit-fetch`` (see the known issues).

The 36 rows of a later draw (M59 to M102) whose tests are unit tests, which
are not in this table yet, were planted in the same way in trial copies of
the seven unit tests of this tree, together with the rows above
(``run.py --table`` on that draw's table). Every copy built and passed its
unmutated run, and no row fell back. M74's line is not in this tree, 29 rows
were killed, and M62, M63, M79, M85, M88 and M95 survived. M79 and M88 were
also run in copies of their own, the earlier route, and survived there too.

Cost
----

The ``make -j4 mutants`` above took 3,420 s of CPU (3,277 user, 143
system), or 57.0 minutes, and 1,725 s of wall time. The per-row route took
76.4 minutes for 49 rows in the last ``make -j8 ci``. Of the 57.0 minutes,
the twelve copy builds took 41.4, the unmutated runs and the rows 13.1, the
proof 1.0, and the shared programs, vectors and the copying of the tree the
rest. The four top-level tests build the same core model, so their four
copies compile it four times (18.1 minutes). The rows themselves are cheap:
apart from M32 (185 s), whose test runs the four-loads kernel twice, no row
took more than 29 s.

