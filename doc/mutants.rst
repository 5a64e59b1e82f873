Mutants
=======

Ninety-four one-line faults are planted in copies of the RTL to check that the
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

Later the DQ came to keep its second append position in a flop, so the line
of M40 (the append position sum) left the design and M40 left the table. A
third draw added M105 for speculation control in its place::

   make mutant-draw MUTANT_DRAW_COUNT=93 MUTANT_DRAW_UNITS=spec=unit-spec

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
speculation fail where it should not. ``mutant-irq`` runs ``ad_store_irq_sweep``
on the large build under the exclusive policy at fixed latency and requires
``cover_walk_swap_withdrawn``, as the suite does. It catches an interrupt taken
in front of a store whose A/D swap can no longer be withdrawn. The table was
committed before any run.

How a mutant is run
-------------------

Every model that a test of the table runs gets one copy of the tree in
``build/mutants/COPY``, and every row of the tests that run that model is
planted in it as an alternative of the statement that holds the row's line.
The top-level tests (``mutant-top``, ``mutant-mlp``, ``mutant-spec``,
``mutant-debug``, ``mutant-fp`` and ``mutant-irq``) all run the large core
model and share the copy ``core``, and every unit test has a copy of its own.
The copy picks one alternative at time 0 from the environment variable
``MLN_MUTANT``, which holds the row's number (32 for M32). Its models are
therefore built once, with ``make TEST-build`` for each of its tests, and
each row runs its own test. With no number set, the copy runs the design
unchanged. The design itself carries no alternative and no switch,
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

Each row runs its own test in turn, one after another, because their logs
share the copy's build folder. A failing test is a kill only once the run
that failed has passed on the same copy with no mutant selected, because the
failure is then the mutant's and not the copy's. The runner repeats only
that run. The top-level tests print ``FAIL LABEL`` for their first failing
run (``ldst_forward.large.off.random.s3``, for example) and run only the
runs named in ``MUTANT_ONLY``, so the runner calls ``make mutant-top
MUTANT_ONLY=LABEL`` unmutated and needs ``PASS LABEL`` in its output. A unit
test made of parts (``unit-lsu-small`` of ``unit-lsu``) repeats the part
that make's error line names. Any other failure, ``mutant-mlp``'s cycle
ratio for example, repeats the whole test. A run or test is repeated at most
once per copy. If the repeated run fails too, the copy does not behave as
the design there, and the row is reported as ``no-baseline`` and fails
``make mutants`` rather than count as a kill. A row that survives needs no
unmutated run, since it fails the target anyway. A copy whose rows were all
killed is removed afterwards, and any other copy is kept for its logs. Each
copy is a make job of its own (``build/mutants/results/COPY.result``), the
longest first (``core``, ``unit-pipe``, ``unit-lsu``, ``unit-fetch``,
``unit-mmu``, ``unit-decode``, ``unit-priv``, ``unit-spec``,
``mutant-fpu``, then the proofs), so ``make -j`` runs the copies in parallel
next to the other CI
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
     - The test failed, and the run that failed fails unmutated too.
   * - ``gone``
     - The row's line is no longer in its file.
   * - ``not-proved``
     - The proof failed, ended without a result or did not run.

Only ``killed`` and ``equivalent`` pass. A row that is neither and is not
waived in ``dv/mutants/waivers.tsv`` fails the target, and so does a row
that writes no result and a copy with an unmutated run that failed. The
summary prints one line per copy with its build time, its build CPU and the
seconds of its unmutated runs, and one line per row with its verdict, its route (``shared``,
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

M97 resets the walker's flag that names an L2 TLB entry for the next fill
to one instead of zero. The walker clears the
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
eqy pass would prove nothing here.

Rows waived
~~~~~~~~~~~

One row is waived, against the two that the project allows.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Reason
   * - M62
     - It reverses the direction in which the I-cache looks for a victim
       from the rotating pointer. That matters only when the pointer names a
       way that a fill in flight to the same set holds, and then the mutant
       takes the way below instead of the way above. Both are ways that no
       fill holds, so only the line replaced changes, never a fetched
       instruction or a fault. The design document does not fix the victim
       among the legal ways, so no check from it can catch the row.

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
       pipeline testbench did not bound (see M63 below).
   * - M87, M91
     - Survived ``unit-lsu``. Both change the index of the store-queue entry
       half way round from the head, whose state tells the drain that more
       than half of the queue is in use and that it should ask for the
       arrays first. The wrong index only changes when the drain wins the
       arrays, never a result. The LSU testbench now checks in every cycle
       that this urgency is set exactly while more than half of the entries
       are in use, wherever the head is. The check kills both rows in the
       large build and M87 in the small one too.
   * - M39
     - Its waiver was replaced by an equivalence proof of the register
       state control (see "Rows proved equivalent"), so the row no longer
       runs the programs of ``mutant-spec``.
   * - M74, M103, M104
     - M74's line left the design when W came to form the sequence number
       after each slot ahead of the slot selects, so the row left the table.
       The issue stage then held 15 rows against 17 due, and the second draw
       added M103 and M104 (see "How the table is made"). M104 is in the FP
       flags of the issue stage and names ``mutant-fp``. The lines of M67,
       M72, M73, M82 to M85, M94 and M102 had moved and got their new
       numbers.
   * - M40, M105, M35
     - M40's line left the design when each DQ came to keep its tail plus
       one in a flop, so the row left the table and the third draw added
       M105 for speculation control (see "How the table is made"). M35's
       line moved with the new flag logic of the DQ and got its new number.
   * - M63
     - The pipeline testbench gained a phase that raises the timer interrupt
       every 211 cycles in the dependent add pair kernel, which makes no
       memory access, so nothing may hold the interrupt back at W (design
       document, "Pipeline"). Each interrupt must be taken within
       8 cycles of the timer input. The timer input is registered once, W
       takes the interrupt in its next cycle that is not a shadow cycle, and
       the limit leaves room for one shadow cycle and the trace. The
       unmutated design takes every one of the 19 interrupts within 2
       cycles. Under M63 the first interrupt waited 3,263 cycles, until the
       kernel ended, which also breaks the 512-cycle limit of the
       specification.
   * - M103
     - It resets the registered E1 kill to one, so the pipeline counts a
       mispredict in its first cycle, when nothing is there to kill. The
       bypass and IPC phases of the pipeline testbench, whose fetch
       prediction is fixed, now count the retired branches and jumps that
       the prediction sent elsewhere than the reference and check that the
       mispredict event counts exactly those (15 and 1). M103 counts one
       more in each.
   * - M79
     - Survived ``unit-lsu``. It keeps the fail merge from ever naming the
       oldest epoch after two snoop or eviction fails of the younger epoch
       without a commit (design document, "Speculative-read and alias
       bits"), so a
       contended line could starve the older epoch's replay. The random
       traffic of the LSU testbench gives the younger epoch three such fails
       in a row almost never, so ``unit-lsu`` now also runs a testbench of
       the fail merge alone (``unit-lsu-fail``). Its directed cases check
       that the third such fail names the oldest epoch, that a commit or a
       cycle without speculation starts the count again, and that alias
       fails and fails of the oldest epoch do not count. It kills M79. The
       LSU testbench also checks the rule in its random traffic.
   * - M83, M85
     - M83 makes the LSU's page-table port irrevocable for every PTE access,
       not only for an A/D swap, which would hold an interrupt back behind a
       walk that it is allowed to cancel. The LSU testbench now checks that a
       plain PTE read in flight never makes the port irrevocable. M85 lets an
       A/D swap write the PTE even when it no longer holds the expected value.
       The testbench's swaps always expected the right value, so it now
       also sends, with the pipeline empty, swaps whose expected value is
       stale, as when another hart has changed the PTE since the walk. Such
       a swap must return the PTE and leave it unchanged, which the later
       reads of the same PTE check. The swaps change the random traffic of
       the run, and with them in the seed-1 runs M77 and M81 survived, so
       they run on their own with ``+stale_swaps`` (``unit-lsu-swap``, the
       large build on seed 1 again).
   * - M88, M95
     - Survived ``unit-lsu``. M88 shifts the byte mask of the parked load's
       own store-queue search the wrong way, so a load narrower than a word
       at a non-zero offset would miss a store that it must forward from
       when it looks its line up again. The LSU testbench now checks, in
       every cycle that a parked load asks for the arrays, that its search
       asks for exactly the bytes the load reads. M95 treats the store at
       the age mark of the previous lap as younger, which only matters when
       a load searches a full store queue: its mark is then the tail, which
       is the head of the next lap, and the oldest store is missed. The LSU
       testbench never searched a full queue, so ``unit-lsu`` now also runs
       a testbench of the store queue alone (``unit-lsu-sq``) that fills the
       queue of each build and checks that every search finds its own
       store, the one at the head too.
   * - M81
     - It marks every waiting entry of the late-mark queue lost, with the
       sequencer's cause of that cycle, in every cycle in which the mode is
       not speculative, whether its line was removed or not. When the mode
       turns speculative, each such load then fails the epoch instead of
       getting its late mark, and a load whose line was removed can fail
       with a later cycle's cause. The random traffic of the LSU testbench
       reaches this only on some seeds, so the late-mark queue testbench
       (``unit-lsu-late``) now has two loads wait through a snoop
       of one line and an eviction of another while the mode is not
       speculative, and checks that only the snooped load fails the epoch,
       with the snoop as cause, and that the other gets one late mark for
       the current epoch. It kills M81.
   * - M83, M106
     - W now reads the walker's ``compare_swap`` itself (``ptw_swap_i`` of
       the issue stage), and the LSU's page-table port is irrevocable only
       for a swap it has taken. M83 keeps its ``&&`` to ``||`` on the new
       line. M106 was added by hand for the new term of W's interrupt
       decision with an empty W. It replaces ``!ptw_swap_i`` with ``1'b1``
       (``term-to-one``), which is not in the fixed list. The list's ``!``
       dropped would take interrupts only while a swap is held, which any
       interrupt test catches, whereas dropping the term is the fault that
       lets an interrupt in front of the swap. Its test is
       ``mutant-irq``, the exclusive run of ``ad_store_irq_sweep`` on the
       large build, which failed under every policy before the walker
       withdrew a cancelled swap. Both rows were killed in a ``make -j2
       mutants MUTANT_UNITS=lsu,issue,mmu`` on the RTL of revision 05239c2,
       and so were the other 43 rows of the three units, with M97 proved
       equivalent again and every copy passing its unmutated run. In copies
       with the line replaced, M83 stops ``unit-lsu-large`` at cycle 111 on
       the check that the port is irrevocable only with a swap in flight,
       and M106 fails the sweep with D set in front of the store at delay
       253 (fail code 0x10fd).

Results
-------

The closing summary of ``make mutants`` gives the verdict of every row of a
run. In the ``.ci/run`` of revision 4f7daf5 all 94 rows ran: 91 were killed
by their named tests in their shared copies, M39 and M97 were proved
equivalent, and M62 survived and is waived. Every copy passed its unmutated
run. The top-level tests (``mutant-top``, ``mutant-mlp``, ``mutant-spec``,
``mutant-debug``, ``mutant-fp`` and ``mutant-irq``) share one copy of the
core model, so it is built once. The table of jobs below is from the earlier
run of revision 2272ede.

.. list-table:: Jobs of ``make mutants`` in the ``.ci/run`` of revision 2272ede (CPU seconds)
   :header-rows: 1
   :widths: 30 20 50

   * - Job
     - CPU
     - Of which
   * - ``core``
     - 1,092
     - build 223, unmutated runs of the five tests 543, its 26 rows the rest
   * - ``unit-lsu``
     - 238
     - build 143
   * - ``unit-mmu``
     - 168
     - build 116
   * - ``unit-pipe``
     - 164
     - build 90
   * - ``unit-fetch``
     - 162
     - build 126
   * - ``unit-decode``
     - 124
     - build 100
   * - ``mutant-fpu``
     - 107
     - build 44
   * - ``unit-spec``
     - 80
     - build 61
   * - M39 proof
     - 54
     -
   * - ``unit-priv``
     - 52
     - build 44
   * - M97 proof
     - 16
     -

The eleven jobs took 2,259 s of CPU, or 37.7 minutes. The figures below are
from the earlier runs that led to this arrangement.

One ``make -j4 mutants`` of revision ec11325, from an empty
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

Rows M59 to M106
~~~~~~~~~~~~~~~~

The first 20 of the new rows were run one at a time, each in a copy of its
own, before the copies were shared (see "History of the table"). After the
table was checked against the RTL and the second draw, we ran the copy of
every test that holds a new row through ``make
build/mutants/results/TEST.result`` under ``/usr/bin/time``, which runs
every row of the test, the old ones too, and the proof of M97. ``unit-lsu``
ran four times as its checks were added, and the table gives its last run.
Every copy passed its unmutated run. The machine was shared with layouts and
other members' builds at a load average of 25 to 40. The copies of
``mutant-spec``, ``mutant-top``, ``mutant-debug`` and ``mutant-fpu``, which
hold no new row, were then run the same way, and all of their 16 rows were
killed, and so was M32 in the copy of ``mutant-mlp``. With M39 and M97
proved and M62 waived, every one of the 93 rows passes ``run.py --summary``,
but not from one ``make mutants`` run. A trial of the 36 unit-test
rows of the first draw in shared copies of the tree before the new checks
gave the same survivors (M62, M63, M79, M85, M88 and M95), and M79 and M88
survived in copies of their own as well, so both routes agree.

.. list-table:: Verdicts of the new rows (test CPU in seconds, shared copy)
   :header-rows: 1
   :widths: 8 10 14 12 10 46

   * - Row
     - Unit
     - Test
     - Verdict
     - CPU
     - Note
   * - M59
     - decode
     - ``unit-decode``
     - killed
     - 2
     -
   * - M60
     - decode
     - ``unit-decode``
     - killed
     - 5
     -
   * - M61
     - icache
     - ``unit-fetch``
     - killed
     - 2
     - ITLB flush check
   * - M62
     - icache
     - ``unit-fetch``
     - waived
     - 4
     - survived
   * - M63
     - issue
     - ``unit-pipe``
     - killed
     - 4
     - interrupt latency check
   * - M64
     - issue
     - ``mutant-fp``
     - killed
     - 61
     -
   * - M65
     - issue
     - ``mutant-fp``
     - killed
     - 3
     -
   * - M66
     - issue
     - ``mutant-fp``
     - killed
     - 3
     -
   * - M67
     - issue
     - ``unit-pipe``
     - killed
     - 21
     -
   * - M68
     - issue
     - ``mutant-fp``
     - killed
     - 2
     -
   * - M69
     - issue
     - ``mutant-fp``
     - killed
     - 16
     -
   * - M70
     - issue
     - ``mutant-fp``
     - killed
     - 36
     -
   * - M71
     - issue
     - ``mutant-fp``
     - killed
     - 34
     -
   * - M72
     - issue
     - ``unit-pipe``
     - killed
     - 1
     -
   * - M73
     - issue
     - ``unit-pipe``
     - killed
     - 1
     -
   * - M75
     - issue
     - ``unit-pipe``
     - killed
     - 2
     -
   * - M76
     - lsu
     - ``unit-lsu``
     - killed
     - 3
     -
   * - M77
     - lsu
     - ``unit-lsu``
     - killed
     - 4
     -
   * - M78
     - lsu
     - ``unit-lsu``
     - killed
     - 8
     -
   * - M79
     - lsu
     - ``unit-lsu``
     - killed
     - 9
     - fail merge testbench
   * - M80
     - lsu
     - ``unit-lsu``
     - killed
     - 1
     -
   * - M81
     - lsu
     - ``unit-lsu``
     - killed
     - 6
     - late-mark queue testbench
   * - M82
     - lsu
     - ``unit-lsu``
     - killed
     - 1
     -
   * - M83
     - lsu
     - ``unit-lsu``
     - killed
     - 1
     - walker irrevocable check
   * - M84
     - lsu
     - ``unit-lsu``
     - killed
     - 2
     -
   * - M85
     - lsu
     - ``unit-lsu``
     - killed
     - 8
     - stale A/D swaps
   * - M86
     - lsu
     - ``unit-lsu``
     - killed
     - 2
     -
   * - M87
     - lsu
     - ``unit-lsu``
     - killed
     - 2
     - urgency check
   * - M88
     - lsu
     - ``unit-lsu``
     - killed
     - 1
     - parked search check
   * - M89
     - lsu
     - ``unit-lsu``
     - killed
     - 1
     -
   * - M90
     - lsu
     - ``unit-lsu``
     - killed
     - 1
     -
   * - M91
     - lsu
     - ``unit-lsu``
     - killed
     - 2
     - urgency check
   * - M92
     - lsu
     - ``unit-lsu``
     - killed
     - 1
     -
   * - M93
     - lsu
     - ``unit-lsu``
     - killed
     - 1
     -
   * - M94
     - lsu
     - ``unit-lsu``
     - killed
     - 4
     -
   * - M95
     - lsu
     - ``unit-lsu``
     - killed
     - 9
     - full-queue search
   * - M96
     - mmu
     - ``unit-mmu``
     - killed
     - 30
     -
   * - M97
     - mmu
     - ``proof``
     - equivalent
     - 15
     -
   * - M98
     - mmu
     - ``unit-mmu``
     - killed
     - 5
     - walk-cache check
   * - M99
     - mmu
     - ``unit-mmu``
     - killed
     - 1
     -
   * - M100
     - priv
     - ``unit-priv``
     - killed
     - 1
     -
   * - M101
     - regstate
     - ``unit-pipe``
     - killed
     - 1
     -
   * - M102
     - spec
     - ``unit-spec``
     - killed
     - 1
     -
   * - M103
     - issue
     - ``unit-pipe``
     - killed
     - 5
     - mispredict count check
   * - M104
     - issue
     - ``mutant-fp``
     - killed
     - 37
     -
   * - M105
     - spec
     - ``unit-spec``
     - killed
     - 1
     - drawn after M40 left the table
   * - M106
     - issue
     - ``mutant-irq``
     - killed
     - 5
     - added by hand for W's swap term; test time of the ``.ci/run`` of 4f7daf5

Of the 46 new rows, 44 are killed, M97 is proved equivalent and M62 is
waived. Nine of the kills come from checks added for rows that survived
their first run (M61, M63, M79, M85, M87, M88, M91, M95 and M98, see
"History of the table"), and M83 and M103 from checks that were added after
reading the rows and before their run (the page-table port's irrevocable
flag and the mispredict count).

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

The new rows were not run in one ``make mutants``. From the copies above,
they add to it:

.. list-table:: CPU that rows M59 to M104 add to ``make mutants``
   :header-rows: 1
   :widths: 40 15 45

   * - Part
     - CPU (s)
     - Measured as
   * - ``mutant-fp`` copy: build, unmutated run and its 8 rows
     - 560
     - the whole job under ``/usr/bin/time`` (238 s build, 128 s unmutated
       run, 192 s rows)
   * - 36 new rows in the other copies, and the proof of M97
     - about 170
     - the sum of their test CPU (``unit-lsu`` 67 s, ``unit-mmu`` 36 s,
       ``unit-pipe`` 35 s, the proof 15 s, the rest under 10 s)
   * - the two new testbenches of ``unit-lsu`` and its swap run
     - about 70
     - build CPU of the ``unit-lsu`` copy, 214 s against 153 s before them
   * - all
     - about 800
     -

That is about 13 minutes, so ``make mutants`` should now take about 70
minutes of CPU against the 57 measured before the new rows. The unit tests
of ``make test`` gain the same two testbenches and the interrupt phase of the
pipeline testbench, under a minute of CPU. The last measured ``make ci``
took 174.6 minutes of CPU with the per-row mutant route (known issues), and
with the shared copies and the new rows it would be about 170, well above
the 100 minutes that CI should stay under. Neither figure was measured as a
whole.
