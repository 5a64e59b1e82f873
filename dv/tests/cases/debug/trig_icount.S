// icount trigger: exact counts in U-mode and M-mode, pending, and the held-back M-mode count
#include "trig_test.h"

#define ICOUNT_HIT      (1 << 24)
#define COUNT(value)    ((value) << 10)
#define ICOUNT_M        (1 << 9)
#define ICOUNT_PENDING  (1 << 8)
#define ICOUNT_U        (1 << 6)

.macro enter_user label
    li      t0, MSTATUS_MPP
    csrc    mstatus, t0
    la      t0, \label
    csrw    mepc, t0
    mret
.endm

// Fail unless the last trap was an icount breakpoint before label
.macro expect_count_break label, count, code
    mln_expect_trap MLN_CAUSE_BREAKPOINT, \count, \code
    mln_expect_tval zero, \code + 1
    la      t6, mln_trap_frame
    ld      t5, MLN_TF_EPC(t6)
    la      t4, \label
    beq     t4, t5, .Lepc_ok\@
    li      a0, \code + 2
    j       mln_fail_exit
.Lepc_ok\@:
.endm

    .text
    .globl main
main:
    mv      s11, ra
    csrw    tselect, zero

    // Three instructions in U-mode, of which two could pair
    li      t0, TYPE_ICOUNT | COUNT(3) | ICOUNT_U
    csrw    tdata1, t0
    csrr    a0, tdata1
    mln_check a0, TYPE_ICOUNT | COUNT(3) | ICOUNT_U, 1
    mln_resume_in_m after_pairs
    enter_user pairs
after_pairs:
    expect_count_break pairs_stop, 1, 2
    mln_check a1, 1, 5
    mln_check a2, 1, 6
    mln_check a3, 1, 7
    mln_check a4, 0, 8
    csrr    a0, tdata1
    mln_check a0, TYPE_ICOUNT | ICOUNT_HIT | ICOUNT_U, 9

    // Five in a dependent chain
    li      t0, TYPE_ICOUNT | COUNT(5) | ICOUNT_U
    csrw    tdata1, t0
    li      a5, 0
    mln_resume_in_m after_chain
    enter_user chain
after_chain:
    expect_count_break chain_stop, 2, 10
    mln_check a5, 5, 13

    // Pending with a zero count fires before the first U-mode instruction
    li      t0, TYPE_ICOUNT | ICOUNT_PENDING | ICOUNT_U
    csrw    tdata1, t0
    li      a5, 0
    mln_resume_in_m after_pending
    enter_user chain
after_pending:
    expect_count_break chain, 3, 20
    mln_check a5, 0, 23

    // M-mode counts only while tcontrol.mte is set
    li      t0, TYPE_ICOUNT | COUNT(2) | ICOUNT_M
    csrw    tdata1, t0
    addi    a6, zero, 1
    addi    a6, a6, 1
    addi    a6, a6, 1
    csrr    a0, tdata1
    mln_check a0, TYPE_ICOUNT | COUNT(2) | ICOUNT_M, 30
    mln_resume_at after_machine
    csrwi   tcontrol, TCONTROL_MTE
    addi    a6, zero, 10
    addi    a6, a6, 1
machine_stop:
    addi    a6, a6, 1
after_machine:
    expect_count_break machine_stop, 4, 31
    mln_check a6, 11, 34
    csrr    a0, tdata1
    mln_check a0, TYPE_ICOUNT | ICOUNT_HIT | ICOUNT_M, 35

    csrwi   tcontrol, 0
    li      t0, TYPE_DISABLED
    csrw    tdata1, t0
    mv      ra, s11
    li      a0, 0
    ret

// U-mode code
    .balign 16
pairs:
    addi    a1, zero, 1
    addi    a2, zero, 1
    addi    a3, zero, 1
pairs_stop:
    addi    a4, zero, 1
    ecall

    .balign 16
chain:
    addi    a5, a5, 1
    addi    a5, a5, 1
    addi    a5, a5, 1
    addi    a5, a5, 1
    addi    a5, a5, 1
chain_stop:
    addi    a5, a5, 1
    addi    a5, a5, 1
    ecall
