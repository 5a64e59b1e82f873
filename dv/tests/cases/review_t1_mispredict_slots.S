// Design review T1: a branch that mispredicts in E1 with a store and a branch behind it on the wrong path,
// at every halfword alignment in the fetch block and so in both issue slots, and the same with the branch
// held in E1 behind a load-use bubble or a miss. Each path stores a value of its own, so a wrong-path store
// that reaches the store queue shows up in memory.
#include "mln_test.h"
#include "flush_test.h"

#define ROUNDS 24

// The beq on a1, with a store and a branch first on each path
.macro paths
    beq     a1, zero, 1f
    sw      s2, 0(s3)
    bne     s2, zero, 2f
    addi    s4, s4, 1
2:
    addi    s4, s4, 3
    j       3f
1:
    sw      s5, 4(s3)
    bne     s5, zero, 4f
    addi    s4, s4, 5
4:
    addi    s4, s4, 7
3:
    addi    s2, s2, 1
    addi    s5, s5, 3
    addi    s3, s3, 8
.endm

.macro aligned pad
    next_direction
    .rept \pad
    c.nop
    .endr
    paths
.endm

// The direction comes from memory, so the beq waits on the load
.macro load_use pad
    next_direction
    sd      a1, 0(s6)
    fence
    .rept \pad
    c.nop
    .endr
    ld      a1, 0(s6)
    paths
.endm

// A cold load a few instructions ahead, which holds the pipeline at W with speculation off
.macro behind_miss pad
    next_direction
    ld      t1, 0(s0)
    addi    s0, s0, 64
    .rept \pad
    c.nop
    .endr
    add     s7, s7, t1
    paths
.endm

    .text
    .globl main
main:
    li      s1, 0x2545f4914f6cdd1d
    li      s2, 0x100
    li      s5, 0x200
    la      s3, stores
    la      s6, scratch
    la      s0, cold
    li      s4, 0
    li      s7, 0
    li      s8, ROUNDS
round:
    .irp pad, 0, 1, 2, 3, 4, 5, 6, 7
    aligned \pad
    .endr
    .irp pad, 0, 1, 2, 3
    load_use \pad
    .endr
    .irp pad, 0, 1, 2, 3
    behind_miss \pad
    .endr
    addi    s8, s8, -1
    bnez    s8, round

    li      a0, 0
    ret

    .data
    .balign 64
scratch:
    .dword 0
    .balign 64
stores:
    .skip ROUNDS * 16 * 8
    .balign 64
cold:
    mln_cold_lines ROUNDS * 4, 101
