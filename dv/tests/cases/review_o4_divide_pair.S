// Design review O4: a missing load paired with a younger divide, and with an older divide still running,
// so that the checkpoint waits only for older long-latency work. The epochs then read the snooped line
// and fail (+snoop_line=80710000 +snoop_speculative=N).
#include "mln_test.h"

#define ROUNDS 32

.macro divide_case offset
    // the line is cached before the epoch, so the epoch's load of it hits and marks it
    ld      t5, 8(s6)
    fence
    .balign 16
    .if \offset
    addi    s5, s5, 1
    .endif
    ld      t0, 0(s0)
    divu    t1, s4, s7
    ld      t3, 0(s6)
    add     s3, s3, t1
    add     s3, s3, t3
    add     s3, s3, t0
    // an older divide still running when the next miss takes its checkpoint
    divu    t2, s3, s7
    ld      t4, 64(s0)
    add     s4, s4, t2
    add     s4, s4, t4
    addi    s0, s0, 128
.endm

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x42
    sd      t0, 0(s6)
    la      s0, cold
    li      s3, 1000003
    li      s4, 77777777
    li      s5, 0
    li      s7, 7
    li      s2, ROUNDS / 2
1:
    divide_case 0
    divide_case 1
    addi    s2, s2, -1
    bnez    s2, 1b

    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines 2 * ROUNDS, 37
