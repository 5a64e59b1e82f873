FPU testbench
=============

``mln_fpu`` has a testbench of its own in ``dv/unit/fpu``, because programs at
the top level reach only a small part of the operand space of an FPU. It drives
both ports of the FPU with reference vectors from Berkeley SoftFloat and checks
the result bits, the five flags and the tag of every operation, while random
hold, kill, flush, reset and backpressure patterns play on the control inputs.
The pipeline flush and the divider's flush are driven apart, alone and
together. It was written from the FPU section of the interface specification
and the RISC-V F and D chapters. Its first version was written without the
RTL.

Reference vectors
-----------------

``fpu_reference.py`` writes the vectors into the build folder at test time.
Nothing it writes is committed. It uses the ``softfloatpy`` package from PyPI,
a binding of Berkeley SoftFloat 3 whose NaN and conversion results follow the
RISC-V specialization: every NaN result is the canonical NaN, a NaN converted
to an integer gives the largest value of the type, and out-of-range
conversions saturate. The script checks these before it uses the package (see
below). Tininess is detected after rounding, and the script sets that mode
explicitly rather than relying on the default.

SoftFloat computes the arithmetic, the conversions and their flags. The script
adds what SoftFloat does not know about the registers:

* a single operand that is not NaN-boxed reads as ``0x7FC00000``, and single
  results are boxed;
* a word result of a conversion, unsigned ones included, is sign-extended from
  bit 31, and a word source uses bits 31 to 0 only;
* ``fmin`` and ``fmax``, the comparisons, ``fclass``, sign injection and the
  moves are written out in the script by the rules of the F chapter;
* ``fmsub``, ``fnmsub`` and ``fnmadd`` flip the sign of c, a, or both before
  one fused multiply-add.

Before it writes anything, the script checks the reference. It runs 40 known
answers that pin down the RISC-V choices (canonical NaN, invalid on
0 x inf + qNaN, tininess after rounding on 2^-126 x (1 - 2^-25), ties in each
rounding mode, saturation, ``fcvt.wu.s`` of -0.5) and compares add, subtract,
multiply, divide and square root with the host's binary64 arithmetic on 2000
random operand pairs per format. A binary32 result is the host's binary64
result rounded a second time, which gives the correctly rounded binary32 value
for these five operations because 53 >= 2 x 24 + 2. Any difference, a missing
package or a Python error stops the target with a failure.

Each line of the vector file is one operation::

   FpuMadd 1 0 0 3 3ff199999999999a 3ff4cccccccccccd bfe6666666666666 402ff729bb14f935 01 random

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - op
     - The ``fpu_op_e`` name.
   * - double, word, unsigned
     - ``fp_double``, ``int_word`` and ``int_unsigned`` of the request.
   * - rm
     - Rounding mode, 0 to 4. Operations that do not round get a random mode.
   * - a, b, c
     - The three operands as 64-bit register values. Operands that the
       operation does not read hold random bits.
   * - result, flags
     - Expected register value and ``fflags`` bits (invalid is 0x10).
   * - kind
     - ``directed`` or ``random``.

Directed vectors
~~~~~~~~~~~~~~~~

For each format the directed set holds:

* every ordered pair of 40 special values (both zeros, both infinities, quiet
  and signaling NaNs with payloads, the smallest and largest subnormals and
  normals and their neighbours, 1, 1 + ulp, 1 - ulp/2, 1.5, 2, 0.5) for add,
  subtract, multiply, divide, minimum, maximum, the comparisons and sign
  injection, in all five rounding modes when both operands are finite and
  not zero;
* 14 of these values in every combination of a, b and c for the four
  multiply-add forms;
* products that are exact ties or one unit from a tie, built from two factors
  of an odd (p + 1)-bit integer (for example 2^25 - 1 = 31 x 601 x 1801), placed
  at 1, at the top of the range (overflow or not, depending on the mode) and
  just below the smallest normal (the tininess-after-rounding cases), in every
  mode and both signs;
* sums at half an ulp and a quarter ulp from 1, the largest normal and the
  smallest normal, as add, subtract and multiply-add;
* double-to-single conversions of 2^-126 x (1 - 2^-25) and its neighbours,
  which underflow in some modes and not in others, and of values around the
  largest single;
* FP-to-integer conversions at 0, 1, 2, 2^31, 2^32, 2^63 and 2^64, one
  representable step either side, x.5 values and every special value, for all
  four integer types;
* integer-to-FP conversions of 2^p + 1, 2^p + 3 and other ties, the limits of
  each integer type, and word sources with random upper bits;
* for single, eight requests per operation with operands that are not
  NaN-boxed.

Random vectors
~~~~~~~~~~~~~~

Each operation gets ``FPU_RANDOM`` random vectors per format (2000 in CI) on
a fixed seed. Operands are a mix of random bit patterns, values near 1, special
values, subnormals, values at the ends of the exponent range, values with few
mantissa bits (so that results are exact or tie) and all-ones mantissas. The
second operand of add, subtract, minimum, maximum and the comparisons is placed
within a few binades of the first half of the time, and the addend of a
multiply-add near the product, so that cancellation is frequent. Conversions
to integers use values around the integer limits, and 2% of single operands
are not boxed.

With seed 1 and 2000 random vectors the file holds 187,024 vectors. The
reference prints the count for each operation and format.

Testbench
---------

The testbench is a set of plain classes in ``mln_fpu_tb_pkg``, run in Verilator
with ``--timing``. A clocking task in ``fpu_env`` drives the inputs 1 ns after
each rising edge and samples every pin 3 ns later, which leaves 6 ns before the
next edge. The sampled cycle is handed to the scoreboard and back to the
driver, so combinational paths from the inputs to ``div_ready_o`` or
``pipe_valid_o`` are seen in the cycle they act in.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Class
     - Job
   * - ``fpu_vector_pool``
     - Reads the vector file, splits it into pipelined and divide or square
       root vectors and shuffles both. A vector dropped by a kill, a flush or a
       reset waits in a retry queue, from which a quarter of the requests are
       drawn, so that every vector is checked exactly once and a retry meets
       new neighbours.
   * - ``fpu_traffic``
     - Knobs of one traffic phase: valid, hold and kill rates, the rates of
       ``flush_i`` and ``div_flush_i`` per thousand cycles, the share of
       pipeline flushes that also flush the divider, divide request rate and
       response-ready rate. The
       solver draws three profiles of each phase at the start, because
       ``randomize()`` is slow, and each phase of 100 to 2000 cycles picks one.
   * - ``fpu_driver``
     - Offers vectors on both ports with a tag each, drives random bits on a
       request whose valid is low, and keeps a divide request steady until it
       is accepted, except that it may drop it in a cycle that flushes the
       divider. It offers nothing in a cycle of ``flush_i``, ``kill_e1_i``
       or ``kill_e2_i``, because the issue stage issues nothing in a shadow
       or kill cycle, and no divide with ``flush_i``. It asserts valid on both
       ports in the first cycle after every reset and flushes and kills
       neither port then or, for the divider, in the cycle after.
   * - ``fpu_monitor``
     - Samples every pin once per cycle.
   * - ``fpu_scoreboard``
     - Models which stage holds which operation, from the sampled inputs
       alone, and compares every result with its vector.
   * - ``fpu_env``
     - Builds the others, runs the clock loop, asserts reset in traffic and
       prints the report.

The phases are: stream (valid every cycle, no hold, kill or flush, ready
always high), mixed, hold-heavy, kill-heavy, flush-heavy and backpressure
(response ready at most 30% of cycles). Stream takes 15% of phases, mixed 35%
and each of the others 10 to 15%.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Pipe result
     - ``pipe_valid_o`` is high exactly when the model's stage 4 holds an
       operation, and ``pipe_rsp_o`` then carries its expected result, flags
       and tag. A hold keeps every stage, so the same result must stay.
       ``flush_i`` hides the result in its own cycle, where a result is an
       error.
   * - Pipe control
     - A request is accepted when valid is high and ``hold_i`` and
       ``flush_i`` are low. ``kill_e1_i`` drops stage 1 and ``kill_e2_i``
       stage 2, whether or not ``hold_i`` is high. ``flush_i`` drops every
       stage and wins over hold.
   * - Divide result
     - A response is taken when valid and ready are high and must match the
       outstanding operation with the same tag. A response with no operation
       is an error.
   * - Divide handshake
     - The divider is ready exactly when no operation is outstanding, except
       in the first cycle after reset, when it must not be ready. It takes
       one operation at a time and is ready again in the cycle after its
       response is taken. A response waiting for ready must not drop or
       change.
   * - Divide latency
     - The response rises 29 cycles (single) or 58 cycles (double) after the
       acceptance cycle. No response within 4000 cycles stops the run.
   * - Flush on the divide port
     - ``div_flush_i`` drops the outstanding operation, a waiting response
       and a request offered in the same cycle. A response must not show in
       that cycle.
   * - Flushes apart
     - ``flush_i`` alone leaves the divider alone, and ``div_flush_i`` alone
       leaves the pipelined stages alone. Every operation in flight in the
       other unit must still return its expected result at its usual time,
       and a pipe request in a cycle that flushes the divider alone is
       accepted.
   * - Reset
     - While reset is low, ``pipe_valid_o``, ``div_ready_o`` and
       ``div_rsp_valid_o`` are low. Every operation is lost. A pipe request
       offered in the first cycle after reset is accepted as usual, and a
       divide request offered then is accepted in the next cycle.
   * - Unknowns
     - No X or Z on a valid, a ready, or a result whose valid is high.
   * - Completeness
     - Every vector is checked once. Every operation is checked in both
       formats, each rounding operation in every rounding mode, and every
       flag that an operation can raise is expected by at least one of its
       vectors (underflow only where the result can be inexact and tiny, so
       not for add and subtract). Kills, kills of stage 2, kills while held,
       flushes of the pipe alone, of the
       divider alone and of both, held results, stalled responses, resets in
       traffic, pipe requests in the first cycle after reset and divide
       requests accepted in the cycle after it must each have happened at
       least once. At least one pipe result must have come out across a
       flush of the divider alone, and one divide result across a flush of
       the pipe alone.

Every run starts from random flop values (``--x-initial unique`` and
``+verilator+rand+reset+2``). The run stops after 200 errors, and only the
first 30 are printed. The report gives, for each operation and format, the
directed and random vectors checked and how many failed, then the vectors per
rounding mode and the stimulus counts::

   mln_fpu_tb: FpuMadd    3392+2000 (0)            3384+2000 (0)
   ...
   mln_fpu_tb: accepted pipe=42083 div=4790; dropped by kill=5311 (E2 2323, held 1252) flush pipe=592 flush div=957 reset=13
   mln_fpu_tb: flushes pipe only=237 divider only=563 both=433; kept across the other flush pipe=337 div=169

Self-test
~~~~~~~~~

``mln_fpu_tb_mock`` stands in for the FPU and answers from the vector table,
with the pipe, kill, hold, flush, divide and reset timing of the
specification. One
clean run over 40,000 vectors must pass. Then each planted fault, chosen with
``+fault=N``, runs on 20,000 vectors and must fail with its own error.

.. list-table::
   :header-rows: 1
   :widths: 8 47 45

   * - N
     - Planted fault
     - Error that catches it
   * - 1
     - bit 0 of ``fmul`` results inverted in RUP
     - pipe mismatch
   * - 2
     - inexact cleared on integer-to-FP conversions
     - pipe mismatch
   * - 3
     - kill ignored
     - pipe result with no operation
   * - 4
     - one stage moves during hold
     - pipe result early or missing
   * - 5
     - every 40th divide response lost
     - divider ready with an operation outstanding, or no response
   * - 6
     - divide response withdrawn for a cycle before it is taken
     - divide response dropped or changed
   * - 7
     - flush ignored by the divider
     - divider not ready while idle, or divide response with no operation
   * - 8
     - ``div_ready_o`` high in reset
     - valid or ready output high in reset
   * - 9
     - flush ignored by the pipe
     - pipe result with no operation
   * - 10
     - divider also flushed by ``flush_i``
     - divider ready with an operation outstanding, or no response
   * - 11
     - pipe also flushed by ``div_flush_i``
     - pipe result missing
   * - 12
     - divider ready in the first cycle after reset
     - divider ready in the first cycle after reset

Running
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Result
   * - ``make fpu-test``
     - The reference check and vectors, the self-test, the two runs on the
       design and the FP programs in QEMU. ``make test`` runs it as
       ``unit-fpu``.
   * - ``make fpu-reference``
     - Reference check and vector file only.
   * - ``make fpu-selftest``
     - The clean run and the twelve planted faults on the stand-in.
   * - ``make fpu-rtl``
     - ``fpu-rtl-vectors`` (every vector, no reset after the first) and
       ``fpu-rtl-reset`` (30,000 vectors, eight resets in traffic).
   * - ``make fpu-test-long``
     - Outside CI: ``fpu-rtl-vectors`` on seed 2 with ``FPU_LONG_RANDOM``
       (100,000) random vectors per operation and format, 4,695,024 vectors
       in all. One run took 22.4 million cycles and about ten minutes here.
   * - ``make fpu-coverage``
     - Outside CI: the CI vectors with eight resets on a build with
       ``--coverage-line``, and the line and branch coverage of each file of
       ``rtl/fpu``. In the last run, on the design with separate flushes and
       the registered divider ready, every one of 493 lines and 228 branches
       was reached.

``FPU_SEED`` and ``FPU_RANDOM`` select the vector file, and ``FPU_BUILD`` the
build folder. A run that fails and is listed in ``dv/tb/known_failures.txt``
under its run name prints ``KNOWN FAIL`` and does not fail the target, and a
listed run that passes asks for its line to be removed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Meaning
   * - ``+vectors=FILE``
     - Vector file. Required.
   * - ``+limit=N``
     - Check a random N of the vectors, in the same proportion of divide and
       square root.
   * - ``+resets=N``
     - Resets in traffic (default 3).
   * - ``+report=FILE``
     - Every error, one line each.
   * - ``+trace_from=N``, ``+trace_to=N``
     - Print every pin of these cycles.
   * - ``+fault=N``
     - Planted fault of the stand-in.

FP programs
-----------

The programs in ``dv/tests/cases/fp`` run at the top level in the suite of
``make test``, against a QEMU commit log that records FP register writes and FP
stores (testbench document, section "Test programs"). Most of them also check
their own results against values worked out with the reference script when
they were written, so each must reach its pass in QEMU before its commit log
is made.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Program
     - Checks
   * - ``fp_fma_chain``
     - Dependent multiply-add chains in both formats with a different static
       rounding mode per step, two interleaved chains under the dynamic mode,
       the exact error of a rounded product recovered by ``fmsub``, a product
       past the largest normal brought back by the addend, and a multiply-add
       feeding conversions and a branch.
   * - ``fp_divsqrt``
     - Square-root and divide chains in both formats and every mode, a divide
       feeding a multiply-add feeding a divide, four independent divides and
       square roots back to back, division by zero, 0/0, square roots of -1,
       -0 and the smallest subnormal, results at the ends of the range, and a
       single operand that is not NaN-boxed.
   * - ``fp_convert``
     - Every conversion form with saturation, ties, upper bits of word sources
       and the conversions between formats around the range limits, the
       comparisons with quiet and signaling NaNs and signed zeros, minimum and
       maximum, ``fclass``, sign injection and the moves.
   * - ``fp_flags_frm``
     - The dynamic rounding mode on a tie in each mode, static modes against
       ``frm``, every access form of ``fflags``, ``frm`` and ``fcsr``, flags
       read right after the instruction that raised them (a divide included),
       and a mode change between two dynamic-mode operations.
   * - ``fp_load_miss_fma``
     - 512 ``fld`` and ``flw`` from lines pushed out of the L1D, each feeding a
       multiply-add chain at once, a missing load feeding a divide, FP stores
       read back through integer loads, and a NaN-boxed ``flw``.
   * - ``review_o4_fp_pair``
     - Design review O4 with FP: a missing ``fld`` paired with a younger,
       independent ``fmadd.d`` at both pair alignments, a multiply-add chain
       on the missing value, and an ``fdiv.d`` still running when the next
       missing ``fld`` takes its checkpoint. It has no self-check and relies
       on the commit log.

What the testbench leaves out
-----------------------------

* The request fields that an operation does not use (``int_word`` and
  ``int_unsigned`` outside the conversions) are always 0, as decode sends
  them. Random values there are not tried.
* The integer operand of ``fcvt`` from an integer and ``fmv`` to FP is not
  also offered NaN-boxed on purpose, only as random and edge values.
* The rounding mode is never 5, 6 or 7, because the interface excludes them.
