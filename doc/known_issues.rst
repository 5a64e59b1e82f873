Known issues
============

Each line is a feature not yet built, a missed target, a failing test or a
weakness found by a test or by reading the design, with its reason.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - FP instructions under speculation
     - Every F and D instruction is serializing and runs alone (design
       document, section "Integration in the pipeline"), so it ends
       speculation and never defers. The NA bits of the FP file are never
       set, an FP op never pairs with an integer op, multiply-add results
       are written at W after W waits two cycles instead of one cycle after
       W, and divide and square root hold W for their whole latency instead
       of finishing through a completion port. Flags accrue at retire, which
       is always non-speculative, so the per-epoch flags of the specification
       are not built. See Floating point for what this leaves untested.
   * - Debug mode and the four Sdtrig triggers
     - Not built. ``debug_req_i`` is registered at the core boundary and
       otherwise ignored.
   * - Coverage in CI
     - Not built. It joins CI with formal once FP instructions run under
       speculation.
   * - Formal in CI
     - ``make formal`` runs three full proofs and their simulation (formal
       document) but is not part of ``make ci`` yet, for the same reason.
   * - Timing at 400 MHz for the whole core
     - Not shown. The E3 hold cone, the trace output and the interrupt inputs
       were moved to flops, and the front-end and MMU units were synthesized
       alone with positive flop-to-flop slack, but ``make synth`` of the whole
       core has not been run since (implementation document, "What was not
       run"). The last whole-core figure, -1,327 ps, is from before these
       changes.
   * - Units over the 40,000-cell layout limit
     - The LSU (123 thousand cells before the speculation work) and the
       I-cache (48,911 cells from ``make synth-unit``) have no layout split
       yet. Fetch (37,478) and the MMU sub-units are within the limit.
   * - Layout of every unit
     - ``make pnr PNR_UNIT=biu`` has been run on ``mln_biu`` only: every net
       routed with no router violation and hold met at both corners, but
       setup fails at the slow corner by 3.3 ps on one combinational path
       from ``dc_fill_req_i`` to ``dc_fill_req_ready_o``, which gets 500 ps
       between its two port budgets (implementation document, "Layout").
       The path needs a change in the bus interface. The other units, the
       small build, the flow's finish stage, DRC and LVS, and the gate-level
       simulation of a netlist have not been run.

Targets not met
---------------

None in the last run of ``make test``. ``target-mlp`` measured a cycle ratio
of 0.302 (140,298 cycles under the exclusive policy, 464,921 with speculation
off) and 7.15 MSHRs busy on average over 127,488 cycles with a miss
outstanding. ``target-redirect`` measured 4.00 cycles at the checkpoint (35
redirects) and 4.00 cycles at the committed PC (96 redirects) on the large
build, and 4.00 cycles at the committed PC (255 redirects) on the small build.
Note that with speculation off the kernel took about half the cycles it took
before speculation control was wired in (891,929 then), so the baseline of the
ratio has moved.

Failing top-level runs
----------------------

These runs of ``make test`` fail on the RTL as it stands; no run with
speculation off fails. Each is listed with its reason in
``dv/tb/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - First error
     - Runs
   * - The scoreboard sees a late register write for a sequence number that
       has no divide record (``late write for seq 811 (x6=0000000000000000)
       matches no divide``). It was first seen in the last run of the suite
       and has not been analysed, so a divide result written for a failed
       epoch is not ruled out.
     - ``mem_2.large.simultaneous.snoop.s3``
   * - The FPU's rounding check ``normal_has_hidden_bit`` fails at time 0,
       before reset, in core 0 of a multi-core run. By reading, the check
       is gated only by the stage's valid flop, which holds a random value
       until reset, so the check itself is at fault; not yet confirmed.
     - ``mc_handoff.large.exclusive.snoops.s7``

Weaknesses and open points
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - The LR snoop hold also counts cycles with no memory op in the LSU
     - The snoop model's rule counts only cycles in which the LR/SC loop is
       stalled. The LSU cannot see fetch stalls, so it counts every cycle in
       which no memory op is in E1 to E3 as well as its own waits, and every
       cycle once a load or store other than the SC has followed the LR. A
       constrained loop has at most 16 other instructions, so the hold runs
       out only when the loop also stalls.
   * - Deferred stores are not run in the LSU smoke test
     - Its speculative windows cover epoch tags, commit, fail release,
       partial-overlap fails and snoop and eviction fails, but not stores
       with an unknown address or data, their replay, alias fails or scout
       ops. Those run only in the top-level programs.
   * - A missing eviction fail is not caught by the LSU smoke test
     - Other agents write only lines that the testbench snoops. A fill that
       evicted a marked line without failing its epoch was seen to pass when
       the fail was removed in a copy; the eviction count is reported only.
   * - The alias check of a resolving store is per set
     - It reads the alias bits of every way in both candidate sets of the
       store's line, so a load of another line in those sets fails the epoch
       too. This costs performance only.
   * - Misaligned loads and stores are not compared with the reference
     - QEMU performs them without a trap where the core traps, so programs
       avoid them (reference simulator document).
   * - Odd values written to ``mepc`` and ``sepc``
     - QEMU reads back bit 0 where the core reads it as 0, as the privileged
       architecture requires. Programs write even values only.
   * - CI time
     - Before speculation control, lint, test and elab took about 3 minutes
       on the 8-core machine, and with the 30 mutants ``.ci/run`` took 14.5
       minutes on a fresh clone, over the ten-minute aim. ``tb-suite`` under
       three policies (455 runs) then took 12 minutes at ``make -j2`` on a
       busy machine, 13 minutes of CPU, with every run passing. A whole
       ``make -j8 test`` has not been timed since, because builds here are
       held to two jobs.
   * - RAM wrapper tiling
     - The shape tables and the choice of macro are written out in both the
       one-port and the 1R1W wrapper. They differ only in their tables; one
       shared package would serve both.
   * - ``time`` CSR
     - Not implemented; an access is an illegal instruction. QEMU implements
       it, so programs do not read it.
   * - Spacing of the timing cases is swept, not aimed
     - ``review_o1_commit_inflight``, ``review_o2_cpf_merge``,
       ``review_o3_alias_spacing`` and ``review_l5_merge_restore`` sweep a
       delay across the cycles where the two events of their review row can
       meet. No cover point yet shows that the exact coincidence was reached
       in a run.
   * - Interrupts during re-execution are not observed as such
     - ``spec_irq_reexecute`` raises interrupts at a sweep of delays behind
       misses. Whether one arrived in re-execute mode is not checked, because
       a self-checking program cannot see the mode.
   * - Drains are matched with stores by page offset
     - The commit log carries virtual addresses. A drain of a store held in
       an open epoch is caught only while no committed store to the same
       page offset and bytes is still waiting to drain.
   * - The policy stub adds records to every run
     - Five records and one I-cache miss at 0x87FF_FF00 come before the
       program, so cycle counts differ slightly from runs before the stub.
       The targets measure between counter reads and are not affected.
   * - Forced fails depend on timing
     - A forced-fail run snoops the program's line after a speculative
       record. A run in which no snoop met an epoch would pass without a
       fail, so these runs require at least one (``+min_fails=1``).
   * - Speculation-control mutants are not in ``make mutants``
     - M41 survived ``unit-spec``. It changes the read address of the DQ
       bank that holds the entry after the replay head, which is not used
       while replay takes one entry per cycle, so it is probably equivalent,
       but no test or proof shows it, and two mutants are already waived.
       The unit ``spec`` is left out of ``MUTANT_UNITS`` until that is
       settled; its other rows were killed in their one run.
   * - Mutant M32 is waived
     - It stops a speculative memory op with an exception from being
       marked poisoned in the DQ. The op then faults again when it is
       replayed, and a fault during replay fails every epoch and re-executes
       without speculation, so the trap stays precise and every program
       still matches the reference. Only the fail cause that is counted
       differs, and no test checks the fail-cause counters yet.
   * - The commit is decided in the same cycle from W and issue
     - The commit of an epoch (ARF := CPF, store-queue commit, clear of the
       read and alias bits) is enabled from that cycle's W decisions and the
       issue stage's NA operand read, not from flops. This breaks the
       pipelining rule that copies are flop enables; it is a timing risk,
       not a functional fault.
   * - A speculative read bit can be lost for back-to-back hits
     - When two loads hit the L1D back to back just behind a missing load in
       the cycle the checkpoint is taken, the first load's speculative-read
       bit can be overwritten by the second's, so a later snoop of its line
       does not fail the epoch. This was found by reading the LSU and shown
       in a directed program on the small build; a one-cycle window for a
       snoop in the same place was found by reading only.
   * - ``mc_lock`` under the exclusive policy with seed 2 does not finish
     - ``make mc-run MC_NAME=mc_lock MC_POLICY=exclusive MC_CORE=large
       MC_SEED=2 MC_LATENCY=fixed`` hits the multi-core watchdog: each core
       reads the lock line again about 41,600 times and 911 instructions
       retire. It is not in the fixed-seed suite and has not been analysed.
   * - One replay per cycle
     - The behind thread issues one DQ entry per cycle, although the DQ
       banks can read two. Replay of long DQs takes longer than it could.
   * - Faults from fetch or decode do not enter the DQ
     - An instruction that carries a fetch fault or is illegal, and
       ``ecall`` and ``ebreak``, wait at issue until the core is
       non-speculative instead of deferring poisoned. The ahead thread stops
       at them either way, and the trap stays precise.
   * - A second checkpoint costs a refetch
     - Everything younger than the second checkpoint is flushed and fetched
       again so that its memory ops carry the new epoch (about eight cycles
       per take).
   * - Simultaneous policy on a streaming write-back program
     - ``mem_writeback_256k`` under the simultaneous policy takes 5,614,928
       cycles with 3,212 fails and 8 commits, against 1,010,031 cycles with
       speculation off and 963,858 under the exclusive policy (large build,
       seed 1, fixed latency). The fail causes have not been broken down yet;
       the run passes but speculation costs far more than it gains here.
   * - The recovery assertion bound is loose
     - The design states a bound of 2 *L* + 12 cycles from a fail to the
       retire of the instruction that caused it, with *L* the fill latency.
       ``mln_spec`` asserts 2048 cycles, because the testbench's bus latency
       is random and has no fixed *L*.

Speculation control unit test and proofs
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - The unit test does not drive the NA state inputs of ``mln_spec``
     - ``wrf_na_i``, ``wrf_tag_i``, ``cpf_na_i`` and ``cpf_tag_i`` are tied to
       zero, so the unit's own NA assertions see no NA register. NA
       bookkeeping is checked by the proof instead.
   * - One in-flight NA reader bit serves both epochs
     - ``inflight_na_i`` does not say which epoch the reader belongs to. The
       unit test only requires it to hold the commit of the current epoch
       and does not check that the older epoch commits while a reader of the
       younger one is in flight.
   * - The NA proof through speculation control leaves cases out
     - ``mln_formal_spec_na`` has no scout, interrupts, poisoned entries,
       squashes or MSHR waits, and checks NA bits and tags but not register
       values. Values after take, restore and commit are proved only with
       ``mln_formal_na``, which plays speculation control itself.

Multi-core runs
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Limits of the multi-core L2 model
     - It never evicts for capacity, grants every L1D fill a unique copy, has
       no inter-hart interrupts and no reset in traffic (multi-core testbench
       document, section "What the model leaves out").

Floating point
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - The FP programs do not exercise speculation
     - Because an FP instruction waits until the core is non-speculative, a
       missing ``fld`` or ``flw`` stalls at W like with the policy off, and
       ``fp_load_miss_fma`` and ``review_o4_fp_pair`` under the exclusive
       policy ran with no epoch at all, or one. They pass against QEMU under
       every policy, but the case of design review O4 (a checkpoint taken
       while a younger ``fmadd.d`` is in flight) cannot arise until FP ops
       defer.
   * - FPU size
     - A synthesis of ``mln_fpu`` alone gives about 56 thousand cells, over
       the 40,000-cell layout limit. Most of them are the partial products
       of the multiply and the wide shifters of the multiply-add.
   * - FP CSR ordering
     - ``mln_priv_fp`` gives a CSR write priority over flags accrued in the
       same cycle, which is right only while a CSR instruction cannot issue
       before the FPU pipeline and the divider are empty. Today that holds
       because an FP op is a barrier that leaves W only with its result. Once
       divides finish after younger instructions retire, issue must hold CSR
       instructions for them explicitly.
   * - FPU testbench leaves unused request fields at 0
     - ``int_word`` and ``int_unsigned`` are 0 outside the conversions, as
       decode sends them, so the FPU is not shown to ignore them there.
