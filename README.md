# Mullion-CPU

Mullion-CPU is a dual-issue, in-order RV64 application core with M, S and U
modes and Sv39 paging, written in SystemVerilog. It is designed to keep working
past L1 data-cache misses through checkpoints, deferred queues, ahead and
behind threads and hardware scout, and pairs dependent ALU operations through
a cascaded late ALU. This release runs RV64GC programs end to end under all
three speculation policies (off, exclusive and simultaneous), with the
checkpointed register state, deferred queues, replay, commit, fail and scout
in place for integer and FP instructions alike, debug mode with halt, resume
and single step, and four Sdtrig triggers. Whole-core timing at 400 MHz is
not met yet; `doc/known_issues.rst` lists that and every other open point.

```
                 +-----------------------------------------------------------+
                 |                         mln_core                          |
                 |  +----------+   +-----------+   +----------+  +--------+  |
   boot_addr --->|  | mln_fetch|-->| mln_decode|-->| mln_issue|<>|mln_spec|  |
                 |  | BTB, PHT |   | RVC, two  |   | pairing, |  | DQs,   |  |
                 |  | RAS, FQ  |   | decoders  |   | defer, W |  | modes  |  |
                 |  +----+-----+   +-----------+   +--+----+--+  +--------+  |
                 |       |                            |    |                 |
                 |  +----v------+   +-----------+   +-v--+ | +----------+    |
                 |  | mln_icache|   | mln_mmu   |   |exu | | | mln_priv |<---+-- irq
                 |  | 32K, ITLB |<->| L2 TLB,   |   |ALUs| | | CSRs,PMP |    |
                 |  +----+------+   | walker    |   |mul | | +----------+    |
                 |       |          +-----^-----+   |div | |                 |
                 |       |                |         +----+ | +------------+  |
                 |       |          +-----v------+         +>| regstate   |  |
                 |       |          | mln_lsu    |<----------| WRF, BRF,  |  |
                 |       |          | SQ, L1D,   |           | ARF, CPF   |  |
                 |       |          | MSHRs      |           +------------+  |
                 |  +----v----------v------------v------+                    |
                 |  |              mln_biu              |<---------------------- snoop
                 |  |  AXI4 128-bit, write-back buffer  |                    |
                 |  +-----------------+-----------------+                    |
                 +--------------------|--------------------------------------+
                                      v AXI4
```

## Features

- RV64GC (IMAFDC) with Zicsr and Zifencei; M, S and U modes; Sv39 with 4 KiB,
  2 MiB and 1 GiB pages, ASIDs and hardware A/D update; 16 PMP entries.
- Speculation past L1D misses: two checkpoints (one in the small build), two
  64-entry deferred queues (one of 32), ahead and behind threads with thread
  sync, hardware scout, and the exclusive and simultaneous policies selected at
  run time by the custom CSR `mlnspec`. The store queue is tagged by epoch, and
  every L1D line has speculative-read and deferred-alias bits per epoch.
- FPU for IEEE 754 single and double: four-stage fused multiply-add, iterative
  divide and square root through a completion port, conversions, all rounding
  modes and flags. FP operations defer and replay like integer ones, one pairs
  with an integer op per cycle, accrued flags are kept per epoch, and FP
  results reach dependent ops through the bypass from registers.
- Debug mode per the RISC-V debug specification's execution-based interface:
  halt requests, `ebreak` entry, `dret`, single step, `dcsr`, `dpc` and
  `dscratch0/1`, with the halt and exception addresses as ports
  (`doc/debug.rst`). Four Sdtrig triggers (`mcontrol6` on execute, load and
  store addresses, `icount` on trigger 0), precise when they match in the
  ahead thread (`doc/triggers.rst`).
- Dual issue with a cascaded late ALU for dependent pairs; branches resolved in
  E1; 3-stage pipelined multiplier; iterative divider with a completion port.
- Fetch: 16-byte blocks, bi-mode predictor with 4K counters, 2K-entry 4-way
  BTB, 16-entry return stack with repair.
- L1 instruction and data caches of 32 KiB, 4-way, 64-byte lines (16 KiB in
  the small build); 48-entry store queue, 8 MSHRs, write-back L1D.
- 128-bit AXI4 master with 8 read IDs and a 4-line write-back buffer; an
  invalidation-snoop port to the L2.
- Two builds from one parameter package, selected by the `Build` parameter of
  `mln_core`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit; `rtl/mln_core.f` lists every source in order |
| `dv/tb/` | class-based top-level testbench |
| `dv/mc/` | multi-core testbench: two or three cores on one L2 directory model |
| `dv/formal/` | SymbiYosys proofs of NA bookkeeping and store-queue release |
| `dv/gen/` | constrained-random program generators |
| `dv/sw/`, `dv/ref/` | start-up code and link script; reference-simulator flow |
| `dv/tests/cases/` | directed test programs, with FP and debug programs in their own folders |
| `dv/unit/` | unit testbenches: fetch, LSU, MMU, speculation control, and smoke tests of decode, execution, issue, privilege and the RAM wrappers |
| `dv/model/` | Murphi models of the snoop protocol and the speculation pipeline |
| `dv/mutants/` | mutant table and its scripts |
| `doc/` | specification (reStructuredText) |
| `syn/` | elaboration, synthesis and layout scripts, with the one config and SDC |
| `sw/include/mln_csr.h` | register header for software |

## Running

The test command is `.ci/run`, which installs the packages the tests need and
runs `make ci` (formal, lint, test, elab and mutants). The targets can also be run
alone:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit tests, the top-level suite (a fixed-seed CI set: directed and FP programs under every policy of both builds, generated programs, debug programs with the testbench's debug module, aimed snoops and other bus modes), the multi-core suite, target measurements |
| `make elab` | Yosys reads the whole design and checks for latches, loops and bad drivers |
| `make coverage` | after `make test COVERAGE=1` (outside CI): merges the coverage databases of its unit and top-level runs, and checks line and branch coverage of `rtl/` over both builds and the cover points of the test plan |
| `make mutants` | plants every row of `dv/mutants/mutants.tsv` in one copy of the tree per model (the top-level tests share one copy of the core), picked at run time, builds each copy once and runs its tests unmutated and then each row against its own test; rows that cannot change an output are proved equivalent with SymbiYosys instead |
| `make model` | runs the Murphi models (outside CI) |
| `make formal` | runs the SymbiYosys proofs (store queue and NA bookkeeping in full, NA through speculation control bounded to depth 10) and their simulation, at most two tasks at once, in 286 s of CPU with `make -j2 formal` |
| `make tb-sweep` | every program under every policy of both builds and every bus mode, more seeds (outside CI; `make tb-fp` runs its FP part alone) |
| `make synth` | synthesizes the large build on ASAP7 with the platform's RAM macros (outside CI) |
| `make budgets` | writes the port budgets of the layout units, `syn/unit_budgets.tcl`, from the netlist of `make synth` (outside CI) |
| `make synth-unit PNR_UNIT=<unit>` | synthesizes one layout unit alone (outside CI) |
| `make pnr PNR_UNIT=<unit>` | places and routes one layout unit (outside CI) |
| `make abstract PNR_UNIT=<unit>` | writes the macro views of a routed sub-unit for the layout of its `<unit>_top` (outside CI) |
| `make pnr-table` | one table row per laid-out unit from the flow's reports (cells, area, utilization, setup and hold slack at both corners, DRC, unrouted nets, run time, peak memory); fails on a unit with no routed report (outside CI) |

Place and route runs unit by unit, each unit from the same `syn/config.mk`
and `syn/constraints.sdc`. The layout units are `fetch`, `decode`, `spec`, `priv`
and `biu`; the I-cache split into `icache_top` and `pmp`; the LSU split into
`lsu_top`, `lsu_pipe`, `lsu_sq`, `lsu_sq_data`, `lsu_mshr`, `lsu_dcache`,
`lsu_marks`, `lsu_seq` and `pmp`; the MMU split into `mmu_top`, `mmu_dtlb`,
`mmu_l2tlb`, `mmu_walker` and `mmu_walk_cache`; the FPU split into `fpu_top`,
`fpu_fma_front`, `fpu_fma_back`, `fpu_divsqrt` and `fpu_to_int`; the issue
stage split into `issue_top`, `issue_fp`, `issue_retire` and
`issue_operands`; the integer execution unit split into `exu_top`,
`exu_multiplier` and `exu_divider`; and each register state split into a
control part and four identical 16-bit slices, laid out as
`regstate_int_control`, `regstate_int_slice`, `regstate_fp_control` and
`regstate_fp_slice`. A `<unit>_top` places its sub-units as macros from the
abstracts that `make abstract` writes from their layouts. The largest unit is
`icache_top` at 34,646 cells (`make synth-unit`). The port budgets of a unit
come from the whole-core netlist (`make budgets`), one boundary point per port
bit, so that the two units on a boundary share one cycle. Under the budgets
of revision c72dea1 `biu`, `mmu_walk_cache` and `fpu_divsqrt` are laid out and
meet timing at both corners, and `mmu_l2tlb` and `fpu_to_int` miss setup at
the slow corner by 3.4 ps and 12.3 ps (known issues).
The implementation document gives the sizes and the results of the runs made.

The reference simulator is QEMU's RISC-V system emulator (Debian
`qemu-system-riscv`, QEMU 10.0), because Spike is not served by the package
registries we can reach. `doc/reference_simulator.rst` says how it is run and
where it differs from the core. The FPU testbench takes its expected results
from Berkeley SoftFloat through the `softfloatpy` package from PyPI, which
`.ci/run` installs (see the FPU testbench document).

## Measured results

Measured on the large build unless stated, against the testbench's memory
model with 20-cycle L2 hits and 200-cycle DRAM.

| Figure | Result | Requirement | Make target |
|---|---|---|---|
| Four-loads kernel, cycles under the exclusive policy relative to off | 0.302 (140,978 and 466,969 cycles) | at most 0.6 | `make target-mlp` |
| Four-loads kernel, MSHRs busy on average while misses are outstanding | 7.14 | at least 6 | `make target-mlp` |
| Deferred mispredict to first correct-path fetch, checkpoint just after the branch | `kernel_mispredict`: longest 5 cycles, mean 5.00 (35 redirects). Missed in the review S6 case (`review_s6_remiss_redirect`, known issues), where the longest is 45 cycles | every redirect at most 10 cycles | `make target-redirect`; the S6 figure from a copy of that program with its own 10-cycle check raised, run alone |
| Deferred mispredict to first correct-path fetch, restart at the committed PC | `kernel_mispredict`: longest 5 cycles, mean 5.00 (96 redirects); small build longest 5, mean 5.00 (257 redirects) | every redirect at most 10 cycles | `make target-redirect` |
| IPC of the cache-resident dependent add-pair kernel | 1.947 | at least 1.7 | `make target-ipc` |
| Streaming write-back program `mem_writeback_256k`, cycles from reset to the finisher write with speculation off, exclusive and simultaneous | 222,009, 172,678 and 167,978 (ratios 0.778 and 0.757) | none (the target flags a ratio above 1.25) | `make policy-ratio` |
| Every directed program under each speculating policy against speculation off | 116 programs on revision 2272ede, none flagged (largest 1.100, `mem_error_loads` under the simultaneous policy) | none (the target flags a ratio above 1.25) | `make policy-ratio` |
| Committed stores to 512 missing lines, speculation off: cycles per line and fills in flight on average | 33.5 cycles, 6.98 fills | none | `make measure-store-stream` |
| Worst interrupt latency in the latency tests | 5 cycles | at most 512 | `make tb-suite` (`irq_latency` and `spec_irq_reexecute` runs) |
| Worst halt-request latency to debug entry in the suite's debug runs (160 entries, `debug_priority_spec` left out because it raises its requests while halted) | 195 cycles | at most 512 | `make tb-suite` (`debug_` runs) |
| IPC of an FP and integer pair loop | 1.873 | none | `make tb-suite` (`measure-fp-pairs`) |
| Cycles per dependent `fmadd.d`, through each of its three operands | 4.00 | at most the design document's 4 | `make tb-suite` (`check-fp-latency`) |
| Whole-core setup slack at 400 MHz, slow corner, before placement | -180.4 ps on revision c72dea1 (speculation control's oldest-epoch flag into the FPU's multiply-add front, then decode at -176.3 ps and the FP register state at -165.8 ps; -186.1 ps at 21f11a7), fetch, I-cache, issue stage, execution unit, integer register state, LSU, MMU and BIU without a failing path | none negative at 400 MHz | `make synth` |
| Every layout unit synthesized alone under the port budgets, slow corner, before placement | revision 597aad0 with the budgets from the netlist of c72dea1: all 42 units meet flop to flop (at least 70.4 ps), and 21 miss from an input or to an output, by up to -304.2 ps (`issue_fp`, implementation document, "Unit timing under the port budgets"). `lsu_top` meets by 208.5 ps from its inputs and 12.4 ps to its outputs, `lsu` by 140.9 ps and 1.1 ps | no negative setup slack at 400 MHz | `make synth-unit PNR_UNIT=<unit>` |
| Synthesized netlist of the whole core in Icarus, from X: control outputs after reset, and `io_uncached` (an L1D miss, a checkpoint, a replay and a commit) against its reference log | 13 control outputs known in each of 1,000 cycles; `io_uncached` passes in 2,403 cycles with the RTL's trace, 31 minutes wall and 1,654 s of CPU | every control output known after reset, and one top-level program passes | `make gls` |
| Every program under every policy of both builds and every bus mode of the sweep | 2,613 runs on revision fb32775: 2,607 passed, 0 failed, 6 known failures (`spec_take_replay_store` at random latency, known issues) | every run passes | `make tb-sweep` |
| Line and branch coverage of `rtl/`, both builds | 97.5% of lines and 96.2% of branches over 310 of the 613 suite runs and 6 of the 25 unit-test runs; 35 of 41 cover points reached; the target fails until every run has written its database and every point is reached | at least 90% each, and every cover point of the test plan | `make coverage` |
| Mutant table (`dv/mutants/mutants.tsv`), every row's line planted in a copy of the tree | 94 rows: 91 killed by their named tests, 2 proved equivalent (M39 and M97), 1 waived (M62, a change of the I-cache victim among legal ways) | every row killed or proved, at most two waived | `make mutants` |
| `.ci/run` (`make -j8 ci`) on a fresh clone of revision 09e08e7 with an empty HOME, 8 cores (AMD EPYC), nothing else running | passed in 545 s and 70.4 minutes of CPU (66.9 user, 3.5 system): 944 suite runs passed with 11 listed known failures, 23 multi-core runs, 92 mutant rows killed or proved and M62 waived | about half an hour, and at most 100 minutes of CPU so that a 2-core machine stays within CI's two hours | `.ci/run` |
| `.ci/run` on a fresh clone with an empty HOME on slower machines, nothing else running | revision 4f7daf5 on another 8-core AMD EPYC machine: passed in 999 s and 130.1 minutes of CPU (126.0 user, 4.0 system), against 1,011 s and 131.9 minutes for revision 3c0343a there, with 947 suite runs passing and 11 known failures, 23 multi-core runs, and 93 mutant rows killed or proved with M62 waived. Revision 4d85b8f on 8 cores of a 2.0 GHz Xeon: passed in 951 s and 119.9 minutes of CPU. Revision 96d87b8 on two cores (`taskset -c 0,1`, so `make -j2 ci`): passed in 55 min 23 s and 108.9 minutes of CPU (104.7 user, 4.2 system), the same runs passing. Over the CPU target (known issues) | about half an hour, and at most 100 minutes of CPU so that a 2-core machine stays within CI's two hours | `.ci/run` |
| `make ci` with `make -j4` of revision 549436d from an empty build folder with an empty HOME, 8 cores, shared machine | passed in 692 s and 46.4 minutes of CPU (44.4 user, 1.9 system), against 49.3 minutes for revision d0953a9 in the same conditions (test plan, "CI time") | about half an hour, and at most 100 minutes of CPU so that a 2-core machine stays within CI's two hours | `make ci` |

With speculation off the four-loads kernel takes about half the cycles it took
before speculation control was built (891,929), so the ratio is measured
against the faster baseline; the cause has not been analysed. Every redirect
of `kernel_mispredict` takes exactly five cycles, one more than before the
fail was registered. Before the drain started the fills of the committed stores behind
its head, the store-stream kernel took 216.1 cycles per line with 1.01 fills in
flight on average; those figures come from the target's kernel and arguments
run on the earlier RTL, not from the target.
