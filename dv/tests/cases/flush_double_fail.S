// Epoch 0 reads the snooped line and epoch 1, after a deferred branch takes the second checkpoint, reads
// the line after it. With +snoop_pair the testbench snoops both lines in consecutive cycles, in turn in
// each order, so that a fail of epoch 1 alone and a fail of every epoch meet in consecutive cycles. The
// older epoch must win whichever comes first.
#include "mln_test.h"

#define ROUNDS 48

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 3
    sd      t0, 0(s6)
    li      t0, 4
    sd      t0, 64(s6)
    la      s0, cold_a
    la      s1, cold_b
    li      s3, 0
    li      s8, ROUNDS
1:
    ld      t1, 0(s0)
    ld      t2, 0(s6)
    add     s3, s3, t2
    add     t3, t1, t2
    ld      t4, 0(s1)
    bnez    t4, 2f
    addi    s3, s3, 1
2:
    ld      t5, 64(s6)
    add     s3, s3, t5
    add     s3, s3, t3
    add     s3, s3, t4
    addi    s0, s0, 64
    addi    s1, s1, 64
    addi    s8, s8, -1
    bnez    s8, 1b

    li      a0, 0
    ret

    .data
    .balign 64
cold_a:
    mln_cold_lines ROUNDS, 131
cold_b:
    mln_cold_lines ROUNDS, 137
