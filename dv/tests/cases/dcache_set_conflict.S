// Two fills to one L1D set, then loads of both lines and of the lines they replaced
#include "mln_test.h"

#define BASE    0x80400000
#define STRIDE  0x2000
#define ROUNDS  4

// Every line of the region holds its own address in its first and last word
.macro check_line reg, code
    ld      a0, 0(\reg)
    mln_check_reg a0, \reg, \code
    ld      a0, 56(\reg)
    mln_check_reg a0, \reg, \code
.endm

    .text
    .globl main
main:
    li      s0, BASE
    li      s1, STRIDE
    li      s2, ROUNDS

round:
    // four lines of one set
    mv      t0, s0
    li      t1, 4
1:
    sd      t0, 0(t0)
    sd      t0, 56(t0)
    add     t0, t0, s1
    addi    t1, t1, -1
    bnez    t1, 1b

    // a store miss and a load miss, back to back
    slli    t2, s1, 2
    add     s4, s0, t2
    add     s5, s4, s1
    sd      s4, 0(s4)
    sd      s4, 56(s4)
    ld      a1, 8(s5)
    mln_check a1, 0, 1

    // two independent load misses
    add     s6, s5, s1
    add     s7, s6, s1
    ld      a2, 16(s6)
    ld      a3, 16(s7)
    mln_check a2, 0, 2
    mln_check a3, 0, 3

    // the new lines and every line they may have replaced
    check_line s4, 4
    mv      t0, s0
    li      t1, 4
2:
    check_line t0, 5
    add     t0, t0, s1
    addi    t1, t1, -1
    bnez    t1, 2b

    // the load-filled lines now take stores, and the first one is read again
    sd      s5, 0(s5)
    sd      s5, 56(s5)
    sd      s6, 0(s6)
    sd      s6, 56(s6)
    check_line s4, 6
    check_line s5, 7
    check_line s6, 8

    // the next set
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, round
    mln_pass
