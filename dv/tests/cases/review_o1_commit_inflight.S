// Design review O1: one missing load in the deferred queue and a consumer that issues about when the fill
// returns, swept over the delay between them, so that the consumer is in flight with an NA operand when
// the queue empties (simultaneous policy)
#include "mln_test.h"

#define ROUNDS 64

    .text
    .globl main
main:
    la      s0, cold
    li      s3, 0
    li      s4, 0x55
    li      s7, 20
1:
    ld      x5, 0(s0)
    mv      t6, s7
    mln_spin t6
    add     x7, x5, s4
    add     s3, s3, x7
    addi    s0, s0, 64
    addi    s7, s7, 3
    li      t5, 20 + 3 * ROUNDS
    bltu    s7, t5, 1b

    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS, 17
