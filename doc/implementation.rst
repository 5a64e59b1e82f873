Mullion-CPU implementation
==========================

The core is implemented on ASAP7 with the stock OpenROAD flow at 400 MHz
(2.5 ns), with one clock (``clk_i``) for the core and the AXI bus. Arrays over
4,096 bits are built from the platform's fakeram and fakeregfile macros, and
everything else is standard cells of the RVT library. The ten units under
``mln_core`` keep their own hierarchy through synthesis, so that cells, area
and timing can be read per unit and each unit can later be placed and routed
alone from the same configuration and SDC.

So far we have synthesized and timed the full-size large build. Floorplan,
placement, clock tree and routing have not been run, so every number below
comes from the synthesized netlist without wire load or parasitics, and the
fast corner has not been timed.

Running synthesis
-----------------

``make synth`` runs the flow's synthesis stage (``synth`` target of
``$FLOW_HOME/Makefile``) with ``syn/config.mk`` and ``syn/constraints.sdc``,
writing into ``build/syn``. It then reads the netlist
(``build/syn/results/asap7/mln_core/base/1_2_yosys.v``) into OpenSTA with the
slow-corner Liberty files and runs ``syn/report.tcl``. The make target fails if
synthesis fails, if a unit has no cells or no constrained path, or if a section
of the report is missing. Synthesis runs on four threads and takes about
21 minutes for the large build, almost half of it in the mapping of the LSU.

.. list-table:: Outputs in ``build/syn``
   :header-rows: 1
   :widths: 35 65

   * - File
     - Contents
   * - ``mln_core_synth.txt``
     - Cells, flops, macros and area per unit, the macro list, a setup
       summary per unit, and the ten worst setup paths of every unit.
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
   * - ``VERILOG_FILES``
     - sources of ``rtl/mln_core.f``
     - One file list for lint, simulation and synthesis.
   * - ``VERILOG_DEFINES``
     - ``SYNTHESIS``, ``MLN_ASAP7_MACROS``
     - The second selects the macro mapping in the RAM wrappers.
   * - ``VERILOG_TOP_PARAMS``
     - ``Build mln_pkg::BuildLarge``
     - ``MLN_BUILD=mln_pkg::BuildSmall`` on the make command line
       synthesizes the small build.
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - Reads the packages and structs of the RTL as they are.
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Skips Yosys's generic ABC pass. The flow still maps to cells with ABC
       against the slow-corner libraries and the 2,500 ps clock.
   * - ``SYNTH_KEEP_MODULES``
     - the ten units
     - Per-unit results and unit-by-unit layout. Logic is not optimized
       across unit boundaries.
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
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The macros have no GDS.

RAM macros
----------

Every RAM of the core sits behind ``mln_ram_1p`` (one port) or ``mln_ram_1r1w``
(one read and one write port). Without ``MLN_ASAP7_MACROS`` both hold their
behavioural model, which simulation and lint use. With it, an array of more
than 4,096 bits is tiled from macros, and smaller arrays stay in flops. The
flow refuses any memory over 4,096 bits (``SYNTH_MEMORY_MAX_BITS``), so an
array that failed to map stops synthesis.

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
   * - ``u_fetch.u_predictor.u_bimode.u_choice``
     - 512 x 8
     - 4,096
     - flops
     -
     -
   * - ``u_fetch.u_predictor.u_bimode.u_taken_bank``, ``u_not_taken_bank``
     - 256 x 8
     - 2,048
     - flops
     -
     -
   * - ``u_lsu.u_mshr.u_buffer_even``, ``u_buffer_odd``
     - 16 x 128
     - 2,048
     - flops
     -
     -

That makes 50 macros, all one-port. No array of the large build needs a
fakeregfile yet. The deferred queues, when they are built, are the first
``mln_ram_1r1w`` arrays large enough for one. The small build also maps
completely (50 macros, checked by elaboration only).

The mapping was checked in Verilator against the behavioural model, with
random requests on twelve shapes (among them 512 x 296, 256 x 80, 100 x 50 and
3000 x 9 on one port, and 64 x 300 and 200 x 64 on 1R1W) for 20,000 cycles
each, using macro models that drive random data on the output in every cycle
without a read. The models and that check are not part of the repository yet.

Constraints
-----------

``syn/constraints.sdc`` is in the Liberty units of ASAP7 (ps and fF).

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
     - The L2, the AXI slave and the interrupt sources register their
       outputs on ``clk_i``. The minimum is their clock-to-output delay.
   * - Output delay, every output
     - max 1,000 ps, min -50 ps
     - The receiver gets the same share of the cycle, with a 50 ps hold
       requirement.
   * - Input drive, output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
     -
   * - False path from ``rst_ni``
     - always
     - Reset is asserted asynchronously and released through the two-flop
       synchronizer.
   * - False path to asynchronous set and reset pins
     - before placement
     - The synchronized reset is one unbuffered net to every flop until the
       reset tree is built. Setting ``MLN_TIME_RESET`` in the environment
       times these pins again, which layout must do.

Results
-------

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

Floorplan, macro placement, global and detailed placement, clock tree
synthesis, routing and the fast-corner (hold) analysis have not been run, and
no layout exists. The synthesized netlist has not been simulated. The timing
above has no wire load and no clock skew, so it will get worse after
placement.
