// Fills the late-mark queue as far as the pipeline can. Each round stores a byte into a cold line, opens
// an epoch on a miss to another cold line, and loads the stored word, so that the load waits at W for the
// committed store to drain and looks its line up again from the park while the hit behind it is held in
// E3 after its own lookup. Three more hits follow, the first on the line that snoops are aimed at
// (+snoop_line=80710000 +snoop_speculative=N).
#include "mln_test.h"

#define ROUNDS 24

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 7
    sd      t0, 0(s6)
    la      s0, cold
    la      s8, cold_open
    la      s1, warm
    li      s3, 0
    li      s2, ROUNDS
    li      s7, 5
1:
    ld      t5, 8(s6)
    ld      t6, 0(s1)
    ld      t6, 64(s1)
    ld      t6, 128(s1)
    fence

    // the store's fill is well ahead of the opening miss, so replay does not start first
    sb      s7, 3(s0)
    li      t6, 24
    mln_spin t6
    ld      a0, 0(s8)
    ld      t0, 0(s0)
    ld      t1, 0(s6)
    ld      t2, 0(s1)
    ld      t3, 64(s1)
    ld      t4, 128(s1)
    add     s3, s3, t0
    add     s3, s3, t1
    add     s3, s3, t2
    add     s3, s3, t3
    add     s3, s3, t4
    add     s3, s3, a0
    addi    s0, s0, 64
    addi    s8, s8, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    // every round reads its stored word, the opening miss, 7 from the snooped line and 1 + 2 + 3 from
    // the warm ones
    la      t0, cold
    la      t4, cold_open
    li      t1, 0
    li      t2, ROUNDS
2:
    ld      t3, 0(t0)
    add     t1, t1, t3
    ld      t3, 0(t4)
    add     t1, t1, t3
    addi    t0, t0, 64
    addi    t4, t4, 64
    addi    t2, t2, -1
    bnez    t2, 2b
    addi    t1, t1, ROUNDS * 13
    mln_check_reg s3, t1, 1
    li      a0, 0
    ret

    .data
    .balign 64
warm:
    .dword 1
    .balign 64
    .dword 2
    .balign 64
    .dword 3
    .balign 64
cold:
    mln_cold_lines ROUNDS, 71
cold_open:
    mln_cold_lines ROUNDS, 89
