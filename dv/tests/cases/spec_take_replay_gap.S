// Second-checkpoint takes under the simultaneous policy that land while a deferred store replays. Each
// round misses on A and, a few cycles later, on B, and then jumps to code that fence.i has dropped from the
// I-cache and the L2 still holds, so the ahead thread issues nothing until that fill. Once replay can start
// in the only open epoch, the first ahead op to reach W takes the checkpoint. The delay before the jump is
// swept round by round, so that this op issues one to four cycles before a replayed store. A store can
// follow an ahead op that closely only where the behind thread's head has just become ready, which here is
// B's fill (kind 0) or the commit of epoch 0 (kind 1).
#include "mln_test.h"

#define ROUNDS 64
#define SECTIONS 2
// Spin between A and B, so that A's value is in the register file when the store replays behind B
#define SPLIT_SPIN 6

// Spin base + round / 4 iterations, then jump into a sled of eight nops at round % 4
.macro delay base
    srli    t6, s2, 2
    addi    t6, t6, \base
    .balign 16
    mln_spin t6
    andi    t5, s2, 3
    slli    t5, t5, 2
    la      t6, 3f
    add     t6, t6, t5
    jr      t6
    .option push
    .option norvc
    .balign 16
3:
    .rept 8
    nop
    .endr
    .option pop
.endm

// One section of ROUNDS rounds. Kind 0 stores A's value, so the store replays in epoch 0 right behind B.
// Kind 1 opens epoch 1 at a deferred branch on B that has no BTB entry and is not taken, so the store of
// B's value is the first entry of epoch 1 and replays as soon as epoch 0 has committed, with no load ahead
// of it. Epoch 1 is then the only open epoch, and the take lands on its replay.
.macro section kind, base
    li      s2, ROUNDS
1:
    fence.i
    ld      t0, 0(s0)
    addi    s0, s0, 64
    li      t6, SPLIT_SPIN
    .balign 16
    mln_spin t6
    ld      t4, 0(s1)
    addi    s1, s1, 64
.if \kind
    beqz    t4, 2f
    addi    s5, s5, 1
2:
    sd      t4, 0(s6)
.else
    sd      t0, 0(s6)
.endif
    addi    s6, s6, 8
    delay   \base
    jal     ra, far_code
    add     s3, s3, t4
    fence
    addi    s2, s2, -1
    bnez    s2, 1b
.endm

    .text
    .globl main
main:
    mv      s11, ra
    la      s0, cold_a
    la      s1, cold_b
    la      s6, stores
    li      s3, 0
    li      s4, 0
    li      s5, 0
    li      s7, 0
    li      s8, 0

    // Bring the far code into the L2 once
    jal     ra, far_code

    section 0, 52
    section 1, 52

    // The last store is that of a kind 1 round
    ld      t0, -8(s6)
    la      t1, cold_b + (SECTIONS * ROUNDS - 1) * 64
    ld      t1, 0(t1)
    mln_check_reg t0, t1, 1
    li      a0, 0
    mv      ra, s11
    ret

// The far code sits two lines away from anything else, out of reach of the next-line prefetch
    .balign 128
    .skip 128
far_code:
    addi    s8, s8, 1
    addi    s5, s5, 1
    addi    s7, s7, 1
    ret
    .balign 128
    .skip 128

    .data
    .balign 64
stores:
    .skip SECTIONS * ROUNDS * 8
    .balign 64
cold_a:
    mln_cold_lines SECTIONS * ROUNDS, 53
cold_b:
    mln_cold_lines SECTIONS * ROUNDS, 59
