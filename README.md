# Mullion-CPU

Mullion-CPU is a dual-issue, in-order RV64 application core with M, S and U
modes and Sv39 paging, written in SystemVerilog. It is designed to keep working
past L1 data-cache misses through checkpoints, deferred queues, ahead and
behind threads and hardware scout, and pairs dependent ALU operations through
a cascaded late ALU. This release runs RV64GC programs end to end, with F and
D instructions executed one at a time outside speculation; debug follows (see
`doc/known_issues.rst`).

```
                 +-----------------------------------------------------------+
                 |                         mln_core                          |
                 |  +----------+   +-----------+   +----------+              |
   boot_addr --->|  | mln_fetch|-->| mln_decode|-->| mln_issue|--+           |
                 |  | BTB, PHT |   | RVC, two  |   | pairing, |  |           |
                 |  | RAS, FQ  |   | decoders  |   | retire   |  |           |
                 |  +----+-----+   +-----------+   +--+----+--+  |           |
                 |       |                            |    |     |           |
                 |  +----v------+   +-----------+   +-v--+ | +---v------+    |
                 |  | mln_icache|   | mln_mmu   |   |exu | | | mln_priv |<---+-- irq
                 |  | 32K, ITLB |<->| L2 TLB,   |   |ALUs| | | CSRs,PMP |    |
                 |  +----+------+   | walker    |   |mul | | +----------+    |
                 |       |          +-----^-----+   |div | |                 |
                 |       |                |         +----+ | +------------+  |
                 |       |          +-----v------+         +>| regstate   |  |
                 |       |          | mln_lsu    |<----------| int        |  |
                 |       |          | SQ, L1D,   |           +------------+  |
                 |       |          | MSHRs      |                           |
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
| `dv/gen/` | constrained-random program generators |
| `dv/sw/`, `dv/ref/` | start-up code and link script; reference-simulator flow |
| `dv/tests/cases/` | directed test programs |
| `dv/unit/` | smoke tests of the hardest units |
| `dv/model/` | Murphi models of the snoop protocol and the speculation pipeline |
| `dv/mutants/` | mutant table and its scripts |
| `doc/` | specification (reStructuredText) |
| `syn/` | elaboration and synthesis scripts |
| `sw/include/mln_csr.h` | register header for software |

## Running

The test command is `.ci/run`, which installs the packages the tests need and
runs `make ci` (lint, test, elab and mutants). The targets can also be run
alone:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit smoke tests, directed and generated programs on the core against the reference, target measurements |
| `make elab` | Yosys reads the whole design and checks for latches, loops and bad drivers |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the tree and runs its test |
| `make model` | runs the Murphi models (outside CI) |
| `make synth` | synthesizes the large build on ASAP7 with the platform's RAM macros (outside CI) |

The reference simulator is QEMU's RISC-V system emulator (Debian
`qemu-system-riscv`, QEMU 10.0), because Spike is not served by the package
registries we can reach. `doc/reference_simulator.rst` says how it is run and
where it differs from the core. The FPU testbench takes its expected results
from Berkeley SoftFloat through the `softfloatpy` package from PyPI, which
`.ci/run` installs (see the FPU testbench document).

## Measured results

Measured on the large build with speculation off, against the testbench's
memory model with 20-cycle L2 hits and 200-cycle DRAM.

| Figure | Result | Requirement | Make target |
|---|---|---|---|
| IPC of the cache-resident dependent add-pair kernel | 1.947 | at least 1.7 | `make target-ipc` |
| Front-end IPC, straight-line code and a hot loop | 1.983 and 1.988 | none | `make measure-fetch` |
| Worst interrupt latency in the latency test (cold walk, misses, divides, `wfi`) | 1 cycle | at most 512 | `make tb-suite` (`irq_latency` runs) |
| Four-loads kernel, exclusive policy relative to off; busy MSHRs | not measured | at most 0.6; at least 6 | `make target-mlp` |
| Deferred mispredict to first correct-path fetch | not measured | at most 10 cycles | `make target-redirect` |

The last two need speculation control, which is not built yet; both targets
fail with that reason and are listed in `doc/known_issues.rst`.
