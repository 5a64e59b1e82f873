Mutants
=======

Ninety-three one-line faults are planted in copies of the RTL to check that the
tests notice them. These are deliberate test bugs: each is applied only to a
copy of the tree in ``build/mutants``, never to the design itself.

How the table is made
---------------------

``dv/mutants/draw.py`` gives each unit a share of the table that follows its
share of the RTL. It counts the logic lines of every unit's module files
(``rtl/<unit>/*.sv`` without the packages): lines that are not blank, not a
comment, not an assertion macro and not inside an ```ifdef`` or ```ifndef``
block, which hold the RAM macro mapping and simulation-only checks. For a
table of N rows, every unit must hold at least its share of N rounded down,
and every unit named in the draw gets at least one new row. Rows left over go
to the named units with the largest remainder. Rounding down is as far as a
rule can go for every unit at once, because the shares of the lines and of
the rows both add up to one, so one unit above its exact share leaves another
below. If the count given is too small for this, the script names the
smallest count that fits.

Within a unit the script keeps the lines that one of its fixed operators
applies to and splits them into control lines and datapath lines. A control
line is an ``if`` or ``case`` line, or one with a name or a part of a name
(after an underscore) that starts with a control word: valid, ready, state,
stall, hold, flush, kill, busy, grant, pending, fire, done, full, empty,
advance, take, retire, trap, lock, commit, restore, fail, squash, replay, hit
or mark. Every other line is a datapath line. Half of the new rows are control
rows. A unit's rows are split evenly, and the odd row of a unit goes to
control first in a unit that holds a focus pattern, then in ``shuf`` order
until half are control. Each focus pattern (``MUTANT_DRAW_FOCUS``, which the
script reads from the environment, holds file patterns such as
``rtl/lsu/mln_lsu_sq.sv``) takes one control row from its own lines. The
lines of each kind are shuffled with ``shuf`` from a fixed random source and
taken in that order. A control line gets the first logical operator
that applies to it (``&&`` and ``||`` swapped, ``==`` and ``!=`` swapped, a
``!`` dropped, a ``1'b0`` or ``1'b1`` flipped), a datapath line the first
arithmetic or bitwise one (``+`` and ``-``, ``&`` and ``|``, ``^`` to ``|``,
``<`` to ``<=``, ``>=`` to ``>``, shifts reversed), starting from an offset
that depends on the line. A line whose text repeats in its file is not drawn,
because the runner finds a line by its text, and neither is a line that an
earlier row mutates. Existing rows are never drawn again, and later draws
only add rows with new IDs. Rows drawn before the share rule (M01 to M58)
were drawn by unit and test, for example with ``make mutant-draw
MUTANT_DRAW_UNITS=fpu=mutant-fpu MUTANT_DRAW_COUNT=44``.

Two draws made rows M59 to M104. The first brought the table from 49 to 93
rows, with focus on speculation control, the register state, the store queue
and the mark logic of the LSU::

   make mutant-draw MUTANT_DRAW_COUNT=93 \
     MUTANT_DRAW_UNITS=decode=unit-decode,icache=unit-fetch,issue=unit-pipe,lsu=unit-lsu,mmu=unit-mmu,priv=unit-priv,regstate=unit-pipe,spec=unit-spec \
     MUTANT_DRAW_FOCUS='rtl/spec/*.sv,rtl/regstate/*.sv,rtl/lsu/mln_lsu_sq.sv,rtl/lsu/mln_lsu_marks.sv'

Before any of its rows was run again, the table was checked against the RTL
as it then stood. Nine rows had moved and got their new line numbers, and the
line of M74 was gone, so M74 left the table. That left the issue stage with
15 rows, two short of its share of 93, so the second draw added M103 and
M104 for it::

   make mutant-draw MUTANT_DRAW_COUNT=93 MUTANT_DRAW_UNITS=issue=unit-pipe

The table below gives the logic lines of the RTL as counted by the second
draw. Rows before are M01 to M58, of which 48 are left.

.. list-table:: Rows per unit against the unit's share of the logic lines
   :header-rows: 1
   :widths: 16 16 12 16 14 14 12

   * - Unit
     - Logic lines
     - Share
     - Share of 93 rows
     - Rows before
     - Rows added
     - Rows
   * - biu
     - 787
     - 4.2 %
     - 3.86
     - 3
     - 0
     - 3
   * - common
     - 153
     - 0.8 %
     - 0.75
     - 1
     - 0
     - 1
   * - decode
     - 683
     - 3.6 %
     - 3.35
     - 1
     - 2
     - 3
   * - exu
     - 827
     - 4.4 %
     - 4.06
     - 6
     - 0
     - 6
   * - fetch
     - 1,179
     - 6.2 %
     - 5.79
     - 6
     - 0
     - 6
   * - fpu
     - 1,299
     - 6.9 %
     - 6.38
     - 6
     - 0
     - 6
   * - icache
     - 1,294
     - 6.8 %
     - 6.35
     - 4
     - 2
     - 6
   * - issue
     - 3,559
     - 18.8 %
     - 17.48
     - 3
     - 14
     - 17
   * - lsu
     - 4,613
     - 24.4 %
     - 22.65
     - 2
     - 20
     - 22
   * - mmu
     - 1,248
     - 6.6 %
     - 6.13
     - 2
     - 4
     - 6
   * - priv
     - 1,783
     - 9.4 %
     - 8.76
     - 7
     - 1
     - 8
   * - regstate
     - 656
     - 3.5 %
     - 3.22
     - 3
     - 1
     - 4
   * - spec
     - 857
     - 4.5 %
     - 4.21
     - 4
     - 1
     - 5
   * - all
     - 18,938
     - 100 %
     - 93
     - 48
     - 45
     - 93

Every unit holds at least its share rounded down. Of the 45 new rows 23 are
control rows, and 47 of the 93 rows in the table are. The new control rows
reach speculation control (M102), the register state (M101), the store queue
(M76) and the mark logic of the LSU (M77). The unit named in the draw gives a
row its test, and before the table was committed a row whose line the unit
test cannot reach was given a top-level test: the eight rows in the FP part
of the issue stage (M64 to M66, M68 to M71 and M104) name ``mutant-fp``,
because the integer pipeline testbench issues no FP instructions.
``mutant-fp`` runs every FP program of the suite (the 20 in
``dv/tests/cases/fp``) on the large build, each under the exclusive policy at
fixed latency and under the simultaneous one with random latency and snoops,
with the cover points that the suite requires of it.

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

``dv/mutants/waivers.tsv`` lists two kinds of rows, which the runner treats
alike. Two rows are waived, the most the project allows:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Reason
   * - M39
     - It changes a line that only feeds a lint sink with no load
       (``unused_cpf`` in the small build's register state), so it cannot
       change any output.
   * - M62
     - It reverses the direction in which the I-cache looks for a victim
       from the rotating pointer. That matters only when the pointer names a
       way that a fill in flight to the same set holds, and then the mutant
       takes the way below instead of the way above. Both are ways that no
       fill holds, so only the line replaced changes, never a fetched
       instruction or a fault. The design document does not fix the victim
       among the legal ways, so no check from it can catch the row.

One row is proved equivalent. M97 resets the walker's flag that names an L2
TLB entry for the next fill to one instead of zero. The walker clears the
flag when it takes its first job, and the L2 TLB reads it only with a fill,
which only a job can make. ``python3 dv/mutants/equivalence/prove.py M97``
applies the row to a copy of the walker, runs it beside the original from
reset on the same inputs (``mln_walker_miter.sv``) and proves by k-induction
(SymbiYosys, ``smtbmc bitwuzla``, depth 4) that every output matches, and the
named entry too whenever a fill is made. The miter also asserts that every
other register matches and that the flags differ only while the walker is
idle, which makes the proof inductive. The same miter fails its induction on
a mutant that drops the flag after an A/D update. We used SymbiYosys and not
eqy because eqy proves each partition between matched registers from equal
register values, which is exactly what a changed reset value breaks, so an
eqy pass would prove nothing here. The runner does not run the proof.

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

   * - M59 to M102
     - Drawn by unit share with focus on the store queue, the mark logic,
       speculation control and the register state (see above), 22 control
       and 22 datapath rows, and committed before any run. The earlier draws
       had left the LSU (2 rows against a share of 22.8 of 93), the issue
       stage, the MMU, decode, the I-cache and the privilege unit below their
       share. The regstate row names ``unit-pipe``, whose testbench runs the
       integer register state, and not the top-level ``mutant-spec``.
   * - M61
     - Survived ``unit-fetch``. It turns the ITLB's address flush into one
       that also removes every entry of the flushed ASID or, with all ASIDs
       named, every entry. That is allowed for ``sfence.vma`` but throws away
       the translations of the other pages. The fetch testbench now tracks
       which pages the ITLB holds from the walks and flushes it sees, and a
       walk for a page that an address flush of another page had to keep is
       an error, until 32 pages are held and the ITLB may have replaced one.
       The check kills M61 on seeds 1 and 3 of ``unit-fetch``.
   * - M62
     - Survived ``unit-fetch`` and is waived (see above).
   * - M97
     - Survived ``unit-mmu`` and is proved equivalent (see above).
   * - M98
     - Survived ``unit-mmu``. It steps the walk cache's round-robin pointer
       backwards, so once the walk cache is full its second replacement
       takes the newest of the old paths instead of the second oldest. The
       MMU testbench gained a directed case that fills the eight entries with
       four cold walks under unused root slots, makes a fifth, and checks
       that a walk beside the fourth slot still reads only its leaf and one
       beside the first reads three PTEs. It kills M98.
   * - M63, M65
     - Survived ``unit-pipe``. M65 lets an FP op take an integer operand
       from an in-flight result that is not yet in a register, which only FP
       instructions reach, so its test is now ``mutant-fp``. M63 makes W
       treat any valid slot 0 as one that has already performed its access,
       so an interrupt waits for a cycle in which slot 0 of W is empty.
       Results stay right and only the interrupt latency grows, which the
       pipeline testbench does not bound. M63 is not settled yet.
   * - M87, M91
     - Survived ``unit-lsu``. Both change the index of the store-queue entry
       half way round from the head, whose state tells the drain that more
       than half of the queue is in use and that it should ask for the
       arrays first. The wrong index only changes when the drain wins the
       arrays, never a result. The LSU testbench now checks in every cycle
       that this urgency is set exactly while more than half of the entries
       are in use, wherever the head is. The check kills both rows in the
       large build and M87 in the small one too.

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

Rows M59 to M102
^^^^^^^^^^^^^^^^

We ran the new rows with ``python3 dv/mutants/run.py --ids ID`` and the
compiler cache, one row per process and two rows at a time, each under
``/usr/bin/time`` for its CPU time (user plus system of the build and the
test). The first row of a model also paid for the unmutated build that fills
the cache (marked "with warm-up"). M100 and M102 ran without the cache, and
the warm-up of the pipeline model did not finish within the 1800 s limit, so
M101 built that model in full. The machine was shared with layout and CI runs
at a load average of 38 to 48, so wall times are several times those of an
idle machine and only the CPU times can be compared. Survivors were then run
by hand in a copy of the tree, with the row's change and the new check, on
the unit testbench binaries that their test runs.

.. list-table:: Rows run (build and test in seconds of wall time)
   :header-rows: 1
   :widths: 8 10 14 10 8 8 16 26

   * - Row
     - Unit
     - Test run
     - Verdict
     - Build
     - Test
     - CPU (s)
     - Now
   * - M59
     - decode
     - ``unit-decode``
     - killed
     - 17
     - 5
     - 148 (with warm-up)
     - killed
   * - M60
     - decode
     - ``unit-decode``
     - killed
     - 150
     - 48
     - 54
     - killed
   * - M61
     - icache
     - ``unit-fetch``
     - killed
     - 102
     - 9
     - 197
     - killed by the new ITLB flush check
   * - M62
     - icache
     - ``unit-fetch``
     - survived
     - 175
     - 50
     - 200 (with warm-up)
     - waived
   * - M63
     - issue
     - ``unit-pipe``
     - survived
     - 512
     - 8
     - 221
     - open
   * - M65
     - issue
     - ``unit-pipe``
     - survived
     - 507
     - 9
     - 408 (with warm-up)
     - test now ``mutant-fp``, not run
   * - M67
     - issue
     - ``unit-pipe``
     - killed
     - 1381
     - 24
     - 681
     - killed
   * - M76
     - lsu
     - ``unit-lsu``
     - killed
     - 386
     - 18
     - 175
     - killed
   * - M77
     - lsu
     - ``unit-lsu``
     - killed
     - 554
     - 17
     - 194
     - killed
   * - M86
     - lsu
     - ``unit-lsu``
     - killed
     - 99
     - 11
     - 36
     - killed
   * - M87
     - lsu
     - ``unit-lsu``
     - survived
     - 281
     - 51
     - 90
     - killed by the new urgency check (run by hand)
   * - M89
     - lsu
     - ``unit-lsu``
     - killed
     - 115
     - 3
     - 42
     - killed
   * - M91
     - lsu
     - ``unit-lsu``
     - survived
     - 205
     - 27
     - 76
     - killed by the new urgency check (run by hand)
   * - M96
     - mmu
     - ``unit-mmu``
     - killed
     - 66
     - 139
     - 59
     - killed
   * - M97
     - mmu
     - ``unit-mmu``
     - survived
     - 59
     - 27
     - 25
     - proved equivalent
   * - M98
     - mmu
     - ``unit-mmu``
     - killed
     - 48
     - 25
     - 132
     - killed by the new walk-cache check
   * - M99
     - mmu
     - ``unit-mmu``
     - killed
     - 93
     - 5
     - 33
     - killed
   * - M100
     - priv
     - ``unit-priv``
     - killed
     - 442
     - 4
     - 137 (no cache)
     - killed
   * - M101
     - regstate
     - ``unit-pipe``
     - killed
     - 1147
     - 3
     - 223 (full build)
     - killed
   * - M102
     - spec
     - ``unit-spec``
     - killed
     - 405
     - 7
     - 110 (no cache)
     - killed

Rows M64, M66, M68 to M75, M78 to M85, M88, M90 and M92 to M95 were not run
in the time we had, and neither was M65 against its FP programs, so 24 rows
have no verdict yet. Of the 20 rows that were run, 12 were killed by their
test. M61,
M87, M91 and M98 survived and are killed by the checks added for them (see
History of the table), M62 is waived, M97 is proved equivalent, M65 waits for
``mutant-fp``, and M63 is open. The new checks pass on the unmutated design
(``mln_lsu_tb`` of both builds, seed 1, ``mln_fetch_tb`` large on seeds 1 to
3 and small on seed 1, ``mln_mmu_tb`` on seed 1). M61 and M98 were then run
again through ``run.py`` with their checks in the tree and killed by
``unit-fetch`` and ``unit-mmu``. M87 and M91 were killed by the new check in
the LSU testbench run by hand, and were not run again through ``run.py``.

With a filled cache a new row costs about 25 to 60 s of CPU on the MMU
model, 36 to 194 s (102 s on average over six rows) on the LSU models, which
every ``unit-lsu`` row builds twice, large and small, 41 s on the fetch
models, 54 s on decode and 221 to 681 s on the pipeline model (M63 and M67).
A full build took 137 s for the privilege unit and 110 s for speculation
control. From these, the 37 rows with a unit test add about 4,200 to 7,400 s
of CPU to ``make mutants`` (20 LSU rows about 2,040 s, 7 pipeline rows 1,550
to 4,770 s, the rest about 600 s). The seven ``mutant-fp`` rows build the
core model, which took 105 to 467 s per row in earlier runs (test plan, "CI
time"), so they add roughly 700 to 3,300 s more. All 44 rows together thus add
roughly 80 to 180 CPU minutes, against the 100 CPU minutes that CI should
stay under in total, which the last ``.ci/run`` already exceeded at 229.
