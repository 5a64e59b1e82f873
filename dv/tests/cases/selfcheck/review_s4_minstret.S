// Review S4: stores retire about the cycle that their epoch commits at thread sync, with the delay before
// them swept in coarse and fine steps across the fill. minstret must count every instruction between two
// reads exactly once, and the stores are checked by the bus model.
#include "mln_test.h"

// The spin moves the stores by about 3.5 cycles a step and the padding by half a cycle an instruction
#define SPIN_FIRST 52
#define SPIN_STEPS 16

// minstret counts the first read, the load, the add, the mv, the spin, the padding and the three stores
// and adds before the second read
.macro count_round pad
    fence
    csrr    s8, minstret
    ld      t0, 0(s0)
    add     s4, s4, t0
    mv      t6, s7
    mln_spin t6
    .rept \pad
    addi    s5, s5, 1
    .endr
    sd      a1, 0(a2)
    addi    a1, a1, 1
    sd      a1, 8(a2)
    csrr    s9, minstret
    sub     s9, s9, s8
    slli    t1, s7, 1
    addi    t1, t1, 7 + \pad
    bne     s9, t1, wrong_count
    ld      t1, 0(a2)
    addi    t2, a1, -1
    bne     t1, t2, wrong_store
    addi    a2, a2, 16
    addi    s0, s0, 64
.endm

    .text
    .globl main
main:
    la      s0, cold
    la      a2, stores
    li      a1, 1
    li      s4, 0
    li      s5, 0
    li      s7, SPIN_FIRST
1:
    count_round 0
    count_round 1
    count_round 2
    count_round 3
    count_round 4
    count_round 5
    addi    s7, s7, 1
    li      t5, SPIN_FIRST + SPIN_STEPS
    bltu    s7, t5, 1b

    li      a0, 0
    ret

wrong_count:
    mln_fail 1
wrong_store:
    mln_fail 2

    .data
    .balign 64
stores:
    .skip 16 * 6 * SPIN_STEPS
    .balign 64
cold:
    mln_cold_lines 6 * SPIN_STEPS, 41
