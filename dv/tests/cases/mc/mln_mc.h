// Shared layout and helpers of the multi-core programs
#ifndef MLN_MC_H
#define MLN_MC_H

#include "mln_csr.h"

// Shared words live at fixed addresses, one 64-byte line each, so the testbench can check them at the end
#define MC_SHARED       0x80100000
#define MC_LINE(n)      (MC_SHARED + (n) * 64)
#define MC_START        MC_LINE(0)
#define MC_DONE         MC_LINE(1)
#define MC_RESULT(hart) MC_LINE(2 + (hart))

// Fail codes of the helpers
#define MC_CODE_POLICY  0x40

#ifndef MC_POLICY
#error "MC_POLICY must be given: 0 off, 1 exclusive, 2 simultaneous"
#endif

#ifdef __ASSEMBLER__

// Select the speculation policy and read it back
.macro mc_set_policy
    li      t0, MC_POLICY
    csrw    MLN_CSR_MLNSPEC, t0
    csrr    t1, MLN_CSR_MLNSPEC
    beq     t0, t1, .Lmc_policy_ok\@
    li      a0, MC_CODE_POLICY
    j       mln_fail_exit
.Lmc_policy_ok\@:
.endm

// Count this hart in at counter, then wait until harts have arrived
.macro mc_barrier counter, harts
    li      t0, \counter
    li      t1, 1
    amoadd.w zero, t1, (t0)
    li      t1, \harts
.Lmc_wait\@:
    lw      t2, 0(t0)
    blt     t2, t1, .Lmc_wait\@
.endm

// Spin for count iterations (count in a register, clobbered)
.macro mc_delay count
.Lmc_delay\@:
    beqz    \count, .Lmc_delay_done\@
    addi    \count, \count, -1
    j       .Lmc_delay\@
.Lmc_delay_done\@:
.endm

#endif
#endif
