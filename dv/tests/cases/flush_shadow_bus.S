// A steady loop of ecalls, each behind a store to a cold line, a read of the snooped line and a load from
// a cold line. The testbench predicts each ecall's shadow cycle from the spacing of the last two and places
// a snoop of the line (+snoop_flush) or the next read response (+fill_flush) about that cycle.
#include "mln_test.h"

#define ROUNDS 160

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP
    li      s6, MLN_SNOOP_LINE
    li      t0, 1
    sd      t0, 0(s6)
    la      s0, cold_stores
    la      s1, cold_loads
    li      s3, 0
    li      s8, ROUNDS
1:
    sd      s8, 0(s0)
    ld      t2, 0(s6)
    add     s3, s3, t2
    ecall
    ld      t1, 0(s1)
    add     s3, s3, t1
    addi    s0, s0, 64
    addi    s1, s1, 64
    addi    s8, s8, -1
    bnez    s8, 1b

    li      a0, 0
    ret

    .data
    .balign 64
cold_stores:
    .skip ROUNDS * 64
cold_loads:
    mln_cold_lines ROUNDS, 149
