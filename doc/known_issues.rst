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
   * - Speculation control (checkpoints, deferred queues, ahead and behind
       threads, scout, fails, commit) and the BRF, ARF and CPF with NA bits
     - Built after the core runs end to end with speculation off, which it
       now does. Until then ``mlnspec`` holds the policy but the core always
       runs with speculation off, and the testbench runs every program under
       the policy off only.
   * - FPU integration and FP register state
     - ``mln_fpu``, the F and D decode and the FP CSRs are built and tested
       on their own, but the issue stage does not execute ``UnitFpu`` yet and
       there is no FP register file. ``FpuPresent`` is 0 in ``mln_decode``
       and ``mln_priv``, so F and D encodings are illegal instructions and
       ``fflags``, ``frm`` and ``fcsr`` are unknown CSRs.
   * - Debug mode and the four Sdtrig triggers
     - Built last. ``debug_req_i`` is ignored.
   * - Coverage and formal targets in CI
     - They join once every unit, speculation control and the FPU included,
       runs at the top level.
   * - ``make pnr``
     - Not written yet. ``make synth`` runs synthesis only (see the
       implementation document).
   * - Timing at 400 MHz
     - Not met. ``make synth`` gives a worst setup slack of -1,327 ps at the
       slow corner, without wire load, from a cone that runs from the E3
       load result through the LSU, issue and privilege logic in one cycle,
       and from the interrupt inputs and the trace output, which are not
       registered. The paths are listed per unit in the implementation
       document; fixing them in the RTL comes with the layout work.
   * - Units over the 40,000-cell layout limit
     - ``make synth`` gives 123 thousand cells for the LSU, 80 thousand for
       fetch and 64 thousand for the MMU, largely flops (fetch keeps its
       predictor tables in flops). Layout unit by unit needs these units
       reduced or split.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Reason
   * - Four-loads kernel cycle ratio (at most 0.6) and six busy MSHRs
       (``make target-mlp``)
     - Needs speculation control. The target fails with that reason and is a
       listed known failure of ``make test``.
   * - Deferred-mispredict redirect within 10 cycles
       (``make target-redirect``)
     - Needs speculation control, as above.

Weaknesses and open points
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - The LR snoop hold counts every cycle
     - The snoop model's rule counts only cycles in which the LR/SC loop is
       stalled. The L1D counts 128 cycles from the LR, so an I-cache miss
       between LR and SC can let the hold expire and fail the SC once; the
       retry then finds the code cached. Forward progress holds in the
       tests, but the rule of the model is not implemented as written.
   * - No multi-core tests
     - The two-core deadlock of deferred loads and the three-core LR/SC
       livelock are checked only in the snoop model. The testbench has one
       core and an L2 model.
   * - Misaligned loads and stores are not compared with the reference
     - QEMU performs them without a trap where the core traps, so programs
       avoid them (reference simulator document).
   * - Odd values written to ``mepc`` and ``sepc``
     - QEMU reads back bit 0 where the core reads it as 0, as the privileged
       architecture requires. Programs write even values only.
   * - CI time
     - Lint, test and elab take about 3 minutes on the 8-core machine; with
       the 30 mutants ``.ci/run`` took 14.5 minutes on a fresh clone, over
       the ten-minute aim.
   * - RAM wrapper tiling
     - The shape tables and the choice of macro are written out in both the
       one-port and the 1R1W wrapper. They differ only in their tables; one
       shared package would serve both.
   * - FPU size
     - A synthesis of ``mln_fpu`` alone gives about 56 thousand cells, over
       the 40,000-cell layout limit. Most of them are the partial products
       of the multiply and the wide shifters of the multiply-add.
   * - FP CSR ordering
     - A divide writes its result and flags after younger instructions
       retire. ``mln_priv_fp`` gives a CSR write priority over flags
       accrued in the same cycle, which is right only if issue holds every
       CSR instruction until the FPU pipeline and the divider are empty.
   * - ``time`` CSR
     - Not implemented; an access is an illegal instruction. QEMU implements
       it, so programs do not read it.
   * - FP programs have no reference commit log
     - The reference flow runs QEMU with F and D disabled, and its converter
       accepts RV64IMAC instructions only and records neither FP register
       writes nor FP stores. The programs in ``dv/tests/cases/fp`` check their
       own results and pass in QEMU with F and D (``make fp-qemu``), but the
       core cannot be compared with QEMU on them until the converter learns F
       and D.
   * - FPU testbench leaves unused request fields at 0
     - ``int_word`` and ``int_unsigned`` are 0 outside the conversions, as
       decode sends them, so the FPU is not shown to ignore them there.
