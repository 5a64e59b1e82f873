// Design review O6: a deferred store and a load of the same word replay back to back while an older
// store to that word, speculative with its address known, still sits in the store queue. The word's line
// is pushed out of the L1D before each round, so the ahead load defers on the line's L2 fill and hits
// when it replays.
#include "mln_test.h"

#define WORD    0x80400000
#define STRIDE  0x2000
#define COLD    0x80600040
#define ROUNDS  16

    .text
    .globl main
main:
    li      s6, WORD
    li      s0, COLD
    li      s1, STRIDE
    li      s2, ROUNDS
    li      a1, 100

    // the word's line into the L2
    ld      t2, 0(s6)
    add     s5, s6, s1

round:
    // Four new lines of the word's set, each alone in its epoch, so that no
    // read bit keeps a way and the word's line leaves the L1D
    li      t3, 4
1:
    ld      t2, 0(s5)
    fence
    add     s5, s5, s1
    addi    t3, t3, -1
    bnez    t3, 1b

    // The cold load opens the epoch, the first store misses and starts the
    // word's fill, and the load behind the deferred store waits on that fill
    ld      t0, 0(s0)
    sd      a1, 0(s6)
    addi    a2, a1, 1
    andi    t1, t0, 0
    add     t1, t1, s6
    sd      a2, 0(t1)
    ld      a3, 0(s6)
    mln_check_reg a3, a2, 1
    fence

    addi    a1, a1, 2
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, round

    li      a0, 0
    ret
