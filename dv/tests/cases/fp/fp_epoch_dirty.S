// mstatus.FS of a failed epoch: FS is set to Clean before each round, and a deferred branch on a missing
// load skips an FP register write on one path, so an FP write run ahead on the wrong path must leave FS
// Clean. The other path's write, and one on a missing value, must make it Dirty.
#include "mln_test.h"

#define ROUNDS 40

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    li      a1, 0x3ff0000000000000
    fmv.d.x f1, a1
    fmv.d.x f2, zero
    fmv.d.x f3, zero
    li      s1, 0x4000
    li      s6, 0x2000
    li      s4, 0
    la      s0, cold
    li      s2, ROUNDS
1:
    // FS = Clean
    csrs    mstatus, s1
    csrc    mstatus, s6
    ld      t0, 0(s0)
    srli    t1, t0, 5
    andi    t1, t1, 1
    bnez    t1, 2f
    fadd.d  f2, f1, f1
    addi    s4, s4, 1
2:
    addi    s4, s4, 2
    csrr    a0, mstatus
    srli    a0, a0, 13
    andi    a0, a0, 3
    add     s5, s5, a0
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    // An FP write that waits for the missing value
    csrs    mstatus, s1
    csrc    mstatus, s6
    la      s0, cold_last
    ld      t0, 0(s0)
    fcvt.d.l f3, t0
    csrr    a0, mstatus
    srli    a0, a0, 13
    andi    a0, a0, 3
    mln_check a0, 3, 1
    mln_pass

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS, 97
cold_last:
    mln_cold_lines 1, 101
