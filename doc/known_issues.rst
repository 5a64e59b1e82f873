Known issues
============

Each line is a feature not yet built, a missed target or a failing test, with
its reason.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Speculation control (checkpoints, deferred queues, ahead and behind
       threads, scout, fails, commit) and the BRF, ARF and CPF with NA bits
     - Built after the core runs end to end with speculation off. Until then
       ``mlnspec`` holds the policy but the core always runs with speculation
       off.
   * - FPU and FP register state
     - Built after speculation control. F and D encodings are illegal
       instructions.
   * - Debug mode and the four Sdtrig triggers
     - Built last. ``debug_req_i`` is ignored.
   * - RAM macro mapping for synthesis
     - The RAM wrappers hold only the behavioural model. ``make synth`` and
       ``make pnr`` do not exist yet.
   * - Coverage, formal and mutant targets in CI
     - Not started.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Reason
   * - Four-loads kernel cycle ratio (at most 0.6) and six busy MSHRs
     - Needs speculation control.
   * - Deferred-mispredict redirect within 10 cycles
     - Needs speculation control.
