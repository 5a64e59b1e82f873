// Design review L2: a missing load returns a pointer to the UART, and a load through it defers with an NA
// base and turns out at replay to read a device register. The read must reach the bus exactly once per
// round (+io_reads=10000005:24).
#include "mln_test.h"

#define ROUNDS 24

    .text
    .globl main
main:
    la      s0, pointers
    li      s3, 0
    li      s2, ROUNDS
1:
    ld      a0, 0(s0)
    lbu     a1, 5(a0)
    add     s3, s3, a1
    addi    s4, s4, 1
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    li      t0, 0x60 * ROUNDS
    mln_check_reg s3, t0, 1
    li      a0, 0
    ret

    .data
    .balign 64
pointers:
    .rept ROUNDS
    .dword MLN_UART_TX
    .skip 56
    .endr
