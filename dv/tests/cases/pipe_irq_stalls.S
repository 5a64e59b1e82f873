// Interrupts opened before and during long operations
#include "mln_test.h"

#define MIP_MSIP    (1 << 3)
#define MIP_MTIP    (1 << 7)
#define MSTATUS_MIE (1 << 3)
#define SOFTWARE    (MLN_IRQ | 3)
#define TIMER       (MLN_IRQ | 7)

// make the software or the timer interrupt pending while MIE is clear
.macro raise_software
    li      t0, 1
    sw      t0, 0(s0)
    wfi
.endm

.macro raise_timer
    sd      zero, 0(s1)
    wfi
.endm

// close MIE again, then check the cause, the count and where the interrupt was taken
.macro taken_at label, cause, count, code
    csrci   mstatus, MSTATUS_MIE
    mln_expect_trap \cause, \count, \code
    la      t3, \label
    la      t6, mln_trap_frame
    ld      t5, MLN_TF_EPC(t6)
    mln_check_reg t5, t3, \code + 1
.endm

    .text
    .globl main
main:
    li      s0, MLN_CLINT_MSIP
    li      s1, MLN_CLINT_MTIMECMP
    li      s2, 0x923456789abcdef1
    li      s3, -29
    la      s4, amo_word
    la      s5, cold
    li      t0, MIP_MSIP | MIP_MTIP
    csrw    mie, t0

    // opened just before a load that misses
    raise_software
    csrsi   mstatus, MSTATUS_MIE
at_load:
    ld      a0, 0(s5)
    taken_at at_load, SOFTWARE, 1, 10
    mln_check a0, 0, 12

    // just before a divide
    raise_timer
    csrsi   mstatus, MSTATUS_MIE
at_divide:
    div     a0, s2, s3
    taken_at at_divide, TIMER, 2, 20
    li      t0, 0x03c93acfb40b2473
    mln_check_reg a0, t0, 22

    // just before a multiply chain
    raise_software
    csrsi   mstatus, MSTATUS_MIE
at_multiply:
    mul     a0, s2, s3
    mul     a0, a0, s3
    mul     a0, a0, s2
    taken_at at_multiply, SOFTWARE, 3, 30
    mul     s6, s2, s3
    mul     s6, s6, s3
    mul     s6, s6, s2
    mln_check_reg a0, s6, 32

    // just before a taken branch
    raise_timer
    li      a0, 0
    csrsi   mstatus, MSTATUS_MIE
at_branch:
    bnez    s2, 1f
    li      a0, 1
1:
    taken_at at_branch, TIMER, 4, 40
    mln_check a0, 0, 42

    // just before an AMO
    raise_software
    li      t0, 5
    csrsi   mstatus, MSTATUS_MIE
at_amo:
    amoadd.d a0, t0, (s4)
    taken_at at_amo, SOFTWARE, 5, 50
    ld      a1, 0(s4)
    mln_check a1, 5, 52

    // just before a fence.i
    raise_timer
    csrsi   mstatus, MSTATUS_MIE
at_fence_i:
    fence.i
    taken_at at_fence_i, TIMER, 6, 60

    // opened while a load miss is outstanding, taken at its consumer
    raise_software
    ld      a0, 64(s5)
    csrsi   mstatus, MSTATUS_MIE
at_load_consumer:
    addi    a1, a0, 1
    taken_at at_load_consumer, SOFTWARE, 7, 70
    mln_check a1, 1, 72

    // opened while a divide runs, taken at its consumer
    raise_timer
    divu    a0, s2, s3
    csrsi   mstatus, MSTATUS_MIE
at_divide_consumer:
    addi    a1, a0, 1
    taken_at at_divide_consumer, TIMER, 8, 80
    mln_check a1, 1, 82

    // opened in the middle of a multiply chain
    raise_software
    mul     a0, s2, s3
    mul     a0, a0, s3
    csrsi   mstatus, MSTATUS_MIE
at_chain_middle:
    mul     a0, a0, s2
    taken_at at_chain_middle, SOFTWARE, 9, 90
    mln_check_reg a0, s6, 92

    // opened right after an AMO and a load that misses behind it
    raise_timer
    amoswap.d a0, s3, (s4)
    ld      a2, 128(s5)
    csrsi   mstatus, MSTATUS_MIE
at_after_amo:
    ld      a1, 0(s4)
    taken_at at_after_amo, TIMER, 10, 100
    mln_check a0, 5, 102
    mln_check a1, -29, 103
    csrw    mie, zero
    mln_pass

    .bss
    .balign 64
amo_word:
    .skip   64
cold:
    .skip   256
