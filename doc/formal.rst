Formal proofs
=============

Two properties of the speculative design are easy to miss in simulation
because they fail only when rare events meet in one cycle: the NA bookkeeping
of the register state, and the release of store-queue entries at commit and
fail. We prove both with SymbiYosys on small harnesses in ``dv/formal``. Each
harness instantiates the RTL at a small size, drives it with free inputs that
it turns into legal traffic, and keeps a reference model from which the
properties are stated. The same harnesses also run in Verilator with random
inputs, where every property is a concurrent assertion.

The proofs read the RTL with Yosys's ``read_slang`` and ``SYNTHESIS``
defined, so the RTL's own assertion macros are left out. A harness states its
properties as immediate assertions over helper signals, because the proof
flow takes no implications or sequences. Reset is asserted in the first cycle
and is free afterwards, so reset in mid-traffic is part of every proof.

Running
-------

``make formal`` runs every proof and cover task and then ``make formal-sim``.
It is not part of CI yet. A task passes only when ``sby`` exits with zero and
its status file starts with ``PASS``. A failed assertion, an error, an
unreached cover and a run that stops at its time-out (1,500 s, and 2,400 s
for the speculation-control proof) all fail the target.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Target
     - Engine
     - Checks
   * - ``formal-sq-prove``
     - ``abc pdr``
     - store-queue release, full proof
   * - ``formal-sq-cover``
     - ``smtbmc bitwuzla``
     - that the release and drain cases are reachable, up to 12 cycles
   * - ``formal-na-prove``
     - ``abc pdr``
     - NA bookkeeping, full proof
   * - ``formal-na-cover``
     - ``smtbmc bitwuzla``
     - that the copy cases of the design review are reachable, up to 12 cycles
   * - ``formal-spec_na-prove``
     - ``abc pdr``
     - NA bookkeeping through speculation control, full proof
   * - ``formal-spec_na-cover``
     - ``smtbmc bitwuzla``
     - that commits, thread sync and a younger-epoch fail with a merge are
       reachable, up to 12 cycles
   * - ``formal-sim``
     - Verilator
     - the three harnesses with random inputs, 200,000 cycles for each of
       seeds 1 to 3

All proofs are full proofs: PDR finds an inductive invariant, so the
properties hold in every reachable state and no depth applies. We first tried
bounded checks with ``smtbmc`` and Yices. They reached only 8 to 10 cycles in
ten minutes, because the store queue still carries its 48-entry search logic
and the deferred queue stores whole micro-ops, so we use PDR for the proofs
and keep ``smtbmc`` for the covers.

Store-queue release
-------------------

``mln_formal_sq`` instantiates ``mln_lsu_sq`` with a ``cfg_t`` whose
``sq_entries`` is 4. The harness plays the pipeline and speculation control:
it writes stores at E3 with a serial number as their data, marks them at W in
order (committed at once without speculation, else with the current epoch),
opens up to two epochs, commits the oldest, fails all epochs or the younger
one alone, flushes without speculation, and sends replay updates for stores
written with an unknown address. A store with an unknown address is only
written while speculating, and the last epoch commits only when no unknown
store is still in flight, because such a store would defer and hold the
commit. The drain pops the head when it is valid, with up to two stalled
cycles in a row.

The reference is an ordered list of the stores in the queue, each with its
serial number, epoch and state. A fail or flush keeps the longest prefix of
committed stores and of stores marked with an epoch that did not fail.

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Property
     - Statement
     - Result
   * - ``p_drain_only_committed``
     - The head is offered to the drain only when the oldest store in the
       reference is committed and has its address and data.
     - proved
   * - ``p_drain_in_order``
     - The offered head is the oldest store of the reference (serial number,
       address and committed state), so stores leave in order and none is
       lost or repeated.
     - proved
   * - ``p_occupancy``
     - The number of valid entries equals the reference count after every
       write, drain, commit, fail and flush. A fail therefore releases
       exactly the failed epochs' stores and the unmarked ones, from the
       young end.
     - proved
   * - ``p_full``, ``p_empty``
     - ``full_o`` and ``empty_o`` follow the reference count.
     - proved
   * - ``p_no_stray``
     - Entries 4 to 47 of ``entry_valid_o`` stay clear.
     - proved
   * - ``p_drain_progress``
     - A committed store at the head of the reference leaves within 4
       cycles, of which the drain stalls at most two.
     - proved

The covers reach a fail of the younger epoch that keeps older stores
(step 3), a store marked in the cycle its epoch commits (step 2), a replay
update with two epochs open (step 4) and a drain from a full queue (step 5).

NA bookkeeping
--------------

``mln_formal_na`` instantiates ``mln_regstate`` with two checkpoints, two
write ports, two read ports and 2-bit registers, and two ``mln_spec_dq`` of 4
entries (the harness's ``cfg_t`` has ``dq_entries`` 4). The harness uses
registers x0 to x3 and stands in for speculation control. A write at W either
retires a value or defers, which appends the instruction to the DQ of its
epoch and marks the register NA with a tag that names that DQ slot. A take of
the ARF or CPF can fall before, between or after the two write ports. The
behind thread takes the head of the oldest DQ and merges its result one cycle
later. A commit needs the oldest DQ to be empty with nothing in flight and no
append to it in the same cycle. A fail of every epoch restores the ARF; a
fail of the younger epoch alone restores the CPF, keeps the merge at W of the
same cycle (design review L5) and rewinds the older DQ.

The reference keeps each file's values, NA bits and tags, written from the
copy rules of the design document: every take, restore and commit loads the
next-state value of its source, including the writes and merges of its own
cycle that are older than the checkpoint. Data flops are not reset, so a value
is compared only once it has been written.

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Property
     - Statement
     - Result
   * - ``p_na_while_producer_waits``
     - A WRF register is NA exactly when its youngest writer deferred and that
       writer's slot still lies between the DQ head (the oldest replay not yet
       merged at W) and the tail.
     - proved
   * - ``p_wrf_na``, ``p_wrf_tag``
     - The WRF NA bits and the tags of NA registers equal the reference.
     - proved
   * - ``p_cpf_na``, ``p_cpf_tag``
     - With two epochs open, the CPF NA bits and tags equal the reference.
     - proved
   * - ``p_read_value``
     - A read port returns the reference NA bit and, for a register that is
       not NA, the reference value. After a restore this shows that the take
       and the restore kept the writes of their own cycle (design review O2
       and L5).
     - proved
   * - ``p_sync_clean``
     - With no epoch open, no WRF register is NA, so nothing survives thread
       sync.
     - proved
   * - ``p_zero``
     - x0 is never NA.
     - proved

The covers reach an ARF take with an older write of the same cycle and a
deferral behind it (step 1), a CPF take in the cycle a replay merges into an
NA register (step 4), a fail of the younger epoch in the cycle a merge matches
a CPF tag (step 4) and a thread sync after a replay (step 5).

NA bookkeeping through speculation control
------------------------------------------

``mln_formal_spec_na`` puts ``mln_spec``, with a ``cfg_t`` of two
checkpoints and ``dq_entries`` 4, together with the same ``mln_regstate`` and
plays issue and W around them. Deferrals take their tags from
``append_tag_o`` and replays from ``replay_tag_o``, and the register state
copies on ``restore_arf_o``, ``restore_cpf_o`` and ``commit_copy_o``, so the
bookkeeping is checked the way the core uses it. The harness obeys
``spec_allowed_o``, ``ahead_stop_o``, ``cpf_free_o``, ``dq_room_o`` and
``fail_external_o`` as issue does, and like W it defers nothing into an
epoch in the cycle that epoch closes with thread sync. It takes the ARF for a
deferral in slot 0 and the CPF just after a deferral in slot 0, which may be a
branch. Up to two replays retire at W in a cycle, and the last of them may be
a mispredicted branch. Snoop fails can name either epoch, and the policy is
exclusive or simultaneous. Scout, interrupts, poisoned entries, squashes and
MSHR waits are left out.

The reference keeps the youngest writer of each register with its tag, the
same for the CPF copy, and the set of tags whose producer has been appended
and has neither merged nor been cleared by a fail.

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Property
     - Statement
     - Result
   * - ``p_na_while_producer_waits``
     - A WRF register is NA exactly when its youngest writer deferred and
       that producer has neither merged nor been cleared by a fail.
     - proved
   * - ``p_tag``
     - The tag of an NA register names that producer.
     - proved
   * - ``p_tag_fresh``
     - A deferral gets a tag of one of the four entries whose last producer
       no longer waits.
     - proved
   * - ``p_sync_clean``
     - In non-speculative mode no register is NA.
     - proved
   * - ``p_zero``
     - x0 is never NA.
     - proved

The covers reach a thread sync (step 5), a fail of the younger epoch in the
cycle a replay merges (step 5) and a commit that copies the CPF (step 6).

Random simulation
-----------------

``mln_formal_sim`` drives the three harnesses with random requests and a reset
pulse about every 5,000 cycles. Under Verilator the properties are
concurrent assertions, some written as implications, for example the release
check ``fail || flush |=> rtl_count == count_q``. The run fails if an
assertion fires or if it did not reach at least one drain, one release by a
younger-epoch fail, one full queue, one thread sync, one take with an older
write and one younger-epoch fail with a merge in the register-state harness,
and one thread sync, one commit with a CPF copy and one younger-epoch fail in
the speculation-control harness. The RTL's own assertions are on in this run.

Results
-------

Measured with ``make formal`` on the shared 8-core machine while other jobs
were running, so the times are wall-clock times under load.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Task
     - Result
     - Time
   * - ``formal-sq-prove``
     - PASS
     - 237 s
   * - ``formal-sq-cover``
     - PASS, 4 of 4 reached
     - 12 s, covers at steps 2 to 5
   * - ``formal-na-prove``
     - PASS
     - 420 s (321 s of processor time)
   * - ``formal-na-cover``
     - PASS, 4 of 4 reached
     - 83 s, covers at steps 1 to 5
   * - ``formal-spec_na-prove``
     - PASS
     - 1,542 s (444 s of processor time)
   * - ``formal-spec_na-cover``
     - PASS, 3 of 3 reached
     - 263 s, covers at steps 5 to 7
   * - ``formal-sim``
     - PASS
     - three seeds of 200,000 cycles, about 13 s each after the build

The ``sq`` rows come from an earlier run, since neither ``mln_lsu_sq`` nor its
harness has changed since. The other rows come from runs after the commit was
moved to flops (which delays it by a cycle, so the CPF-copy cover is reached
one step later) and after the deferred queue was changed to read one bank. The
machine had a load average of about 30 during these runs.
One earlier run of ``formal-na-prove`` stopped at its 1,500 s time-out while
the machine was busier still; the rerun above passed.

What the proofs leave out
-------------------------

* The speculation-control harness leaves out scout, interrupts, poisoned
  entries, squashes and MSHR waits, and it does not check register values.
  Values after take, restore and commit are proved with the register-state
  harness only.
* ``mln_lsu_sq`` sizes its ports and search logic for 48 entries whatever
  the ``cfg_t`` says. The proof uses 4 entries and checks that the others
  stay invalid. The load search and forwarding are tied off and not proved.
* The NA proof has one merge port and one replay in flight, and uses four of
  the 32 registers. The FP register state is not built yet.
* The drain bound assumes a drain that is never stalled for more than two
  cycles in a row, because the L1D side of the drain is outside the harness.
