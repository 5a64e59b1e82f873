// An epoch that ends in a deferred load of the snooped line and zero to fifteen more entries, closed by a
// fence, run with a snoop after every replay record (+snoop_replay=1000). The snoop that follows the load's
// replay fails the epoch a few cycles later, and the sweep of the tail moves the commit across that
// cycle. A commit that fires anyway keeps a value the snoop made stale.
#include "mln_test.h"

#define ROUNDS 3

.macro epoch tail
    ld      t1, 0(s0)
    addi    s0, s0, 64
    and     t2, t1, zero
    add     t2, t2, s6
    ld      t3, 0(t2)
    add     s3, s3, t3
    .rept \tail
    add     s3, s3, t1
    .endr
    fence
    ld      t0, 0(s6)
    addi    t0, t0, 1
    sd      t0, 0(s6)
.endm

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 21
    sd      t0, 0(s6)
    la      s0, cold
    li      s3, 0
    li      s8, ROUNDS
round:
    .irp tail, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
    epoch \tail
    .endr
    addi    s8, s8, -1
    bnez    s8, round

    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS * 16, 127
