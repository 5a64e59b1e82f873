// Design review L1, CSR write: a CSR write behind a missing load is made once, without speculation, and a
// fail of the epoch before it (+snoop_line=80710000 +snoop_speculative=N) leaves no trace of it
#include "mln_test.h"

#define ROUNDS 24

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 9
    sd      t0, 0(s6)
    la      s0, cold
    li      s3, 0
    csrw    mscratch, zero
    li      s2, ROUNDS
1:
    // the line is cached before the epoch, so the epoch's load of it hits and marks it
    ld      t5, 8(s6)
    fence
    ld      t0, 0(s0)
    ld      t1, 0(s6)
    add     s3, s3, t1
    csrr    t2, mscratch
    addi    t2, t2, 1
    csrw    mscratch, t2
    add     s3, s3, t0
    csrrs   t3, sscratch, s2
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    csrr    t0, mscratch
    mln_check t0, ROUNDS, 1
    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS, 43
