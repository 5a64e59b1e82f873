// Straight-line ALU code for front-end throughput
#include "mln_test.h"

#define RUN_LENGTH 256

    .text
    .globl main
main:
    li      a0, 0
    li      a1, 0
    li      a2, 0
    li      a3, 0
    li      a4, 0
    li      a5, 0
    li      a6, 0
    li      a7, 0

    // the first call warms the caches and TLBs, the second is measured
    call    straight
    csrr    s8, mcycle
    csrr    s9, minstret
    call    straight
    csrr    s10, mcycle
    csrr    s11, minstret

    mln_check a0, 4 * RUN_LENGTH * 1, 1
    mln_check a3, 4 * RUN_LENGTH * 4, 2
    mln_check a7, 4 * RUN_LENGTH * 8, 3
    mln_pass

    // eight registers in turn, so every instruction is independent of the seven before it
    .balign 64
straight:
    .option push
    .option norvc
    .rept   RUN_LENGTH
    addi    a0, a0, 1
    addi    a1, a1, 2
    addi    a2, a2, 3
    addi    a3, a3, 4
    addi    a4, a4, 5
    addi    a5, a5, 6
    addi    a6, a6, 7
    addi    a7, a7, 8
    .endr
    .option pop
    .rept   RUN_LENGTH
    c.addi  a0, 1
    c.addi  a1, 2
    c.addi  a2, 3
    c.addi  a3, 4
    c.addi  a4, 5
    c.addi  a5, 6
    c.addi  a6, 7
    c.addi  a7, 8
    .endr
    ret
