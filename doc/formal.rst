Formal proofs
=============

Two parts of the speculative design are easy to get wrong in ways that
simulation rarely shows, because they fail only when rare events meet in one
cycle: the NA bookkeeping of the register state with its deferred queues, and
the release of store-queue entries at commit and fail. We check both with
SymbiYosys on small harnesses in ``dv/formal``. Each harness instantiates the
RTL with 4-entry queues, drives it with free inputs that it turns into legal
traffic, and keeps a reference model from which the properties are stated.
The same harnesses also run in Verilator with random inputs, where every
property is a concurrent assertion.

The proofs read the RTL with Yosys's ``read_slang`` and ``SYNTHESIS``
defined, so the RTL's own assertion macros are left out. A harness states its
properties as immediate assertions over helper signals, because the proof
flow takes no implications or sequences. Reset is asserted in the first cycle
and is free afterwards, so reset in mid-traffic is part of every proof.

The full proofs use k-induction. Induction over the properties alone fails,
because the solver may start from states that no trace reaches, so each of
these harnesses also asserts invariants that tie the RTL's internal state to
its reference model through hierarchical references (for example, that every
live DQ entry holds the serial number and destination the reference appended,
or that a known register value in a slice equals the reference value). The
invariants are proved together with the properties, and ``formal-sim`` runs
them as concurrent assertions as well. They name internal registers of
``mln_spec_dq``, ``mln_ram_1r1w``, ``mln_regstate_slice``, ``mln_lsu_sq`` and
``mln_lsu_sq_data``, so a register renamed there must be renamed in the
harness too.

Before the model is written, the two NA scripts flatten the design, map the
memories to flops and map every flop to single bits. A deferred-queue entry
is a whole micro-op with its operands, over 1,000 bits, of which the
harnesses use the destination register and the sequence number. Flops stay
multi-bit otherwise, so the unused bits of the queue RAM stay in the model.
Without the mapping the NA model keeps about 7,600 state bits, with it
about 360.
The start flag of the harness (``started_q``, which holds reset in the first
cycle) is left out of the mapping. It is the only flop with an initial value,
and ``yosys-smtbmc`` declares such a flop as a Boolean once it is a single
bit and then stops with a solver error while it writes the witness of an
induction counterexample.

Running
-------

``make formal`` runs every proof and cover task and ``make formal-sim``,
with at most two of them at once (``FORMAL_JOBS``) whatever ``-j`` the
caller gave. A task passes only when ``sby`` exits with zero and its status
file starts with ``PASS``. A failed assertion, an error, an unreached cover
and a run that stops at its time-out (900 s of wall-clock time) all fail the
target.

.. list-table::
   :header-rows: 1
   :widths: 24 16 20 40

   * - Target
     - Engine
     - Kind
     - Checks
   * - ``formal-sq-prove``
     - ``smtbmc yices``
     - full proof (k-induction, k = 2)
     - store-queue release and drain
   * - ``formal-sq-cover``
     - ``smtbmc yices``
     - cover, 8 steps
     - that the release and drain cases are reachable
   * - ``formal-na-prove``
     - ``smtbmc yices``
     - full proof (k-induction, k = 2)
     - NA bookkeeping of the register state and the deferred queues
   * - ``formal-na-cover``
     - ``smtbmc yices``
     - cover, 8 steps
     - the copy cases of the design review and a whole speculate, replay
       and commit or fail sequence
   * - ``formal-spec_na-prove``
     - ``abc bmc3``
     - bounded, depth 10
     - NA bookkeeping through speculation control, recovery after a fail
   * - ``formal-spec_na-cover``
     - ``smtbmc yices``
     - cover, 9 steps
     - commits, thread sync, fails with a merge, recovery and a whole
       sequence
   * - ``formal-sim``
     - Verilator
     - random simulation
     - the three harnesses, 200,000 cycles for each of seeds 1 to 3

The proof through speculation control is bounded. A bounded proof of depth N
checks every trace of N steps, step 0 being the reset step, so the
properties hold in every state reachable within N - 1 cycles of reset. Its
cover task shows that this depth contains a whole epoch: a checkpoint with a
deferral, its replay, the retire at W and the commit that follows are
reached at step 7 (the commit is decided a cycle ahead), and a fail after a
replay at step 6. A full proof of this harness would need invariants over
the internal state of ``mln_spec`` (epochs, the registered fail, the pending
commit, the memory-system request and the branch resolution) and of its
two DQs, which are not written. ``abc pdr`` gave no result on it in a run
of 400 s, so the depth is set by the CPU budget (see Results).

Store-queue release
-------------------

``mln_formal_sq`` instantiates ``mln_lsu_sq`` and its data sub-unit
``mln_lsu_sq_data`` with a ``cfg_t`` whose ``sq_entries`` is 4. The harness
plays the pipeline and speculation control. It writes stores at E3 with a
serial number as their data, marks them at W in order (committed at once
without speculation, else with the current epoch), opens up to two epochs,
commits the oldest, fails all epochs or the younger one alone, flushes
without speculation, and sends replay updates for stores written with an
unknown address. A store with an unknown address is only written while
speculating, and the last epoch commits only when no unknown store is still
in flight, because such a store would defer and hold the commit. The drain
pops the head when it is valid, with up to two stalled cycles in a row.

The reference is an ordered list of the stores in the queue, each with its
serial number, epoch and state. Only a pop removes a committed store from
it. A fail or flush keeps the longest prefix of committed stores and of
stores marked with an epoch that did not fail.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Property
     - Statement
     - Result
   * - ``p_drain_only_committed``
     - The head is offered to the drain only when the oldest store in the
       reference is committed and has its address and data.
     - proved
   * - ``p_drain_in_order``
     - The offered head is the oldest store of the reference (serial
       number, address and committed state).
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

Together these say that committed stores drain once and in order: a store
leaves only as the oldest store of the reference, which the pop then removes,
and no fail or flush removes a committed store, since the counts would then
differ. The covers reach a fail of the younger epoch that keeps older stores
(step 3), a store marked in the cycle its epoch commits (step 2), a replay
update with two epochs open (step 4), a store marked in an epoch that
reaches the drain (step 4) and a drain from a full queue (step 5).

The induction rests on these invariants:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Invariant
     - Statement
   * - ``i_reference``
     - In the reference, marked and committed stores are prefixes of the
       queue, a store of the younger epoch never precedes one of the older
       epoch, a pending store's epoch is open, a committed store is known,
       and without speculation every store is known. The drain wait equals
       the drain stall count, which is at most two.
   * - ``i_entries``
     - Every entry of ``mln_lsu_sq`` is valid, marked and committed exactly
       when the reference says so, and a valid entry holds the reference's
       state, known bits, address, byte mask and pending epoch. Its data in
       ``mln_lsu_sq_data`` is the store's serial number.
   * - ``i_pointers``
     - The head, retire and tail pointers and the per-epoch counts of
       pending stores agree with the reference.

NA bookkeeping
--------------

``mln_formal_na`` instantiates ``mln_regstate`` with two checkpoints, two
write ports, two read ports and 2-bit registers, and two ``mln_spec_dq`` of 4
entries. The harness uses registers x0 to x3 and stands in for speculation
control. A write at W either retires a value or defers, which appends the
instruction to the DQ of its epoch with the next serial number in its
``seq`` field and marks the register NA with a tag that names that DQ slot. A
take of the ARF or CPF can fall before, between or after the two write ports.
The behind thread takes the head of the oldest DQ and merges its result one
cycle later. A commit needs the oldest DQ to be empty with nothing in flight
and no append to it in the same cycle. A fail of every epoch restores the
ARF. A fail of the younger epoch alone restores the CPF, keeps the merge at W
of the same cycle (design review L5) and rewinds the older DQ.

The reference keeps each file's values, NA bits and tags, written from the
copy rules of the design document: every take, restore and commit loads the
next-state value of its source, including the writes and merges of its own
cycle that are older than the checkpoint. Data flops are not reset, so a value
is compared only once it has been written. For each DQ it also keeps the
serial numbers of the entries appended and not yet retired, how many of them
have left for W since the last rewind, and how long the next one has waited.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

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
   * - ``p_dq_count``
     - Each DQ holds exactly the entries appended and neither retired nor
       cleared (``tail_o - head_o`` and ``empty_o``).
     - proved
   * - ``p_dq_offer_in_order``
     - The offered head carries the serial number of the oldest entry that
       has not left for W since the last rewind.
     - proved
   * - ``p_dq_retire_oldest``
     - The replay that merges at W is the oldest entry of its DQ and had been
       taken.
     - proved
   * - ``p_dq_offer_in_time``
     - An entry due for replay is offered after at most two cycles without
       an offer, one for the RAM read and one for the load into the head
       register. Cycles with a rewind or clear, which hold the RAM read, do
       not count.
     - proved

The four DQ properties together say that nothing is lost or duplicated: an
entry leaves the reference only when it merges as the oldest taken entry or
when a fail clears its queue, and the counts agree. After a rewind the
entries in flight are offered again, which is the replay of killed work and
not a duplicate, because only the merge at W retires an entry. The covers
reach an ARF take with an older write of the same cycle and a deferral behind
it (step 1), a CPF take in the cycle a replay merges into an NA register
(step 5), a fail of the younger epoch in the cycle a merge matches a CPF tag
(step 5), a thread sync after a replay (step 6), and a whole epoch in which a
checkpoint with a deferral, its replay and merge are followed by the commit
(step 6) or by a fail (step 6).

The induction rests on these invariants:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Invariant
     - Statement
   * - ``i_dq``
     - For each DQ, the head, replay, read and tail pointers are ordered,
       and the head buffer holds exactly the entries between the replay and
       read pointers, filled in age order from the head register through
       the skid register to the RAM output. The room, empty and replay-empty
       flags match the pointers, and the reference's oldest entry, count and
       taken count match them too. Every live RAM entry and every buffered
       entry holds the serial number and destination that the reference
       appended there. A closed epoch has an empty DQ, only the replay in
       flight has been taken, and an entry that has waited one cycle is in
       the RAM output or the head register and after two cycles in the head
       register.
   * - ``i_replay``
     - The oldest epoch is open while speculating, and the replay in flight
       is the oldest entry of the oldest DQ.
   * - ``i_producer``
     - The tag of every NA register in the reference, and with two epochs
       open of every NA register of the CPF, names a live DQ entry whose
       destination is that register.
   * - ``i_value``
     - Every known value of the WRF and ARF, and with two epochs open of the
       CPF, equals the reference value, and x0 is never written.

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
exclusive or simultaneous. After a fail of every epoch the ahead thread
restarts at ``restart_seq_o``, and W waits at most two cycles in a row for
the restart instruction, as fetch would deliver it. Scout, interrupts,
poisoned entries, squashes and MSHR waits are left out.

The reference keeps the youngest writer of each register with its tag, the
same for the CPF copy, and the set of tags whose producer has been appended
and has neither merged nor been cleared by a fail.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Property
     - Statement
     - Result
   * - ``p_na_while_producer_waits``
     - A WRF register is NA exactly when its youngest writer deferred and
       that producer has neither merged nor been cleared by a fail.
     - holds to depth 10
   * - ``p_tag``
     - The tag of an NA register names that producer.
     - holds to depth 10
   * - ``p_tag_fresh``
     - A deferral gets a tag of one of the four entries whose last producer
       no longer waits.
     - holds to depth 10
   * - ``p_sync_clean``
     - In non-speculative mode no register is NA.
     - holds to depth 10
   * - ``p_zero``
     - x0 is never NA.
     - holds to depth 10
   * - ``p_recovery_in_order``
     - After a fail of every epoch, the first instruction to retire is the
       restart instruction, retired by the ahead thread with no epoch open
       and no checkpoint taken.
     - holds to depth 10
   * - ``p_recovery_in_time``
     - It retires within three cycles of the shadow cycle of the fail
       (``restore_arf_o``), two of which W may stall.
     - holds to depth 10

The recovery bound is the earliest retire, in the cycle after the shadow
cycle, plus the two cycles that W may wait. ``mln_spec`` checks the same
event in simulation against its own, much looser bound of 2,048 cycles,
which allows for a refetch. The covers reach a thread sync (step 7), a fail
of the younger epoch in the cycle a replay merges (step 7), a commit that
copies the CPF (step 8), a recovery (step 5) and the whole sequences above.
The commit that copies the CPF needs the ninth step because the DQ offers
its replay entry from the head register, a cycle after the RAM read.

Random simulation
-----------------

``mln_formal_sim`` drives the three harnesses with random requests and a reset
pulse about every 5,000 cycles. Under Verilator the properties are
concurrent assertions, some written as implications or sequences, for
example the release check ``fail || flush |=> rtl_count == count_q`` and the
recovery bound ``restore_arf ##1 !(|record_valid) [*RecoveryBound] |=> 1'b0``.
The run fails if an assertion fires or if it did not reach each of these
events at least once:

* in the store-queue harness, a drain, a release by a younger-epoch fail, a
  full queue and the drain of a store marked in an epoch;
* in the register-state harness, a thread sync, a take with an older write,
  a younger-epoch fail with a merge and an epoch that ends after a merge;
* in the speculation-control harness, a thread sync, a commit with a CPF
  copy, a younger-epoch fail and a recovery after a fail of every epoch.

The RTL's own assertions are on in this run.

Results
-------

Measured with ``/usr/bin/time make -j2 formal`` from an empty build folder
on the shared 8-core machine while layout runs were going on. The CPU time
is user plus system time of all processes of the task, including the Yosys
runs that build its model, as ``sby`` reports it. For ``formal-sim`` it is
the rest of the total. The whole run took 128 s of wall-clock time.

.. list-table::
   :header-rows: 1
   :widths: 28 22 30 20

   * - Task
     - Kind
     - Result
     - CPU time
   * - ``formal-sq-prove``
     - full proof, k = 2
     - PASS
     - 11 s
   * - ``formal-sq-cover``
     - cover, 8 steps
     - PASS, 5 of 5 reached
     - 5 s
   * - ``formal-na-prove``
     - full proof, k = 2
     - PASS
     - 49 s
   * - ``formal-na-cover``
     - cover, 8 steps
     - PASS, 6 of 6 reached
     - 33 s
   * - ``formal-spec_na-prove``
     - bounded, depth 10
     - PASS
     - 21 s
   * - ``formal-spec_na-cover``
     - cover, 9 steps
     - PASS, 6 of 6 reached
     - 18 s
   * - ``formal-sim``
     - random simulation
     - PASS, seeds 1 to 3
     - about 86 s, with the build
   * - ``make formal``
     -
     - PASS
     - 223 s (210 s user, 13 s system)

The whole of ``make formal`` must stay within about 8 minutes of CPU time,
because it is to run in CI. The depth of the bounded proof is set by that
limit. In a run to depth 12, the last step of depth 10 (step 9) alone took
60 s of solver time, and each step took about three times the one before.

What the proofs leave out
-------------------------

* The proof through speculation control is bounded: a fault that needs
  more than 9 cycles after reset to show is not found by it. The random
  simulation runs the same properties far deeper.
* The speculation-control harness leaves out scout, interrupts, poisoned
  entries, squashes and MSHR waits, and it does not check register values.
  Values after take, restore and commit are checked with the register-state
  harness only.
* The recovery bound covers a fail of every epoch. After a fail of the
  younger epoch alone, the older epoch goes on replaying, and no bound is
  proved for it beyond the DQ offer bound of the register-state harness.
* The store-queue proof ties off the load search and the forward read and
  does not prove them.
* The NA proof has one merge port and one replay in flight, and uses four of
  the 32 registers. The FP register state is not proved.
* The drain bound assumes a drain that is never stalled for more than two
  cycles in a row, because the L1D side of the drain is outside the harness.
