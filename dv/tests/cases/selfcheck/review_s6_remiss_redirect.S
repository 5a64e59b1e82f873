// Review S6: a deferred branch mispredicts at replay while an older replayed load misses again at W,
// because a snoop aimed at replay records (+snoop_replay at the load's line) removed the line between its
// fill and the replay. The deferred queue of each round is [ld a1, k adds, ld a0, bne a1], with k swept
// from 0 to 15. Each round reads the redirect-latency events and fails if its branch took more than the
// requirement's 10 cycles, and a speculating run fails if no round missed again. A round in which the
// snoop came after the load's replay fails every epoch and restarts before the branch, so its redirect
// never reaches the target and its latency is not checked. The first rounds put a correctly predicted
// branch in front, which takes the second checkpoint, so that the mispredicted one fails every epoch.
#include "mln_test.h"

#define MLNSPEC     0x7c0
#define LIMIT       10
#define PASSES      2

// Counters are kept in registers, because a store to a line the flush has removed would count as a miss
.macro read_events
    csrr    a2, mhpmcounter3
    csrr    a3, mhpmcounter4
    csrr    a4, mhpmcounter5
    csrr    a5, mhpmcounter6
    csrr    a6, mhpmcounter7
    csrr    a7, mhpmcounter8
.endm

// Every round is its own branch, so the predictor has not seen it and takes it as not taken
.macro remiss_round adds
    mln_cold_caches
    fence
    read_events
    ld      a1, 0(s0)
    .rept \adds
    add     t3, t3, a1
    .endr
    ld      a0, 0(s6)
    bnez    a1, 1f
    addi    s5, s5, 100
1:
    add     s4, s4, a0
    call    check_round
.endm

// A correctly predicted branch on the missing load takes the second checkpoint, so none is left for the
// mispredicted one behind the load that misses again, and its fail restarts every epoch
.macro busy_round adds
    mln_cold_caches
    fence
    read_events
    ld      a1, 0(s0)
    beqz    a1, 2f
    .rept \adds
    add     t3, t3, a1
    .endr
    ld      a0, 0(s6)
    bnez    a1, 1f
    addi    s5, s5, 100
1:
    add     s4, s4, a0
2:
    call    check_round
.endm

.macro remiss_pass
    remiss_round 0
    remiss_round 1
    remiss_round 2
    remiss_round 3
    remiss_round 4
    remiss_round 5
    remiss_round 6
    remiss_round 7
    remiss_round 8
    remiss_round 9
    remiss_round 10
    remiss_round 11
    remiss_round 12
    remiss_round 13
    remiss_round 14
    remiss_round 15
.endm

    .text
    .globl main
main:
    mv      s11, ra
    li      t0, 19
    csrw    mhpmevent3, t0
    li      t0, 20
    csrw    mhpmevent4, t0
    li      t0, 21
    csrw    mhpmevent5, t0
    li      t0, 22
    csrw    mhpmevent6, t0
    li      t0, 23
    csrw    mhpmevent7, t0
    li      t0, 8
    csrw    mhpmevent8, t0
    la      s0, line_y
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x19
    sd      t0, 0(s6)
    li      s4, 0
    li      s5, 0
    li      s7, 0
    li      s8, 0
    li      t3, 0

    busy_round 0
    busy_round 2
    busy_round 4
    busy_round 8
    .rept PASSES
    remiss_pass
    .endr

    mln_check s5, 0, 1
    // with speculation on, some branches must have been counted and some loads missed again
    csrr    t0, MLNSPEC
    beqz    t0, 2f
    beqz    s7, no_branch
    beqz    s8, no_remiss
2:
    mv      ra, s11
    li      a0, 0
    ret

no_branch:
    mln_fail 2
no_remiss:
    mln_fail 3

// s7 counts deferred-mispredict redirects and s8 the rounds with a third L1D miss, both in rounds
// without a snoop fail
check_round:
    csrr    t0, mhpmcounter8
    bne     t0, a7, 1f
    csrr    t0, mhpmcounter3
    sub     t0, t0, a2
    csrr    t1, mhpmcounter5
    sub     t1, t1, a4
    add     t0, t0, t1
    csrr    t1, mhpmcounter4
    sub     t1, t1, a3
    csrr    t2, mhpmcounter6
    sub     t2, t2, a5
    add     t1, t1, t2
    add     s7, s7, t1
    li      t2, LIMIT
    mul     t1, t1, t2
    bltu    t1, t0, slow_redirect
    csrr    t0, mhpmcounter7
    sub     t0, t0, a6
    li      t1, 3
    bltu    t0, t1, 1f
    addi    s8, s8, 1
1:
    ret

slow_redirect:
    mln_fail 4

    .data
    .balign 64
line_y:
    .dword 0x2b
