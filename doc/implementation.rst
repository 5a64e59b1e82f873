Mullion-CPU implementation
==========================

The core is implemented on ASAP7 with the stock OpenROAD flow at 400 MHz
(2.5 ns), with one clock (``clk_i``) for the core and the AXI bus. Arrays of
4,096 bits or more are built from the platform's fakeram and fakeregfile
macros, and everything else is standard cells of the RVT library. The ten
units under ``mln_core`` keep their own hierarchy through synthesis, so that
cells, area and timing can be read per unit, and each unit is placed and
routed alone from one configuration (``syn/config.mk``) and one SDC
(``syn/constraints.sdc``).

One layout run takes a unit of up to about 40,000 cells. The MMU, the LSU and
the I-cache are larger, so they are laid out as sub-units, which also keep
their hierarchy in synthesis. The PMP checkers of the LSU and the I-cache
are instances of one module, so one layout of ``mln_pmp`` serves both; the
walker keeps its own checker inside its layout.

.. list-table:: Layout units
   :header-rows: 1
   :widths: 30 30 40

   * - ``PNR_UNIT``
     - Module
     - Instance in ``mln_core``
   * - ``fetch``, ``icache``, ``decode``, ``issue``, ``exu``,
       ``regstate_int``, ``lsu``, ``priv``, ``biu``
     - ``mln_<unit>``
     - ``u_<unit>``
   * - ``mmu_dtlb``, ``mmu_l2tlb``, ``mmu_walker``, ``mmu_walk_cache``
     - ``mln_mmu_dtlb`` and so on
     - ``u_mmu.u_dtlb``, ``u_mmu.u_l2tlb``, ``u_mmu.u_walker``,
       ``u_mmu.u_walk_cache``
   * - ``lsu_pipe``, ``lsu_sq``, ``lsu_sq_data``, ``lsu_mshr``,
       ``lsu_dcache``, ``lsu_marks``, ``lsu_seq``
     - ``mln_lsu_pipe`` and so on
     - ``u_lsu.u_pipe``, ``u_lsu.u_sq`` and so on
   * - ``pmp``
     - ``mln_pmp``
     - ``u_lsu.u_pmp``, ``u_icache.u_pmp``

Running synthesis
-----------------

``make synth`` runs the flow's synthesis stage (``synth`` target of
``$FLOW_HOME/Makefile``) with ``syn/config.mk`` and ``syn/constraints.sdc``,
writing into ``SYN_DIR`` (``build/syn`` unless given on the command line) on
``SYN_JOBS`` threads (2 by default). It then reads the netlist
(``results/asap7/mln_core/base/1_2_yosys.v``) into OpenSTA with the
slow-corner Liberty files and runs ``syn/report.tcl``. The make target fails
if synthesis fails, if a unit or sub-unit has no cells or no constrained
path, or if a section of the report is missing.

.. list-table:: Outputs in ``SYN_DIR``
   :header-rows: 1
   :widths: 35 65

   * - File
     - Contents
   * - ``mln_core_synth.txt``
     - Cells, flops, macros and area per unit, cells per MMU sub-unit, the
       macro list, a setup summary per unit, and the ten worst setup paths
       of every unit.
   * - ``mln_core_paths.txt``
     - The worst path of every unit in full, with fanout, capacitance and
       slew at each stage.
   * - ``results/asap7/mln_core/base/``
     - Netlist (``1_2_yosys.v``) and database (``1_synth.odb``).
   * - ``logs/``, ``reports/``
     - The flow's own synthesis log and Yosys statistics.

The settings that matter in ``syn/config.mk`` are these.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Variable
     - Value
     - Why
   * - ``DESIGN_NAME``
     - ``mln_core``, or ``mln_<unit>`` when ``MLN_UNIT`` is set
     - One configuration for the core and for every layout unit.
   * - ``VERILOG_FILES``
     - sources of ``rtl/mln_core.f``
     - One file list for lint, simulation, synthesis and layout.
   * - ``VERILOG_DEFINES``
     - ``SYNTHESIS``, ``MLN_ASAP7_MACROS``
     - The second selects the macro mapping in the RAM wrappers.
   * - ``VERILOG_TOP_PARAMS``
     - ``Build mln_pkg::BuildLarge`` for the core
     - ``MLN_BUILD=mln_pkg::BuildSmall`` on the make command line
       synthesizes the small build. A unit takes its default
       configuration, which is the large build.
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - Reads the packages and structs of the RTL as they are.
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Skips Yosys's generic ABC pass. The flow still maps to cells with ABC
       against the slow-corner libraries and the 2,500 ps clock.
   * - ``ABC_AREA``
     - 1
     - The speed script had not finished mapping the LSU after 35 minutes.
   * - ``SYNTH_KEEP_MODULES``
     - the ten units and the four MMU sub-units
     - Per-unit results and unit-by-unit layout. Logic is not optimized
       across these boundaries.
   * - ``ADDER_MAP_FILE``
     - empty
     - Keeps the parallel-prefix adders from synthesis.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - all 18 fakeram and fakeregfile macros
     - The wrappers may pick any of them.
   * - ``CORNER``, ``CORNERS``
     - ``WC``; ``WC BC``
     - Synthesis maps to the slow corner. The macros have one Liberty view,
       used at both corners.
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     - Also the halo assumed when the wrappers pick a macro.
   * - ``CORE_UTILIZATION``, ``CORE_ASPECT_RATIO``, ``CORE_MARGIN``
     - 40 %, 1, 2 um
     - Floorplan of a layout unit. The placement density is the platform's
       0.60.
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The macros have no GDS.

Layout
------

``make pnr PNR_UNIT=<unit>`` lays out one unit. It runs the flow's stages up
to and including ``route`` (synthesis of the unit alone, floorplan, I/O and
macro placement, global and detailed placement, clock tree, global and
detailed routing with the flow's timing repair after placement, clock tree
and global routing) in ``PNR_DIR`` (``build/pnr`` unless given), on
``NUM_CORES`` threads (2 by default). The flow's ``finish`` stage (fill and
GDS) is not run. ``syn/pnr_report.tcl`` then loads the routed database,
extracts parasitics with the platform's OpenRCX rules and writes
``mln_<unit>_pnr.txt`` with these sections.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Section
     - Contents
   * - ``Routing``
     - Instances, nets, signal nets with two or more pins and no wire, and
       the violation count of the last detailed-routing iteration.
   * - ``Timing per corner``
     - Worst and total negative setup and hold slack, and the failing
       endpoints, at the slow (``WC``) and fast (``BC``) corners.
   * - ``Worst setup path``, ``Worst hold path``
     - The worst path of each kind at each corner in full.
   * - ``Result``
     - ``pass`` only with no unrouted net, no routing violation and no
       negative setup or hold slack at either corner.

The make target fails when the flow fails, when a section is missing, when
the violation count cannot be read from the routing log, or when the result
is not ``pass``. A layout of 20,000 cells takes about 5 GB of memory in
detailed routing, so we run one layout or one synthesis at a time.

Layout of the bus interface
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr PNR_UNIT=biu NUM_CORES=2`` laid out ``mln_biu`` (18,452 cells after
synthesis, 54,256 instances after placement with buffers, tap and fill
cells). Every net is routed and the router reports no violation, but the unit
fails setup at the slow corner by 3 ps on one path from input to output,
``dc_fill_req_i`` to ``dc_fill_req_ready_o``. That path is combinational
through the BIU's read-request arbitration, and the SDC leaves it 500 ps
between the two port budgets. Hold is met at both corners.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Corner
     - Setup WNS (ps)
     - Setup TNS (ps)
     - Failing setup endpoints
     - Worst hold slack (ps)
   * - Slow (``WC``)
     - -3.3
     - -3.3
     - 1
     - 35.9
   * - Fast (``BC``)
     - 267.8
     - 0
     - 0
     - 36.4

The run took 3 hours 7 minutes on two threads, 2 hours 32 minutes of it in
detailed routing, which needed four iterations and peaked at 6.8 GB of
memory. Global routing took 22 minutes and everything before it 10 minutes.

That layout was of the earlier RTL. The L1D fill request now enters a
two-entry buffer in ``mln_biu`` whose ready is the negation of its full flag,
so ``dc_fill_req_ready_o`` comes from a flop and the path is gone. Two
entries let a request in every cycle while the read path takes one out, so
the throughput is unchanged; a fill waits one more cycle before AR. A
write-back whose line matches a buffered fill is held back like one behind
the AR register. The I-cache and uncached read requests still get their
ready from the arbitration in the same cycle.

``make synth-unit PNR_UNIT=biu`` on this revision gives 20,578 cells and
2,992 flops. The path from ``dc_fill_req_i`` to ``dc_fill_req_ready_o`` no
longer exists. The worst path is now the I-cache's, ``ic_fill_req_i`` to
``ic_fill_req_ready_o``, with 25 ps before placement, which the layout may
well eat as it did on the L1D path; the same buffer would remove it. The
next are ``dc_writeback_i`` to ``dc_writeback_ready_o`` (166 ps) and the AXI
response to ``dc_uncached_req_ready_o`` (177 ps). Flop-to-flop paths keep
1,795 ps. The layout has not been run again.

RAM macros
----------

Every RAM of the core sits behind ``mln_ram_1p`` (one port) or ``mln_ram_1r1w``
(one read and one write port). Without ``MLN_ASAP7_MACROS`` both hold their
behavioural model, which simulation and lint use. With it, an array of 4,096
bits or more is tiled from macros, and smaller arrays stay in flops. The flow
refuses any memory over 4,096 bits (``SYNTH_MEMORY_MAX_BITS``), so an array
that failed to map stops synthesis.

The wrapper picks one macro size per array. For every macro of the right port
type it counts the tiles needed (rows to cover the depth, columns to cover the
width) and takes the size whose tiles have the least total footprint, counting
the 2 um halo on every side. For example, the BTB (512 x 296) takes ten
``fakeram_256x64`` (two rows of five, 9.5 thousand um\ :sup:`2` with halo),
because four ``fakeram7_256x256`` would need 13.1 thousand. Rows are selected
by the upper address bits, only the addressed row sees chip enable, and the
spare columns of the last tile are written with zeros and never read.

Two things in the mapping are worth knowing:

* The macro output is valid only in the cycle after a read. The platform's
  model drives X in a cycle without chip enable, and a write changes the
  output. The wrapper therefore registers which row was read and keeps a copy
  of the read data (``rdata_hold_q``), so the output still holds until the next
  read, as in the model. This costs one flop per data bit of every mapped
  array.
* ``mln_ram_1r1w`` ties both macro clocks to ``clk_i`` and the write mask to
  all ones. It returns the old word when one address is read and written in
  the same cycle only if the macro reads before it writes, which is how a
  replacement register file must behave.

The bi-mode predictor keeps its three counter tables in two 1R1W RAMs of 64
rows of 64 bits. A choice RAM row holds eight table rows and a direction RAM
row holds four rows of each direction table side by side, so each RAM is
exactly 4,096 bits and maps to one ``fakeregfile_64x64``. Training reads the
RAM rows through the lookup port and writes them back whole in the next
cycle, which is why two trainings in a row that touch the same RAM row wait
one cycle.

The large build instantiates these arrays.

.. list-table::
   :header-rows: 1
   :widths: 36 14 10 22 8 10

   * - Instance
     - Depth x width
     - Bits
     - Mapped to
     - Tiles
     - Total
   * - ``u_fetch.u_predictor.u_btb.u_ram``
     - 512 x 296
     - 151,552
     - ``fakeram_256x64``
     - 2 x 5
     - 10
   * - ``u_fetch.u_predictor.u_bimode.u_choice``, ``u_direction``
     - 64 x 64
     - 4,096
     - ``fakeregfile_64x64``
     - 1 x 1
     - 2
   * - ``u_icache.gen_data[0..3].u_data``
     - 512 x 128
     - 65,536
     - ``fakeram_256x128``
     - 2 x 1
     - 8
   * - ``u_icache.u_tags``
     - 128 x 112
     - 14,336
     - ``fakeram7_128x64``
     - 1 x 2
     - 2
   * - ``u_lsu.u_dcache.g_way[0..3].g_bank[0..3].u_data_ram``
     - 256 x 64
     - 16,384
     - ``fakeram_256x64``
     - 1 x 1
     - 16
   * - ``u_lsu.u_dcache.u_tag_ram``
     - 128 x 112
     - 14,336
     - ``fakeram7_128x64``
     - 1 x 2
     - 2
   * - ``u_mmu.u_l2tlb.gen_way[0..3].u_ram``
     - 256 x 80
     - 20,480
     - ``fakeram7_256x32``
     - 1 x 3
     - 12
   * - ``u_lsu.u_mshr.u_buffer_even``, ``u_buffer_odd``
     - 16 x 128
     - 2,048
     - flops
     -
     -

That makes 52 macros, 50 of them one-port. The small build maps completely
too (52 macros).

Arrays in flops
~~~~~~~~~~~~~~~

These arrays of the front end, the MMU and the LSU stay in flops, each for
the reason given. An array that a RAM could hold is moved into one once it reaches 4,096
bits.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Array
     - Bits
     - Reason
   * - Return stack, ``u_fetch.u_ras.entry_q``
     - 16 x 40
     - F2 reads the top in the cycle the pointer moves, and a mispredict
       repair writes at another pointer in the same cycle. It is also far
       below a macro.
   * - Fetch queue, ``u_fetch.u_queue.entry_q``
     - 4 blocks
     - A shifting queue. The aligner reads two whole blocks every cycle.
   * - Training queue, ``u_fetch.u_predictor.queue_q``
     - 4 records
     - Four entries, read and written in the same cycle.
   * - I-cache valid bits, ``u_icache.valid_q``
     - 128 x 4
     - Cleared in one cycle by ``fence.i`` and read with the tags in F2.
   * - ITLB, ``u_icache.u_itlb``
     - 32 entries
     - Fully associative, every entry is compared in F1.
   * - DTLB, ``u_mmu.u_dtlb``
     - 32 entries
     - Fully associative, every entry is compared in E2, and flushes
       compare every entry too.
   * - Walk cache, ``u_mmu.u_walk_cache``
     - 8 entries
     - Fully associative.
   * - L2 TLB valid bits, ``u_mmu.u_l2tlb.valid_q``
     - 256 x 4
     - ``sfence.vma`` clears whole sets in one cycle. The global bits that
       used to sit beside them are gone: an ASID flush now clears every
       entry, which is allowed because a flush may drop more than it must.
   * - MSHR line buffers, ``u_lsu.u_mshr``
     - 2 x 16 x 128
     - 1R1W, but only 2,048 bits each.
   * - MSHR lines and states, ``u_lsu.u_mshr``
     - 8 entries
     - Every entry is compared with each lookup and each snoop.
   * - Store-queue addresses, masks and states, ``u_lsu.u_sq.entry_q``
     - 48 x 57
     - Every entry is compared with the load's word in the cycle of its
       search, a commit or fail changes the state of many entries at once,
       and the tail, the replay and the drain use three entries in one cycle.
   * - Store data, ``u_lsu.u_sq_data.data_q``
     - 48 x 64
     - 3,072 bits, written at the tail and by a replay and read for a
       forward and by the drain in one cycle: two write and two read ports.
   * - L1D valid, dirty and PLRU bits, ``u_lsu.u_dcache``
     - 128 x 4, 128 x 4, 128 x 3
     - Read with the tag row, and the valid bits are cleared in one cycle.
   * - Speculative-read and alias bits, ``u_lsu.u_marks.marks_q``
     - 128 x 4 x 4
     - A commit or fail clears an epoch's column in one cycle, two loads can
       set bits in one cycle, and the alias probe reads two sets at once.
   * - Register files, ``u_regstate_int``
     - 31 x 64
     - Many read and write ports, and copies take one cycle.

Checking the mapping
~~~~~~~~~~~~~~~~~~~~

``make unit-ram`` (part of ``make test``) runs every RAM shape of both builds
with ``MLN_ASAP7_MACROS`` defined, through both wrappers, against the same
wrappers without the mapping, on random traffic for 20,000 cycles and two
seeds. The shapes are read from Yosys's elaboration of ``mln_core`` for each
build, so a new array joins the test by itself. Eleven shapes are found at
present, from 8 x 128 to 512 x 296. A read of a word never written is not
compared, because its value is undefined in both models.

The macro models in ``dv/unit/ram`` follow the pins of the platform's LEF and
Liberty files and are named as the macros. A fakeram model writes when chip
enable and write enable are high and reads when chip enable alone is, and a
fakeregfile model reads the old word when one address is read and written in
the same cycle and honours the write mask. Both start with random contents
and put random data on their output in every cycle after one without a read,
so a wrapper that shows the macro output in the wrong cycle is caught. The
test also checks that every array of 4,096 bits or more was built from macro
models and no smaller one was.

Changes for timing and size
---------------------------

These RTL changes of the front end, the MMU and the interrupt inputs were made
for timing or size. None of them relaxes the clock.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Change
     - Effect
   * - Bi-mode tables in two ``fakeregfile_64x64``
     - Fetch loses 8,192 counter flops with their read and write multiplexers.
   * - Path history in fetch
     - Only a taken jump or branch shifts the global history, by the parity
       of its address bits [5:1] and target bits [5:1]. A block that falls
       through leaves it alone, so the block looked up behind it in the same
       cycle already sees the right history, and the history needs no bypass
       from F2 into the predictor index. Every instruction's record then holds
       the history in effect just before it, which a checkpoint can save and
       a repairing redirect restore.
   * - Start-of-instruction prefix in F2
     - The halfwords that begin an instruction are found with a three-level
       prefix instead of a chain through eight halfwords.
   * - Squash without the redirect
     - ``ic_squash_o`` no longer waits for the pipeline's redirect, which
       flushes the I-cache anyway, and no longer waits for the end of the
       predicted block to check for faults.
   * - Interrupt lines registered
     - ``irq_mtimer_i``, ``irq_msoft_i``, ``irq_mext_i`` and ``irq_sext_i``
       are registered in ``mln_priv_irq`` and so start no path into the trap
       logic. A pending interrupt is seen one cycle later.
       ``debug_req_i`` ends at ``mln_core`` and has no logic yet.
   * - L2 TLB request register
     - The RAM address, enables and write data of the L2 TLB come from flops,
       so the walker's state and the flush input no longer reach the macro
       pins in the cycle they change. A probe answers two cycles later
       instead of one, which adds a cycle to every walk that probes.
   * - L2 TLB global bits dropped
     - 1,024 flops fewer. An ASID flush clears the whole L2 TLB.
   * - Walk cache answers from flops
     - The walker and the walk cache are separate layout units, so the
       lookup no longer runs from one to the other and back in one cycle. The
       walker looks up while it probes the L2 TLB, so no cycle is lost.
   * - DTLB translation controls registered
     - ``satp``'s mode and ASID, the data privilege, SUM and MXR are
       registered on their way into the DTLB. They are a cycle behind the
       CSRs, which is safe because every write to them is serializing and a
       trap or return flushes the pipeline.

The path history changes the predictions. These are the cycle counts of the
fetch-heavy programs in the top-level testbench (large build, speculation
off, fixed latency, seed 1) before and after the changes above. The other
fetch programs we ran (``calls_deep``, ``fe_indirect_table``, ``fetch_loop``,
``fe_page_cross``, ``fe_straddle_fault``) and ``kernel_dep_add`` (IPC 1.947)
did not change by more than nine cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Program
     - Cycles before
     - Cycles after
     - Change
   * - ``branches``
     - 2,824
     - 2,833
     - +0.3 %
   * - ``fe_call_recursion``
     - 6,352
     - 6,434
     - +1.3 %
   * - ``fe_rvc_loops``
     - 2,410
     - 2,383
     - -1.1 %
   * - ``kernel_mispredict``
     - 246,326
     - 246,539
     - +0.1 %

Constraints
-----------

``syn/constraints.sdc`` is in the Liberty units of ASAP7 (ps and fF). It
serves the core and every layout unit.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk_i``
     - 2,500 ps
     - 400 MHz, core and bus.
   * - Input delay, every input but the clock
     - max 1,000 ps, min 100 ps
     - The L2, the AXI slave, the interrupt sources and, for a unit, the
       neighbouring units register their outputs on ``clk_i``. The minimum
       is their clock-to-output delay.
   * - Output delay, every output
     - max 1,000 ps, min -50 ps
     - The receiver gets the same share of the cycle, with a 50 ps hold
       requirement.
   * - Input drive, output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
     -
   * - False path from ``rst_ni``
     - ``mln_core`` only
     - At the core, reset is asserted asynchronously and released through
       the two-flop synchronizer. A unit gets the synchronizer's output on
       its ``rst_ni``, so there the port keeps its budget.
   * - False path to asynchronous set and reset pins
     - before placement
     - The synchronized reset is one unbuffered net to every flop until the
       reset tree is built. ``make pnr`` sets ``MLN_TIME_RESET``, which times
       these pins again.

A unit's port budget stands for the unit on the other side. A path that
crosses two units therefore shows twice, once in each unit's layout, and only
the synthesis of the whole core times it from flop to flop.

Synthesis of the front end and the MMU
--------------------------------------

``make synth-unit PNR_UNIT=<unit>`` synthesizes one layout unit alone with
the same configuration and SDC and times it at the slow corner before
placement, writing ``mln_<unit>_synth.txt`` into ``PNR_DIR/synth``. We ran it
on the units and sub-units of the front end and the MMU with the RTL of this
revision. Paths into and out of a unit are timed against the port budgets of
the SDC, so a path that runs through two units shows in both, each with a
budget of 1,000 ps for the other side.

Fetch is now under the 40,000 cells of one layout run. The MMU sub-units
add up to about 58,000 cells and each is well under the limit. The I-cache
is still over it. Much of it is the PMP checker on the fetch address, which
turns every PMP entry into an address range for every access: the walker,
which holds the same checker and little else, comes to over 20,000 cells.
Registering those ranges would save most of that logic, but the I-cache
would then have to hold fetch for a cycle after every PMP write, and that
change has not been made.

The paths between fetch and the I-cache close only in the whole core. The
I-cache needs about 860 ps from its F2 flops to ``fetch_rsp_o``, and fetch
about 950 ps from ``ic_rsp_i`` to ``ic_squash_o`` and about 1,270 ps from
``ic_rsp_i`` to its worst flop, so the loop through both units should keep
about 330 ps of slack before wire load. That figure is the sum of the two
unit reports, not a timing of the whole core.

.. list-table::
   :header-rows: 1
   :widths: 22 11 10 9 16 16 16

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst slack, flop to flop (ps)
     - Worst slack from an input (ps)
     - Worst slack to an output (ps)
   * - ``fetch``
     - 37,478
     - 3,438
     - 12
     - 952
     - -445
     - -445
   * - ``icache``
     - 48,911
     - 4,213
     - 10
     - 1,212
     - 139
     - 139
   * - ``mmu_dtlb``
     - 18,533
     - 2,797
     - 0
     - 1,551
     - 641
     - 604
   * - ``mmu_l2tlb``
     - 15,435
     - 1,543
     - 12
     - 1,239
     - 855
     - 774
   * - ``mmu_walker``
     - 20,587
     - 252
     - 0
     - 1,490
     - 93
     - 93
   * - ``mmu_walk_cache``
     - 3,836
     - 562
     - 0
     - 1,881
     - 927
     - 1,382

``fetch``
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 952
     - ``u_predictor.u_btb.u_ram.gen_macro.gen_row[1].gen_column[4].gen_fakeram_256x64.u_macro/rd_out[9]``
     - ``u_ras.entry_q[119]/D``
   * - 997
     - ``u_queue.head_fresh_q/QN``
     - ``u_queue.block0[138]/D``
   * - 998
     - ``u_queue.head_fresh_q/QN``
     - ``u_queue.fetch_insn_o[71]/D``
   * - 999
     - ``u_predictor.u_btb.u_ram.gen_macro.gen_row[1].gen_column[4].gen_fakeram_256x64.u_macro/rd_out[9]``
     - ``ic_req_pc_o[51]/D``
   * - 1,002
     - ``u_queue.head_fresh_q/QN``
     - ``u_queue.block1[207]/D``
   * - 1,003
     - ``u_queue.head_fresh_q/QN``
     - ``u_queue.entry_q[848]/D``
   * - 1,066
     - ``u_predictor.u_btb.u_ram.gen_macro.gen_row[1].gen_column[4].gen_fakeram_256x64.u_macro/rd_out[9]``
     - ``f2_valid_q/D``
   * - 1,127
     - ``u_queue.head_fresh_q/QN``
     - ``u_queue.count_o[2]/D``
   * - 1,127
     - ``u_predictor.u_btb.u_ram.gen_macro.gen_row[1].gen_column[4].gen_fakeram_256x64.u_macro/rd_out[9]``
     - ``carry_q/D``
   * - 1,131
     - ``u_predictor.u_btb.u_ram.gen_macro.gen_row[1].gen_column[4].gen_fakeram_256x64.u_macro/rd_out[9]``
     - ``stopped_q/D``

``icache``
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 1,212
     - ``u_itlb.entry_q[1047]/Q``
     - ``f2_pmp_allow_q/D``
   * - 1,212
     - ``u_itlb.entry_q[1047]/Q``
     - ``replay_pmp_allow_q[3]/D``
   * - 1,212
     - ``u_itlb.entry_q[1047]/Q``
     - ``scan_allow_q[0]/D``
   * - 1,372
     - ``f2_vaddr_q[6]/QN``
     - ``u_mshr.line_o[26]/D``
   * - 1,406
     - ``f2_vaddr_q[6]/QN``
     - ``u_mshr.state_q[3]/D``
   * - 1,412
     - ``f2_vaddr_q[6]/QN``
     - ``u_mshr.error_q[0]/D``
   * - 1,414
     - ``f2_vaddr_q[6]/QN``
     - ``u_mshr.set_o[10]/D``
   * - 1,414
     - ``f2_vaddr_q[6]/QN``
     - ``u_mshr.no_alloc_q[1]/D``
   * - 1,417
     - ``f2_vaddr_q[6]/QN``
     - ``u_mshr.has_data_o[0]/D``
   * - 1,466
     - ``f2_vaddr_q[6]/QN``
     - ``u_mshr.prefetch_q[1]/D``

``mmu_dtlb``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 1,551
     - ``asid_q[12]/QN``
     - ``walk_job_o[10]/D``
   * - 1,559
     - ``asid_q[12]/QN``
     - ``held_rsp_q[10]/D``
   * - 1,583
     - ``entry_q[228]/Q``
     - ``valid_q[22]/D``
   * - 1,594
     - ``entry_q[228]/Q``
     - ``entry_q[1809]/D``
   * - 1,610
     - ``vaddr_q[16]/QN``
     - ``held_rsp_q[17]/D``

``mmu_l2tlb``
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 1,239
     - ``request_set_q[4]/QN``
     - ``valid_q[401]/D``
   * - 1,752
     - ``request_set_q[3]/QN``
     - ``request_set_q[3]/D``
   * - 1,919
     - ``request_set_q[3]/QN``
     - ``gen_way[0].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_256x32.u_macro/addr_in[3]``
   * - 1,987
     - ``request_write_q/QN``
     - ``gen_way[0].u_ram.gen_macro.read_q/D``
   * - 2,010
     - ``valid_q[945]/QN``
     - ``request_q[1]/D``
   * - 2,024
     - ``request_write_q/QN``
     - ``gen_way[0].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_256x32.u_macro/we_in``
   * - 2,045
     - ``gen_way[2].u_ram.gen_macro.read_q/QN``
     - ``gen_way[2].u_ram.gen_macro.rdata_hold_q[17]/D``
   * - 2,076
     - ``hit_set_o[2]/QN``
     - ``hit_set_o[2]/D``
   * - 2,176
     - ``gen_way[3].u_ram.gen_macro.gen_row[0].gen_column[1].gen_fakeram7_256x32.u_macro/rd_out[19]``
     - ``gen_way[3].u_ram.gen_macro.rdata_hold_q[51]/D``
   * - 2,204
     - ``probe_q/QN``
     - ``hit_set_o[6]/D``

``mmu_walker``
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 1,490
     - ``level_q[1]/QN``
     - ``state_q[3]/D``
   * - 1,490
     - ``level_q[1]/QN``
     - ``result_access_fault_q/D``
   * - 1,837
     - ``state_q[1]/QN``
     - ``data_result_o[51]/D``
   * - 1,894
     - ``level_q[1]/QN``
     - ``ptw_req_o[10]/D``
   * - 1,942
     - ``job_q[6]/QN``
     - ``result_ad_needed_q/D``
   * - 1,949
     - ``state_q[1]/QN``
     - ``result_permitted_q/D``
   * - 1,970
     - ``ptw_req_o[26]/QN``
     - ``fill_needed_q/D``
   * - 1,973
     - ``level_q[1]/QN``
     - ``result_page_fault_q/D``
   * - 1,983
     - ``level_q[1]/QN``
     - ``table_ppn_q[27]/D``
   * - 1,984
     - ``ptw_req_o[26]/QN``
     - ``state_q[1]/D``

``mmu_walk_cache``
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 1,881
     - ``entry_q[191]/Q``
     - ``hit_ppn_o[26]/D``
   * - 1,917
     - ``entry_q[421]/Q``
     - ``hit_global_o/D``
   * - 1,947
     - ``valid_q[7]/QN``
     - ``entry_q[100]/D``
   * - 1,971
     - ``valid_q[6]/QN``
     - ``valid_q[2]/D``
   * - 2,027
     - ``entry_q[446]/Q``
     - ``hit_o/D``
   * - 2,084
     - ``entry_q[421]/Q``
     - ``hit_level_o[0]/D``
   * - 2,179
     - ``valid_q[6]/QN``
     - ``round_robin_q[2]/D``


Synthesis of the LSU and the I-cache
------------------------------------

``make synth-unit`` keeps the sub-units of the unit it synthesizes, and its
report then has a ``Cells per sub-unit`` section. We ran it on ``lsu`` and
``icache`` with the RTL of this revision (``SYN_JOBS=2``, one synthesis at a
time). The LSU took 38 minutes on a busy machine. The worst slack of a
sub-unit is that of any path that ends in it, including paths from the
unit's inputs, which get the SDC's port budget.

.. list-table:: ``make synth-unit PNR_UNIT=lsu``
   :header-rows: 1
   :widths: 22 14 12 10 16 26

   * - Sub-unit
     - Cells
     - Flops
     - Macros
     - Worst slack (ps)
     - Contents
   * - ``u_pipe``
     - 12,813
     - 1,245
     - 0
     - -709
     - E1 to E3, reservation, uncached port
   * - ``u_pmp``
     - 21,831
     - 0
     - 0
     - no endpoint
     - PMP check of the DTLB answer
   * - ``u_sq``
     - 26,107
     - 2,770
     - 0
     - 210
     - store-queue addresses, states and search
   * - ``u_sq_data``
     - 30,115
     - 3,072
     - 0
     - 333
     - store data
   * - ``u_mshr``
     - 26,900
     - 4,749
     - 0
     - 545
     - MSHRs and fill buffers
   * - ``u_dcache``
     - 24,556
     - 2,606
     - 18
     - -304
     - L1D arrays, arbiter, valid, dirty and PLRU bits
   * - ``u_marks``
     - 16,450
     - 2,048
     - 0
     - 622
     - speculative-read and alias bits
   * - ``u_seq``
     - 7,125
     - 756
     - 0
     - 311
     - line sequencer, write-back and snoop control
   * - top level
     - 5,009
     - not counted
     - 0
     - not counted
     - parked load, drain, walker port, late marks, fail merge

The whole LSU comes to 170,906 cells and 17,948 flops with its hierarchy
kept. With the store queue in one piece it had 54,110 cells, so its data moved
into ``mln_lsu_sq_data``, which takes the same writes and answers the forward
and the drain. Every sub-unit is now under 40,000 cells. The top level of the
LSU has no layout unit of its own yet, so ``make pnr PNR_UNIT=lsu`` still lays
out the whole LSU.

The worst flop-to-flop path, -396 ps, starts at the tag RAM's output, goes
through the hit compare of E3, which decides whether E3 searches the store
queue itself, and ends in the search result registers of E3 and of the parked
load. Keeping the hierarchy adds the sub-unit boundaries to it. The worst path
from an input, -1,102 ps, runs from ``spec_ctl_i`` (a fail) through the kill
of the E3 op to ``drain_o`` and ``lsu_rsp_o``, which gets 500 ps between its
two port budgets. Neither has been fixed.

.. list-table:: ``make synth-unit PNR_UNIT=icache``
   :header-rows: 1
   :widths: 22 14 12 10 16 26

   * - Sub-unit
     - Cells
     - Flops
     - Macros
     - Worst slack (ps)
     - Contents
   * - ``u_pmp``
     - 22,003
     - 0
     - 0
     - no endpoint
     - PMP check of the fetch address
   * - top level
     - 30,777
     - 4,213
     - 10
     - -235
     - everything else, ITLB included

The I-cache comes to 52,770 cells, and both parts are under 40,000. The
worst flop-to-flop path keeps 735 ps. The worst path from an input,
``fetch_pc_i`` through the PMP checker into ``f2_pmp_allow_q`` and the scan
and replay results, now misses by 235 ps; it had 139 ps to spare while the
checker was flattened into the I-cache, so the sub-unit boundary costs that
path about 370 ps before placement.

Synthesis of the whole core
---------------------------

The figures in this section come from ``make synth`` on the RTL before the
changes listed above, and the issue stage and the LSU were synthesized before
their rework for speculation. ``make synth`` has not been run on this
revision.

The large build synthesizes to 461,129 standard cells (49,584 of them
flops) and 50 macros. Cell area is 57,251 um\ :sup:`2` and macro area
34,398 um\ :sup:`2`. Areas are the Liberty cell areas, without placement
density or halos. The ``mln_core`` row holds the reset synchronizer and the
glue left at the top.

.. list-table::
   :header-rows: 1
   :widths: 22 14 12 10 21 21

   * - Unit
     - Cells
     - Flops
     - Macros
     - Cell area (um\ :sup:`2`)
     - Macro area (um\ :sup:`2`)
   * - ``u_fetch``
     - 79,704
     - 11,524
     - 10
     - 10,440
     - 6,880
   * - ``u_icache``
     - 47,891
     - 4,213
     - 10
     - 5,706
     - 11,696
   * - ``u_decode``
     - 5,909
     - 724
     - 0
     - 736
     - 0
   * - ``u_issue``
     - 27,065
     - 4,084
     - 0
     - 3,620
     - 0
   * - ``u_exu``
     - 40,413
     - 1,146
     - 0
     - 4,480
     - 0
   * - ``u_regstate_int``
     - 28,597
     - 1,984
     - 0
     - 3,333
     - 0
   * - ``u_lsu``
     - 122,573
     - 14,848
     - 18
     - 15,384
     - 11,696
   * - ``u_mmu``
     - 63,729
     - 5,986
     - 12
     - 7,884
     - 4,128
   * - ``u_priv``
     - 22,482
     - 2,161
     - 0
     - 2,733
     - 0
   * - ``u_biu``
     - 18,723
     - 2,912
     - 0
     - 2,496
     - 0
   * - ``mln_core``
     - 4,043
     - 2
     - 0
     - 438
     - 0
   * - Total
     - 461,129
     - 49,584
     - 50
     - 57,251
     - 34,398

Three units are over the 40,000 cells that one layout run can take: the LSU
(123 thousand), fetch (80 thousand) and the MMU (64 thousand), with the
I-cache and the integer execution unit close behind. Much of that is flops.
For example, fetch keeps its three bi-mode counter tables (8,192 bits together)
in flops, because each table is 4,096 bits or less.

Timing
~~~~~~

Setup is checked at the slow corner against the 2,500 ps clock, with ideal
clocks and no wire load, so these slacks are optimistic by the wire delay that
placement will add. An endpoint is a flop data pin or a macro input of the
unit (for ``mln_core``, the output ports). The summary counts every path into
the unit, from registers and from the inputs.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Endpoints
     - Failing
     - WNS (ps)
     - TNS (ps)
   * - ``u_fetch``
     - 14,820
     - 2,454
     - -437
     - -695,310
   * - ``u_icache``
     - 7,695
     - 2,675
     - -482
     - -1,067,644
   * - ``u_decode``
     - 2,172
     - 245
     - -47
     - -4,739
   * - ``u_issue``
     - 4,310
     - 49
     - -58
     - -996
   * - ``u_exu``
     - 1,174
     - 0
     - 0
     - 0
   * - ``u_regstate_int``
     - 1,984
     - 0
     - 0
     - 0
   * - ``u_lsu``
     - 33,840
     - 5,001
     - -509
     - -1,249,615
   * - ``u_mmu``
     - 11,654
     - 5,602
     - -896
     - -1,909,839
   * - ``u_priv``
     - 6,483
     - 889
     - -890
     - -434,238
   * - ``u_biu``
     - 4,640
     - 0
     - 0
     - 0
   * - ``mln_core``
     - 1,279
     - 757
     - -1,327
     - -367,660

Most failing endpoints sit behind one long cone. The worst path into fetch
starts at the PMP configuration flops (``u_priv/u_pmp.pmp_o``), runs through
37 cells of LSU logic, then through ``u_issue`` and ``u_decode`` into the fetch
queue (``u_queue.entry_q``). The worst paths into the MMU (the L2 TLB macro
inputs) and into the counters start at ``u_lsu/u_pipe.e3_valid_q`` and go through
``u_issue`` and ``u_priv`` in the same cycle. The interrupt inputs enter the
same cone without a register, so ``irq_sext_i`` reaches ``trace_o`` in one
cycle, and every one of the twenty worst input paths starts at it. The outputs
(``trace_o``) also fail from flops inside the core, because the trace leaves
the core without a register.

Worst paths per unit
~~~~~~~~~~~~~~~~~~~~

Each table lists the ten worst setup paths that start at a flop or macro and
end in the unit, one row per pair of buses (the bits of one bus share a row,
with the worst slack). A flop is named by its RTL register, with the
submodule path inside the unit joined by dots. The full timing of the worst
path of every unit is in ``build/syn/mln_core_paths.txt``.

``u_fetch``
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -65
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_fetch/u_queue.entry_q[923]/D``
   * - -58
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_fetch/u_queue.block1[9]/D``
   * - -49
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_fetch/u_queue.block0[128]/D``
   * - -48
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_fetch/u_queue.fetch_insn_o[74]/D``
   * - 61
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_fetch/u_queue.count_o[2]/D``
   * - 210
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_fetch/u_ras.entry_q[319]/D``
   * - 246
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_fetch/u_queue.head_position_q[1]/D``
   * - 280
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_fetch/u_predictor.queue_q[42]/D``

``u_icache``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 192
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_icache/u_itlb.entry_q[2035]/D``
   * - 209
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_icache/u_itlb.valid_q[5]/D``

``u_decode``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 326
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_decode/issue_uop_o[580]/D``

``u_issue``
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 474
     - ``u_lsu/u_pipe.e3_vaddr_q[0]/QN``
     - ``u_issue/w_payload_q[0][61]/D``
   * - 615
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_issue/u_retire.next_pc_q[59]/D``
   * - 651
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_issue/u_scoreboard.rd_o[0]/D``
   * - 651
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_issue/u_scoreboard.rd_write_q/D``
   * - 665
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_issue/u_scoreboard.outstanding_o/D``
   * - 674
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_issue/w_payload_q[0][22]/D``
   * - 683
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_issue/u_scoreboard.retired_q/D``
   * - 689
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_issue/exu_e1_entry_o[844]/D``
   * - 692
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_issue/w_payload_q[0][1118]/D``
   * - 692
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_issue/e2_payload_q[0][1300]/D``

``u_exu``
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 420
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_exu/u_divider.divisor_q[10]/D``
   * - 478
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_exu/u_divider.dividend_q[6]/D``
   * - 547
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_exu/u_divider.op_q[0]/D``
   * - 547
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_exu/u_divider.tag_o[0]/D``
   * - 568
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_exu/u_divider.word_q/D``
   * - 604
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_exu/u_divider.state_q[0]/D``
   * - 725
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_exu/u_multiplier.stage1_rows_q[839]/D``
   * - 770
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_exu/u_multiplier.stage1_word_q/D``
   * - 801
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_exu/u_multiplier.stage1_op_q[0]/D``
   * - 811
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_exu/u_multiplier.high_sum_q[60]/D``

``u_regstate_int``
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 856
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_regstate_int/registers_q[0][427]/D``

``u_lsu``
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -11
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_lsu/u_pipe.e3_forward_q[6]/D``
   * - 7
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_lsu/u_dcache.g_way[0].g_bank[0].u_data_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram_256x64.u_macro/addr_in[1]``
   * - 7
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_lsu/u_dcache.u_tag_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_128x64.u_macro/addr_in[0]``
   * - 14
     - ``u_priv/u_pmp.pmp_o[229]/QN``
     - ``u_lsu/u_dcache.g_way[0].g_bank[0].u_data_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram_256x64.u_macro/we_in``
   * - 19
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_lsu/u_dcache.plru_q[233]/D``
   * - 109
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_lsu/u_pipe.sq_forward_index_o[3]/D``
   * - 164
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_lsu/u_dcache.g_way[0].g_bank[0].u_data_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram_256x64.u_macro/wd_in[63]``
   * - 178
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_lsu/u_dcache.dirty_q[465]/D``
   * - 293
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_lsu/u_sq.entry_q[1833]/D``
   * - 314
     - ``u_priv/u_pmp.pmp_o[190]/QN``
     - ``u_lsu/u_dcache.g_way[3].g_bank[2].u_data_ram.gen_macro.read_q/D``

``u_mmu``
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -222
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_mmu/u_l2tlb.gen_way[0].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_256x32.u_macro/addr_in[1]``
   * - 58
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_mmu/u_l2tlb.gen_way[0].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_256x32.u_macro/ce_in``
   * - 234
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_mmu/u_l2tlb.gen_way[0].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_256x32.u_macro/we_in``
   * - 264
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_mmu/u_dtlb.entry_q[2343]/D``
   * - 292
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_mmu/u_dtlb.valid_q[12]/D``
   * - 297
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_mmu/u_l2tlb.valid_q[177]/D``
   * - 299
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_mmu/u_walk_cache.valid_q[7]/D``
   * - 300
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_mmu/u_l2tlb.global_q[0]/D``
   * - 310
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_mmu/u_walker.table_ppn_q[23]/D``
   * - 312
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_mmu/u_walk_cache.entry_q[497]/D``

``u_priv``
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -217
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_priv/u_counters.counter_view[511]/D``
   * - 584
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_priv/u_status.mepc_q[34]/D``
   * - 608
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_priv/u_status.sepc_q[2]/D``
   * - 608
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_priv/u_status.scause_q[13]/D``
   * - 623
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_priv/u_status.mtval_q[15]/D``
   * - 624
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_priv/u_status.stval_q[46]/D``
   * - 657
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_priv/u_status.status_q[6]/D``
   * - 659
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_priv/u_status.mcause_q[35]/D``
   * - 694
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_priv/u_status.global_sie_o/D``
   * - 706
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``u_priv/u_status.global_mie_o/D``

``u_biu``
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 1,076
     - ``u_lsu/u_seq.evict_line_o[2]/QN``
     - ``u_biu/u_read.id_slot_q[43]/D``
   * - 1,088
     - ``u_lsu/u_seq.evict_line_o[2]/QN``
     - ``u_biu/u_read.ar_o[0]/D``
   * - 1,115
     - ``u_lsu/u_seq.evict_line_o[2]/QN``
     - ``u_biu/u_read.prefer_icache_q/D``
   * - 1,125
     - ``u_lsu/u_seq.evict_line_o[2]/QN``
     - ``u_biu/u_read.id_busy_q[2]/D``
   * - 1,170
     - ``u_lsu/u_seq.evict_line_o[2]/QN``
     - ``u_biu/u_read.ar_valid_o/D``
   * - 1,743
     - ``u_lsu/u_seq.evict_line_o[22]/QN``
     - ``u_biu/u_write.wb_line_o[30]/D``
   * - 1,750
     - ``u_lsu/u_seq.evict_line_o[22]/QN``
     - ``u_biu/u_write.entry_data_q[519]/D``
   * - 1,751
     - ``u_lsu/u_seq.evict_line_o[22]/QN``
     - ``u_biu/u_write.next_entry[1]/D``
   * - 1,751
     - ``u_lsu/u_seq.evict_line_o[22]/QN``
     - ``u_biu/u_write.order_q[2]/D``
   * - 1,757
     - ``u_lsu/u_seq.evict_line_o[22]/QN``
     - ``u_biu/u_write.order_count_q[0]/D``

``mln_core``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -654
     - ``u_lsu/u_pipe.e3_valid_q/QN``
     - ``trace_o[70]``
   * - 1,223
     - ``u_priv/u_status.priv_o[1]/QN``
     - ``trace_o[482]``
   * - 1,265
     - ``u_biu/u_snoop.state_q[0]/QN``
     - ``snoop_ready_o``
   * - 1,279
     - ``u_issue/u_scoreboard.rd_o[3]/QN``
     - ``trace_o[187]``
   * - 1,306
     - ``u_biu/u_read.ar_o[4]/QN``
     - ``axi_req_o[14]``
   * - 1,306
     - ``u_biu/u_write.aw_o[14]/QN``
     - ``axi_req_o[220]``
   * - 1,331
     - ``u_issue/u_trace.seq_q[7]/QN``
     - ``trace_o[586]``
   * - 1,333
     - ``u_biu/u_read.r_ready_o/QN``
     - ``axi_req_o[0]``
   * - 1,346
     - ``u_biu/u_write.aw_valid_o/QN``
     - ``axi_req_o[281]``
   * - 1,347
     - ``u_biu/u_write.w_valid_o/QN``
     - ``axi_req_o[214]``

Paths from the inputs
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -1,327
     - ``irq_sext_i``
     - ``trace_o[70]``
   * - -896
     - ``irq_sext_i``
     - ``u_mmu/u_l2tlb.gen_way[0].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_256x32.u_macro/addr_in[1]``
   * - -890
     - ``irq_sext_i``
     - ``u_priv/u_counters.counter_view[511]/D``
   * - -615
     - ``irq_sext_i``
     - ``u_mmu/u_l2tlb.gen_way[0].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_256x32.u_macro/ce_in``
   * - -509
     - ``irq_sext_i``
     - ``u_lsu/u_dcache.g_way[0].g_bank[0].u_data_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram_256x64.u_macro/wd_in[63]``
   * - -482
     - ``irq_sext_i``
     - ``u_icache/u_itlb.entry_q[2035]/D``
   * - -465
     - ``irq_sext_i``
     - ``u_icache/u_itlb.valid_q[5]/D``
   * - -439
     - ``irq_sext_i``
     - ``u_mmu/u_l2tlb.gen_way[0].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_256x32.u_macro/we_in``
   * - -437
     - ``irq_sext_i``
     - ``u_fetch/u_queue.entry_q[923]/D``
   * - -430
     - ``irq_sext_i``
     - ``u_fetch/u_queue.block1[9]/D``
   * - -421
     - ``irq_sext_i``
     - ``u_fetch/u_queue.block0[128]/D``
   * - -420
     - ``irq_sext_i``
     - ``u_fetch/u_queue.fetch_insn_o[74]/D``
   * - -410
     - ``irq_sext_i``
     - ``u_mmu/u_dtlb.entry_q[2343]/D``

What was not run
----------------

Only ``mln_biu`` has been laid out, before its fill request buffer, and that
layout did not pass; it has not been run again. The other units, the MMU,
LSU and I-cache sub-units and the small build have not been placed and
routed. ``make synth`` of the whole
core has not been run on this revision, because the layout held the machine's
one slot for a memory-hungry job until the end, so no flop-to-flop path that
crosses units has been timed since the changes above. The flow's ``finish``
stage, DRC and LVS in KLayout, and a gate-level simulation of any netlist
have not been run.
