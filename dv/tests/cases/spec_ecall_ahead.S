// An ecall found by the ahead thread behind a missing load defers poisoned and traps precisely once the
// core runs it without speculation
#include "mln_test.h"

.macro ecall_round offset, count
    ld      t0, \offset(s0)
    addi    s3, s3, \count
    add     t1, s3, s2
    ecall
    add     s3, s3, t0
    add     s3, s3, t1
    mln_expect_trap MLN_CAUSE_ECALL_M, \count, \count
.endm

    .text
    .globl main
main:
    la      s0, cold
    li      s2, 9
    li      s3, 0
    mln_resume MLN_RESUME_SKIP

    ecall_round 0, 1
    ecall_round 64, 2
    // the ecall behind a consumer of the miss
    ld      t0, 128(s0)
    add     t1, t0, s3
    ecall
    add     s3, s3, t1
    mln_expect_trap MLN_CAUSE_ECALL_M, 3, 3
    .balign 16
    ecall_round 192, 4

    mln_resume MLN_RESUME_NONE
    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines 4, 17
