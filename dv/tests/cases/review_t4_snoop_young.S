// Design review T4: DQ 0 holds a missing load and a chain of dependent entries, a deferred branch takes
// the second checkpoint, and epoch 1 reads the snooped line. With +snoop_replay the snoop lands while
// DQ 0 replays, so epoch 1 alone fails with replays of DQ 0 in the head buffer and in flight. An entry
// issued ahead of the rewound one would merge a wrong value into the chain. The chain has 45 entries,
// because with 12 it had all replayed before the fail of a snoop took effect.
#include "mln_test.h"

#define ROUNDS 32
#define CHAIN_BLOCKS 4

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 5
    sd      t0, 0(s6)
    la      s0, cold_a
    la      s1, cold_b
    li      s3, 0
    li      s4, 3
    li      s8, ROUNDS
    ld      t0, 0(s6)
    fence
1:
    ld      a2, 0(s0)
    mv      a3, a2
    .rept CHAIN_BLOCKS
    add     a3, a3, s4
    slli    a4, a3, 1
    add     a3, a4, a2
    xor     a4, a3, s4
    add     a3, a4, a3
    srli    a4, a3, 3
    add     a3, a4, a2
    sub     a4, a3, s4
    add     a3, a4, a3
    xor     a4, a3, a2
    add     a3, a4, s4
    .endr
    ld      a6, 0(s1)
    bnez    a6, 2f
    addi    s3, s3, 7
2:
    ld      t1, 0(s6)
    add     s3, s3, t1
    addi    s4, s4, 1
    add     s3, s3, a3
    add     s3, s3, a6
    addi    s0, s0, 64
    addi    s1, s1, 64
    addi    s8, s8, -1
    bnez    s8, 1b

    li      a0, 0
    ret

    .data
    .balign 64
cold_a:
    mln_cold_lines ROUNDS, 71
cold_b:
    mln_cold_lines ROUNDS, 89
