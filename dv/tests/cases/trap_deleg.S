// ecall from M, S and U, with and without delegation to S, and returns across modes
#include "mln_test.h"

#define MSTATUS_MPP   (3 << 11)
#define MSTATUS_SPP   (1 << 8)

    .text
    .globl main
main:
    la      t0, s_handler
    csrw    stvec, t0
    mln_resume MLN_RESUME_SKIP

    // M-mode ecall
    ecall
    mln_expect_trap MLN_CAUSE_ECALL_M, 1, 1

    // S-mode ecall goes to M when not delegated
    li      t0, MSTATUS_MPP
    csrc    mstatus, t0
    li      t0, 1 << 11
    csrs    mstatus, t0
    la      t0, in_s
    csrw    mepc, t0
    mret
in_s:
    ecall
    mln_expect_trap MLN_CAUSE_ECALL_S, 2, 2

    // S to U through sret
    li      t0, MSTATUS_SPP
    csrc    sstatus, t0
    la      t0, in_u
    csrw    sepc, t0
    sret
in_u:
    ecall
    mln_expect_trap MLN_CAUSE_ECALL_U, 3, 3

    // back to M, then delegate U ecalls, breakpoints and illegal instructions to S
    mln_resume_in_m in_m
    ebreak
in_m:
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 4, 4
    mln_resume MLN_RESUME_SKIP
    li      t0, (1 << 8) | (1 << 3) | (1 << 2)
    csrw    medeleg, t0
    li      t0, MSTATUS_MPP
    csrc    mstatus, t0
    la      t0, in_u2
    csrw    mepc, t0
    mret
in_u2:
    li      s2, 0
    ecall
    ebreak
    .word   0xffffffff
    csrr    a0, mstatus
    mln_check s2, 4, 5
    la      t0, s_log
    ld      a0, 0(t0)
    mln_check a0, MLN_CAUSE_ECALL_U, 6
    ld      a0, 8(t0)
    mln_check a0, MLN_CAUSE_BREAKPOINT, 7
    ld      a0, 16(t0)
    mln_check a0, MLN_CAUSE_ILLEGAL, 8
    ld      a0, 40(t0)
    li      t1, 0xffffffff
    mln_check_reg a0, t1, 9

    // an S-mode ecall is not delegated and still reaches M
    li      a7, 1
    ecall
    mln_expect_trap MLN_CAUSE_ECALL_S, 5, 10
    la      t0, mln_trap_frame
    ld      a0, MLN_TF_EPC(t0)
    la      t1, s_ecall
    mln_check_reg a0, t1, 11

    // M-mode traps are never delegated
    mln_resume_in_m in_m2
    li      a7, 1
    ecall
in_m2:
    mln_expect_trap MLN_CAUSE_ECALL_S, 6, 12
    mln_resume MLN_RESUME_SKIP
    ebreak
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 7, 13
    csrw    medeleg, zero
    mln_pass

// S-mode handler: log scause and stval, skip, or make an S ecall when a7 is 1
    .balign 4
s_handler:
    csrr    s3, scause
    la      s4, s_log
    slli    s5, s2, 3
    add     s4, s4, s5
    sd      s3, 0(s4)
    csrr    s3, stval
    sd      s3, 24(s4)
    addi    s2, s2, 1
    csrr    s3, sstatus
    andi    s3, s3, MSTATUS_SPP
    bnez    s3, 1f
    li      s3, 1
    bne     a7, s3, 1f
    li      a7, 0
s_ecall:
    ecall
1:
    csrr    s3, sepc
    lhu     s4, 0(s3)
    andi    s4, s4, 3
    addi    s3, s3, 2
    xori    s4, s4, 3
    bnez    s4, 2f
    addi    s3, s3, 2
2:
    csrw    sepc, s3
    sret

    .bss
    .balign 8
s_log:
    .skip   64
