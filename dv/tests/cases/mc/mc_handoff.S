// Hart 0 fills a block and raises a flag; hart 1 waits for the flag, checks the block and answers
#include "mln_test.h"
#include "mln_mc.h"

#ifndef ROUNDS
#define ROUNDS 24
#endif

#define FLAG        MC_LINE(8)
#define ANSWER      MC_LINE(9)
#define BLOCK       MC_LINE(16)
#define BLOCK_WORDS 32
// Round r writes (r << 16) + w into word w, so the consumer sums 32 * (r << 16) + 496 each round
#define SUM         (BLOCK_WORDS * (ROUNDS * (ROUNDS + 1) / 2) * 65536 + ROUNDS * 496)

    .text
    .globl main
main:
    mc_set_policy
    csrr    s0, mhartid
    mc_barrier MC_START, 2

    li      s1, FLAG
    li      s2, ANSWER
    li      s3, BLOCK
    li      s4, 1
    li      s5, ROUNDS
    li      s6, 0
    bnez    s0, consumer

producer:
    slli    t0, s4, 16
    mv      t1, s3
    li      t2, 0
1:
    add     t3, t0, t2
    sd      t3, 0(t1)
    addi    t1, t1, 8
    addi    t2, t2, 1
    li      t4, BLOCK_WORDS
    blt     t2, t4, 1b
    fence   w, w
    sd      s4, 0(s1)
2:
    ld      t5, 0(s2)
    bne     t5, s4, 2b
    fence   r, rw
    addi    s4, s4, 1
    ble     s4, s5, producer
    j       finish

consumer:
    ld      t5, 0(s1)
    bne     t5, s4, consumer
    fence   r, r
    slli    t0, s4, 16
    mv      t1, s3
    li      t2, 0
1:
    ld      t3, 0(t1)
    add     t6, t0, t2
    bne     t3, t6, bad_block
    add     s6, s6, t3
    addi    t1, t1, 8
    addi    t2, t2, 1
    li      t4, BLOCK_WORDS
    blt     t2, t4, 1b
    fence   r, w
    sd      s4, 0(s2)
    addi    s4, s4, 1
    ble     s4, s5, consumer

    li      t0, SUM
    bne     s6, t0, bad_sum
    li      t0, MC_RESULT(1)
    sd      s6, 0(t0)

finish:
    mc_barrier MC_DONE, 2
    li      a0, 0
    ret

bad_block:
    li      a0, 1
    j       mln_fail_exit
bad_sum:
    li      a0, 2
    j       mln_fail_exit
