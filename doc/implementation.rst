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

One layout run takes a unit of up to about 40,000 cells. The MMU, the LSU,
the I-cache, the FPU, the issue stage and the integer execution unit are
larger, so they are laid out as sub-units, which also keep their hierarchy in
synthesis. The two register states are split into a control part and four bit
slices each (see Synthesis of the register state). The PMP checkers of the LSU
and the I-cache are instances of one module, so one layout of ``mln_pmp``
serves both; the walker keeps its own checker inside its layout.

What a split unit holds outside its sub-units is its top level. It is laid out
as ``<unit>_top``, which synthesizes ``mln_<unit>`` with its sub-units as black
boxes (``SYNTH_BLACKBOXES``) and places them as macros, from abstracts that
``make abstract`` writes from each sub-unit's routed layout. Every split
unit has one: ``icache_top``, ``issue_top``, ``exu_top``, ``fpu_top``,
``lsu_top`` and ``mmu_top``.

A unit laid out alone takes its module's default parameters, which are those
of the large build. Where the core gives an instance other values, the unit
gets them from ``mln_params_<unit>`` in ``syn/config.mk`` as top-level
parameters (``VERILOG_TOP_PARAMS``). The FP register state and its parts get
three read ports, one write port and no zero register that way, and the
divider gets the 5-bit tag of the integer execution unit. The four slices of
one register state are alike, so one layout of ``regstate_int_slice`` or
``regstate_fp_slice`` serves all four.

.. list-table:: Layout units
   :header-rows: 1
   :widths: 30 30 40

   * - ``PNR_UNIT``
     - Module
     - Instance in ``mln_core``
   * - ``fetch``, ``icache``, ``decode``, ``issue``, ``exu``,
       ``regstate_int``, ``regstate_fp``, ``spec``, ``lsu``, ``priv``,
       ``biu``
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
   * - ``fpu_fma_front``, ``fpu_fma_back``, ``fpu_divsqrt``, ``fpu_to_int``
     - ``mln_fpu_fma_front`` and so on
     - ``u_fpu.u_fma_front`` and so on
   * - ``issue_fp``, ``issue_retire``, ``issue_operands``
     - ``mln_issue_fp`` and so on
     - ``u_issue.u_fp``, ``u_issue.u_retire``, ``u_issue.u_operands``
   * - ``exu_multiplier``, ``exu_divider``
     - ``mln_multiplier``, ``mln_divider``
     - ``u_exu.u_multiplier``, ``u_exu.u_divider``
   * - ``regstate_int_control``, ``regstate_fp_control``
     - ``mln_regstate_control``
     - ``u_regstate_int.u_regstate.u_control``, and the same in
       ``u_regstate_fp``
   * - ``regstate_int_slice``, ``regstate_fp_slice``
     - ``mln_regstate_slice``
     - ``u_regstate_int.u_regstate.gen_slice[0..3].u_slice``, and the same
       in ``u_regstate_fp``
   * - ``icache_top``, ``issue_top``, ``exu_top``, ``fpu_top``,
       ``lsu_top``, ``mmu_top``
     - ``mln_<unit>``
     - ``u_<unit>``, without its sub-units

``make synth-unit`` gives these top levels, with their sub-units as black
boxes. The slack columns are the worst of each section of the report, at the
slow corner before placement.

.. list-table::
   :header-rows: 1
   :widths: 18 11 9 9 10 15 14 14

   * - Unit
     - Cells
     - Flops
     - Macros
     - Black boxes
     - Flop to flop (ps)
     - From inputs (ps)
     - To outputs (ps)
   * - ``icache_top``
     - 34,646
     - 4,982
     - 10
     - 1
     - 1,604
     - 134
     - 134
   * - ``issue_top``
     - 35,032
     - 6,207
     - 0
     - 3
     - 1,675
     - -198
     - -198
   * - ``exu_top``
     - 14,798
     - 0
     - 0
     - 2
     - no flop
     - -564
     - -564
   * - ``fpu_top``
     - 2,875
     - 292
     - 0
     - 4
     - 2,152
     - 452
     - 452
   * - ``lsu_top``
     - 5,009
     - 702
     - 0
     - 8
     - 1,806
     - 890
     - 1,086
   * - ``mmu_top``
     - 135
     - 0
     - 0
     - 4
     - no flop
     - no path
     - no path

The MMU's top level only connects its four sub-units. Its 135 cells lie
between the ports and the black boxes, so it has no timed path. Paths into and out of a black box are not timed,
because a black box has no timing model in synthesis. The negative figures of
``issue_top`` and ``exu_top`` are discussed in Synthesis of the issue stage
and the integer execution unit.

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
     - Cells, flops, macros and area per unit, cells per sub-unit and per
       top level of a split unit, the macro list, a setup summary per unit, and the ten worst setup paths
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
     - ``mln_core``, or the module of the layout unit when ``MLN_UNIT`` is
       set (``mln_<unit>`` unless ``mln_design_<unit>`` names another)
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
       configuration, which is the large build, and the parameters in
       ``mln_params_<unit>``.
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
     - the units and their layout sub-units (``MLN_SUBUNITS``)
     - Per-unit results and unit-by-unit layout. Logic is not optimized
       across these boundaries. A unit synthesized alone keeps its own
       sub-units.
   * - ``SYNTH_BLACKBOXES``, ``SYNTH_CANONICALIZE_TCL``
     - the sub-units of a split unit, and ``syn/blackbox.tcl``, for
       ``<unit>_top`` only
     - The top level is synthesized without its sub-units. The script
       removes the parameters of the black-box instances, because the
       netlist readers of OpenSTA and OpenROAD reject a parameter list on
       a cell.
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
   * - ``Clock latency``
     - The least and greatest latency from the clock port to the unit's
       flops at each corner, whose spread the port budgets do not see.
   * - ``Worst setup path``, ``Worst hold path``
     - The worst path of each kind at each corner in full.
   * - ``Result``
     - ``pass`` only with no unrouted net, no routing violation and no
       negative setup or hold slack at either corner.

The make target fails when the flow fails, when a section is missing, when
the violation count cannot be read from the routing log, or when the result
is not ``pass``. A layout of 20,000 cells takes about 5 GB of memory in
detailed routing, so we run one layout or one synthesis at a time.

The top level of a split unit (``lsu_top``, ``issue_top``, ``exu_top``) is
laid out after its sub-units. ``make abstract PNR_UNIT=<sub-unit>`` runs the
flow's ``do-generate_abstract`` on the routed database of a sub-unit in the
same ``PNR_DIR`` and writes its LEF and a Liberty timing model per corner.
``make pnr`` on the top level then adds these to ``ADDITIONAL_LEFS``,
``WC_LIB_FILES`` and ``BC_LIB_FILES`` and places the sub-units as macros. It
stops before the flow starts if an abstract is missing. No top level has been
laid out yet, so this path through the flow has not been run.

Fill buffers of the bus interface
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fill requests of both caches enter two-entry buffers in ``mln_biu``
whose ready is the negation of the full flag, so ``dc_fill_req_ready_o`` and
``ic_fill_req_ready_o`` come from flops and no path runs from a request to
its ready. Two entries let a request in every cycle while the read path takes
one out, so the throughput is that of a single register, and a fill waits one
more cycle before AR. A write-back whose line matches a fill in either buffer
is held back like one behind the AR register. Uncached read requests still
get their ready from the arbitration in the same cycle, and
``dc_writeback_i`` to ``dc_writeback_ready_o`` stays combinational through
the line compares against the AR register and both fill buffers. The BIU's
layout is in Layout results.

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
   * - Register files, ``u_regstate_int``, ``u_regstate_fp``
     - 4 x 31 x 64, 4 x 32 x 64
     - A take, commit or restore copies a whole file in one cycle, so every
       register of the source is read and every register of the destination
       written at once. No macro has those ports. The small build has three
       files on each side.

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
   * - Input and output delay, core ports
     - max 1,000 ps
     - The L2, the AXI slave and the interrupt sources register their side
       of every core port on ``clk_i`` and take 1,000 ps of the cycle.
   * - Input and output delay, unit ports
     - max from ``syn/unit_budgets.tcl``
     - A boundary point ``b`` per port bit, an input delay of ``b`` and an
       output delay of ``T - b``, both from the clock at the unit's
       reference pin, so that the driver's and the receiver's shares of a
       boundary add up to at most 2,500 ps (see Port budgets of the units).
   * - Hold, every port
     - input min 20 ps, output min -20 ps
     - One value on both sides of a boundary, from the reference pin in a
       unit and from the clock port in the core.
   * - Input drive, output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
     -
   * - False path from the static inputs
     - ``boot_addr_i``, ``boot_pc_i``, ``dm_halt_addr_i``,
       ``dm_exception_addr_i``, ``hart_id_i``
     - The integrator ties them off, and the interface requires them to be
       stable while the core is out of reset, so no path from them changes
       in operation. ``boot_pc_i`` is the boot address as fetch and the
       issue stage get it when laid out alone.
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

Port budgets of the units
~~~~~~~~~~~~~~~~~~~~~~~~~

A fixed share per port does not add up. With 1,000 ps on each side, the
driving unit may spend 1,500 ps from its flop to the port and the receiver
another 1,500 ps from the port to its flop, and a unit with no flop on the
path (``issue_operands``, or the BIU from ``dc_writeback_i`` to
``dc_writeback_ready_o``) would get a third share on top. So we take the
budgets from the whole-core netlist instead. ``make budgets`` reads the
netlist that ``make synth`` wrote in ``SYN_DIR`` with the core's SDC and runs
``syn/budgets.tcl``. For every bit of every port of every layout-unit
instance it takes the latest arrival ``a`` at the net's driver and the
earliest required time ``r`` over the loads on the far side of the pin, and
places the boundary point at

   b = a x T / (a + T - r), with T = 2,500 ps,

so that the cycle is split in proportion to the delay on each side, and every
unit on a path gets the same scale of its own delay. The point is the time
after the flops' clock edge at which the driver hands the bit over, so the
driver gets ``b`` from its flops to the port and the receiver ``T - b`` from
the port to its flops.

Each bit has its own point, so an early field of a packed struct or bus
keeps the time that its own paths need and is not held to the latest bit of
the port. Some rules keep the two shares of a boundary within the period.

* Points are kept on a 25 ps grid, an input's rounded up and an output's
  rounded down, which keeps the order of the two points of a boundary.
* A unit with several instances (``pmp``, the register-state slices) takes,
  per bit, the latest point of an input and the earliest of an output over
  them, and ``<unit>_top`` takes the ports of ``<unit>``.
* A point is clamped to between 250 ps and 2,250 ps, because layout adds a
  port buffer and wire to every port path that synthesis does not see.
* A core port is a fixed point. An input driven by one gets the core's
  1,000 ps, and an output that drives one gets at most 1,500 ps.
* Where one side of a bit has no timed path in the core, the other side
  keeps the time it needs there, because the unit synthesized alone may
  still have a path on the untimed side. An output that no timed path
  leaves gets the latest point. An input whose loads no timed path leaves
  gets its arrival, raised to its driver's output point where other loads
  of the net placed that later. ``issue_fp`` alone, for example, has a path
  from ``e2_i[1684]`` to ``fpu_div_flush_o``, where the bit's load in the
  core's netlist has no timed path, and ``issue`` drives bits of
  ``exu_issue_entry_o`` that the execution unit does not use. A bit from an
  untimed driver is placed at ``min(r, T / 2)``, and a bit with no timed
  path on either side in any instance gets half the cycle.

The script checks every boundary bit between two units that do not contain
each other and stops if the receiver's point is earlier than the driver's.
On the synthesis of revision c72dea1 (``make synth``, 795,296 cells) it
checked 39,082 boundary bits. Two output bits wired back to an input of
their own unit are counted and not checked. The file lists a scalar port's
point, and a bus port's runs of bits with one point as ``msb:lsb point``.

``constraints.sdc`` gives an input the input delay ``b`` and an output the
output delay ``T - b``. Both count from the clock at one flop of the unit,
the reference pin (``-reference_pin`` on the clock pin of the first flip-flop
by name). Before the clock tree is built that clock is ideal. After it, the
port budgets move with the unit's own insertion delay at each corner, as they
would in the core, where the units on both sides of a boundary hang from one
balanced tree. In the layout of the walk cache (``make pnr
PNR_UNIT=mmu_walk_cache``) the clock reached the flops after 125 to 151 ps at
the slow corner and 64 to 76 ps at the fast one, so no single latency would
fit both corners. A unit without flops (``pmp``, which has no clock port)
counts from the ideal clock edge. Two examples from ``syn/unit_budgets.tcl``
follow.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Path
     - Driver's point (ps)
     - Receiver's point (ps)
     - Shares of the units (ps)
   * - ``lsu_seq`` ``writeback_valid_o`` to BIU ``dc_writeback_valid_i``,
       through the BIU to ``dc_writeback_ready_o`` and back to
       ``lsu_seq`` ``writeback_ready_i``
     - 950, then 2,200
     - 975, then 2,225
     - 950 + 1,225 + 275
   * - BIU ``ic_fill_beat_valid_o`` (a flop) to the I-cache's
       ``fill_beat_valid_i``
     - 250
     - 250
     - 250 + 2,250

The BIU's share in the first row is what is left between its input point and
its output point (2,200 - 975 ps). The shares add up to 2,450 ps, and the
grid takes the other 50 ps. In the second row the BIU's output delay is
2,250 ps, which leaves the flop's clock-to-output and the port buffer 250 ps.

The file ``syn/unit_budgets.tcl`` is generated and committed, and names the
revision whose netlist it came from. ``constraints.sdc`` sources it (from
``MLN_BUDGETS``, which ``syn/config.mk`` sets, because the flow reads a copy
of the SDC in its results folder) whenever ``MLN_UNIT`` is set, and stops
with an error for a unit that is not in the file, a port bit of the unit
without a point, or a point for a port bit that the unit does not have. A
change of a unit's ports therefore needs ``make synth`` and ``make budgets``
again. The budgets follow the netlist they came from, so a path that fails in
the whole core (as some do on c72dea1, see "Timing at 400 MHz for the whole
core" in the known issues) fails in its units too, each by its share.

Hold uses one margin on both sides of every boundary, counted from the same
reference pin. A driver holds every output for 20 ps after its clock, which
its flops give by their clock-to-output time alone, and a receiver assumes
no input changes before then. If both units meet their hold budgets, the
boundary meets hold as long as the clock reaches the flops of the two units
within what each side keeps over its budget. The skew between units is left
to the clock tree of the chip, which has not been built.

The ``make synth-unit`` figures in the synthesis sections below were taken
under the earlier fixed budgets of 1,000 ps on each side of every port,
where an input-to-output path got 500 ps, except those of "Unit timing under
the port budgets".

Unit timing under the port budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-unit PNR_UNIT=<unit>`` on all 42 layout units of revision
597aad0, whose ``syn/unit_budgets.tcl`` was generated from the whole-core
netlist of c72dea1, gives the table below. Flop-to-flop paths meet in every
unit, with at least 70.4 ps (``issue``). 21 units miss from their inputs or
to their outputs, by up to -304.2 ps (22 units and -329.2 ps under the
budgets of c8ff7e6). Five units whose RTL did not change lost 8 to 25 ps on
such a path, because a boundary point moved by a grid step or more with the
new netlist: ``spec``, ``fpu_top``, ``regstate_int``, ``regstate_int_slice``
and ``regstate_fp_control``. The misses are of three kinds.

* Paths that fail in the whole core fail in their units by their share. The
  worst paths of the multiply-add front (-146.2 ps), decode (-50.4 ps) and
  the FP register state (-92.4 ps) end in the same registers as the worst
  paths of those units in the core's netlist (-180.4 ps, -176.3 ps and
  -165.8 ps), which are the partial products, ``issue_uop_o`` and the
  checkpoint copies. Speculation control has one too, from
  ``replay_take_i`` into ``skid_entry_q[77]`` of the first deferred queue
  (-24.7 ps, -95.2 ps in the core).
* A path from input to output can get less than it needs where the unit
  synthesized alone has a path that the core's netlist does not time the
  same way. The budgets place ``fpu_div_flush_o`` of ``issue_fp`` at
  1,350 ps, before ``rd_write_i[1]`` at 1,450 ps, so the core has no timed
  path between the two, but the unit alone does (-304.2 ps). The read ports
  of the register-state slices (-134.3 ps FP, -58.3 ps integer) are paths
  of this kind too, between an address point and a data point that other
  paths placed.
* The 2,250 ps clamp takes time from a path through a unit near the end of
  the cycle. ``debug_entry_i`` to ``trace_retire_o[461]`` of ``issue`` gets
  75 ps between its points (2,175 and 2,250 ps) and needs 277.6 ps in the
  unit alone (-202.6 ps). In speculation control both points of
  ``branch_fail_i[11]`` to ``fail_redirect_o[11]`` lie at 2,250 ps, so that
  path gets no time at all (-114.4 ps).

The LSU has no path from an input to ``lsu_irrevocable_o``, which comes
from flops of the LSU alone (design document, "MMU and privilege").
``lsu_top`` meets by 208.5 ps from its inputs (``park_release_i``
to ``u_park.data_q[57]``) and by 12.4 ps to its outputs
(``u_park.state_q[1]`` to ``park_o[138]``), and ``lsu_irrevocable_o`` has
23.6 ps from ``u_ptw.state_q[0]``. The whole ``lsu`` meets by 140.9 ps from
its inputs (``sq_retire_i[1]`` to ``u_sq/data_write_index_o[4]``) and by
1.1 ps to its outputs, on ``lsu_irrevocable_o`` from the E3 valid flop
``u_pipe/e3_valid_q``. Under the budgets of c8ff7e6 ``lsu_top`` had missed
by -1,693.0 ps on a path from ``ptw_req_i[128]`` to that output, which the
RTL no longer has. This is also the first ``make synth-unit PNR_UNIT=lsu``
with the store drain's read of the entry behind the head and the late
queue's spill, and every flop-to-flop path of ``lsu`` meets.

.. list-table::
   :header-rows: 1
   :widths: 18 9 11 11 11 40

   * - Unit
     - Cells
     - Flop to flop (ps)
     - From inputs (ps)
     - To outputs (ps)
     - Worst failing path
   * - ``fetch``
     - 39,062
     - 937.2
     - 62.3
     - 62.3
     -
   * - ``icache``
     - 56,503
     - 1242.6
     - 68.9
     - 106.7
     -
   * - ``icache_top``
     - 34,646
     - 1603.9
     - 96.5
     - 87.9
     -
   * - ``pmp``
     - 22,157
     - none
     - 61.9
     - 61.9
     -
   * - ``decode``
     - 11,923
     - 1907.6
     - -50.4
     - -27.5
     - ``issue_take_i[0]`` to ``issue_uop_o[164]/D``
   * - ``issue``
     - 55,562
     - 70.4
     - -202.6
     - -202.6
     - ``debug_entry_i`` to ``trace_retire_o[461]``
   * - ``issue_top``
     - 33,974
     - 1740.5
     - -202.6
     - -202.6
     - ``debug_entry_i`` to ``trace_retire_o[461]``
   * - ``issue_fp``
     - 6,054
     - 1848.7
     - -304.2
     - -304.2
     - ``rd_write_i[1]`` to ``fpu_div_flush_o``
   * - ``issue_retire``
     - 7,720
     - 1838.7
     - -154.6
     - -154.6
     - ``w_i[1911]`` to ``csr_req_o[0]``
   * - ``issue_operands``
     - 7,572
     - none
     - -40.8
     - -40.8
     - ``div_completing_i`` to ``fpu_ready_o[1]``
   * - ``exu``
     - 51,004
     - 1222.6
     - 37.5
     - 112.5
     -
   * - ``exu_top``
     - 22,177
     - 1238.5
     - 81.0
     - 262.9
     -
   * - ``exu_multiplier``
     - 25,379
     - 1738.8
     - 271.6
     - 822.6
     -
   * - ``exu_divider``
     - 6,648
     - 1469.8
     - -48.2
     - 112.5
     - ``flush_i`` to ``dividend_q[11]/D``
   * - ``regstate_int``
     - 95,837
     - 1749.4
     - -87.2
     - -87.2
     - ``read_addr_i[2]`` to ``read_data_o[44]``
   * - ``regstate_int_control``
     - 8,469
     - 2066.7
     - 7.4
     - 7.4
     -
   * - ``regstate_int_slice``
     - 21,930
     - 2226.8
     - -58.3
     - -58.3
     - ``read_addr_i[10]`` to ``read_data_o[44]``
   * - ``regstate_fp``
     - 76,586
     - 1800.4
     - -92.4
     - -85.7
     - ``merge_tag_i[4]`` to ``u_regstate.gen_slice[3].u_slice/cpf_q[1][10]/D``
   * - ``regstate_fp_control``
     - 5,500
     - 2120.0
     - -30.8
     - -30.8
     - ``merge_tag_i[4]`` to ``cpf_merge_select_o[0]``
   * - ``regstate_fp_slice``
     - 17,785
     - 2310.4
     - -134.3
     - -134.3
     - ``read_addr_i[10]`` to ``read_data_o[44]``
   * - ``fpu_top``
     - 2,875
     - 2152.4
     - -40.4
     - -40.4
     - ``div_flush_i`` to ``div_rsp_valid_o``
   * - ``fpu_fma_front``
     - 31,996
     - 2303.7
     - -146.2
     - 140.5
     - ``req_i[123]`` to ``partial_o[320]/D``
   * - ``fpu_fma_back``
     - 16,386
     - 1010.5
     - 161.7
     - 140.4
     -
   * - ``fpu_divsqrt``
     - 8,373
     - 1108.5
     - 126.0
     - 119.5
     -
   * - ``fpu_to_int``
     - 3,039
     - 1655.1
     - 24.6
     - 1266.3
     -
   * - ``spec``
     - 36,224
     - 307.4
     - -114.4
     - -114.4
     - ``branch_fail_i[11]`` to ``fail_redirect_o[11]``
   * - ``lsu``
     - 195,050
     - 313.7
     - 140.9
     - 1.1
     -
   * - ``lsu_top``
     - 5,497
     - 1781.1
     - 208.5
     - 12.4
     -
   * - ``lsu_pipe``
     - 14,438
     - 1290.4
     - -54.5
     - -54.5
     - ``exec_hold_i`` to ``sq_write_o``
   * - ``lsu_sq``
     - 42,791
     - 1424.7
     - -13.9
     - -13.9
     - ``head_data_i[14]`` to ``head_o[14]``
   * - ``lsu_sq_data``
     - 33,424
     - 2270.4
     - 108.6
     - 157.2
     -
   * - ``lsu_mshr``
     - 26,910
     - 1798.5
     - 47.6
     - 47.6
     -
   * - ``lsu_dcache``
     - 24,606
     - 1103.7
     - -8.5
     - -8.5
     - ``seq_low_req_i`` to ``seq_grant_o``
   * - ``lsu_marks``
     - 16,375
     - 2277.6
     - -4.2
     - -4.2
     - ``probe_epochs_i[0]`` to ``probe_alias_o``
   * - ``lsu_seq``
     - 8,367
     - 1661.1
     - -94.8
     - -94.8
     - ``full_valid_i`` to ``high_req_o``
   * - ``mmu_top``
     - 151
     - none
     - none
     - none
     -
   * - ``mmu_dtlb``
     - 18,588
     - 1532.8
     - 132.2
     - 100.4
     -
   * - ``mmu_l2tlb``
     - 15,435
     - 1239.1
     - 94.0
     - 750.7
     -
   * - ``mmu_walker``
     - 21,030
     - 1476.3
     - 16.8
     - 16.8
     -
   * - ``mmu_walk_cache``
     - 3,836
     - 1880.7
     - 96.1
     - 531.9
     -
   * - ``priv``
     - 26,614
     - 1575.7
     - -43.8
     - -54.3
     - ``u_status.priv_o[1]/QN`` to ``csr_ctx_o[738]``
   * - ``biu``
     - 19,776
     - 1826.0
     - 239.5
     - 131.9
     -


Synthesis of the front end and the MMU
--------------------------------------

``make synth-unit PNR_UNIT=<unit>`` synthesizes one layout unit alone with
the same configuration and SDC and times it at the slow corner before
placement, writing ``mln_<unit>_synth.txt`` into ``PNR_DIR/synth``. We ran it
on the units and sub-units of the front end and the MMU with the RTL of this
revision, fetch, the I-cache and ``mmu_dtlb`` after the registered flush and
the other MMU sub-units, whose RTL has not changed since, before it. Paths
into and out of a unit are timed against the port budgets of the SDC, so a
path that runs through two units shows in both, each with a budget of
1,000 ps for the other side.

Fetch is now under the 40,000 cells of one layout run. The MMU sub-units
add up to about 58,000 cells and each is well under the limit. The I-cache
is still over it. Much of it is the PMP checker on the fetch address, which
turns every PMP entry into an address range for every access: the walker,
which holds the same checker and little else, comes to over 20,000 cells.
Registering those ranges would save most of that logic, but the I-cache
would then have to hold fetch for a cycle after every PMP write, and that
change has not been made.

Fetch now squashes a wrong-path lookup of the I-cache from a register
(design document, "Front end"), so its F2 decision no longer runs from
``ic_rsp_i`` to ``ic_squash_o``, which missed the two port budgets by
445 ps. The I-cache needs about 850 ps from its F2 flops to ``fetch_rsp_o``,
and fetch about 1,300 ps from ``ic_rsp_i`` to its worst flop (the return
stack), so each side stays within its budget. The closest path of fetch is
now ``ic_ready_i`` to ``ic_req_o`` (+6 ps), which runs through the fetch
queue's room check and the predictor's ready.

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
     - 39,062
     - 3,659
     - 12
     - 937
     - 6
     - 6
   * - ``icache``
     - 56,503
     - 4,982
     - 10
     - 1,243
     - 118
     - 118
   * - ``mmu_dtlb``
     - 18,601
     - 2,797
     - 0
     - 1,543
     - 296
     - 296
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
   * - 937
     - ``u_predictor.u_btb.u_ram.gen_macro.gen_row[1].gen_column[3].gen_fakeram_256x64.u_macro/rd_out[0]``
     - ``u_ras.entry_q[199]/D``
   * - 980
     - ``u_queue.head_fresh_q/QN``
     - ``u_queue.entry_q[1053]/D``
   * - 994
     - ``u_queue.head_fresh_q/QN``
     - ``u_queue.block0[100]/D``
   * - 994
     - ``u_queue.head_fresh_q/QN``
     - ``u_queue.fetch_insn_o[195]/D``
   * - 995
     - ``u_queue.head_fresh_q/QN``
     - ``u_queue.block1[227]/D``
   * - 1,007
     - ``u_predictor.u_btb.u_ram.gen_macro.gen_row[1].gen_column[0].gen_fakeram_256x64.u_macro/rd_out[45]``
     - ``ic_req_pc_o[38]/D``
   * - 1,028
     - ``u_predictor.u_btb.u_ram.gen_macro.gen_row[1].gen_column[0].gen_fakeram_256x64.u_macro/rd_out[45]``
     - ``f2_valid_q/D``
   * - 1,060
     - ``u_predictor.u_btb.u_ram.gen_macro.gen_row[1].gen_column[0].gen_fakeram_256x64.u_macro/rd_out[45]``
     - ``stopped_q/D``

``icache``
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 1,243
     - ``pmp_translate_q/QN``
     - ``u_lookup.f2_pmp_allow_q/D``
   * - 1,244
     - ``pmp_translate_q/QN``
     - ``u_lookup.replay_pmp_allow_q[3]/D``
   * - 1,244
     - ``pmp_translate_q/QN``
     - ``u_lookup.scan_allow_q[0]/D``
   * - 1,620
     - ``u_tags.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_128x64.u_macro/rd_out[29]``
     - ``u_mshr.line_o[100]/D``
   * - 1,620
     - ``u_tags.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_128x64.u_macro/rd_out[29]``
     - ``u_mshr.set_o[14]/D``
   * - 1,626
     - ``u_tags.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_128x64.u_macro/rd_out[29]``
     - ``u_mshr.has_data_o[1]/D``
   * - 1,627
     - ``u_tags.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_128x64.u_macro/rd_out[29]``
     - ``u_mshr.no_alloc_q[1]/D``
   * - 1,628
     - ``u_tags.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_128x64.u_macro/rd_out[29]``
     - ``probe_tag_q[19]/D``
   * - 1,628
     - ``u_tags.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_128x64.u_macro/rd_out[29]``
     - ``probe_line_q[33]/D``
   * - 1,636
     - ``u_tags.gen_macro.gen_row[0].gen_column[0].gen_fakeram7_128x64.u_macro/rd_out[29]``
     - ``probe_set_q[1]/D``

``mmu_dtlb``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 1,543
     - ``asid_q[3]/QN``
     - ``walk_job_o[5]/D``
   * - 1,553
     - ``vaddr_q[16]/QN``
     - ``held_rsp_q[23]/D``
   * - 1,570
     - ``entry_q[1986]/Q``
     - ``entry_q[630]/D``
   * - 1,582
     - ``entry_q[2217]/Q``
     - ``valid_q[7]/D``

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


Synthesis of the privilege unit
-------------------------------

``make synth-unit PNR_UNIT=priv`` on the RTL with the registered flush gives
28,545 cells and 3,238 flops, no macros, and 1,647 ps of slack from flop to
flop. The unit's outputs to the issue stage are worked out from the W request
of the same cycle, and the issue stage registers them, so each of these paths
gets the 500 ps that the two port budgets leave.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Path
     - Slack (ps)
     - Contents
   * - ``csr_req_i`` to ``csr_rdata_o``
     - -166
     - address decode of eight blocks and the read multiplexer
   * - ``trap_req_i`` to ``trap_pc_o``
     - -132
     - delegation of the cause, trap vector and vectored offset
   * - ``trap_req_i`` to ``debug_entry_o``
     - -18
     - the causes that enter debug mode
   * - ``csr_req_i`` to ``csr_illegal_o``
     - 80
     - address decode and the access checks
   * - ``csr_req_i`` to ``csr_tlb_flush_o``
     - 89
     - address decode of ``satp`` and the PMP registers

The TLB flush used to be raised only for a write that changes ``satp`` or a
PMP register, which put the read, the CSR operation and a compare on the path
(-253 ps). It is now raised for every such write (design document, "MMU and
privilege").

Registered CSR address and precomputed interrupt handlers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A CSR instruction is the only instruction in the pipeline, so the issue stage
tells the unit its address while it is in E3 (``csr_next_valid_i``,
``csr_next_addr_i``) and the unit registers it in ``csr_addr_q``. The address
decode of the eight blocks, the read multiplexer and the access checks then
start from that flop in the cycle the instruction reaches W. The W request
still carries the address, and the assertion ``csr_address_ahead`` checks
that the two agree.

The trap vector is still formed from the W request. Two versions that
shortened it were synthesized and dropped, since both missed by more than the
original (-132 ps). The first added the request's cause to the low base bits
only and let the carry select the upper bits or their increment (-181 ps),
and the carry then drove the select of 57 bits. The second worked out the
vectored handlers and the delegation of an interrupt from the cause that the
unit offers in the same cycle, which comes from its own flops (-156 ps). In
both the remaining path runs through the delegation of an exception's cause
and the selects of the 64-bit handler, so the trap vector needs a registered
design of its own (known issues).

``make synth-unit PNR_UNIT=priv`` gives these figures before (revision
b0c8179) and after the registered address (revision 6c99020):

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Path
     - Before (ps)
     - After (ps)
     - Contents after
   * - ``csr_req_i`` to ``csr_rdata_o``
     - -166
     - 761
     - from ``csr_addr_q`` through the decode and the read multiplexer
   * - ``trap_req_i`` to ``trap_pc_o``
     - -132
     - -134
     - unchanged
   * - ``trap_req_i`` to ``debug_entry_o``
     - -18
     - 53
     - unchanged logic, less load on the request
   * - ``csr_req_i`` to ``csr_illegal_o``
     - 80
     - 261
     - write flag and the access checks
   * - Flop to flop
     - 1,647
     - 1,635
     -

The unit has 28,873 cells and 3,250 flops after the change (28,545 and
3,238 before).

.. list-table:: Ten worst paths of ``priv`` after the changes
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - From
     - To
   * - -134
     - ``trap_req_i[133]``
     - ``trap_pc_o[44]``
   * - 53
     - ``trap_req_i[133]``
     - ``debug_entry_o``
   * - 125
     - ``trap_req_i[133]``
     - ``debug_cause_o[2]``
   * - 196
     - ``flush_i``
     - ``xret_pc_o[1]``
   * - 234
     - ``dret_i``
     - ``xret_pc_o[45]``
   * - 261
     - ``csr_req_i[0]``
     - ``csr_illegal_o``
   * - 317
     - ``flush_i``
     - ``csr_tlb_flush_o``
   * - 761
     - ``csr_addr_q[1]/QN``
     - ``csr_rdata_o[5]``
   * - 820
     - ``trap_req_i[133]``
     - ``u_status.scause_q[23]/D``
   * - 820
     - ``trap_req_i[133]``
     - ``u_status.stval_q[22]/D``

Registered interrupt request
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the whole-core ``make synth`` of revision d7166b0 most failing endpoints
(1,511 of the 1,517 in the decode unit at -263.5 ps, and the worst of
``regstate_fp``, ``spec``, ``regstate_int``, ``priv`` and ``issue``) start
at the mode flop ``u_status.priv_o[0]``. The path runs through about 460 ps
of the interrupt selection inside the unit (enables by mode, delegation and
priority) and leaves on ``irq_pending_o`` and ``irq_cause_o`` at 542 ps, then
through the W decision in ``mln_issue_retire`` and on into issue and decode.
Every path of that report that starts at the mode flop leaves the unit
through the same gate at 541.6 ps, whatever unit it ends in (decode, issue,
execution unit, both register states, speculation control, LSU, MMU, the
hpm counters and the trace port). The unit now registers the request and makes it one cycle ahead (design
document, "Flush and the shadow cycle"), so both outputs leave from flops in
``mln_priv_debug``. Nothing else on the path changed.

``make synth-unit PNR_UNIT=priv`` gives these figures before (revision
d7166b0) and after (revision e906c00). The first slack of the interrupt
outputs is from the mode flop, the second from the request flops.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Path
     - Before (ps)
     - After (ps)
     - Contents after
   * - Flop to ``irq_cause_o``
     - 932
     - 1,382
     - request flop and the output load
   * - Flop to ``irq_pending_o``
     - 961
     - 1,382
     - request flop and the output load
   * - ``trap_req_i`` to ``trap_pc_o``
     - -134
     - -165
     - unchanged logic
   * - ``trap_req_i`` to ``debug_entry_o``
     - 53
     - 15
     - unchanged logic
   * - ``csr_req_i`` to ``csr_illegal_o``
     - 261
     - 269
     - unchanged logic
   * - Flop to flop
     - 1,635
     - 1,616
     - CSR address decode into the CSR registers

The interrupt outputs arrive at 118 ps instead of 568 ps. The trap vector
and debug entry paths were not changed, and their slack moves by up to 45 ps
between runs of different RTL because the mapping of the whole unit
changes. An intermediate version that registered only the pick of
``mln_priv_irq`` left the debug-mode masks on the outputs and reached 1,199
ps. The unit has 27,769 cells and 3,268 flops after the change (28,873 and
3,250 before).

.. list-table:: Ten worst paths of ``priv`` with the registered request
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - From
     - To
   * - -165
     - ``trap_req_i[133]``
     - ``trap_pc_o[35]``
   * - 15
     - ``trap_req_i[133]``
     - ``debug_entry_o``
   * - 87
     - ``trap_req_i[133]``
     - ``debug_cause_o[2]``
   * - 175
     - ``flush_i``
     - ``xret_pc_o[10]``
   * - 269
     - ``csr_req_i[0]``
     - ``csr_illegal_o``
   * - 298
     - ``flush_i``
     - ``csr_tlb_flush_o``
   * - 743
     - ``csr_addr_q[1]/QN``
     - ``csr_rdata_o[6]``
   * - 783
     - ``trap_req_i[133]``
     - ``u_status.stvec_q[32]/D``
   * - 789
     - ``trap_req_i[133]``
     - ``u_status.sepc_q[10]/D``
   * - 789
     - ``trap_req_i[133]``
     - ``u_status.scause_q[0]/D``

The request is recognised in the same cycle as before. The self-checking
``irq_latency`` program (large build, exclusive policy at fixed latency with
seed 1, simultaneous policy at random latency with seed 2) takes its four
interrupts 2, 5, 2 and 4 cycles after the input rises, a worst of 5 cycles
against the specification's 512, and runs for the same number of cycles
(5,787 and 4,918) on revisions d7166b0 and e906c00. ``debug_halt_latency``
gives a worst halt latency of 5 cycles on both.

On revision e906c00 ``make unit-priv`` passes its 2,620 checks. These
top-level runs pass with every assertion enabled, ``mode_changes_flush``
and ``count_request_exact`` included:

* ``make tb-run`` with seed 1 at fixed latency, under the three policies of
  the large build and the two of the small build: ``irq_clint``,
  ``pipe_irq_stalls``, ``trap_deleg``, ``csr_access``, ``pipe_priv_modes``,
  ``illegal_insn``, ``flush_shadow_csr`` and ``review_t2_io_behind_trap``
  (40 runs).
* The suite runs of ``irq_latency``, ``spec_irq_reexecute``,
  ``flush_shadow_irq``, ``flush_shadow_halt`` and ``review_s7_step_miss``
  in both builds, and of ``debug_halt_latency``, ``debug_step``,
  ``debug_dmode``, ``debug_xret``, ``trig_icount``,
  ``debug_cause_priority``, ``debug_halt_miss``, ``debug_step_miss``,
  ``debug_halt_reexecute`` and ``debug_ebreak`` in the large build, with
  their cover-point requirements (30 runs).

We did not run the whole-core ``make synth`` on this revision. If the
outputs arrive about 450 ps earlier in the core as they do in the unit, the
decode path above ends between +160 and +190 ps, and the other paths that start at the
mode flop gain the same. Those endpoints are then limited by their next
worst start points, which this estimate does not cover. The next output of
the unit that depends on the mode is the speculation policy in
``csr_ctx_o`` (``count_active`` through the trigger mode checks), which
arrives at 499 ps.

Synthesis of the FPU sub-units
------------------------------

The FPU came to about 56,000 cells when it was synthesized whole, more than
one layout run takes. It is therefore laid out as four sub-units, each a
module of its own that keeps its hierarchy in ``make synth``: the front half
of the multiply-add (``fpu_fma_front``, stage 1 with the partial products),
the back half (``fpu_fma_back``, stages 2 to 4 and the result register), the
divider (``fpu_divsqrt``) and the conversion to integer (``fpu_to_int``). The
compare, sign-injection, class and move logic (``mln_fpu_misc``, 1,583 cells
and no flops) and the FPU's own stage registers stay in ``mln_fpu`` and are
not a layout unit.

We ran ``make synth-unit PNR_UNIT=<unit>`` on ``fpu_fma_front``,
``fpu_fma_back`` and ``fpu_divsqrt`` with the RTL of this revision, one at a
time with two threads. ``fpu_to_int`` was not run again because its RTL has not
changed, so its row comes from the revision before. The slack columns are the
worst of each section of the report, at the slow corner before placement and
without wire load.

.. list-table::
   :header-rows: 1
   :widths: 22 12 10 18 18 18

   * - Unit
     - Cells
     - Flops
     - Flop to flop (ps)
     - From inputs (ps)
     - To outputs (ps)
   * - ``fpu_fma_front``
     - 31,996
     - 474
     - 2,304
     - 347
     - 1,325
   * - ``fpu_fma_back``
     - 16,386
     - 758
     - 1,010
     - 425
     - 1,390
   * - ``fpu_divsqrt``
     - 8,373
     - 526
     - 1,109
     - 1,201
     - 1,370
   * - ``fpu_to_int``
     - 3,039
     - 211
     - 1,655
     - 547
     - 1,391

Every path inside a sub-unit keeps at least 1,010 ps. The input paths are
timed against the SDC's budget of 1,000 ps for the driving side. For the back
half that side is the front half's stage-1 register, so its 425 ps is a
budget artefact. For the front half the inputs are the FPU request, which the
issue stage builds from the FP register read in the cycle the op issues. That
path (FP register read, operand select, unpack and partial products) has not
been timed inside the core.

Stage slack of the multiply-add
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We aim to keep at least 250 ps on every stage of the multiply-add. The worst
slack of each stage, from the same two runs:

.. list-table::
   :header-rows: 1
   :widths: 10 60 15 15

   * - Stage
     - Path
     - Unit
     - Slack (ps)
   * - 1
     - request to the partial products, 1,000 ps input budget
     - front
     - 347
   * - 1
     - request to the other stage-1 fields (exponent of the window top)
     - front
     - 394
   * - 2
     - stage-1 register to the product sum, 1,000 ps input budget
     - back
     - 425
   * - 3
     - stage-2 register to the sum and its leading-zero count
     - back
     - 1,042
   * - 4
     - stage-3 register to the rounded result
     - back
     - 1,010

Stage 1 had 230 ps when the opcode decode and the unboxing sat in front of
the multiplier. The decode of ``fadd``, ``fsub`` and ``fmul`` chose the
multiplier (b, or one) and the addend (c, or b, or zero) before any arithmetic
started, and the partial products waited for that choice and for the check
that a single operand is NaN-boxed. The multiplier and the exponent
arithmetic now start from the raw register fields, and an operand that is not
boxed only matters through its special result, which replaces the datapath's
in stage 4. The addend shift is worked out for a x b + c and for a x 1 + b
side by side, and the operation picks one of them, or the fixed shift of
``fmul``, at the end of the stage. An add takes its partial products from a
alone, as the rows of a times the hidden bit of b. The worst input path now
starts at ``fp_double``, which selects the mantissa and exponent fields of
both formats for the whole multiplier. Four stages are kept, and the stage-1
register holds the same fields as before, so the back half is unchanged.

``fpu_divsqrt`` has no path from ``rst_ni`` any more. Its ready output comes
from a flop of its own, which reset clears and which then loads the idle state
of the next cycle, so it rises at the first clock edge after the release.
OpenSTA finds no path from ``rst_ni`` to a data pin or an output of the
synthesized unit with the SDC's reset settings (the reset pins themselves are
not timed before placement). The same holds for ``mln_fpu`` synthesized whole
through the flow's ``synth`` target with ``MLN_UNIT=fpu``, which has no make
target of ours. The worst input path is now ``flush_i`` (the
FPU's ``div_flush_i``) into the request register.

Synthesis of the LSU and the I-cache
------------------------------------

``make synth-unit`` keeps the sub-units of the unit it synthesizes, and its
report then has a ``Cells per sub-unit`` section. We ran it on ``lsu``,
``lsu_pipe``, ``lsu_dcache`` and ``icache`` (``PNR_JOBS=2``) on a machine
that other jobs kept busy, where the LSU took about an hour. The worst slack
of a sub-unit is that of any path that ends in it, including paths from the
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
     - 14,365
     - 1,316
     - 0
     - 315
     - E1 to E3, reservation, uncached port
   * - ``u_pmp``
     - 21,922
     - 0
     - 0
     - no endpoint
     - PMP check of the DTLB answer
   * - ``u_sq``
     - 26,127
     - 2,770
     - 0
     - 534
     - store-queue addresses, states and search
   * - ``u_sq_data``
     - 30,042
     - 3,072
     - 0
     - 460
     - store data
   * - ``u_mshr``
     - 27,063
     - 4,749
     - 0
     - 622
     - MSHRs and fill buffers
   * - ``u_dcache``
     - 25,163
     - 2,606
     - 18
     - 85
     - L1D arrays, arbiter, valid, dirty and PLRU bits
   * - ``u_marks``
     - 16,510
     - 2,048
     - 0
     - 720
     - speculative-read and alias bits
   * - ``u_seq``
     - 8,235
     - 756
     - 0
     - 639
     - line sequencer, write-back and snoop control
   * - top level
     - 5,175
     - 702
     - 0
     - not counted
     - parked load, drain, walker port, late marks, fail merge

The whole LSU comes to 174,602 cells and 18,019 flops with its hierarchy
kept after the timing changes below (170,906 and 17,948 before). With the store queue in one piece it had 54,110 cells, so its data moved
into ``mln_lsu_sq_data``, which takes the same writes and answers the forward
and the drain. Every sub-unit is now under 40,000 cells.

The top level is the layout unit ``lsu_top``, with the eight sub-units as
black boxes. ``make synth-unit PNR_UNIT=lsu_top`` gives 5,009 cells and 702
flops besides the eight black boxes, the same count as the top-level row
above. Paths into and out of a black box are not timed there, because a black
box has no timing model. The worst flop-to-flop path inside the top level keeps
1,806 ps and the worst from an input 890 ps (``spec_ctl_i`` to the registered
``spec_fail_o``).

These are the worst slacks of the four units before and after the changes
below, from the same flow and SDC. Paths from an input to an output get the
500 ps that the two port budgets leave.

.. list-table:: Worst setup slack (ps) of ``make synth-unit``
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Unit
     - Flop to flop, before
     - Flop to flop, after
     - From an input, before
     - From an input, after
     - To an output, before
     - To an output, after
   * - ``lsu``
     - -431
     - 114
     - -1,037
     - -144
     - -1,037
     - -183
   * - ``lsu_pipe``
     - 871
     - 1,365
     - -1,012
     - -157
     - -1,012
     - -157
   * - ``lsu_dcache``
     - 1,294
     - 1,294
     - 43
     - 43
     - 43
     - 43
   * - ``icache``
     - 764
     - 792
     - -209
     - -148
     - 63
     - 73

The worst LSU path went from the tag RAM through the hit compare of a
read-modify-write (an AMO, SC, drain or walker update asks to keep the arrays
once it hits), through the arbiter's grant of the parked load, which chose the
store-queue search input, to the search results of E3 and of the parked load.
It stayed at -399 ps after the E3 split alone, because the drain and the
walker still ask after their hit. The search input is now chosen from the
requests instead: the parked load searches whenever it asks and E3 does not read,
because E2 cannot win the arrays in that case either. For the same reason an
LR, SC or AMO asks for its read one cycle after it has become the oldest op
with the store queue empty, rather than in the cycle ``lsu_oldest_i`` rises,
which costs each of them one cycle. An SC or AMO keeps the arrays locked
through its lookup cycle whether it hits or not, at the cost of one idle array
cycle on a miss.

The worst input path before ran from the mode and fail fields of
``spec_ctl_i`` through the kill of the E3 op and the whole E3 state machine to
``drain_o`` and ``lsu_rsp_o``. The E3 state machine (``mln_lsu_e3_control``)
now gives one-bit decisions, and the response, the array request and the drain
record are put together beside it. A fail no longer changes those decisions:
it only stops the E3 op's effects inside the LSU (store-queue writes, marks,
MSHR requests, the DTLB request, uncached starts and the reservation). The
response of a killed op may still go out, and the flush that comes with every
fail discards it. The uncached response is registered in
``mln_lsu_uncached``, so the bus no longer reaches the outputs in the cycle it
answers. The route of an E3 op no longer depends on the mode: only the poison
of an I/O access or A/D update does.

Every flop-to-flop path of the LSU now has positive slack, but the worst
ones stay below 250 ps. They run inside ``u_dcache`` from the tag RAM through
the hit compare of a drain or walker read-modify-write to the write enable
(114 ps) and the addresses (127 ps) of the data and tag RAMs. Most of the
paths from the inputs and to the outputs that still miss run through the E3
response: the
mode in ``spec_ctl_i`` to the load data of ``lsu_rsp_o`` (-144 ps), the store
queue and the lookup to ``lsu_rsp_o`` (-183 ps and -179 ps), and the mode to
``fill_store_error_o``, ``hpm_o`` and ``dtlb_req_valid_o`` (-143 ps to
-79 ps). Alone, ``lsu_pipe`` has the same kind of paths from its inputs to its
outputs (-157 ps from the mode to the alias and partial-overlap fail of
``fail_o``, -145 ps to the load data). Each of them meets a flop only in the
neighbouring unit, which the whole core's synthesis times.

Registered flush and the LSU's ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the registered flush, ``flush_i`` and the fail of ``spec_ctl_i`` come
from flops in other units, but in the unit's own synthesis they still arrive
after the 1,000 ps input budget. The gates of the shadow cycle therefore sit
where the flush reaches nothing long: at the requests to the store queue, the
MSHRs, the marks, the DTLB and the uncached port, and at the PLRU update of
the L1D. A first version also gated the array requests, which put the flush
in front of the arbiter, the array address and the store-queue search
(-85 ps from ``flush_i`` to the parked load's search result); now a read of
a dropped op is granted and only its PLRU update is held back, and the
store-queue bypass of the store leaving E3 ignores the flush. The paths that
missed before were cut as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path that missed
     - Change
   * - The mode to ``lsu_rsp_o`` and to ``dtlb_req_valid_o``, through the
       stall and the E3 decisions
     - The stall no longer depends on the mode. A poisoned op and a
       speculative store that finds the store queue full stall E3 for one
       cycle and answer from the result register. A forward past a store
       with an unknown address waits for the line unless the load is a scout
       op, which needs no mode, since such a store exists only while
       speculating. ``tlb_wanted`` drops the poison, which
       ``lsu_oldest_i`` already excludes (assertion
       ``oldest_never_poisoned``).
   * - The store-queue head through the drain, the sequencer and the MSHR
       completion to ``lsu_rsp_o``
     - The response of an op that finishes in its first E3 cycle
       (``response_o`` of ``mln_lsu_e3_control``) is built only from that
       cycle's lookup, search and route. An op that is done after waiting
       answers from ``e3_result_q`` a cycle later. The load data is no
       longer masked by whether the load delivers.
   * - The lookup client through the store-data forward to ``lsu_rsp_o``
     - ``mln_lsu_sq_data`` reads the forwarded entry through an AND-OR tree
       instead of a priority chain over 48 entries, which alone took about
       750 ps.
   * - The mode to ``hpm_o`` and ``fill_store_error_o``, through the MSHR
       request and the array grant
     - Both outputs leave from flops, one cycle after their events.

.. list-table:: Worst setup slack (ps) of ``make synth-unit PNR_UNIT=lsu``
   :header-rows: 1
   :widths: 28 24 24 24

   * - Path group
     - Before
     - After
     - Worst path after
   * - Flop to flop
     - 114
     - -46
     - tag RAM to the read flop of a data RAM wrapper in ``u_dcache``
   * - From an input
     - -144
     - 89
     - ``spec_ctl_i[8]`` to ``lsu_rsp_o[18]``
   * - To an output
     - -183
     - 89
     - ``spec_ctl_i[8]`` to ``lsu_rsp_o[18]``

The "before" column is the same target on the tree before the change, run on
the same machine. The whole LSU comes to 177,670 cells and 18,028
flops (174,618 and 18,019 before); ``mln_lsu_sq_data`` grew from 30,042 to
33,452 cells with the AND-OR tree.

Every path from an input or to an output now meets its budget, the worst
being the mode to the MSHR-wait bit of ``lsu_rsp_o`` (+89 ps). The flop-to-flop
group now misses by 46 ps on the path that was the worst before (+114 ps):
from the tag RAM through the hit compare of a drain or walker
read-modify-write and the arbiter to the read requests of the data RAMs. Of
its 2,535 ps, 743 ps are one AO21 and one inverter that drive the request
of 17 loads before placement has buffered the net. The earlier runs of this
change, with the array requests gated by the flush, gave +172 ps and +121 ps
on the same group; the run that gives -46 ps is the last one, on the
committed design, and was not repeated.

``make synth-unit PNR_UNIT=lsu_pipe`` on the committed design gives 13,968
cells and 1,316 flops, +1,334 ps flop to flop, and -77 ps from an input to an
output (-157 ps before): from ``dtlb_rsp_i`` through the alias check of the
E2 load to ``fail_o``, then ``sq_full_i`` to ``fail_o`` (-8 ps) and the
forwarded store data to ``lsu_rsp_o`` (-3 ps). Inside the LSU each of these
ends at a flop of the fail merge or in the issue stage. The other LSU
sub-units were not synthesized again, and the whole core's figures below
predate the change.

Alias check and read-modify-write requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three changes take the stall, the DTLB's answer and the tag compare off the
paths that missed (design document, "Speculative-read and alias bits"):

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Path that missed
     - Change
   * - ``sq_full_i`` through the E3 stall and the store-queue update to
       ``fail_o`` in ``lsu_pipe``
     - The alias check of a replayed store runs in every cycle the store is
       in E3 (``e3_live_i``) rather than only when it leaves. A replayed
       store owns its entry, so its update no longer waits for the queue's
       room.
   * - ``dtlb_rsp_i`` through the E2 load's line compare to ``fail_o`` in
       ``lsu_pipe``
     - The E2 load is matched by the line's offset within the page, taken
       from its virtual address, like the per-set alias bits a superset of
       the loads that alias.
   * - The tag RAM through the hit of a drain or walker read-modify-write
       and the arbiter to the data RAM requests in ``lsu``
     - The drain asks for the locked arrays in its lookup cycle whether it
       hits or not, and the walker keeps an update's arrays locked through
       its lookup. The grant no longer waits for the tag and word compares,
       and a miss leaves the arrays idle for one cycle.

``make synth-unit PNR_UNIT=lsu_pipe`` gives these figures before (revision
b0c8179), after the first change alone and after all three (revision
3381bcc):

.. list-table:: Worst setup slack (ps) of ``make synth-unit PNR_UNIT=lsu_pipe``
   :header-rows: 1
   :widths: 16 12 10 14 48

   * - RTL
     - Cells
     - Flops
     - Flop to flop
     - Worst from an input to an output
   * - before
     - 14,352
     - 1,356
     - 1,341
     - -66, ``sq_full_i`` to ``fail_o``
   * - alias check in every E3 cycle
     - 14,177
     - 1,356
     - 1,364
     - -64, ``dtlb_rsp_i`` to ``fail_o``
   * - after
     - 13,939
     - 1,356
     - 1,350
     - -66, ``sq_full_i`` to ``dtlb_req_valid_o``

``fail_o`` now has 33 ps of slack (``park_probe_line_i``). The paths that
miss now run from ``sq_full_i`` through the E3 stall to the DTLB request
(-66 ps) and to the store-queue bypass (-41 ps), and from the forwarded store
data to ``lsu_rsp_o`` (-11 ps). The first two sat at -3 ps and +37 ps before,
so part of the change is the synthesis placing the stall differently. They
were not worked on.

.. list-table:: Ten worst paths of ``lsu_pipe`` after the changes
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - From
     - To
   * - -66
     - ``sq_full_i``
     - ``dtlb_req_valid_o``
   * - -41
     - ``sq_full_i``
     - ``sq_bypass_valid_o``
   * - -11
     - ``sq_forward_data_i[63]``
     - ``lsu_rsp_o[302]``
   * - 33
     - ``park_probe_line_i[2]``
     - ``fail_o[0]``
   * - 43
     - ``lookup_i[68]``
     - ``park_enter_o[130]``
   * - 77
     - ``spec_ctl_i[7]``
     - ``park_enter_o[135]``
   * - 91
     - ``lookup_i[68]``
     - ``sq_search_word_o[23]``
   * - 108
     - ``sq_full_i``
     - ``park_enter_o[136]``
   * - 110
     - ``spec_ctl_i[7]``
     - ``lsu_rsp_o[18]``
   * - 111
     - ``lookup_i[68]``
     - ``sq_search_mask_o[0]``

``make synth-unit PNR_UNIT=lsu`` was started on the drain and walker change
with the first version of the alias check, and it had not finished when
these figures were taken, so the whole LSU's flop-to-flop slack after the
change, and the slack of the drain's ahead read and of the late queue's
spill, were not known then. The run on revision 597aad0 (section "Unit
timing under the port budgets") times both, and every flop-to-flop path of
``lsu`` meets there.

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
     - 21,827
     - 0
     - 0
     - no endpoint
     - PMP check of the fetch address
   * - top level
     - 34,676
     - 4,982
     - 10
     - 118
     - everything else, ITLB and PMP state included

The I-cache checked PMP in F1 directly on the CSR inputs, so the range decode
of all 16 entries came after the input budget. It now checks against its own
copy of the PMP registers, privilege and debug mode, registered every cycle,
and a lookup made in the cycle that state changes is replayed from F2. The
check stays in F1, because in F2 it would lie on the path to ``fetch_rsp_o``:
a version that checked in F2 gave -134 ps to the outputs and would have
added the checker to the loop between the I-cache and fetch. The worst input
path then started at ``fetch_pc_i`` and ran through the ITLB's match and the
checker's compare into ``f2_pmp_allow_q``, at -148 ps.

The checker now takes a predicted physical page (design document, "Front
end"), so the ITLB's match is no longer in front of it. In the table above,
from the same run, ``fetch_pc_i`` reaches ``f2_pmp_allow_q`` with +318 ps, the
ITLB's match ends in the registered compare with the predicted page
(``f2_pmp_stale_q``, +724 ps), and the worst flop-to-flop path runs from the
translation flag of the prediction through the checker (+1,243 ps). The
squash from fetch, now a register there, reaches ``fetch_rsp_o`` with
+192 ps. The worst path of the top level is ``snoop_line_i`` to
``snoop_ready_o`` (+118 ps), which the change leaves alone.


Synthesis of the issue stage and the integer execution unit
-----------------------------------------------------------

Both units came to more than 40,000 cells in the whole-core synthesis, so each
is laid out as sub-units and a top level. We first ran ``make synth-unit`` on
the whole issue stage with all six of its direct sub-modules kept, to see
where the cells are, and then on each layout unit alone. The configuration now
keeps only the three that are layout units.

.. list-table:: ``make synth-unit PNR_UNIT=issue``, every sub-module kept
   :header-rows: 1
   :widths: 24 14 12 50

   * - Sub-module
     - Cells
     - Flops
     - Contents
   * - ``u_retire``
     - 8,654
     - 81
     - retire, trap and CSR decisions at W
   * - ``u_operands``
     - 5,967
     - 0
     - operand select with the four ``mln_issue_bypass`` instances
   * - ``u_fp``
     - 5,072
     - 260
     - FP issue, FP scoreboard and FP divide tracking
   * - ``u_trace``
     - 1,893
     - 0
     - retire trace records
   * - ``u_scoreboard``
     - 202
     - 36
     - integer divide scoreboard
   * - ``u_pairing``
     - 139
     - 0
     - dual-issue pairing
   * - top level
     - 32,938
     - 6,171
     - pipeline registers and everything else

The issue stage comes to 54,865 cells with this hierarchy, more than the
45,666 of the whole-core synthesis, which was of an earlier revision and
flattened the stage. The retire, operand and FP parts are layout units
(``issue_fp``, ``issue_retire``, ``issue_operands``). The trace, the divide
scoreboard and the pairing are too small to be worth a layout of their own and
stay in the top level (``issue_top``).

The integer execution unit is split into the multiplier (``exu_multiplier``),
the divider (``exu_divider``) and the top level (``exu_top``), which holds the
two early ALUs, the late ALU and the branch unit. With both kept,
``make synth-unit PNR_UNIT=exu`` gives 47,137 cells, of which the multiplier
has 25,451, the divider 6,697 and the top level 14,989.

.. list-table:: Layout units, ``make synth-unit`` on each alone
   :header-rows: 1
   :widths: 22 11 9 10 16 16 16

   * - Unit
     - Cells
     - Flops
     - Black boxes
     - Flop to flop (ps)
     - From inputs (ps)
     - To outputs (ps)
   * - ``issue_top``
     - 35,032
     - 6,207
     - 3
     - 1,675
     - -198
     - -198
   * - ``issue_retire``
     - 8,680
     - 81
     - 0
     - 1,912
     - -555
     - -555
   * - ``issue_operands``
     - 6,083
     - 0
     - 0
     - no flop
     - -141
     - -141
   * - ``issue_fp``
     - 5,105
     - 260
     - 0
     - 2,032
     - -61
     - -61
   * - ``exu_top``
     - 14,798
     - 0
     - 2
     - no flop
     - -564
     - -564
   * - ``exu_multiplier``
     - 25,379
     - 802
     - 0
     - 1,739
     - 816
     - 907
   * - ``exu_divider``
     - 6,648
     - 344
     - 0
     - 1,470
     - 977
     - 1,352

Every layout unit of both is under 40,000 cells. The largest is the issue
stage's top level, and 5,846 of its 6,207 flops are the E1, E2, E3 and W
payload registers of the two slots (``e1_payload_q``, ``e2_payload_q``,
``e3_payload_q``, ``w_payload_q``).

The top level of the integer execution unit has no flop. Its operands come
from the issue stage's E1 register and its results go to the E2 register, so
every path runs from an input to an output and gets the 500 ps that the two
port budgets of the SDC leave. The worst, ``e1_entry_i`` through the branch
unit to ``bp_update_o``, misses by 564 ps, and so do other E1 paths
(``e1_mispredict_o``, ``e1_next_pc_o``, ``e1_result_o``). The worst of them
takes about 1,064 ps inside the unit, so it is the two budgets that make it
miss. A layout of ``exu_top`` against this SDC will fail setup on these paths
unless its ports get budgets that match the flops on both sides, which would
be a timing exception of its own. The whole ``exu`` had the same paths at
-547 ps.

The issue stage's parts have the same kind of path, because the registers on
both sides of them sit in the top level or in other units. The operand select
has no flop at all and misses by 141 ps (``behind_i`` to ``na_o``), the retire
part misses by 555 ps from the W register's payload (``w_i``) to
``redirect_o``, the FP part misses by 61 ps from ``issue_uop_i`` to
``operand_o``, and the top level misses by 198 ps from ``replay_valid_i`` to
``lsu_req_o``. Their flop-to-flop paths keep at least 1,675 ps. Layouts of
these units against the SDC's port budgets will fail setup on the paths from
an input to an output.

Registered flush
~~~~~~~~~~~~~~~~

The registered flush changed both units, so we ran ``make synth-unit`` again
on ``exu_top``, ``issue_top`` and ``issue_retire`` at revision 159e147 of the
integration branch (the issue and execution RTL of this section). The other
rows of the table above are from before the change.

.. list-table:: ``make synth-unit`` after the registered flush
   :header-rows: 1
   :widths: 22 11 9 10 16 16 16

   * - Unit
     - Cells
     - Flops
     - Black boxes
     - Flop to flop (ps)
     - From inputs (ps)
     - To outputs (ps)
   * - ``issue_top``
     - 33,880
     - 6,398
     - 3
     - 1,733
     - -215
     - -215
   * - ``issue_retire``
     - 8,924
     - 81
     - 0
     - 1,939
     - -574
     - -574
   * - ``exu_top``
     - 19,646
     - 831
     - 2
     - 1,253
     - -388
     - -388

The execution unit now holds the E1 register with its operands, so the
branch compare starts from its own flops. Its worst path to the redirect
(``w_na_i`` to ``e1_redirect_o``) has 113 ps of slack against the port
budget, where the whole unit had -564 ps before. The copies of the flush are
only ANDed into the valids that leave the unit. A first run that gated the
slot valids before the branch select gave -600 ps from ``flush_i``. The
remaining misses of ``exu_top`` are ALU paths from an input to an output: the
late ALU in E2 (``late_op_i`` to ``late_result_o``, -388 ps) and an early ALU
whose operand is picked up from W (``w_result_i`` to ``e1_result_o``,
-284 ps). Their results go straight to the issue stage's E2 and E3 registers
and to its bypass, so closing them would move those result registers into the
unit as well.

``issue_retire`` is still combinational from the W register, which sits in
the top level, to the flush register, the redirect and the ports to
speculation control, so its worst path (``w_i`` to ``redirect_o``) misses by
574 ps. The W decision now ends in ``u_flush`` and no longer reaches fetch,
the divider, the FPU or the register files in its own cycle. ``issue_top``
keeps the path from ``replay_valid_i`` through thread select to
``lsu_req_o`` (-215 ps), and its flop-to-flop slack is 1,733 ps.

Late ALU operands, W copies and the thread select
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three changes take the remaining input-to-output paths of ``exu_top`` and
``issue_top`` off the port budgets (design document, "Pipeline"):

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Path that missed
     - Change
   * - ``late_op_i`` and the late operands to ``late_result_o`` in
       ``exu_top``
     - The late ALU's op and operands are flops inside ``mln_exu``. They are
       picked one cycle ahead from the values that the cascade, E3 and W
       registers of the issue stage take at the same edge: the E1 results
       and operands of ``mln_exu`` itself, the late result leaving E2 and the
       next W results. The issue stage no longer sends the late op.
   * - ``w_result_i`` through an E1 operand pickup and an early ALU to
       ``e1_result_o`` in ``exu_top``
     - ``mln_exu`` keeps copies of both W results, loaded from the issue
       stage's next W state (``w_result_next_i``), and picks E1 operands up
       from them.
   * - ``replay_valid_i`` through thread select to ``lsu_req_o`` and
       ``exu_issue_entry_o`` in ``issue_top``
     - The thread is chosen from a flop that holds the head's ready of the
       cycle before. ``replay_valid_i`` now only stops the issue when the
       head is no longer ready.

The pipeline testbench checks the copies against the issue stage in every
cycle (``late_operand_a_mirrored``, ``late_operand_b_mirrored``,
``late_op_mirrored`` and ``w_results_mirrored`` in ``mln_pipe_harness``).

``make synth-unit`` on both units and on ``issue_operands`` gives these
figures before the changes (revision b0c8179) and after them (``exu_top`` at
revision 6c99020, ``issue_top`` at revision daae9c5). ``issue_operands`` has
not changed.

.. list-table:: Worst setup slack (ps) of ``make synth-unit``
   :header-rows: 1
   :widths: 22 14 14 16 16 16

   * - Unit
     - Cells
     - Flops
     - Flop to flop
     - From an input
     - To an output
   * - ``exu_top`` before
     - 19,807
     - 831
     - 1,282
     - -330
     - -330
   * - ``exu_top`` after
     - 22,177
     - 1,099
     - 1,239
     - 227
     - 227
   * - ``issue_top`` before
     - 33,886
     - 6,404
     - 1,761
     - -170
     - -170
   * - ``issue_top`` after
     - 33,959
     - 6,405
     - 1,749
     - -5
     - -5
   * - ``issue_operands``
     - 7,409
     - 0
     - no flop
     - -214
     - -214

The first ``issue_top`` run after the thread select left -117 ps from
``replay_entry_i`` to ``lsu_req_o``: the LSU request took its fields from the
slot that the take chose. It now takes them from the slot that holds the
memory op, which the uops alone decide, and the take sets only the valid.
The -5 ps that remain run from the replay entry through the operand override
to ``exu_issue_entry_o``, after two rounds on the path. ``issue_operands``
misses by 214 ps from the register addresses of ``uop_i`` through the bypass
select to its outputs. It has no flop, so the whole select lies between the
two port budgets, and no change was made to it.

.. list-table:: Ten worst paths of ``exu_top`` after the changes
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - From
     - To
   * - 227
     - ``lsu_stall_i``
     - ``bp_update_o[223]``
   * - 273
     - ``e1_payload_q[0][1684]/Q``
     - ``e1_redirect_o[23]``
   * - 285
     - ``e1_entry[996]/QN``
     - ``e1_redirect_o[84]``
   * - 288
     - ``lsu_stall_i``
     - ``e1_redirect_o[84]``
   * - 328
     - ``e1_entry[996]/QN``
     - ``e1_redirect_slot_o``
   * - 365
     - ``e1_payload_q[0][1684]/Q``
     - ``e1_mispredict_o[0]``
   * - 376
     - ``e1_payload_q[0][1684]/Q``
     - ``bp_update_o[88]``
   * - 429
     - ``e1_entry[996]/QN``
     - ``e1_next_pc_o[122]``
   * - 486
     - ``e1_payload_q[0][1605]/Q``
     - ``e1_result_o[32]``
   * - 522
     - ``e1_entry[996]/QN``
     - ``bp_update_o[153]``

.. list-table:: Ten worst paths of ``issue_top`` after the changes
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - From
     - To
   * - -5
     - ``replay_entry_i[510]``
     - ``exu_issue_entry_o[1546]``
   * - 2
     - ``replay_entry_i[513]``
     - ``lsu_req_o[210]``
   * - 62
     - ``spec_ctl_i[0]``
     - ``rf_merge_tag_o[4]``
   * - 90
     - ``spec_ctl_i[0]``
     - ``rf_merge_addr_o[0]``
   * - 90
     - ``spec_ctl_i[0]``
     - ``rf_merge_data_o[0]``
   * - 91
     - ``replay_entry_i[513]``
     - ``hpm_o[112]``
   * - 91
     - ``spec_ctl_i[0]``
     - ``rf_write_data_o[100]``
   * - 96
     - ``replay_entry_i[513]``
     - ``issue_take_o[1]``
   * - 111
     - ``lsu_stall_i``
     - ``exu_w_result_next_o[0]``
   * - 111
     - ``spec_ctl_i[0]``
     - ``rf_merge_valid_o[0]``

Tests of the port-budget changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The changes of this section, of the privilege unit and of the LSU were run
on the large build. ``make unit-pipe`` passes, with the mirror assertions,
and ``make unit-priv`` passes its 2,620 checks. ``make unit-lsu`` passes on
the RTL before the E2 load's match by page offset, and ``make unit-pipe`` ran
before the LSU request slot change. The top-level runs below used the
testbench of the final RTL, except that its privilege unit still had the
second trap vector version, which was dropped afterwards and leaves the
unit's trap logic as it was before. Each is one ``build/tb/suite`` run with
its recipe from ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Runs, all passing
   * - Interrupts
     - ``irq_latency`` (exclusive, fixed, seed 1, and simultaneous, random,
       seed 2), ``irq_clint`` (exclusive), worst latency 5 cycles against
       the specification's 512
   * - Debug
     - ``debug_ebreak``, ``debug_step``
   * - CSR
     - ``csr_access`` (exclusive)
   * - Branches and pipeline
     - ``branches``, ``pipe_alu_pairs``, ``pipe_load_use``, ``pipe_bypass``
       (simultaneous, snoops)
   * - Memory and speculation
     - ``ldst_forward`` (simultaneous, snoops), ``mem_ad_update``,
       ``review_o3_alias_spacing`` (simultaneous), ``spec_snoop_replay``
       (forced snoops on replays), ``review_t3_take_replay``
   * - Targets
     - ``kernel_dep_add`` for ``make target-ipc``: IPC 1.947, as before.
       ``kernel_dram_loads`` under the exclusive policy for ``make
       target-mlp``: 140,978 cycles (141,488 before) and 7.14 MSHRs busy on
       average. ``kernel_mispredict`` of the large build for ``make
       target-redirect``: 5.00 cycles at the checkpoint and at the
       committed PC (4.00 before), against the limit of 10.

The policy-off run of ``kernel_dram_loads`` found no verdict within the
600 s wall-clock limit on the loaded machine and passed when run again with a
limit of 1,800 s. It took 466,969 cycles, so the cycle ratio of ``make
target-mlp`` is 0.302 (0.303 before). ``kernel_store_stream`` (exclusive) also
passes.
``flush_shadow_csr`` (exclusive) fails on its cover point
``cover_shadow_csr_write_w``, as listed in ``dv/tb/known_failures.txt``
before these changes. The small build and the other suite programs were not
run on these changes.

Bypass tree and the FP writer copy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On revision d7166b0, ``make synth-unit`` gives ``issue_operands`` -214 ps
and ``issue_fp`` -99 ps from an input to an output. Both units sit between
two port budgets on these paths, so the logic has 500 ps.

In the operand select, the worst path (``uop_i[271]`` to ``fpu_na_o[0]``,
714 ps) spent 390 ps on the register compare and on encoding the youngest
match as an index, and 160 ps on the buffer tree that spread the index over
the value and field selects. The select now finds the youngest producer with
a tree of two-way merges, in which the register file is the oldest leaf. Each
merge is steered by the match bits of its own younger subtree, so only the
select at the root waits for all ten compares. The change does not alter
what the select returns.

In the FP side, the worst paths ran from the W register and ``behind_i``
through the choice of the W slot with an FP destination and the destination
compare into the operand select. The FP side now keeps that slot, its
register, its thread and whether its value is in a register in a flop,
loaded from the next W state of ``mln_issue_stages``
(``w_fp_writer_next_o``), and the FP write port takes its slot from the same
flop. The assertion ``w_fp_writer_mirrored`` checks the copy against the W
register in every cycle outside the shadow cycle. The DQ entry's own operand
of a replay is selected after the forwards, and because it wins whenever
the replay has one, the value select compares destinations without the
thread. The FP slot of a pair is the first slot with an FP register, since a
replay issues alone (assertion ``replay_alone``).

.. list-table:: Worst setup slack (ps) of ``make synth-unit``, input to output
   :header-rows: 1
   :widths: 18 14 10 8 12 38

   * - Unit
     - Revision
     - Cells
     - Flops
     - Slack
     - Worst path
   * - ``issue_operands``
     - d7166b0
     - 7,409
     - 0
     - -214
     - ``uop_i`` to ``fpu_na_o``
   * - ``issue_operands``
     - 8e557e9 (tree)
     - 7,572
     - 0
     - -37
     - ``uop_i`` to ``na_o``
   * - ``issue_operands``
     - e52171e (thread per producer)
     - 7,272
     - 0
     - -46
     - ``uop_i`` to ``value_o``
   * - ``issue_fp``
     - d7166b0
     - 6,028
     - 260
     - -99
     - ``w_i`` to ``hpm_o``
   * - ``issue_fp``
     - 5412efb (W writer flop, DQ operand last)
     - 6,123
     - 269
     - -131
     - ``behind_i`` to ``operand_o``
   * - ``issue_fp``
     - c0a9e92 (thread out of the value select)
     - 6,233
     - 269
     - -83
     - ``issue_uop_i`` to ``operand_o``

The tree took the operand select from -214 ps to -37 ps. What is left is the
5-bit compare after the input's buffer, three levels of merge flags, and
about 95 ps of buffers that carry the root select to the value and field
selects. A version that compared the thread once per producer and folded it
into the producer's write flag, rather than in each of the six selects, gave
-46 ps and was taken back. In the FP side the copy of the W writer took the
W slot select off the compare, but the next run gave -131 ps from
``behind_i``, which steered the FP slot and gated every compare before the
64-bit select. With the thread out of both, ``issue_fp`` misses by 83 ps
from the source registers of the issuing pair through the destination
compare to ``operand_o``, followed by the W value (-61 ps), whose load
NaN-boxing and slot select lie between the W register and the operand
select. Flop to flop keeps 1,885 ps (1,851 ps before).

.. list-table:: Ten worst paths of ``issue_operands`` at revision 8e557e9
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - From
     - To
   * - -37
     - ``uop_i[268]``
     - ``na_o[0]``
   * - -37
     - ``behind_i``
     - ``value_o[133]``
   * - -36
     - ``uop_i[270]``
     - ``value_o[103]``
   * - -35
     - ``behind_i``
     - ``fpu_value_o[43]``
   * - -35
     - ``uop_i[270]``
     - ``fpu_value_o[0]``
   * - -33
     - ``e2_i[1873]``
     - ``value_o[165]``
   * - -32
     - ``uop_i[270]``
     - ``fpu_na_o[0]``
   * - -28
     - ``e1_i[873]``
     - ``value_o[81]``
   * - -28
     - ``e3_i[876]``
     - ``fpu_value_o[12]``
   * - -23
     - ``e3_i[876]``
     - ``value_o[85]``

.. list-table:: Ten worst paths of ``issue_fp`` at revision c0a9e92
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - From
     - To
   * - -83
     - ``issue_uop_i[269]``
     - ``operand_o[153]``
   * - -61
     - ``w_i[897]``
     - ``operand_o[163]``
   * - -50
     - ``issue_uop_i[624]``
     - ``fpu_pipe_req_o[63]``
   * - -35
     - ``w_i[1780]``
     - ``merge_data_o[59]``
   * - -31
     - ``issue_uop_i[269]``
     - ``hpm_o[132]``
   * - -30
     - ``w_i[1780]``
     - ``write_data_o[17]``
   * - -30
     - ``w_i[1780]``
     - ``write_addr_o[2]``
   * - -22
     - ``w_i[1780]``
     - ``merge_addr_o[0]``
   * - -22
     - ``w_i[1780]``
     - ``merge_tag_o[3]``
   * - -16
     - ``w_i[1780]``
     - ``write_na_o``

The whole-core synthesis of revision d7166b0 (``make synth``, run alongside)
shows a path that none of the unit runs can: from the privilege mode flop
(``u_priv/u_status.priv_o``) through the pending interrupt, the W decision
in ``u_retire``, the issue decision, the FP operand ready and the divide
issue into the divide scoreboard of ``u_fp`` (-97 ps), and the same chain
into the FMA-issued event of ``hpm_q`` in ``u_priv`` (-112 ps). Both end in
a flop, so they are flop-to-flop misses of the whole core, and both run
through the W decision, which the issue decision reads in the same cycle.
The LSU has no failing path in that run (worst +138 ps, from the same flop
into the store queue), so the tag-RAM path that missed by 46 ps in the last
``make synth-unit PNR_UNIT=lsu`` meets in the whole core.

``make synth-unit`` on revision d7166b0 gives ``issue_top`` 35,823 cells and
6,405 flops, 1,693 ps flop to flop and -4 ps from ``replay_entry_i`` to
``lsu_req_o``, the replay's operand override reaching ``exu_issue_entry_o``
with 38 ps to spare. ``lsu_pipe`` gives 14,438 cells and 1,356 flops,
1,290 ps flop to flop, and -41 ps from the mode in ``spec_ctl_i`` to
``fail_o``, the E3 stall paths from ``sq_full_i`` now meeting their budgets
but for -0.4 ps to ``park_enter_o``. ``priv`` gives 28,873 cells and 3,250
flops, 1,635 ps flop to flop and -134 ps from ``trap_req_i`` to
``trap_pc_o``, as before. After the change (revision 4d70549), whose only
logic in ``issue_top`` is the next W writer for the FP side, ``issue_top``
gives 33,491 cells and 6,406 flops, 1,765 ps flop to flop and -24 ps on the
same path from ``replay_entry_i`` to ``lsu_req_o``, which the change does
not touch, so the 20 ps lie in the mapping of the run. The whole ``lsu`` was
not run again.

``make target-ipc`` gives an IPC of 1.947 and ``make target-redirect``
5.00 cycles on both builds on the final revision, as before.

The change was run through ``make unit-pipe`` and top-level runs
(``make tb-run``, random latency, seed 2, all three policies of the large
build) of ``fp_bypass_chain``, ``fp_fma_chain``, ``fp_load_miss_fma``,
``fp_int_pairs``, ``review_o4_fp_pair``, ``fp_divide_miss``, ``fp_convert``,
``fp_commit_inflight``, ``pipe_bypass``, ``pipe_alu_pairs``,
``pipe_load_use``, ``smoke``, ``spec_snoop_replay``,
``spec_take_replay_store``, ``flush_shadow_defer_pair`` and
``spec_scout_load_fault``, all passing on revision fb95592, which has the
bypass tree and the W writer copy but not the thread taken out of the FP
value select. On the final revision, ``make unit-pipe`` passes with the
mirror assertion, and ``fp_bypass_chain``, ``fp_load_miss_fma``,
``review_o4_fp_pair``, ``fp_divide_miss``, ``pipe_bypass`` and ``smoke``
pass under every policy of both builds (random latency, seed 2), as do
``spec_snoop_replay`` and ``fp_int_pairs`` on the large build and
``fp_fma_chain`` on the small one.

Synthesis of the register state
-------------------------------

Each register state is laid out as five sub-units. ``u_regstate.u_control``
(``mln_regstate_control``) holds the NA bits, the producer tags and the port
decisions, and ``u_regstate.gen_slice[0..3].u_slice`` (``mln_regstate_slice``)
each hold 16 bit positions of every register of the WRF, BRF, ARF and CPF with
their load and read multiplexers. Only the load selects (19 per register with
two write ports, 12 with one), the read addresses, the port data and the read
data cross between them. ``MLN_SUBUNITS`` names them as
``regstate_int/control`` and ``regstate_int/slice0`` to ``slice3``, and the
same under ``regstate_fp``. The register files themselves stay in flops (see
Arrays in flops).

``make synth-unit PNR_UNIT=regstate_int`` and ``PNR_UNIT=regstate_fp`` keep the
sub-units apart and list their cells in a ``Cells per sub-unit`` section of
the report. These are the figures of the large build, taken before the FP
side got its own parameters in ``syn/config.mk``, so the FP figures are for
four read ports and two write ports, more than the core gives it (three and
one). Every sub-unit is well under the 40,000 cells of one layout run.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Sub-unit
     - Cells
     - Flops
   * - ``u_regstate_int/u_regstate.u_control``
     - 8,429
     - 496
   * - ``u_regstate_int/u_regstate.gen_slice[n].u_slice``, each
     - 21,874
     - 1,984
   * - ``u_regstate_fp/u_regstate.u_control``
     - 8,734
     - 512
   * - ``u_regstate_fp/u_regstate.gen_slice[n].u_slice``, each
     - 22,938
     - 2,048

The integer register state comes to 95,925 cells alone, and the FP one to
100,486. The worst flop-to-flop path of each starts at an NA bit or tag in the
control part and ends at a value flop of a slice, through the tag compare of a
merge and the select, with 1,758 ps (integer) and 1,749 ps (FP) of slack before
placement. ``make synth`` of the whole core has not been run since the split.

The control part and a slice of each side are now layout units of their own
(``regstate_int_control``, ``regstate_int_slice``, ``regstate_fp_control`` and
``regstate_fp_slice``). The FP ones take no zero register, three read ports
and one write port from ``mln_params_<unit>``, as the core gives them, and
the integer ones keep the module defaults, which are the integer side's. We
ran ``make synth-unit`` on each of the four. The slack columns are the worst
of each section of the report, at the slow corner before placement.

.. list-table::
   :header-rows: 1
   :widths: 28 12 10 16 17 17

   * - Unit
     - Cells
     - Flops
     - Flop to flop (ps)
     - From inputs (ps)
     - To outputs (ps)
   * - ``regstate_int_control``
     - 8,469
     - 496
     - 2,067
     - 133
     - 133
   * - ``regstate_int_slice``
     - 21,930
     - 1,984
     - 2,227
     - 190
     - 190
   * - ``regstate_fp_control``
     - 5,500
     - 512
     - 2,120
     - 154
     - 154
   * - ``regstate_fp_slice``
     - 17,785
     - 2,048
     - 2,310
     - 216
     - 216

With its own parameters an FP slice has 2,048 flops (four files of 32
registers of 16 bits) and 5,153 cells fewer than with the integer side's. The
worst input and output paths of every part run from the port straight through
to an output (for example ``read_addr_i`` through the read multiplexer to
``read_data_o``), so both port budgets of the SDC fall on one path and leave
it 500 ps of the cycle.

Synthesis of speculation control
--------------------------------

Speculation control is a layout unit of its own (``spec``). Its worst path in
the last whole-core synthesis ran from the DQ tail pointer through the W
decision into the replay read of the DQ. The registered flush takes the W
decision off every RAM address of the unit:

* the head of each DQ is read ahead into a buffer (two places in this
  revision, three since the head register described below), and the read
  address and enable come from flops only,
* the fail acts from flops in the shadow cycle, which clear the failed DQs,
  rewind the others and drive the restores and ``spec_ctl.fail``,
* the room flags of each DQ are flops loaded from the next-state free count,
* whether a failing branch is the one the second checkpoint follows is
  decided when the branch resolves in E1,
* the scout fail reads the MSHR state from a flop, and the replay head is
  gated in the shadow cycle by a flush flop of the unit's own,
* the hpm increments leave from flops.

The design document ("Inside speculation control") gives the rules. The
figures below come from ``make synth-unit PNR_UNIT=spec`` on this revision,
at the slow corner before placement, with the port budgets of
``syn/constraints.sdc`` (1,000 ps on each side of a port, so 500 ps from an
input to an output).

.. list-table:: ``make synth-unit PNR_UNIT=spec``
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells, flops, macros
     - 31,612, 4,125, 56
   * - Worst slack, flop or macro to flop or macro
     - 325 ps, from the read pointer of DQ 1 to itself
   * - Worst slack, input to output
     - 26 ps, ``branch_fail_i`` to ``fail_redirect_o``
   * - Next input to output
     - 89 ps, ``append_new_i`` to ``append_tag_o``

Before the last two changes of the list above, the same target gave -95 ps
from ``branch_fail_i`` to ``fail_redirect_o`` (through the sequence-number
compare) and -7 ps from ``mshr_pending_i`` to ``fail_redirect_o`` (through
the scout fail), and before the own flush flop -104 ps from ``flush_i`` to
``fail_redirect_o``. The cell count is not comparable with the ``u_spec``
row of the whole-core table below, which was synthesized inside the core
with the old RTL. 1,224 of its flops are the skid registers of
the two head buffers. ``make synth`` has not been run on this revision, so
the whole-core figures below still show the old unit.

Head register and flag flops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole-core run on revision 69ea1f5 (see "Synthesis after the registered
flush") still had two cones through speculation control. The replay entry
went from the RAM output of DQ 0 through the issue stage's operand select
into the partial products of the FMA front, and the scout fail compared the
tail and replay pointers of the oldest DQ in the cycle in which W reads it as
``fail_external_o``. Every W decision waits for that fail, so the tail
pointer led the failing paths into decode, issue, both register states, the
LSU, the privilege unit and the FPU. Two changes take both cones off:

* the head buffer of each DQ has a head register in front of the skid
  register, and the entry offered for replay is always that register, so
  the replay operands, the poison flag and the MSHR wait that decide
  ``replay_valid_o`` and the poison fail all start at a flop,
* the empty and replay-empty flags are flops loaded from the next-state
  pointers, like the room flags.

``fail_external_o`` and ``replay_valid_o`` now depend on flops of the unit
and on ``mshr_pending_i`` only. The head register costs 612 flops per DQ and
one cycle of latency from an empty buffer (design document, "Head buffer").

The W decision itself got a smaller change in ``mln_issue_retire`` and
``mln_issue_restart``: the fall-through PC, the predicted start of a new
epoch, the taken check of a failing branch and the next sequence numbers are
summed per slot, and the slot picked by the decision selects a finished sum.

We ran ``make synth-unit`` on each unit before (revision b0c8179) and after
the changes. ``issue_top`` was not run again, because none of its logic
outside the black boxes changed. The slack columns are the worst of each
section of the report, at the slow corner before placement.

.. list-table:: ``make synth-unit`` before and after the head register
   :header-rows: 1
   :widths: 18 12 14 12 14 14 16

   * - Unit
     - Revision
     - Cells
     - Flops
     - Flop to flop (ps)
     - Input to output (ps)
     - Worst input to output path
   * - ``spec``
     - b0c8179
     - 31,612
     - 4,125
     - 325
     - 26
     - ``branch_fail_i`` to ``fail_redirect_o``
   * - ``spec``
     - ded839f
     - 36,055
     - 5,355
     - 982
     - -14
     - ``branch_fail_i`` to ``fail_redirect_o``
   * - ``issue_retire``
     - b0c8179
     - 8,924
     - 81
     - 1,939
     - -574
     - ``w_i`` to ``redirect_o``
   * - ``issue_retire``
     - 99464ff
     - 7,579
     - 81
     - 1,863
     - -329
     - ``w_i`` to ``flush_seq_o``
   * - ``issue_fp``
     - b0c8179
     - 6,028
     - 260
     - 1,851
     - -99
     - ``w_i`` to ``hpm_o``
   * - ``issue_top``
     - b0c8179
     - 33,886
     - 6,404
     - 1,761
     - -170
     - ``replay_valid_i`` to ``lsu_req_o``
   * - ``fpu_fma_front``
     - b0c8179
     - 31,996
     - 474
     - 2,304
     - 347 (input to flop)
     - ``req_i`` to the partial products

In ``spec`` the worst flop-to-flop path is in both runs the update of a read
pointer (compare with the tail, read enable, increment), and the paths from
the tail pointer into the epoch state, which followed it at about 1,180 ps,
are gone. The input-to-output path from ``branch_fail_i`` to
``fail_redirect_o`` is logic that the change did not touch: half of its
delay is the buffer tree that spreads the young-epoch select over the
restart fields, and it moved by 40 ps with the mapping of the larger unit.
The front half of the multiply-add needs 1,153 ps from its request, so the
issue stage has to deliver the FP operands within 1,347 ps of the clock edge,
which the replay entry now starts from a flop.

``issue_fp`` keeps -99 ps. Its worst paths run from the W slots and
``behind_i`` through the 5-bit destination compare of the W forward and the
operand select into ``operand_o`` and ``hpm_o``, and about 170 ps of each is
the buffer tree that spreads the select over the 64 operand bits. A variant
that compared both W slots and picked the slot after the compare gave
-121 ps and was not kept. Closing it needs the forward decision in a flop,
for example a compare against the W destination made one cycle ahead.

``issue_retire`` is still combinational from the W register, which sits in
``mln_issue_stages``, to the flush register and the ports to speculation
control, the register states and the privilege unit. What is left of its
paths (``w_i`` to ``flush_seq_o``, ``trap_req_o`` and ``redirect_o``, each
about -325 ps) is the W decision itself, about 20 gates from the slot
valids to the last select. Closing it against the port budgets needs the W
register, or a copy of the fields that the decision reads, inside the unit.

The change was run through ``make unit-spec`` (both builds),
``make unit-pipe`` and ``make target-mlp target-redirect target-ipc``, and
through 30 suite runs of the speculation, replay and FP programs on the large
build: ``spec_snoop_replay`` (three runs), ``spec_scout_load_fault`` (two),
``spec_branch_second_checkpoint`` (two), ``spec_late_marks_three``,
``spec_r13_two_hits``, ``spec_irq_reexecute``, ``spec_ecall_ahead``,
``defer_1`` to ``defer_4``, ``review_t3_take_replay``,
``review_t4_snoop_young``, ``review_s10_late_fail``, ``flush_double_fail``,
``flush_commit_fail``, ``flush_shadow_defer_pair``, ``fp_load_miss_fma``
(two), ``fp_divide_miss``, ``fp_divsqrt_fail``, ``fp_epoch_flags``,
``fp_commit_inflight``, ``fp_fma_chain``, ``fp_hpm_events`` and ``fp_2``.
Every run passed except ``review_t4_snoop_young`` under the exclusive
policy, which misses its cover point as listed in the known issues. The
targets give a cycle ratio of 0.302 (140,978 cycles against 466,969) with
7.14 MSHRs busy on average, an IPC of 1.947 and 5.00 cycles from a deferred
mispredict to its redirect in both builds. The rest of the suite and the
small build apart from ``kernel_mispredict`` were not run on this change.
``make formal`` passes on the change once the invariants of the NA harness
follow the three-place head buffer, with the offer bound of
``p_dq_offer_in_time`` at two cycles and the speculation-control cover run to
nine steps (formal document, "Results").

The ten worst paths of each section after the change follow, with the
flops named as in the report (Yosys names a flop after the output it
drives, so ``tail_o`` is the tail pointer).

.. list-table:: ``make synth-unit PNR_UNIT=spec`` at ded839f, flop to flop
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 982
     - ``gen_dq[0].gen_queue.u_dq.read_q[2]/QN``
     - ``gen_dq[0].gen_queue.u_dq.read_q[6]/D``
   * - 1,372
     - ``open_q[1]/QN``
     - ``gen_dq[1].gen_queue.u_dq.empty_o/D``
   * - 1,379
     - ``open_q[1]/QN``
     - ``gen_dq[1].gen_queue.u_dq.replay_empty_o/D``
   * - 1,392
     - ``gen_dq[0].gen_queue.u_dq.tail_o[2]/QN``
     - ``gen_dq[0].gen_queue.u_dq.gen_bank[0].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeregfile_32x46.u_macro/waddr_in[3]``
   * - 1,438
     - ``gen_dq[0].gen_queue.u_dq.read_q[1]/QN``
     - ``gen_dq[0].gen_queue.u_dq.gen_bank[0].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeregfile_32x46.u_macro/raddr_in[0]``
   * - 1,493
     - ``open_q[1]/QN``
     - ``gen_dq[1].gen_queue.u_dq.tail_o[5]/D``
   * - 1,561
     - ``gen_dq[0].gen_queue.u_dq.tail_o[0]/QN``
     - ``gen_dq[0].gen_queue.u_dq.read_q[0]/D``
   * - 1,561
     - ``gen_dq[1].gen_queue.u_dq.tail_o[0]/QN``
     - ``gen_dq[1].gen_queue.u_dq.landing_bank_q/D``
   * - 1,598
     - ``gen_dq[1].gen_queue.u_dq.tail_o[0]/QN``
     - ``gen_dq[1].gen_queue.u_dq.gen_bank[1].u_ram.gen_macro.read_q/D``
   * - 1,607
     - ``open_q[1]/QN``
     - ``instret_q[18]/D``

.. list-table:: ``make synth-unit PNR_UNIT=spec`` at ded839f, input to output
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -14
     - ``branch_fail_i[96]``
     - ``fail_redirect_o[72]``
   * - 6
     - ``replay_fault_i``
     - ``fail_redirect_o[11]``
   * - 71
     - ``branch_fail_i[96]``
     - ``restart_seq_o[10]``
   * - 78
     - ``branch_fail_i[96]``
     - ``trace_event_o[7]``
   * - 80
     - ``replay_fault_i``
     - ``restart_seq_o[6]``
   * - 96
     - ``append_new_i[0]``
     - ``append_tag_o[12]``
   * - 134
     - ``branch_fail_i[96]``
     - ``fail_o``
   * - 162
     - ``replay_fault_i``
     - ``trace_event_o[4]``
   * - 311
     - ``mshr_pending_i[4]``
     - ``ahead_stop_o``
   * - 332
     - ``behind_div_pending_i``
     - ``spec_ctl_o[4]``

.. list-table:: ``make synth-unit PNR_UNIT=issue_retire`` at 99464ff, input to output
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -329
     - ``w_i[1894]``
     - ``flush_seq_o[10]``
   * - -325
     - ``w_i[1891]``
     - ``trap_req_o[137]``
   * - -324
     - ``w_i[1784]``
     - ``redirect_o[10]``
   * - -299
     - ``w_i[1894]``
     - ``flush_o``
   * - -283
     - ``w_i[1894]``
     - ``rd_write_o[1]``
   * - -280
     - ``w_i[1894]``
     - ``start_o[43]``
   * - -274
     - ``w_i[1891]``
     - ``trap_o[135]``
   * - -251
     - ``w_i[1891]``
     - ``trap_seq_o[0]``
   * - -241
     - ``w_i[1894]``
     - ``sq_retire_o[0]``
   * - -232
     - ``w_i[1894]``
     - ``take_include_o[0]``

Tag positions from flops
~~~~~~~~~~~~~~~~~~~~~~~~

The room flags that W checks before an append were already flops, loaded
from the next-state free count, and after the head register and flag flops
the only value that a DQ still computed from its pointers in the cycle of an
append was the producer tag. The tag took the tail of the DQ that the W
decision picked and added one for the second of two appends into the same DQ,
so the adder sat behind the W decision on its way into the register states.
Each DQ now keeps the tail plus one in a flop of its own (``second_tail_o``),
which also gives the RAM row of the second append, and the W decision only
selects one of four positions (design document, "DQ pointers").

A first version added one to the tail of each candidate ahead of the
select (revision 2096a87). Yosys's ``opt_share`` merged those adders into one
behind the select, and ``append_new_i`` to ``append_tag_o`` gained 50 ps
only. The flop removes the adder from the path.

.. list-table:: ``make synth-unit PNR_UNIT=spec`` before and after the tag positions
   :header-rows: 1
   :widths: 14 12 10 16 24 24

   * - Revision
     - Cells
     - Flops
     - Flop to flop (ps)
     - Input to output (ps)
     - ``append_new_i`` to ``append_tag_o`` (ps)
   * - d7166b0
     - 35,949
     - 5,355
     - 982
     - -29, ``branch_fail_i`` to ``fail_redirect_o``
     - 40
   * - 2096a87
     - 36,107
     - 5,355
     - 969
     - 74, ``branch_fail_i`` to ``fail_redirect_o``
     - 90
   * - 82b7e7c
     - 36,031
     - 5,367
     - 933
     - 20, ``replay_fault_i`` to ``fail_redirect_o``
     - 189

The worst flop-to-flop path is in every run the update of a read pointer
(compare with the tail, read enable, increment), and the worst input-to-output
path is the restart select behind ``branch_fail_i`` or ``replay_fault_i``.
Neither was changed, and both move by up to 100 ps from one mapping of the
unit to the next. The 12 new flops hold the tail-plus-one pointers.
Read with ``report_checks`` from the netlists of the same runs, the path
from the RAM write address of a DQ to its tail flops goes from 1,390 ps to
1,685 ps of slack, and the worst paths from the inputs into the room flags
(782 ps) and into the tail flops (620 ps) stay where they were.

``issue_retire`` was not changed. ``make synth-unit PNR_UNIT=issue_retire``
on d7166b0 gives 7,579 cells, 81 flops, 1,863 ps flop to flop and -329 ps
input to output (``w_i`` to ``flush_seq_o``), as on revision 99464ff. Its
inputs from speculation control (``dq_room_i``, ``dq_half_i``,
``dq_three_quarter_i``, ``fail_external_i``, ``cpf_free_i``,
``spec_allowed_i`` and ``spec_ctl_i``) are flops in ``mln_spec`` or selects
of flops by epoch. ``replay_valid_i`` is the one exception, because it
depends on ``mshr_pending_i`` of the LSU. None of the W decision's
inputs reads a DQ RAM output or compares DQ pointers in its own cycle.

.. list-table:: ``make synth-unit PNR_UNIT=spec`` at 82b7e7c, flop to flop
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 933
     - ``gen_dq[1].gen_queue.u_dq.read_q[1]/QN``
     - ``gen_dq[1].gen_queue.u_dq.read_q[6]/D``
   * - 1,397
     - ``open_q[0]/QN``
     - ``gen_dq[0].gen_queue.u_dq.replay_empty_o/D``
   * - 1,423
     - ``open_q[0]/QN``
     - ``gen_dq[0].gen_queue.u_dq.empty_o/D``
   * - 1,428
     - ``gen_dq[1].gen_queue.u_dq.read_q[5]/QN``
     - ``gen_dq[1]`` bank 0 RAM, ``raddr_in[4]``
   * - 1,458
     - ``open_q[0]/QN``
     - ``gen_dq[0].gen_queue.u_dq.second_tail_o[5]/D``
   * - 1,508
     - ``open_q[0]/QN``
     - ``gen_dq[0].gen_queue.u_dq.tail_o[6]/D``
   * - 1,561
     - ``gen_dq[0].gen_queue.u_dq.tail_o[0]/QN``
     - ``gen_dq[0].gen_queue.u_dq.landing_bank_q/D``
   * - 1,561
     - ``gen_dq[0].gen_queue.u_dq.tail_o[0]/QN``
     - ``gen_dq[0].gen_queue.u_dq.read_q[0]/D``
   * - 1,577
     - ``open_q[1]/QN``
     - ``commit_instret_o[15]/D``
   * - 1,583
     - ``open_q[1]/QN``
     - ``instret_q[34]/D``

.. list-table:: ``make synth-unit PNR_UNIT=spec`` at 82b7e7c, input to output
   :header-rows: 1
   :widths: 12 44 44

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 20
     - ``replay_fault_i``
     - ``fail_redirect_o[79]``
   * - 101
     - ``replay_fault_i``
     - ``restart_seq_o[0]``
   * - 136
     - ``branch_fail_i[96]``
     - ``trace_event_o[6]``
   * - 168
     - ``branch_fail_i[96]``
     - ``restart_seq_o[13]``
   * - 189
     - ``append_new_i[1]``
     - ``append_tag_o[10]``
   * - 206
     - ``replay_fault_i``
     - ``trace_event_o[5]``
   * - 271
     - ``behind_div_pending_i``
     - ``spec_ctl_o[4]``
   * - 271
     - ``behind_div_pending_i``
     - ``trace_event_o[8]``
   * - 274
     - ``replay_fault_i``
     - ``fail_o``
   * - 295
     - ``behind_div_pending_i``
     - ``commit_copy_o``

The change was run through ``make lint-verilator-large lint-verilator-small
lint-slang-large lint-slang-small``, ``make unit-spec`` (both builds, seeds 1
to 3, the deep run and the full runs of seeds 1, 2 and 4), ``make formal``
(the six proof and cover tasks and the three simulation seeds of the
harnesses) and ``make target-mlp``, and through ``make tb-run`` on revision
82b7e7c with these programs: ``spec_scout_load_fault``,
``review_s3_poison_kill``, ``spec_take_replay_store``, ``spec_snoop_replay``,
``spec_branch_second_checkpoint``, ``spec_late_marks_three``,
``spec_r13_two_hits``, ``spec_ecall_ahead``, ``spec_page_fault_ahead``,
``flush_shadow_defer_pair``, ``review_o1_commit_inflight`` and the generated
``defer_1`` to ``defer_3``. Each ran at fixed latency with seed 1 under the
exclusive and simultaneous policies of the large build and the exclusive
policy of the small build. The DQ overflow and scout programs
(``spec_scout_load_fault``, ``review_s3_poison_kill``, ``defer_1``) and
``spec_take_replay_store`` also ran at random latency with 20 % snoops, seeds 1
to 3 under both policies of the large build, and ``spec_scout_load_fault``,
``review_s3_poison_kill`` and ``defer_1`` seeds 2 and 3 on the small build.
All 72 runs passed. ``make target-mlp`` gives a cycle ratio of 0.302
(140,978 cycles against 466,969) with 7.14 MSHRs busy on average, the same
cycle counts as on revision ded839f. The room check did not change, so no
append is refused that was accepted before, and ``make policy-ratio`` was
not run.

Whole-core synthesis of 2272ede
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on revision 2272ede, with the DQ tag positions and next empty
flags, the bypass tree, the FP writer copy and the registered interrupt
request, gives 797,660 cells (77,664 flops) and 108 macros, and -280.7 ps
worst setup slack before placement. The privilege mode no longer starts the
paths into the W decision. Those now start at the epoch-open flag of
speculation control and pass through the W decision into the issue stage's
hold and the decode buffer, the register states and the DQ head loads.

.. list-table:: ``make synth`` at 2272ede, worst setup slack per unit
   :header-rows: 1
   :widths: 24 18 18 40

   * - Unit
     - Failing endpoints
     - Worst slack (ps)
     - Worst path
   * - ``u_fetch``, ``u_icache``, ``u_exu``, ``u_lsu``, ``u_mmu``, ``u_biu``
     - 0
     - positive
     -
   * - ``u_fpu``
     - 273
     - -280.7
     - privilege mode (``u_priv/u_status.priv_o[1]``) to the FMA front's
       partial products
   * - ``u_decode``
     - 1,511
     - -216.2
     - ``u_spec/open_q[0]`` to the decode buffer
   * - ``u_regstate_fp``
     - 6,144
     - -172.4
     - ``u_spec/open_q[0]`` to the CPF
   * - ``u_spec``
     - 2,448
     - -146.4
     - ``u_spec/open_q[0]`` to the skid register of DQ 0
   * - ``u_regstate_int``
     - 4,656
     - -79.6
     - ``u_spec/open_q[0]`` to the WRF
   * - ``u_priv``
     - 1
     - -58.8
     - ``u_spec/open_q[0]`` to the FMA-issued counter
   * - ``u_issue``
     - 30
     - -33.2
     - ``u_spec/open_q[0]`` to the FP divide scoreboard

Whole-core synthesis of d7166b0 and the next empty flags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on revision d7166b0, which has the head register and flag
flops but not the tag positions above, gives 795,492 cells (77,607 flops)
and 108 macros, and -270 ps worst setup slack before placement.

.. list-table:: ``make synth`` at d7166b0, worst setup slack per unit
   :header-rows: 1
   :widths: 24 18 18 40

   * - Unit
     - Failing endpoints
     - Worst slack (ps)
     - Worst path
   * - ``u_fetch``, ``u_icache``, ``u_exu``, ``u_lsu``, ``u_mmu``, ``u_biu``
     - 0
     - positive
     -
   * - ``u_fpu``
     - 272
     - -270.1
     - thread select of the issue stage to the FMA front
   * - ``u_decode``
     - 1,511
     - -263.5
     - privilege mode to the decode buffer
   * - ``u_regstate_fp``
     - 6,954
     - -242.1
     - privilege mode to the CPF
   * - ``u_spec``
     - 2,454
     - -165.4
     - privilege mode to the skid register of DQ 0
   * - ``u_regstate_int``
     - 5,952
     - -140.8
     - privilege mode to the WRF
   * - ``u_priv``
     - 1
     - -111.9
     - privilege mode to an hpm counter
   * - ``u_issue``
     - 239
     - -97.2
     - privilege mode to the FP divide scoreboard

No listed path starts at a DQ pointer or a DQ RAM output any more. Except in
the FPU, every worst path starts at the privilege mode flop
(``u_priv/u_status.priv_o[0]``), goes through about 15 cells of the
privilege unit into the W decision in ``u_issue/u_retire``, and from there
through the operand select and the FP issue logic into the issue decision. In
``u_spec`` the three worst endpoints are the skid register (-165.4 ps) and
the head register (-76.4 ps) of DQ 0, whose loads the replay take enables,
and the replay-empty flag of DQ 0 (-153.8 ps), which compared the tail and
replay pointers after the appends of the W decision and the take had been
added.

The last of these is taken off in revision 5f2fced. The appends, retires and
take now select the next empty and replay-empty flags from flags of the
current flops (design document, "DQ pointers"), and no pointer sum or
compare follows them. ``make synth-unit PNR_UNIT=spec`` on 5f2fced gives
36,323 cells, 5,367 flops, 982 ps flop to flop (the read pointer of DQ 0)
and 29 ps input to output (``branch_fail_i`` to ``fail_redirect_o``), and
159 ps from ``append_new_i`` to ``append_tag_o``. Read with
``report_checks`` from its netlist, the worst path from an input into the
empty flags has 924 ps of slack, against 504 ps on d7166b0. ``make synth``
has not been run on 5f2fced.

Revision 5f2fced passes the four lint targets, ``make elab-large elab-small``,
``make unit-spec`` and ``make formal`` as listed above, and ``make
target-mlp`` gives the same 140,978 and 466,969 cycles. On the large build,
``spec_scout_load_fault``, ``review_s3_poison_kill``, ``spec_snoop_replay``,
``flush_shadow_defer_pair``, ``spec_branch_second_checkpoint``,
``spec_take_replay_store`` and ``defer_1`` passed ``make tb-run`` at fixed
latency with seed 1 under both speculating policies, and
``spec_scout_load_fault``, ``review_s3_poison_kill`` and ``defer_1`` at
random latency with 20 % snoops and seed 2 under both (20 runs).
On the small build, ``spec_scout_load_fault``, ``review_s3_poison_kill``,
``defer_1``, ``spec_snoop_replay`` and ``flush_shadow_defer_pair`` passed at
fixed latency with seed 1 under the exclusive policy, and
``spec_scout_load_fault`` at random latency with 20 % snoops and seed 2
(6 runs). The other programs of the list above were not run again on
5f2fced.

The take of the head buffer is left. The issue stage decides it after the W
decision, and in the DQ it enables 612 head and 612 skid flops of each
queue. Letting the skid register load from the RAM output whenever it is
empty, whatever the take, would halve that load, while the head register
still needs the take. The W decision itself, behind the privilege unit, is
outside the DQ.

Synthesis of the whole core
---------------------------

The figures in this section come from ``make synth`` on the revision with the
registered hold of the pipeline, the four-entry decode buffer, the FP operand
bypass, the divider's registered ready and the LSU and I-cache timing
changes. The only RTL changes after it are in the BIU: the rule that a
write-back held behind a buffered fill of its line does not hold back that
fill, and the two fill-request buffers made one module
(``mln_biu_fill_buffer``) with the same logic.

The large build synthesizes to 751,890 standard cells (69,341 of them flops)
and 108 macros. Cell area is 91,296 um\ :sup:`2` and macro area
39,472 um\ :sup:`2`. Areas are the Liberty cell areas, without placement
density or halos. The ``mln_core`` row holds the reset synchronizer, the
counter sums and the registered trace.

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
     - 38,986
     - 3,502
     - 12
     - 4,589
     - 7,338
   * - ``u_icache``
     - 55,986
     - 4,953
     - 10
     - 6,830
     - 11,696
   * - ``u_decode``
     - 11,446
     - 1,511
     - 0
     - 1,513
     - 0
   * - ``u_issue``
     - 56,767
     - 6,549
     - 0
     - 6,883
     - 0
   * - ``u_exu``
     - 43,047
     - 1,146
     - 0
     - 4,777
     - 0
   * - ``u_regstate_int``
     - 96,001
     - 8,432
     - 0
     - 11,907
     - 0
   * - ``u_regstate_fp``
     - 76,670
     - 8,704
     - 0
     - 9,856
     - 0
   * - ``u_fpu``
     - 63,564
     - 2,261
     - 0
     - 6,989
     - 0
   * - ``u_spec``
     - 19,570
     - 1,795
     - 56
     - 2,252
     - 4,615
   * - ``u_lsu``
     - 174,904
     - 18,019
     - 18
     - 21,172
     - 11,696
   * - ``u_mmu``
     - 57,882
     - 5,154
     - 12
     - 7,100
     - 4,128
   * - ``u_priv``
     - 31,758
     - 3,248
     - 0
     - 3,885
     - 0
   * - ``u_biu``
     - 18,581
     - 3,070
     - 0
     - 2,586
     - 0
   * - ``mln_core``
     - 6,728
     - 997
     - 0
     - 957
     - 0
   * - Total
     - 751,890
     - 69,341
     - 108
     - 91,296
     - 39,472

The layout sub-units, and the top level of each unit that is split (what
stays in the unit outside its sub-units):

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Sub-unit
     - Cells
     - Flops
     - Macros
   * - ``u_mmu/u_dtlb``
     - 18,422
     - 2,797
     - 0
   * - ``u_mmu/u_l2tlb``
     - 15,099
     - 1,543
     - 12
   * - ``u_mmu/u_walker``
     - 20,416
     - 252
     - 0
   * - ``u_mmu/u_walk_cache``
     - 3,794
     - 562
     - 0
   * - ``u_lsu/u_pipe``
     - 14,122
     - 1,316
     - 0
   * - ``u_lsu/u_pmp``
     - 22,020
     - 0
     - 0
   * - ``u_lsu/u_sq_data``
     - 30,039
     - 3,072
     - 0
   * - ``u_lsu/u_sq``
     - 26,259
     - 2,770
     - 0
   * - ``u_lsu/u_mshr``
     - 27,053
     - 4,749
     - 0
   * - ``u_lsu/u_dcache``
     - 25,482
     - 2,606
     - 18
   * - ``u_lsu/u_marks``
     - 16,506
     - 2,048
     - 0
   * - ``u_lsu/u_seq``
     - 8,279
     - 756
     - 0
   * - ``u_icache/u_pmp``
     - 21,987
     - 0
     - 0
   * - ``u_fpu/u_fma_front``
     - 31,027
     - 474
     - 0
   * - ``u_fpu/u_fma_back``
     - 18,044
     - 758
     - 0
   * - ``u_fpu/u_divsqrt``
     - 8,489
     - 526
     - 0
   * - ``u_fpu/u_to_int``
     - 3,129
     - 211
     - 0
   * - ``u_issue/u_fp``
     - 6,024
     - 260
     - 0
   * - ``u_issue/u_retire``
     - 8,492
     - 81
     - 0
   * - ``u_issue/u_operands``
     - 7,346
     - 0
     - 0
   * - ``u_exu/u_multiplier``
     - 21,560
     - 802
     - 0
   * - ``u_exu/u_divider``
     - 6,647
     - 344
     - 0
   * - ``u_regstate_int/u_regstate.u_control``
     - 8,565
     - 496
     - 0
   * - ``u_regstate_int/u_regstate.gen_slice[0].u_slice``
     - 21,859
     - 1,984
     - 0
   * - ``u_regstate_int/u_regstate.gen_slice[1].u_slice``
     - 21,859
     - 1,984
     - 0
   * - ``u_regstate_int/u_regstate.gen_slice[2].u_slice``
     - 21,859
     - 1,984
     - 0
   * - ``u_regstate_int/u_regstate.gen_slice[3].u_slice``
     - 21,859
     - 1,984
     - 0
   * - ``u_regstate_fp/u_regstate.u_control``
     - 5,528
     - 512
     - 0
   * - ``u_regstate_fp/u_regstate.gen_slice[0].u_slice``
     - 17,785
     - 2,048
     - 0
   * - ``u_regstate_fp/u_regstate.gen_slice[1].u_slice``
     - 17,785
     - 2,048
     - 0
   * - ``u_regstate_fp/u_regstate.gen_slice[2].u_slice``
     - 17,785
     - 2,048
     - 0
   * - ``u_regstate_fp/u_regstate.gen_slice[3].u_slice``
     - 17,787
     - 2,048
     - 0
   * - ``u_icache``, top level
     - 33,999
     - 4,953
     - 10
   * - ``u_issue``, top level
     - 34,905
     - 6,208
     - 0
   * - ``u_exu``, top level
     - 14,840
     - 0
     - 0
   * - ``u_regstate_int``, top level
     - 0
     - 0
     - 0
   * - ``u_regstate_fp``, top level
     - 0
     - 0
     - 0
   * - ``u_fpu``, top level
     - 2,875
     - 292
     - 0
   * - ``u_lsu``, top level
     - 5,144
     - 702
     - 0
   * - ``u_mmu``, top level
     - 151
     - 0
     - 0

Every layout unit is under the 40,000 cells that one layout run can take. The
largest are the issue stage's top level (34,905 cells, most of them the E1
to W payload registers), the I-cache's top level (33,999) and the front half
of the multiply-add (31,027). Each register state holds four copies of its
32 registers (WRF, BRF, ARF and, in the large build, CPF) in flops, with the
single-cycle copies between them and the read multiplexers, which is why it
is laid out as a control part and four bit slices.

Timing
~~~~~~

Setup is checked at the slow corner against the 2,500 ps clock, with ideal
clocks and no wire load, on a netlist that has not been buffered or sized, so
high-fanout nets are slower here than they will be after placement and wires
are missing. An endpoint is a flop data pin or a macro input of the unit (for
``mln_core``, the output ports). The summary counts every path into the unit,
from registers and from the inputs.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Endpoints
     - Failing
     - WNS (ps)
     - TNS (ps)
   * - ``u_fetch``
     - 7,090
     - 2,576
     - -942
     - -1,868,381
   * - ``u_icache``
     - 9,933
     - 2,816
     - -688
     - -592,087
   * - ``u_decode``
     - 1,517
     - 1,511
     - -711
     - -884,015
   * - ``u_issue``
     - 6,951
     - 6,537
     - -624
     - -1,378,319
   * - ``u_exu``
     - 1,174
     - 142
     - -565
     - -69,364
   * - ``u_regstate_int``
     - 9,424
     - 8,432
     - -566
     - -3,190,421
   * - ``u_regstate_fp``
     - 9,728
     - 8,704
     - -560
     - -3,739,472
   * - ``u_fpu``
     - 2,293
     - 755
     - -1,166
     - -586,525
   * - ``u_spec``
     - 8,389
     - 360
     - -1,594
     - -462,646
   * - ``u_lsu``
     - 43,387
     - 9,784
     - -890
     - -5,885,609
   * - ``u_mmu``
     - 9,006
     - 4,391
     - -531
     - -605,079
   * - ``u_priv``
     - 9,744
     - 25
     - -665
     - -4,364
   * - ``u_biu``
     - 5,114
     - 0
     - 0
     - 0
   * - ``mln_core``
     - 4,270
     - 204
     - -151
     - -14,813

The worst slack is -1,594 ps, into the DQ's replay read in ``u_spec``. The
run before the changes of this revision, on the same flow and SDC, gave
-1,901 ps into the LSU (leaving out the reset net that then reached the
divider's ready as data, which gave -127,205 ps), and the run before debug
mode and FP deferral gave -1,816 ps. Every unit except the BIU still fails,
and nearly every failing path still starts at the tail pointer of the second
deferred queue (``u_spec/gen_dq[1].gen_queue.u_dq.tail_o``). On the worst
path into fetch the room check of the DQ takes 1,070 ps, of which 508 ps is
one inverter that drives 22 loads before any buffering, and the W decision in
``u_issue`` another 885 ps. Read from the units that the worst paths pass
through, the path then no longer goes through the hold. It goes back into
``u_spec`` as the fail,
commit and replay decisions of that cycle, which pick the replay entry and
read address of the DQ (the worst path), and into ``u_issue`` as the flush of
E1 to W. The flush then gates the E1 branch resolution, which reaches the
return stack and the fetch queue (-943 ps), the divider's operands
(-565 ps), the FPU's first stage (-1,166 ps) and the W-time state of the
register files (-566 ps). The LSU, which led the last run at -1,901 ps, is at
-890 ps, and the hpm counters at -665 ps.

What would close it is a flush that leaves W from a flop: the fail, trap,
refetch and squash decided at W would kill the younger stages one cycle
later, with the E1 branch resolution and the LSU requests of that cycle
suppressed from flops of their own, and the replay read of the DQ started
from the registered decision. That is a change of the same size as the
registered hold, and it has not been made.

Hold of the pipeline
~~~~~~~~~~~~~~~~~~~~

Two RTL changes take the hold of the pipeline off the decisions that W makes
in the same cycle, and the figures above include them. The hold of E1..E3,
issue, the LSU, the EXU, the FPU and the MMU is

``advance = !lsu_stall && !hold_q``

where ``hold_q`` is a flop in ``mln_issue``. W still decides every slot
exactly from its own registers, but that decision only reaches the W
registers, the register files, the DQ append and the flop of the hold.

We looked at three ways to get there.

* Register the hold and give W a one-pair skid. The pair that leaves E3 in
  the cycle W starts to wait lands in the skid. Every operand source that
  names W (``OperandE1FromW0``, ``OperandE2FromW1`` and so on) then points at
  the skid for the younger pair but at W for the waiting one, and the bypass
  in the issue stage has to look at five stages. We found no simple rule for
  this that keeps the pickup exact.
* Kill the waiting op and everything younger and refetch. This suits rare
  waits, but most W waits are parked loads. Killing a parked load gives up
  its claim on the fill, so a snooped or evicted line can make it miss
  again, and forward progress would no longer rest on the park.
* Compute the wait one cycle early. This is what we do, with a guess that
  may hold the pipeline in a cycle in which W turns out not to wait, but
  never misses a wait.

W can only wait on a slot that is a parked load or a ``wfi`` in slot 0. The
table gives each wait of ``mln_issue_retire`` and how the hold covers it.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - W waits when
     - Covered by
   * - A replayed load misses again and parks
     - the parked guess
   * - A load parks without speculation (policy off, speculation blocked
       after a fail, no MSHR or an older divide still to write)
     - the parked guess
   * - An ahead load parks with every MSHR busy and no replay ready
     - the parked guess
   * - A parked load gets its data (one cycle)
     - the parked guess of the cycle before
   * - A ``wfi`` waits for its wake-up
     - the ``wfi`` guess
   * - The epoch closes while an ahead slot would defer
     - No wait. The slot is squashed and fetched again without speculation.

The guess for the next cycle is taken from the pair that W will hold then.
When the pipeline moves, that is the E3 pair with the LSU's response: a
memory op whose response is deferred, without an NA base, a poison or an
exception, may park. When it does not move, it is the W slots that stay: a
slot stays parked unless its data arrives this cycle. A slot 0 ``wfi`` may
wait in both cases. The response of the L1D, DTLB and PMP in E3 therefore
still decides the hold, but only through the flop. The assertion
``hold_covers_wait`` in ``mln_issue`` checks that W never waits while the
pipeline moves.

A guess that W does not need costs one bubble. This happens once for every
load that defers with its MSHR, for every miss that takes the first
checkpoint, and for every ``wfi`` that is already woken. A load that parks
and later gets its data loses nothing, because the hold drops in the cycle
the data arrives, as before.

A held consumer in E1 or E2 picks up its W operand only when the pipeline
moves or the LSU alone stalls. While ``hold_q`` is set, W may still hold a
load without its data, and the payload of a W slot that has left is kept
until the pipeline moves again, so the operand is then final.

Decode sits in front of the issue decision, which is still late because it
contains the hold, the scoreboard and the pairing. Decode keeps four
entries, of which the first two are the issue slots. It pops from the fetch
queue as many instructions as its registered count has room for (two up to
two entries held, one with three, none when full), so the pop and every state
update of fetch, the RAS, the predictor and the I-cache no longer wait on
``issue_take``. The take still compacts the four entries in the same cycle.
With two entries at the start of a cycle a pair can issue and two arrive, so
dual issue keeps going at steady state. A flush or redirect clears the
entries, and fetch empties its queue in the same cycle, so a pop in that
cycle needs no gating.

``make synth-unit PNR_UNIT=decode`` shows the cost and the gain. The unit
grows from 6,035 cells (754 flops) to 11,923 cells (1,511 flops). Before,
the worst path to ``fetch_pop_o`` started at ``issue_take_i`` (228 ps of
slack within the port budgets). After, no path joins the two, and the worst
path to ``fetch_pop_o`` starts at ``fetch_insn_i`` (419 ps). The take still
reaches the entries, with 1,077 ps of slack.

The targets and the front-end measurement were run before and after both
changes, at fixed latency.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measurement
     - Before
     - After
   * - ``make target-ipc`` (``kernel_dep_add``)
     - 1.947
     - 1.947
   * - ``make target-mlp``, cycles under the exclusive policy
     - 141,322
     - 141,488
   * - ``make target-mlp``, cycle ratio to policy off
     - 0.303
     - 0.303
   * - ``make target-mlp``, MSHRs busy on average
     - 7.15
     - 7.14
   * - ``make target-redirect``, both builds
     - 4.00
     - 4.00
   * - ``measure-fetch``, straight-line code and loop
     - 1.983 and 1.988
     - 1.983 and 1.988

``make synth-unit PNR_UNIT=issue`` gives a worst flop-to-flop slack of
+1,089 ps after the changes (50,205 cells) and +1,159 ps before them (50,759
cells). In both, the worst path runs from ``w_payload_q`` through the W
decision to the sequence numbers and the next PC of W, which the changes
leave alone. A unit alone cannot show the cone, because the hold only became
long on its way through the other units. What it does show is where the hold
leaves ``mln_issue``. We timed the worst path from a flop to a few outputs of
both netlists with OpenSTA (the output budget of the constraints applies).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Output of ``mln_issue``
     - Slack before (ps)
     - Slack after (ps)
   * - ``exec_hold_o``
     - 502
     - 1,127
   * - ``exu_hold_o``, ``fpu_hold_o``
     - 443
     - 1,075
   * - ``issue_take_o``
     - 362
     - 387
   * - ``decode_flush_o``
     - 536
     - 527
   * - ``redirect_o``
     - 185
     - 84
   * - ``lsu_req_o``
     - 177
     - 127

The hold now leaves from ``hold_q`` and arrives about 630 ps earlier in every
unit that it stalls. The take, the flush, the redirect and the LSU request
still start at the W registers and pass the W decision, so those paths remain
and are now the deepest of the cone, as the whole-core figures above show.

Worst paths per unit
~~~~~~~~~~~~~~~~~~~~

Each table lists the ten worst setup paths that start at a flop or macro and
end in the unit. A flop is named by its RTL register, with the submodule path
inside the unit joined by dots. The full timing of the worst path of every
unit is written to ``build/syn/mln_core_paths.txt``.

``u_fetch``
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -942
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fetch/u_ras.entry_q[559]/D``
   * - -722
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fetch/u_queue.block0[128]/D``
   * - -716
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fetch/u_queue.fetch_insn_o[195]/D``
   * - -711
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fetch/history_q[0]/D``
   * - -711
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fetch/u_queue.entry_q[838]/D``
   * - -691
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fetch/u_queue.block1[100]/D``
   * - -688
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fetch/u_ras.pointer_o[3]/D``

``u_icache``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -688
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_icache/u_mshr.set_o[8]/D``
   * - -688
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_icache/u_mshr.line_o[44]/D``
   * - -688
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_icache/u_mshr.way_o[2]/D``
   * - -688
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_icache/u_mshr.has_data_o[1]/D``
   * - -687
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_icache/u_mshr.no_alloc_q[1]/D``
   * - -687
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_icache/u_mshr.state_q[4]/D``
   * - -685
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_icache/u_mshr.prefetch_q[0]/D``
   * - -683
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_icache/probe_tag_q[13]/D``
   * - -675
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_icache/wait_beat_q[1]/D``
   * - -674
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_icache/scan_block_q[21]/D``

``u_decode``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -711
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_decode/issue_uop_o[179]/D``
   * - -643
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_decode/count_q[2]/D``
   * - -608
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_decode/entry_q[920]/D``

``u_issue``
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -624
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_issue/u_fp/u_divide_scoreboard.seq_o[14]/D``
   * - -593
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_issue/u_fp/fpu_div_req_o[134]/D``
   * - -590
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_issue/u_fp/u_divide_scoreboard.retired_o/D``
   * - -589
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_issue/u_fp/u_divide_scoreboard.discarded_o/D``
   * - -588
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_issue/u_fp/u_divide_scoreboard.outstanding_o/D``
   * - -583
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_issue/u_fp/u_divide_scoreboard.epoch_q/D``
   * - -583
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_issue/u_fp/u_divide_scoreboard.recorded_o/D``
   * - -583
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_issue/u_fp/u_divide_scoreboard.speculative_q/D``
   * - -581
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_issue/u_fp/u_divide_scoreboard.behind_o/D``
   * - -581
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_issue/u_fp/u_divide_scoreboard.rd_o[4]/D``

``u_exu``
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -565
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_exu/u_divider/divisor_q[10]/D``
   * - -555
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_exu/u_divider/dividend_q[12]/D``
   * - -385
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_exu/u_divider/tag_o[1]/D``
   * - -371
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_exu/u_divider/word_q/D``
   * - -371
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_exu/u_divider/op_q[0]/D``
   * - -354
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_exu/u_divider/state_q[0]/D``
   * - 1,104
     - ``u_issue/e1_payload_q[0][569]/Q``
     - ``u_exu/u_multiplier/stage1_rows_q[52]/D``
   * - 1,193
     - ``u_lsu/u_sq/data_write_index_o[1]/QN``
     - ``u_exu/u_multiplier/stage1_rows_q[324]/D``
   * - 1,201
     - ``u_lsu/u_sq/data_write_index_o[1]/QN``
     - ``u_exu/u_multiplier/stage1_word_q/D``
   * - 1,209
     - ``u_lsu/u_pipe/e3_tlb_q[37]/QN``
     - ``u_exu/u_multiplier/stage1_rows_q[304]/D``

``u_regstate_int``
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -566
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_regstate_int/u_regstate.gen_slice[0].u_slice/wrf_q[54]/D``
   * - -476
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_regstate_int/u_regstate.gen_slice[0].u_slice/arf_q[486]/D``
   * - -451
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_regstate_int/u_regstate.gen_slice[0].u_slice/cpf_q[261]/D``

``u_regstate_fp``
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -560
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_regstate_fp/u_regstate.gen_slice[0].u_slice/cpf_q[1][101]/D``
   * - -536
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_regstate_fp/u_regstate.gen_slice[0].u_slice/wrf_q[11][10]/D``
   * - -529
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_regstate_fp/u_regstate.gen_slice[0].u_slice/arf_q[0][181]/D``

``u_fpu``
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -1,166
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fpu/u_fma_front/partial_o[157]/D``
   * - -1,096
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fpu/u_fma_front/s1_o[70]/D``
   * - -915
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fpu/u_to_int/s1_q[0]/D``
   * - -836
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fpu/stage_q[37]/D``
   * - -542
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fpu/valid_q[1]/D``
   * - -498
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fpu/u_divsqrt/ready_o/D``
   * - -494
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fpu/u_divsqrt/request_q[143]/D``
   * - -472
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fpu/u_divsqrt/is_double/D``
   * - -453
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_fpu/u_divsqrt/state_q[0]/D``
   * - 961
     - ``u_fpu/u_fma_back/s3_q[86]/Q``
     - ``u_fpu/u_fma_back/result_o[10]/D``

``u_spec``
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -1,594
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_spec/gen_dq[0].gen_queue.u_dq.replay_o[0]/D``
   * - -1,551
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_spec/gen_dq[0].gen_queue.u_dq.gen_bank[1].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeregfile_32x46.u_macro/ren_in``
   * - -1,381
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_spec/gen_dq[0].gen_queue.u_dq.gen_bank[0].u_ram.gen_macro.gen_row[0].gen_column[0].gen_fakeregfile_32x46.u_macro/raddr_in[4]``
   * - -995
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_spec/gen_dq[1].gen_queue.u_dq.head_valid_o/D``
   * - -886
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_spec/gen_dq[0].gen_queue.u_dq.gen_bank[0].u_ram.gen_macro.read_q/D``
   * - -349
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_spec/redirect_cycles_q[1]/D``
   * - -315
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_spec/redirect_young_q/D``
   * - -231
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_spec/redirect_timing_q/D``
   * - 15
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_spec/start_q[195]/D``
   * - 23
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[6]/D``

``u_lsu``
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -890
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_lsu/spec_fail_o[5]/D``
   * - -797
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_lsu/u_sq_data/data_q[1853]/D``

``u_mmu``
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -531
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_mmu/u_dtlb/vaddr_q[62]/D``
   * - -478
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_mmu/u_dtlb/access_q[0]/D``
   * - -477
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_mmu/u_dtlb/ad_allowed_q/D``
   * - -352
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_mmu/u_dtlb/lookup_q/D``
   * - -188
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_mmu/u_dtlb/entry_q[2548]/D``
   * - -185
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_mmu/u_dtlb/valid_q[1]/D``
   * - -148
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_mmu/u_l2tlb/valid_q[1000]/D``

``u_priv``
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -665
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_priv/u_counters.hpm_q[96]/D``
   * - -66
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_priv/u_counters.minstret_q[57]/D``
   * - -7
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_priv/u_fp.fs_o[0]/D``
   * - 5
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_priv/u_fp.fflags_q[4]/D``
   * - 41
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_priv/u_status.stval_q[10]/D``
   * - 51
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_priv/u_status.mepc_q[20]/D``
   * - 52
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_priv/u_status.mtval_q[10]/D``
   * - 52
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_priv/u_status.scause_q[7]/D``
   * - 53
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_priv/u_status.mcause_q[21]/D``
   * - 53
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``u_priv/u_status.sepc_q[26]/D``

``u_biu``
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 1,667
     - ``u_lsu/u_seq/evict_valid_o/QN``
     - ``u_biu/dc_buffer_q[47]/D``
   * - 1,670
     - ``u_lsu/u_seq/evict_line_o[30]/QN``
     - ``u_biu/dc_buffer_q[66]/D``
   * - 1,672
     - ``u_lsu/u_seq/evict_line_o[10]/QN``
     - ``u_biu/u_read.id_slot_q[76]/D``
   * - 1,692
     - ``u_lsu/u_seq/evict_line_o[10]/QN``
     - ``u_biu/u_read.ar_o[57]/D``
   * - 1,696
     - ``u_lsu/u_seq/evict_line_o[33]/QN``
     - ``u_biu/u_write.wb_line_o[124]/D``
   * - 1,701
     - ``u_lsu/u_seq/evict_line_o[33]/QN``
     - ``u_biu/u_write.entry_data_q[800]/D``
   * - 1,708
     - ``u_lsu/u_seq/evict_line_o[10]/QN``
     - ``u_biu/u_read.id_busy_q[4]/D``
   * - 1,717
     - ``u_lsu/u_seq/evict_line_o[33]/QN``
     - ``u_biu/u_write.wb_pending_o[1]/D``

``mln_core``
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -151
     - ``u_spec/gen_dq[1].gen_queue.u_dq.tail_o[5]/QN``
     - ``trace_o[509]/D``
   * - 1,215
     - ``u_lsu/u_pipe/e3_vaddr_q[0]/QN``
     - ``trace_o[50]/D``
   * - 1,265
     - ``u_biu/u_snoop.state_q[0]/QN``
     - ``snoop_ready_o``
   * - 1,302
     - ``u_biu/u_read.ar_o[4]/QN``
     - ``axi_req_o[14]``
   * - 1,306
     - ``u_biu/u_write.aw_o[4]/QN``
     - ``axi_req_o[220]``
   * - 1,326
     - ``u_biu/u_write.b_ready_o/QN``
     - ``axi_req_o[0]``
   * - 1,346
     - ``u_biu/u_write.aw_valid_o/QN``
     - ``axi_req_o[281]``
   * - 1,347
     - ``u_biu/u_write.w_valid_o/QN``
     - ``axi_req_o[214]``
   * - 1,352
     - ``u_biu/u_read.ar_valid_o/QN``
     - ``axi_req_o[67]``
   * - 1,362
     - ``u_biu/u_snoop.state_q[3]/QN``
     - ``snoop_ack_o``

Paths from the inputs
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - 464
     - ``hart_id_i[19]``
     - ``u_icache/u_itlb.entry_q[247]/D``
   * - 500
     - ``hart_id_i[19]``
     - ``u_mmu/u_dtlb/entry_q[2470]/D``
   * - 526
     - ``hart_id_i[19]``
     - ``u_mmu/u_dtlb/valid_q[1]/D``
   * - 527
     - ``hart_id_i[19]``
     - ``u_icache/u_itlb.valid_q[27]/D``
   * - 568
     - ``hart_id_i[19]``
     - ``u_mmu/u_l2tlb/valid_q[864]/D``

Layout results
~~~~~~~~~~~~~~

The units below were laid out under the port budgets of
``syn/unit_budgets.tcl`` from the netlist of c72dea1, with ``make pnr
PNR_UNIT=<unit> PNR_DIR=<folder> PNR_JOBS=<n>`` on revision 597aad0, one
folder per unit. The five ran at the same time, beside ``make synth-unit``
of every unit, so other runs shared the machine during each of them. The
table is ``make pnr-table`` on each folder, which reads the report that
``make pnr`` writes, the flow's metrics and the run time and peak memory
that each step logs. Cells count every instance of the routed database, with
buffers, tap and fill cells.

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 8 8 8 8 8 6 7 7 8

   * - Unit
     - Cells
     - Area (um2)
     - Utilization
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Unrouted
     - Run time (min)
     - Peak memory (GB)
   * - biu
     - 54891
     - 2831
     - 0.43
     - 29.5
     - 27.8
     - 126.4
     - 19.9
     - 0
     - 0
     - 61
     - 6.8
   * - mmu_walk_cache
     - 10467
     - 552
     - 0.42
     - 27.0
     - 38.0
     - 168.6
     - 22.7
     - 0
     - 0
     - 26
     - 1.9
   * - mmu_l2tlb
     - 54160
     - 6227
     - 0.41
     - -3.4
     - 48.5
     - 129.0
     - 17.3
     - 0
     - 0
     - 76
     - 7.4
   * - fpu_divsqrt
     - 19884
     - 955
     - 0.41
     - 50.9
     - 21.5
     - 175.9
     - 17.0
     - 0
     - 0
     - 40
     - 2.9
   * - fpu_to_int
     - 7916
     - 412
     - 0.46
     - -12.3
     - 70.0
     - 203.5
     - 42.1
     - 0
     - 0
     - 22
     - 1.8

Every net of these units is routed and the router reports no violation.
The BIU, the walk cache and the divider and square root meet setup and hold
at both corners. The BIU's worst check at the slow corner is the recovery of
a write-buffer flop from ``rst_ni`` (+29.5 ps). The BIU and the divider and
square root give the same figures as under the budgets of c8ff7e6. The clock
reached the flops at the slow corner after 161 to 208 ps in the BIU, 159 to
280 ps in the L2 TLB, 123 to 150 ps in the walk cache and 111 to 138 ps in
the divider and square root, and at the fast corner after 90 to 117, 100 to
162, 63 to 75 and 62 to 76 ps.

``mmu_l2tlb`` misses setup at the slow corner by 3.4 ps on one endpoint,
from ``flush_vpn_i[2]`` (boundary point 1,850 ps) to ``valid_q[707]``, one
of the valid bits that a flush by address compares against, where ``make
synth-unit`` gives the unit's inputs 94.0 ps of slack before placement. The
input's delay counts from the reference pin, whose clock arrives at 231.2 ps,
and the endpoint's clock at 213.1 ps, so the spread of the unit's own clock
tree costs more than the miss. Under the budgets of c8ff7e6 it missed by
16.7 ps on 28 endpoints of the same kind.

``fpu_to_int`` misses setup at the slow corner by 12.3 ps on one endpoint,
from ``req_i[184]`` (boundary point 1,525 ps) to ``s1_q[0]``, a chain of
about 35 cells in the first stage, which ``make synth-unit`` gives 24.6 ps
of slack before placement. A second run with the flow's setup repair margin
raised (``SETUP_SLACK_MARGIN=30`` on the make command line) made the miss
worse, -25.4 ps on the same endpoint from ``req_i[182]``, so the first run
stands. Under the budgets of c8ff7e6 it missed by 20.7 ps, and by 89.1 ps
with the flow's ABC speed script.

The top levels of the split units and the other units and sub-units have
not been laid out under these budgets, and neither the flow's finish stage,
DRC nor LVS has been run.

Synthesis after the registered flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on revision 69ea1f5, with the registered flush, the DQ head
buffer and the memory-system changes, gives 789,967 cells (76,096 flops) and
108 macros. The worst setup slack before placement, per unit:

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Unit
     - Failing endpoints
     - Worst slack (ps)
     - Start of the worst path
   * - ``u_fetch``, ``u_icache``, ``u_mmu``, ``u_biu``
     - 0
     - positive
     -
   * - ``u_fpu``
     - 596
     - -887.8
     - DQ 0 RAM output (replay entry)
   * - ``u_regstate_fp``
     - 8,704
     - -658.8
     - DQ 0 tail pointer
   * - ``u_priv``
     - 7
     - -658.4
     - DQ 0 tail pointer
   * - ``u_decode``
     - 1,511
     - -655.6
     - DQ 0 tail pointer
   * - ``u_issue``
     - 315
     - -620.6
     - DQ 0 tail pointer
   * - ``u_regstate_int``
     - 8,432
     - -614.7
     - DQ 0 tail pointer
   * - ``u_spec``
     - 1,242
     - -556.1
     - DQ 0 tail pointer
   * - ``u_lsu``
     - 174
     - -513.6
     - DQ 0 tail pointer
   * - ``u_exu``
     - 129
     - -384.4
     - DQ 0 tail pointer
   * - ``mln_core``
     - 87
     - -228.4
     -

What was left in that run is the compare of the tail and replay pointers
behind the scout fail, which steered the W append and checkpoint-take
decision that the issue stage, the register states and the FPU's first stage
see in the same cycle, and the replay entry read from the DQ's RAM going
through the issue stage's operand select into the FMA front in one cycle.
The room flags were already flops. Both cones start at flops since revision
ded839f ("Head register and flag flops").

Gate-level checks
-----------------

``make gls`` runs the synthesized netlist of the whole core in Icarus Verilog
(version 13 or later, which the target checks). It reads the netlist of ``make
synth`` (``results/asap7/mln_core/base/1_2_yosys.v`` in ``SYN_DIR``) or the
file named by ``GLS_NETLIST``, and writes into ``build/gls``. It is not part of
``make ci``. The netlist is compiled once with the testbench ``mln_gls_tb``
(``dv/gls``), and the compiled design then runs twice, first without a program
and then with one.

Both runs start the same way. Every flop and every input of the netlist is X
(the Icarus default) for the first 4 clock cycles. A quarter of a cycle after
the fourth rising edge, reset is asserted and the inputs are driven idle:
valids, interrupts, the debug request and the snoop port at 0, ``hart_id_i`` at
0. Reset is held for 16 rising edges and released a quarter of a cycle after
the last. From then on, at every falling edge, each control output of
``mln_core`` must be 0 or 1. An X or Z is reported with the signal's name and
the cycle after the release of reset.

.. list-table:: Control outputs checked
   :header-rows: 1
   :widths: 40 60

   * - Port
     - Signals
   * - ``axi_req_o``
     - ``aw_valid``, ``w_valid``, ``b_ready``, ``ar_valid``, ``r_ready``
   * - snoop port
     - ``snoop_ready_o``, ``snoop_ack_o``
   * - ``trace_o``
     - ``retire[0].valid``, ``retire[1].valid``, ``late.valid``,
       ``drain.valid``, ``spec_event.commit``, ``spec_event.fail``

Reset from X
~~~~~~~~~~~~

Without ``+image`` the AXI readies are held at 1 and nothing ever answers, so
the core issues its first fetches at ``boot_addr_i`` (``0x8000_0000``) and
waits for them. The check runs for 1,000 cycles after the release of reset
(``gls-reset``).

One program
~~~~~~~~~~~

The program is ``io_uncached`` under the exclusive policy. It is the shortest
of the suite's exclusive-policy runs at fixed latency that commits an epoch
(2,379 cycles with one commit and one fail in ``make tb-suite`` on revision
f504820, and the same on this revision). The shorter runs, ``smoke`` for
example, commit none. The load of the first character of the string that the
program prints misses in the L1D and takes the checkpoint. The load and the
branch on its value replay and epoch 0 commits, and the second epoch, opened
behind them, fails on a poisoned entry.

The testbench boots the core into the same policy stub as the Verilator
testbench (write ``mlnspec``, read it back, jump to ``0x8000_0000``) and
answers the AXI bus itself, with the address map and the fixed latencies of
the Verilator testbench's memory model.

.. list-table:: Memory model of the gate-level testbench
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Behaviour
   * - RAM
     - 8 MiB from ``0x8000_0000``, loaded from the program's ``.hex`` image,
       the rest reading 0. The policy stub sits at ``0x87FF_FF00``. An access
       to other RAM addresses fails the run.
   * - Read latency
     - 200 cycles for the first read of a line, 20 for later reads and for
       lines written before, 4 for devices
   * - Write response
     - 20 cycles after the last W beat for RAM, 4 for devices. Memory changes
       when the B response is accepted.
   * - Order
     - The oldest ready request of each ID is answered first, at most 32
       reads and 8 writes outstanding. Read beats of one burst are not
       interleaved.
   * - Devices
     - Test finisher at ``0x0010_0000``, UART at ``0x1000_0000`` (line status
       reads ``0x60``), CLINT at ``0x0200_0000`` with ``msip``,
       ``mtimecmp`` and ``mtime`` (one tick every 40 cycles), which drive
       ``irq_msoft_i`` and ``irq_mtimer_i``. Any other address answers
       SLVERR.
   * - Not modelled
     - Snoops, external interrupts, debug requests, random latency and
       reordering, and the L2's rule that the I-cache's fill of a line held
       by the L1D waits for a snoop.

The testbench writes every retire record, late write and epoch event to a
trace file. ``mln_gls_check.py`` applies the trace rules of the interface
document (section "Retire trace"): a speculative record is held until the
commit or fail of its epoch, a commit sorts the held records of its epoch by
``seq``, and a fail drops those of the failed epochs. Every committed record is
compared with the QEMU commit log of the program, after the five lines of the
policy stub, on the fields that the Verilator testbench's scoreboard compares,
and a late write with the record that announced it. The check fails on the
first difference, on a gap in ``seq``, on a line of the log that never
commits, and unless the run had at least one L1D fill, one committed
speculative record, one committed replay (``behind`` set) and one commit. The
run itself fails on an unknown control output, on a finisher code other than
the pass code, and when the finisher is not written within 20,000 cycles
(``GLS_MAX_CYCLES``).

``make gls-rtl`` builds the same testbench with the RTL in Verilator and runs
both modes and the check. It needs no netlist, and once the model is built
(about six minutes on two jobs) the two runs take under a second. It is how
the testbench and the script were brought up.

Cell and macro models
~~~~~~~~~~~~~~~~~~~~~

The combinational cells come from the platform's models in
``$FLOW_HOME/platforms/asap7/verilog/stdcell``, read where they lie. The
sequential cells' file goes through ``awk`` into ``build/gls/asap7_seq.v``,
which drops each cell's timing section and drives the cell's delayed copies of
its pins from the pins. Without specify support Icarus leaves those copies
undriven, so the flops never clock, and with it the ``biu`` netlist ran about
three times slower (6.4 s instead of 19.0 s of CPU for 220 cycles, with the
same results). The cell functions, UDPs included, are the platform's.

The platform's RAM models cannot be used. Its ``fakeram`` models OR every
write into the old word, ``fakeram7_64x25``, ``fakeram7_64x28``,
``fakeram7_64x256`` and ``fakeram7_128x64`` have black boxes only, and the
``fakeregfile`` models have the pins of a one-port RAM instead of the macros'
read and write ports. The macros
therefore take the models of the RAM wrapper test (``dv/unit/ram/macros``).
Icarus cannot call a method of a package's queue, so ``make gls`` copies
``mln_fakeram_model.sv`` and ``mln_fakeregfile_model.sv`` into the build
folder without the one line that enters each model in that test's list. As in
that test, the arrays and read outputs start random rather than X, so the
reset check covers the flops and the inputs, and not the contents of the
macros.

Icarus's constant propagation had not finished after 10 minutes of CPU time
on the whole core, while the whole compile takes under two minutes without
it. It only removes events from the simulation, so ``make gls`` compiles from
a folder in the build folder (``build/gls/ivl``) that links every file of
Icarus's own base folder except the ``vvp`` target's configuration, which it
copies without the ``cprop`` line. On the ``fetch`` netlist the compile took
3.9 s of CPU time without it and 5.8 s with it.

Icarus cannot read ``mln_pkg`` (it rejects the named assignment patterns), so
``dv/gls/mln_gls_pkg.sv`` writes the port structs of ``mln_core`` out again
without enums. Before the compile, ``make gls`` has slang elaborate
``mln_gls_pkg_check``, which sets each field alone in both versions of every
port struct and fails unless the two bit vectors are equal.

The flow was first brought up on the netlist of ``make synth-unit
PNR_UNIT=biu`` with a throw-away testbench of that unit, which showed every
control output of the BIU known after reset from X and its first fill request
on the bus.

Results
~~~~~~~

``make gls GLS_NETLIST=<netlist>`` ran on the netlist that ``make synth``
wrote for revision d7166b0, whose RTL this revision keeps. The netlist
instantiates 795,492 standard cells (77,607 of them sequential) and 108
macros. Other synthesis, layout and simulation jobs shared the machine, so the
wall times are long against the CPU times. Each run spends about two minutes
loading the compiled design (755 MB) before its first cycle.

.. list-table:: ``make gls`` on the whole-core netlist of revision d7166b0
   :header-rows: 1
   :widths: 22 38 12 10 10 8

   * - Step
     - Result
     - Cycles
     - Wall time
     - CPU time
     - Peak memory
   * - Compile
     - 755 MB of compiled design
     - none
     - 2 min 33 s
     - 109 s
     - 8.4 GB
   * - Reset from X (``gls-reset``)
     - Pass. Every one of the 13 control outputs was 0 or 1 in every cycle,
       and 4 of them were seen at 1.
     - 16 in reset, 1,000 checked
     - 10 min 26 s
     - 511 s
     - 3.1 GB
   * - ``io_uncached``, exclusive policy (``gls-program``)
     - Pass. The finisher was written with the pass code, and the five
       records of the policy stub and all 178 lines of the reference log
       committed in order and matched. The run had one L1D fill, one commit, one fail (44 records
       dropped) and two committed replayed records, and ran the same 2,403
       cycles and gave the same trace as ``make gls-rtl`` on the RTL.
     - 16 in reset, 2,403 run
     - 30 min 59 s
     - 1,654 s
     - 3.2 GB

The compile needs more memory than any run. It left less than 0.5 GB of the
machine's memory free at its peak, so it should be started only when about
9 GB are free.

What was not run
----------------

Only ``mln_biu`` and ``mln_mmu_walk_cache`` have been laid out to the end
on the current RTL, and both pass (see Layout results). The other units,
the other sub-units, the top levels of the split units (so ``make abstract`` too) and
the small build have not been placed and routed. ``make synth`` of the whole
core was last run on revision 69ea1f5 (section "Synthesis after the
registered flush"). The flow's ``finish`` stage and DRC and LVS in KLayout
have not been run. The gate-level checks ran on the synthesized netlist only,
not on a routed one.
