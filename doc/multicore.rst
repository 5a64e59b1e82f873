Multi-core testbench
====================

The multi-core testbench puts two or three ``mln_core`` instances on one L2
model and checks what the cores do to each other: the snoop handshake, unique
ownership of lines, and the data that leaves each core. The reference simulator
runs one hart, so the programs check their own results and the testbench checks
the bus side and the final contents of memory. The testbench lives in
``dv/mc``. It reuses the classes of the single-core testbench (memory, bus
checker, scoreboard, interrupt devices, port assertions) and adds the L2
directory model and its own harness.

Top level
---------

``mln_mc_top`` holds ``NumCores`` cores, each with a ``mln_tb_core_if`` and the
AXI and snoop port assertions of ``mln_tb_axi_assert``. Core ``n`` gets hart ID
``n`` and boots at 0x8000_0000. Each core has its own AXI port and snoop port
on the L2 model.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Parameter
     - Default
     - Meaning
   * - ``Build``
     - ``BuildLarge``
     - Build of every core.
   * - ``NumCores``
     - 3
     - Cores instantiated, 1 to 3 (``MaxCores`` of ``mln_mc_pkg``).

A run can use fewer cores than are built (``+cores=N``). The other cores stay
in reset with quiet inputs for the whole run, so one model serves both the
two-core and the three-core programs.

L2 model
--------

The L2 model (``mln_mc_l2``) is the directory of a unique-grant L2 in front of
one RAM. For every line it records the core that owns it with a unique copy,
and the cores that hold a shared copy. An L1D fill (``ar.user[0]`` = 1) asks
for a unique copy. An I-cache fill or a prefetch (``ar.user[0]`` = 0) gets a
shared copy.

A fill is served by these rules. We apply them when the fill is ready to send
its first beat, and the line is granted at that beat.

#. Fills of one line are served in the order they arrived, across all cores.
#. A unique fill first snoops every other core that owns or shares the line.
   A shared fill first snoops the owner, which may be the requesting core
   itself (its L1D holds the line that its I-cache asks for).
#. The first beat is sent only after every one of those snoops has been
   acknowledged.
#. A fill does not start while another core has a write-back of the line
   waiting for its B response. RAM is written when B is accepted, so the fill
   then sees the written data.
#. A fill to a core does not start while a snoop of the same line to that core
   is queued or waiting for its acknowledge.

The snoop port of each core carries one snoop at a time. The next snoop is
offered only after the acknowledge of the previous one. A snoop of a line is
held while the same core is receiving a fill of that line, from its first beat
until the last beat is accepted. The L2 never waits for an acknowledge to
finish a fill that it has started. An acknowledge removes the core from the
directory entry. The AW of a write-back removes only the core's unique copy,
because the line may still be in its I-cache.

Latency is counted from the AR handshake to the earliest first beat. The model
keeps 1 MiB of direct-mapped L2 tags shared by all cores. Snoop waits come on
top of these figures.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Access
     - Fixed mode (cycles)
     - Random mode (cycles)
   * - Fill or read, L2 hit
     - 20
     - 1 to 20
   * - Fill or read, L2 miss
     - 200
     - 21 to 200
   * - Device read or write
     - 4
     - 1 to 20
   * - Write response to RAM
     - 20
     - 1 to 20

In random mode the ready signals are high about 65 % of the time, beats and B
responses pause at random, bursts of different IDs are interleaved beat by
beat, and a queued snoop waits a cycle with 30 % probability. Reads with the
same ID are answered in order.

The model answers no error unless a run asks for one with ``+bad_lines``,
whose fills and reads answer SLVERR. Any access outside the map below is
reported as an error, because no program makes one, and answered with SLVERR.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Address
     - Device
   * - ``0x8000_0000`` to ``0x87FF_FFFF``
     - RAM, shared by all cores, loaded from the program image.
   * - ``0x0010_0000``
     - Test finisher, one per core. A run ends when every running core has
       written it.
   * - ``0x1000_0000``
     - UART, shared. Each line is printed with the hart number.
   * - ``0x0200_0000``, ``0x0020_0000``
     - CLINT and interrupt device of the single-core testbench, one per core
       with its own ``mtime``.

``+snoop_rate=N`` adds snoops on behalf of another agent, N per 1000 cycles on
average, each to a line picked at random among the lines that some core owns.

The L2 also takes lines back for capacity, as an inclusive L2 must when it
evicts. ``+back_invalidate=N`` sets how many such back-invalidations start
per 1000 cycles on average, 5 unless a run gives another rate (0 turns them
off). Each picks a line that some core holds, owned or shared, and snoops every
core that holds it. Half of the time the line is one of the 16 lines granted
last, and otherwise any held line. The recent lines are the ones that an open
epoch has most likely read, so the snoops can meet speculatively read lines
in any mode of the core and not only lines it has left behind. The
back-invalidations come on top of the snoops for other cores' fills and of
``+snoop_rate``, and they stop at the final flush. The log counts them at the
end, with the number of their snoops that reached a core while it held
records of an open epoch.

Checks
------

Each core has its own bus checker and scoreboard from the single-core
testbench. The scoreboard runs without a reference log, so it compares no
instruction results. It still tracks epochs and tells the bus checker which
stores have committed. All bus checkers apply their drains to one committed
image of RAM.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Rule
   * - Committed data
     - Every drain matches the oldest committed store of that core to the same
       word, every write-back carries the committed image of its line, and
       after the final flush RAM equals the committed image byte for byte.
   * - Uncommitted epochs
     - With the policy off, a behind-thread or epoch-tagged record or any
       commit or fail event is an error. Under the other policies each core's
       bus checker matches its drains with its committed stores by physical
       address and order, so a drain of a store of an open or failed epoch is
       an error (single-core testbench document, section "Bus-side
       checks").
   * - Snoops
     - Each accepted snoop is acknowledged exactly once, never while a
       write-back of its line waits for B, and none is left at the end.
   * - Ownership
     - At most one core owns a line and no other core shares an owned line.
       When a line is granted, no other core is listed for it and no other
       core's bus checker sees it held with a unique copy. A drain goes only to
       a line that the directory grants to that core, and a drain or
       write-back never follows the acknowledge of its line's snoop.
   * - Bus rules
     - The single-core bus checker's rules per core: burst shapes, read and
       write IDs, four write-backs at most, no read of a line whose write-back
       has no B response, and the handshake assertions.
   * - Final words
     - ``+expect=A:V,...`` gives 64-bit words that RAM must hold after the
       flush. The suite uses it for the counters and results of each program.
   * - Watchdog
     - A run fails if every running core has not written the finisher within
       ``+timeout`` cycles (2,000,000), if a core that has not finished retires
       nothing for ``+hang`` cycles (50,000), if a snoop waits more than 10,000
       cycles for its acknowledge, or if the final drain or flush takes more
       than 50,000 cycles.

At the end the harness waits until every committed store has drained, snoops
every line that the directory lists, waits for the acknowledges and write
responses, and then compares RAM.

Programs
--------

The programs are in ``dv/tests/cases/mc``, outside the QEMU-checked cases.
They start with the usual ``crt0.S`` on every hart, so ``main`` runs on every
core. Shared words sit at fixed addresses from 0x8010_0000, one per line
(``mln_mc.h``). Each program is built once per policy with ``MC_POLICY``, and
each hart writes the policy to ``mlnspec`` first and fails with code 0x40 if it
reads back another value. A hart that finds a wrong value fails with its own
code, which the verdict prints.

.. list-table::
   :header-rows: 1
   :widths: 16 8 52 24

   * - Program
     - Harts
     - What it does
     - Final words
   * - ``mc_deadlock``
     - 2
     - Hart 0 loads X then Y, hart 1 loads Y then X, 32 times on pairs of lines
       that neither hart has touched, so both loads of each hart miss. A delay
       that changes from pair to pair shifts the harts against each other.
       Each hart then stores its mark into both lines. Both harts check the sum
       of what they loaded, and hart 0 reads back every line. This is the case
       of review item R3.
     - both sums
   * - ``mc_lock``
     - 3
     - Each hart takes a lock 40 times with ``lr.w.aq`` and ``sc.w`` after
       waiting on it with plain loads, increments a counter in the lock's line
       and one in a line of its own, and releases the lock with
       ``amoswap.w.rl``. Then each hart adds 1 to a third counter 40 times
       with ``amoadd.d``. Every counter must reach 120. This is the case of
       review item R5.
     - lock free, three counters at 120
   * - ``mc_handoff``
     - 2
     - Hart 0 writes a four-line block for round r, then the flag r after
       ``fence w,w``. Hart 1 waits for the flag, reads and checks the block
       after ``fence r,r`` and answers with r after ``fence r,w``. Hart 0
       waits for the answer before the next round. 24 rounds.
     - flag, answer and hart 1's sum

Under the exclusive and simultaneous policies the second load of each pair in
``mc_deadlock`` can defer behind the first. Which fill a core receives first
decides whether the deadlock case of R3 is reached, so the program sweeps the
timing (see the last section).

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target
     - Result
   * - ``make mc-build``
     - Models of the large and small builds, three cores each, in
       ``build/mc/large`` and ``build/mc/small``.
   * - ``make mc-run MC_NAME=mc_lock MC_POLICY=off``
     - One run, with ``MC_CORE``, ``MC_SEED``, ``MC_LATENCY`` and extra
       plusargs in ``MC_ARGS``.
   * - ``make mc-suite``
     - The suite of ``make test``. One ``PASS`` or ``FAIL`` line per run and
       ``mc-suite: N passed, N failed``.

The suite runs every program on the large build under off (fixed latency,
seed 1), exclusive (random, seed 2) and simultaneous (random, seed 3), and on
the small build under off (random, seed 4) and exclusive (random, seed 5).
``mc_lock`` also runs on the large build under exclusive at fixed latency with
seed 2. There the three cores spin on the lock line in step, and each core's
younger epoch lost the line to the others' loads on every round while its
older epoch waited for the same line, until the LSU bounded those fails (design
document, "Speculative-read and alias bits"). Two more runs add snoops from
another agent: ``mc_lock`` under off (seed 6) and ``mc_handoff`` under
exclusive (seed 7), both at 20 per 1000 cycles. The self-test runs of the next
section follow. A run that cannot be built, has no
verdict, or does not finish within 600 s fails with that reason. Each log is
in ``build/mc/suite`` and ends with the verdict, for example::

   mln_mc: PASS mc_handoff build=large cores=2 policy=off latency=fixed seed=1 cycles=22488 retired=24685 drains=827 writebacks=149 grants=321 snoops=317 errors=0

A failing run also prints the core and the cycle of its first error::

   mln_mc: first error (core 0, cycle 11945): l2: core 0: snoop to 0080100200 not acknowledged after 10000 cycles

Self-test
~~~~~~~~~

The self-test runs ``mc_handoff`` on two cores of the large build five times
(policy off, random latency, seed 1), each time with one fault injected at
core 1's port (``+inject``). A self-test run passes when the program fails
with the check that should catch the fault. The five runs are part of
``mc-suite`` and can be run alone with ``make mc-selftest``. They rely on a
core that runs ``mc_handoff`` cleanly, so a core fault in that program also
fails them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Injected fault
     - Caught by
   * - ``writeback_data``: one bit of a write-back beat flipped
     - write-back data against the shared committed image
   * - ``double_ack``: a second acknowledge right after a real one
     - acknowledge count of the bus checker
   * - ``lost_ack``: one acknowledge removed
     - snoop acknowledge timeout
   * - ``stale_drain``: the data of one drain inverted
     - store order of the bus checker
   * - ``no_snoop``: unique fills served without snooping the holders
     - directory check at the grant

What the model leaves out
-------------------------

* Back-invalidations are drawn at random. The model keeps no L2 sets, so
  they do not follow the L2's own replacement, and a line is never taken
  back because another line of the same set was filled.
* Every L1D fill gets a unique copy, so two cores never share a data line.
* Each core has its own CLINT and ``mtime``, and no core can interrupt another.
* Reset in the middle of traffic is not run; the cores are reset once, together.
* Instruction results are not compared with a reference, only the programs'
  own checks and the final words.
* The epoch check follows the retire trace as the scoreboard reads it, and
  the physical address of a store is the one that the core's own record
  gives.
* ``mc_deadlock`` cannot force each core to own the line that the other wants
  at the moment both snoops arrive. It sweeps the timing and relies on the
  random latency to reach that order.
