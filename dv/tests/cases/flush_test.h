// Macros shared by the flush programs
#ifndef FLUSH_TEST_H
#define FLUSH_TEST_H

#define MIE_MSIE     (1 << 3)
#define MSTATUS_MPP  (3 << 11)
#define MSTATUS_MPIE (1 << 7)

// Return to label in M-mode with MIE clear; each mret leaves MPP at U and MPIE set, so both are set again
.macro mret_to label
    la      t0, \label
    csrw    mepc, t0
    li      t0, MSTATUS_MPP
    csrs    mstatus, t0
    li      t0, MSTATUS_MPIE
    csrc    mstatus, t0
    mret
.endm

// xorshift on s1, whose low bit in a1 gives a branch a random direction
.macro next_direction
    slli    t0, s1, 13
    xor     s1, s1, t0
    srli    t0, s1, 7
    xor     s1, s1, t0
    slli    t0, s1, 17
    xor     s1, s1, t0
    andi    a1, s1, 1
.endm

// A machine software interrupt made pending while MIE is clear, then taken at the first instruction after
// this macro (mie.MSIE must be set)
.macro interrupt_next
    li      t0, MLN_CLINT_MSIP
    li      t1, 1
    sw      t1, 0(t0)
    wfi
    csrsi   mstatus, 8
.endm

#endif
