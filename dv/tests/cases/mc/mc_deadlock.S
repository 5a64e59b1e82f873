// Two harts load lines X and Y in opposite orders, each load the first touch of its line
#include "mln_test.h"
#include "mln_mc.h"

#ifndef PAIRS
#define PAIRS 32
#endif

#define X_BASE  0x1000
#define Y_BASE  0x2000
#define SUM     (PAIRS * (X_BASE + Y_BASE) + PAIRS * (PAIRS - 1))

    .text
    .globl main
main:
    mc_set_policy
    csrr    s0, mhartid
    mc_barrier MC_START, 2

    la      s2, lines_x
    la      s3, lines_y
    li      s4, 0
    li      s5, PAIRS
    li      s6, 0
    addi    s7, s0, 1

pair:
    slli    t0, s4, 6
    add     a0, s2, t0
    add     a1, s3, t0

    // Shift the two harts against each other by a few cycles that change from pair to pair
    mul     t3, s4, s7
    andi    t3, t3, 7
    mc_delay t3

    // Both loads miss, and the second one's line is the other hart's first
    bnez    s0, 1f
    ld      t1, 0(a0)
    ld      t2, 0(a1)
    j       2f
1:
    ld      t2, 0(a1)
    ld      t1, 0(a0)
2:
    add     s6, s6, t1
    add     s6, s6, t2

    // Each hart leaves its mark in both lines, so the lines move between the harts again
    slli    t4, s7, 3
    add     t5, a0, t4
    sd      s7, 0(t5)
    add     t5, a1, t4
    sd      s7, 0(t5)

    addi    s4, s4, 1
    blt     s4, s5, pair

    li      t0, SUM
    beq     s6, t0, 3f
    li      a0, 1
    j       mln_fail_exit
3:
    li      t0, MC_RESULT(0)
    slli    t1, s0, 6
    add     t0, t0, t1
    sd      s6, 0(t0)
    mc_barrier MC_DONE, 2
    bnez    s0, done

    // Hart 0 reads back every line: the first word unchanged, both marks present
    li      s4, 0
check:
    slli    t0, s4, 6
    add     a0, s2, t0
    add     a1, s3, t0
    ld      t1, 0(a0)
    li      t2, X_BASE
    add     t2, t2, s4
    bne     t1, t2, bad_value
    ld      t1, 0(a1)
    li      t2, Y_BASE
    add     t2, t2, s4
    bne     t1, t2, bad_value
    ld      t1, 8(a0)
    ld      t2, 16(a0)
    ld      t3, 8(a1)
    ld      t4, 16(a1)
    li      t5, 1
    bne     t1, t5, bad_mark
    bne     t3, t5, bad_mark
    li      t5, 2
    bne     t2, t5, bad_mark
    bne     t4, t5, bad_mark
    addi    s4, s4, 1
    blt     s4, s5, check
done:
    li      a0, 0
    ret

bad_value:
    li      a0, 2
    j       mln_fail_exit
bad_mark:
    li      a0, 3
    j       mln_fail_exit

    .data
    .balign 64
lines_x:
    .set    i, 0
    .rept   PAIRS
    .dword  X_BASE + i, 0, 0, 0, 0, 0, 0, 0
    .set    i, i + 1
    .endr
lines_y:
    .set    i, 0
    .rept   PAIRS
    .dword  Y_BASE + i, 0, 0, 0, 0, 0, 0, 0
    .set    i, i + 1
    .endr
