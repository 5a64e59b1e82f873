// Illegal instructions found by the ahead thread behind a missing load defer poisoned and trap precisely
// once the core runs them without speculation
#include "mln_test.h"

.macro illegal_round offset, count, bad:vararg
    ld      t0, \offset(s0)
    addi    s3, s3, \count
    add     t1, s3, s2
    \bad
    add     s3, s3, t0
    add     s3, s3, t1
    mln_expect_trap MLN_CAUSE_ILLEGAL, \count, \count
.endm

    .text
    .globl main
main:
    la      s0, cold
    li      s2, 7
    li      s3, 0
    mln_resume MLN_RESUME_SKIP

    illegal_round 0, 1, .4byte 0xffffffff
    illegal_round 64, 2, .2byte 0x0000
    // an unknown opcode behind a consumer of the miss
    ld      t0, 128(s0)
    add     t1, t0, s3
    .4byte  0x0000007f
    add     s3, s3, t1
    mln_expect_trap MLN_CAUSE_ILLEGAL, 3, 3
    .balign 16
    illegal_round 192, 4, .4byte 0xffffffff

    mln_resume MLN_RESUME_NONE
    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines 4, 13
