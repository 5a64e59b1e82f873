// Design review L1, I/O load: a UART line-status read behind a missing load is made exactly once per
// round, as the oldest instruction (+io_reads=10000005:24), and an epoch that read the snooped line
// before it fails (+snoop_line=80710000 +snoop_speculative=N)
#include "mln_test.h"

#define ROUNDS 24

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 3
    sd      t0, 0(s6)
    la      s0, cold
    li      s1, MLN_UART_LSR
    li      s3, 0
    li      s2, ROUNDS
1:
    // the line is cached before the epoch, so the epoch's load of it hits and marks it
    ld      t5, 8(s6)
    fence
    ld      t0, 0(s0)
    ld      t1, 0(s6)
    add     s3, s3, t1
    lbu     t2, 0(s1)
    add     s3, s3, t0
    add     s3, s3, t2
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS, 47
