// Flags of a divide that retires in an epoch and finishes about the time the epoch commits or fails. The
// divide starts after a delay loop that runs once more every round, and each loop is run again with one
// more instruction in front of the delay, so that the divide's result and flags meet the commit (or the
// fail of a wrong path) in the same cycle in some round. At fixed latency the window is centred on the
// commit. A division by zero whose epoch commits must leave DZ in fflags, and one on a wrong path must
// leave nothing.
#include "mln_test.h"

#define ROUNDS 32
#define DELAY  62

.macro load_d freg, value
    li      a1, \value
    fmv.d.x \freg, a1
.endm

// A divide by zero run ahead behind a deferred add, read after the epoch has committed
.macro commit_rounds pad
    la      s0, cold_a + \pad * 64 * ROUNDS
    li      s2, 0
    li      s4, 0
1:
    fsflags zero
    ld      t0, 0(s0)
    add     s3, s3, t0
    addi    t4, s2, DELAY
    .if \pad
    addi    s6, s6, 1
    .endif
2:
    addi    t4, t4, -1
    bgez    t4, 2b
    fdiv.d  f20, f1, f0
    frflags a0
    add     s4, s4, a0
    addi    s0, s0, 64
    addi    s2, s2, 1
    li      t1, ROUNDS
    bne     s2, t1, 1b
    mln_check s4, 8 * ROUNDS, 1
.endm

// The same delay on both paths of a deferred branch: a divide by zero on one, an invalid square root on the
// other, and only the flag of the correct path may show
.macro fail_rounds pad
    la      s0, cold_b + \pad * 64 * ROUNDS
    li      s2, 0
1:
    fsflags zero
    ld      t0, 0(s0)
    addi    t4, s2, DELAY
    .if \pad
    addi    s6, s6, 1
    .endif
    srli    t1, t0, 4
    andi    t1, t1, 1
    beqz    t1, 3f
2:
    addi    t4, t4, -1
    bgez    t4, 2b
    fdiv.d  f21, f1, f0
    j       4f
3:
    addi    t4, t4, -1
    bgez    t4, 3b
    fsqrt.d f22, f3
4:
    frflags a0
    add     s5, s5, a0
    addi    s0, s0, 64
    addi    s2, s2, 1
    li      t1, ROUNDS
    bne     s2, t1, 1b
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    load_d  f1, 0x3ff0000000000000
    fmv.d.x f0, zero
    load_d  f3, 0xbff0000000000000
    fmv.d.x f20, zero
    fmv.d.x f21, zero
    fmv.d.x f22, zero
    li      s3, 0
    li      s5, 0
    li      s6, 0

    commit_rounds 0
    commit_rounds 1
    fail_rounds 0
    fail_rounds 1
    mln_pass

    .data
    .balign 64
cold_a:
    mln_cold_lines 2 * ROUNDS, 73
cold_b:
    mln_cold_lines 2 * ROUNDS, 79
