// An ebreak found by the ahead thread behind a missing load, in both encodings, defers poisoned and traps
// precisely once the core runs it without speculation
#include "mln_test.h"

.macro ebreak_round offset, count, insn:vararg
    ld      t0, \offset(s0)
    addi    s3, s3, \count
    add     t1, s3, s2
    \insn
    add     s3, s3, t0
    add     s3, s3, t1
    mln_expect_trap MLN_CAUSE_BREAKPOINT, \count, \count
.endm

    .text
    .globl main
main:
    la      s0, cold
    li      s2, 3
    li      s3, 0
    mln_resume MLN_RESUME_SKIP

    ebreak_round 0, 1, .4byte 0x00100073
    ebreak_round 64, 2, .2byte 0x9002
    .balign 16
    ebreak_round 128, 3, .4byte 0x00100073
    ebreak_round 192, 4, .2byte 0x9002

    mln_resume MLN_RESUME_NONE
    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines 4, 19
