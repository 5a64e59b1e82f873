Mutants
=======

Forty-nine one-line faults are planted in copies of the RTL to check that the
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

Each row is a make target of its own (``build/mutants/results/ID.result``),
so ``make -j`` runs the rows in its job slots next to the other CI targets. A
row runs ``dv/mutants/run.py``, which copies the tree, finds the row's line by
its text, applies the change, builds the row's test and runs it. A line whose
text occurs once in the file is found wherever it has moved to. A line whose
text repeats must be within ten lines of the recorded number, and the nearest
one is taken. The programs of the top-level rows, the debug programs and ROM
and the FPU vectors do not depend on the RTL, so the first row to start makes
them in ``build/mutants`` while the others wait, and every copy gets them from
there. Each row removes its old result first.

The rows share one compiler cache (ccache, in ``build/ccache``) with the
tree's own Verilator builds. Each row waits for the tree's build of its
test's models, which fills the cache, so a row recompiles only the C++ files
that its mutation changes (M17, for example, changes 2 of the 17 files of
the fetch model). A mutation that adds or removes a signal changes the
model's header, which every file includes, so that row compiles in full.
Verilator would group the files into as many large units as it has build
jobs, and any change would then recompile half the model, so the models that
rows rebuild are built with ``--output-groups 0`` in the tree and in the
copies alike. Every model is compiled at ``-O1``. With ``-O0`` a build took
about a quarter less time, but the tests ran seven to more than nine times
longer (test plan, "CI time"). ``VERILATOR_CCACHE=`` turns the cache off.

The rows are listed longest test first (``mutant-spec``, ``mutant-mlp``,
``mutant-top``, ``mutant-debug``, ``unit-lsu``, ``unit-spec``,
``mutant-fpu``, ``unit-fetch``, ``unit-pipe``, then the short unit tests).

A test that fails kills the mutant. A mutant that does not build, or whose
build or test does not finish within ``MUTANT_TIMEOUT`` seconds of wall-clock
time (1800 by default), counts as not killed, and so does one that survives. A
row that writes no result fails too. The summary prints one line per row with
its verdict and the seconds its build and its test took. Any mutant that is
not killed and not listed in ``dv/mutants/waivers.tsv`` fails the target.

One mutant is waived. M39 changes a line that only feeds a lint sink with no
load (``unused_cpf`` in the small build's register state), so it cannot
change any output.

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

Results
-------

The closing summary of ``make mutants`` gives the verdict of every row of a
run. In the last ``make -j8 ci`` (test plan, "CI time") the 49 rows then in
the table were run: 47 were killed, M39 survived and is waived, and M57's line
was gone, so M57 left the table, which now holds 48 rows. In the
``.ci/run`` before, every one of the 46 rows then in the table was run: 44 were killed, and M32 and M39 survived and were waived, so the target
passed. The last ``make -j4 mutants``, on the table as it stood before the
registered flush and before M37 left, ran all 52 rows: 51 were killed, among
them M53 to M58 and M32 with ``mutant-mlp``, and M39 survived and is waived,
so the target passed (test plan, "CI time"). After the registered flush, M34,
M35, M38 and M40 were run alone against ``unit-spec`` and killed.
