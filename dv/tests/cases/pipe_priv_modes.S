// Traps and returns between M, S and U with delegation
#include "mln_test.h"

#define MSTATUS_SIE   (1 << 1)
#define MSTATUS_SPIE  (1 << 5)
#define MSTATUS_SPP   (1 << 8)
#define MSTATUS_MPP   (3 << 11)
#define DELEGATED     ((1 << 2) | (1 << 3) | (1 << 5) | (1 << 7) | (1 << 8))
#define LOG_STATUS    (MSTATUS_SPIE | MSTATUS_SPP)

// fail unless S log entry index holds cause, tval (a register), status bits and epc
.macro expect_log index, cause, tval, status, epc, code
    la      t3, s_log + (\index * 32)
    ld      t4, 0(t3)
    mln_check t4, \cause, \code
    ld      t4, 8(t3)
    mln_check_reg t4, \tval, \code + 1
    ld      t4, 16(t3)
    mln_check t4, \status, \code + 2
    ld      t4, 24(t3)
    la      t5, \epc
    mln_check_reg t4, t5, \code + 3
.endm

.macro expect_log_pc index, cause, status, epc, code
    la      t3, s_log + (\index * 32)
    ld      t4, 0(t3)
    mln_check t4, \cause, \code
    ld      t4, 8(t3)
    la      t5, \epc
    mln_check_reg t4, t5, \code + 1
    ld      t4, 16(t3)
    mln_check t4, \status, \code + 2
    ld      t4, 24(t3)
    mln_check_reg t4, t5, \code + 3
.endm

// enter mode (0 U, 1 S) at label through mret
.macro enter mode, label
    li      t0, MSTATUS_MPP
    csrc    mstatus, t0
    li      t0, \mode << 11
    csrs    mstatus, t0
    la      t0, \label
    csrw    mepc, t0
    mret
.endm

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP
    li      s2, 0
    li      a7, 0

    // a 64-byte region that S and U may not touch, everything else open
    la      s0, guarded
    srli    t0, s0, 2
    ori     t0, t0, 0x7
    csrw    pmpaddr0, t0
    li      t0, -1
    csrw    pmpaddr1, t0
    li      t0, 0x18 | (0x1f << 8)
    csrw    pmpcfg0, t0

    la      t0, s_handler
    csrw    stvec, t0
    li      t0, DELEGATED
    csrw    medeleg, t0
    li      t0, MSTATUS_SIE
    csrs    mstatus, t0
    enter   0, user_one

user_one:
u_ecall:
    ecall
u_csr:
    csrr    a0, mstatus
u_ebreak:
    ebreak
u_load:
    ld      a0, 8(s0)
u_store:
    sd      a0, 16(s0)

    // the S handler makes an ecall of its own, which M takes
    li      a7, 1
u_nested:
    ecall
    mln_expect_trap MLN_CAUSE_ECALL_S, 1, 9
    la      t6, mln_trap_frame
    ld      t5, MLN_TF_EPC(t6)
    la      t4, s_nested_ecall
    mln_check_reg t5, t4, 9

    // a misaligned LR is not delegated and goes to M
    mln_resume_in_m machine_two
    addi    t0, s0, 2
    lr.w    a0, (t0)
    mln_fail 1

machine_two:
    mln_expect_trap MLN_CAUSE_LOAD_MISALIGNED, 2, 2
    mln_resume MLN_RESUME_SKIP

    // S-mode with a vectored stvec: exceptions still go to its base
    la      t0, s_handler
    ori     t0, t0, 1
    csrw    stvec, t0
    enter   1, supervisor_one

supervisor_one:
s_ebreak:
    ebreak
    ecall
    mln_expect_trap MLN_CAUSE_ECALL_S, 3, 3
s_illegal:
    .word   0xffffffff

    // down to U through sret
    li      t0, MSTATUS_SPP
    csrc    sstatus, t0
    la      t0, user_two
    csrw    sepc, t0
    sret

user_two:
u2_ecall:
    ecall
u2_mret:
    mret
    mln_resume_in_m machine_three
    addi    t0, s0, 2
    lr.w    a0, (t0)
    mln_fail 4

    // delegate S ecalls as well, so S traps to itself
machine_three:
    mln_expect_trap MLN_CAUSE_LOAD_MISALIGNED, 4, 5
    mln_resume MLN_RESUME_SKIP
    li      t0, DELEGATED | (1 << 9)
    csrw    medeleg, t0
    enter   1, supervisor_two

supervisor_two:
s2_ecall:
    ecall
    mln_resume_in_m machine_end
    addi    t0, s0, 2
    lr.w    a0, (t0)
    mln_fail 6

machine_end:
    mln_expect_trap MLN_CAUSE_LOAD_MISALIGNED, 5, 7
    csrw    medeleg, zero
    csrw    pmpcfg0, zero
    li      t0, -1
    csrw    pmpaddr0, t0
    li      t0, 0x1f
    csrw    pmpcfg0, t0
    mln_check s2, 11, 8

    li      s1, 0x30002573
    expect_log    0, MLN_CAUSE_ECALL_U, zero, MSTATUS_SPIE, u_ecall, 10
    expect_log    1, MLN_CAUSE_ILLEGAL, s1, MSTATUS_SPIE, u_csr, 20
    expect_log_pc 2, MLN_CAUSE_BREAKPOINT, MSTATUS_SPIE, u_ebreak, 30
    addi    s1, s0, 8
    expect_log    3, MLN_CAUSE_LOAD_ACCESS, s1, MSTATUS_SPIE, u_load, 40
    addi    s1, s0, 16
    expect_log    4, MLN_CAUSE_STORE_ACCESS, s1, MSTATUS_SPIE, u_store, 50
    expect_log    5, MLN_CAUSE_ECALL_U, zero, MSTATUS_SPIE, u_nested, 60
    expect_log_pc 6, MLN_CAUSE_BREAKPOINT, MSTATUS_SPIE | MSTATUS_SPP, s_ebreak, 70
    li      s1, 0xffffffff
    expect_log    7, MLN_CAUSE_ILLEGAL, s1, MSTATUS_SPIE | MSTATUS_SPP, s_illegal, 80
    expect_log    8, MLN_CAUSE_ECALL_U, zero, MSTATUS_SPIE, u2_ecall, 90
    li      s1, 0x30200073
    expect_log    9, MLN_CAUSE_ILLEGAL, s1, MSTATUS_SPIE, u2_mret, 100
    expect_log   10, MLN_CAUSE_ECALL_S, zero, MSTATUS_SPIE | MSTATUS_SPP, s2_ecall, 110
    mln_pass

// Log scause, stval, SPIE and SPP, and sepc, then skip the instruction. With a7 = 1 it first
// makes an ecall, which M takes, to check that sepc and scause survive a nested trap.
    .balign 256
s_handler:
    la      s3, s_log
    slli    s4, s2, 5
    add     s3, s3, s4
    csrr    s4, scause
    sd      s4, 0(s3)
    csrr    s4, stval
    sd      s4, 8(s3)
    csrr    s4, sstatus
    andi    s4, s4, LOG_STATUS
    sd      s4, 16(s3)
    addi    s2, s2, 1
    li      s4, 1
    bne     a7, s4, 1f
    li      a7, 0
s_nested_ecall:
    ecall
1:
    csrr    s4, sepc
    sd      s4, 24(s3)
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
    .balign 64
guarded:
    .skip   64
s_log:
    .skip   32 * 12
