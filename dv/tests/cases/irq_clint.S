// Machine software and timer interrupts raised through the CLINT while masked
#include "mln_test.h"

#define MIP_MSIP   (1 << 3)
#define MIP_MTIP   (1 << 7)
#define MSTATUS_MIE (1 << 3)

    .text
    .globl main
main:
    // Interrupts are made pending with mstatus.MIE clear and taken right after the enabling write
    li      s0, MLN_CLINT_MSIP
    li      s1, MLN_CLINT_MTIMECMP

    // software interrupt
    li      t0, MIP_MSIP
    csrw    mie, t0
    li      t0, 1
    sw      t0, 0(s0)
    wfi
    csrr    a0, mip
    andi    a0, a0, MIP_MSIP
    mln_check a0, MIP_MSIP, 1
    csrsi   mstatus, MSTATUS_MIE
    nop
    csrci   mstatus, MSTATUS_MIE
    mln_expect_trap (MLN_IRQ | 3), 1, 2
    la      t0, mln_trap_frame
    ld      a0, MLN_TF_EPC(t0)
    lw      a1, 0(s0)
    mln_check a1, 0, 3

    // timer interrupt from a compare value already passed
    li      t0, MIP_MTIP
    csrw    mie, t0
    sd      zero, 0(s1)
    wfi
    csrr    a0, mip
    andi    a0, a0, MIP_MTIP
    mln_check a0, MIP_MTIP, 4
    csrsi   mstatus, MSTATUS_MIE
    nop
    csrci   mstatus, MSTATUS_MIE
    mln_expect_trap (MLN_IRQ | 7), 2, 5
    csrr    a0, mip
    andi    a0, a0, MIP_MTIP
    mln_check a0, 0, 6

    // both pending: software is taken first, then timer
    li      t0, MIP_MSIP | MIP_MTIP
    csrw    mie, t0
    li      t0, 1
    sw      t0, 0(s0)
    sd      zero, 0(s1)
    wfi
    csrsi   mstatus, MSTATUS_MIE
    nop
    nop
    csrci   mstatus, MSTATUS_MIE
    mln_expect_trap (MLN_IRQ | 7), 4, 7

    // pending but disabled in mie: nothing is taken
    li      t0, 1
    sw      t0, 0(s0)
    csrw    mie, zero
    csrsi   mstatus, MSTATUS_MIE
    nop
    csrci   mstatus, MSTATUS_MIE
    mln_expect_trap (MLN_IRQ | 7), 4, 8
    sw      zero, 0(s0)

    // a pending interrupt is taken in U-mode regardless of MIE
    li      t0, MIP_MSIP
    csrw    mie, t0
    li      t0, 3 << 11
    csrc    mstatus, t0
    la      t0, in_u
    csrw    mepc, t0
    li      t0, 1
    sw      t0, 0(s0)
    mret
in_u:
    nop
    mln_expect_trap (MLN_IRQ | 3), 5, 9
    mln_pass
