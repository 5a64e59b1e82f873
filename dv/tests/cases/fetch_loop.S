// Short hot loop for front-end throughput
#include "mln_test.h"

#define ITERATIONS 1000

    .text
    .globl main
main:
    li      s0, ITERATIONS
    li      a0, 0
    li      a1, 0
    li      a2, 0
    li      a3, 0
    li      a4, 0
    li      a5, 0
    li      s1, 3

    csrr    s8, mcycle
    csrr    s9, minstret

    // eight instructions in 24 bytes, two of the ALU ops and the loop control compressed
    .balign 16
1:
    .option push
    .option norvc
    addi    a0, a0, 1
    addi    a1, a1, 2
    xori    a2, a2, 0x55
    add     a3, a3, s1
    .option pop
    c.addi  a4, 4
    c.add   a5, s1
    c.addi  s0, -1
    c.bnez  s0, 1b

    csrr    s10, mcycle
    csrr    s11, minstret

    mln_check a0, ITERATIONS, 1
    mln_check a1, 2 * ITERATIONS, 2
    mln_check a2, 0, 3
    mln_check a3, 3 * ITERATIONS, 4
    mln_check a4, 4 * ITERATIONS, 5
    mln_check a5, 3 * ITERATIONS, 6
    mln_pass
