// Design review O3: a store whose address waits for a missing load replays while an ahead load of the same
// address is in flight. The delay before the load is swept so that it reaches E2 and E3 around the replay
// (simultaneous policy).
#include "mln_test.h"

#define ROUNDS 64

    .text
    .globl main
main:
    la      s0, cold
    la      s6, word
    li      a1, 100
    li      s3, 0
    li      s7, 20
1:
    ld      t0, 0(s0)
    andi    t1, t0, 0
    add     t1, t1, s6
    sd      a1, 0(t1)
    mv      t6, s7
    mln_spin t6
    ld      a2, 0(s6)
    add     s3, s3, a2
    addi    a1, a1, 1
    addi    s0, s0, 64
    addi    s7, s7, 3
    li      t5, 20 + 3 * ROUNDS
    bltu    s7, t5, 1b

    li      a0, 0
    ret

    .data
    .balign 64
word:
    .dword 0
    .balign 64
cold:
    mln_cold_lines ROUNDS, 31
