// An illegal instruction, an ecall and an ebreak found by the ahead thread behind a missing load trap
// precisely once the core runs them without speculation
#include "mln_test.h"

    .text
    .globl main
main:
    la      s0, cold
    li      s3, 0
    mln_resume MLN_RESUME_SKIP

    ld      t0, 0(s0)
    addi    s3, s3, 1
    add     t1, t0, s3
    .2byte  0x0000
    add     s3, s3, t1
    mln_expect_trap MLN_CAUSE_ILLEGAL, 1, 1

    ld      t0, 64(s0)
    addi    s3, s3, 2
    add     t1, t0, s3
    .4byte  0xffffffff
    add     s3, s3, t1
    mln_expect_trap MLN_CAUSE_ILLEGAL, 2, 2

    ld      t0, 128(s0)
    addi    s3, s3, 3
    add     t1, t0, s3
    ecall
    add     s3, s3, t1
    mln_expect_trap MLN_CAUSE_ECALL_M, 3, 3

    ld      t0, 192(s0)
    addi    s3, s3, 4
    add     t1, t0, s3
    ebreak
    add     s3, s3, t1
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 4, 4

    // the illegal instruction waits on the miss in the same fetch block
    .balign 16
    ld      t0, 256(s0)
    .2byte  0x0000
    add     s3, s3, t0
    mln_expect_trap MLN_CAUSE_ILLEGAL, 5, 5

    mln_resume MLN_RESUME_NONE
    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines 8, 5
