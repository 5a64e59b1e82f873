// Design review T3: the second checkpoint is taken after a deferred branch while the replays of a chain in
// DQ 0 are in flight (simultaneous policy). The spin before the branch is swept so that the take meets
// the replay at some round; a replay lost by the take's refetch would leave epoch 0 open for good.
#include "mln_test.h"

#define ROUNDS 64

    .text
    .globl main
main:
    la      s0, cold_a
    la      s1, cold_b
    li      s3, 0
    li      s7, 40
    li      s8, ROUNDS
1:
    ld      a2, 0(s0)
    addi    a3, a2, 1
    addi    a4, a3, 3
    xor     a5, a4, a2
    mv      t6, s7
    mln_spin t6
    ld      a6, 0(s1)
    andi    a6, a6, 1
    beqz    a6, 2f
    addi    s3, s3, 5
2:
    add     s3, s3, a5
    addi    s3, s3, 1
    add     s3, s3, a6
    addi    s0, s0, 64
    addi    s1, s1, 64
    addi    s7, s7, 4
    addi    s8, s8, -1
    bnez    s8, 1b

    li      a0, 0
    ret

    .data
    .balign 64
cold_a:
    mln_cold_lines ROUNDS, 31
cold_b:
    mln_cold_lines ROUNDS, 67
