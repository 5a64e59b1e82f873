// Halt requests placed about the shadow cycle of a steady loop of CSR writes, each of which restarts the
// pipeline. The testbench predicts the shadow cycle from the spacing of the last two restarts. Each halt
// must be entered once, with the cause of a halt request, and the loop's count must be whole.
#include "mln_test.h"
#include "debug_test.h"

#define ROUNDS 24

    .text
    .globl main
main:
    li      s2, 0
    li      s4, 0
1:
    addi    s2, s2, 1
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_RESUME, 0
    dbg_halt_on DBG_ON_FLUSH, 0
2:
    csrw    sscratch, s4
    addi    s4, s4, 1
    li      t6, DBG_SCRIPT
    lwu     t5, DBG_HALTS(t6)
    bltu    t5, s2, 2b
    dbg_expect_dcsr CAUSE_HALTREQ, 3, 1
    li      t0, ROUNDS
    bne     s2, t0, 1b

    csrr    t0, sscratch
    addi    t0, t0, 1
    mln_check_reg t0, s4, 2
    dbg_expect_no_results 3
    mln_pass
