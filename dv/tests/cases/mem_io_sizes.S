// UART and CLINT accesses of every size
#include "mln_test.h"

#define UART_LSR    5
#define UART_SCR    7

    .text
    .globl main
main:
    li      s0, MLN_UART_TX
    li      s1, MLN_CLINT_MSIP
    li      s2, MLN_CLINT_MTIMECMP

    // one character per store size to the transmit register; upper bytes are zero
    li      t0, 'b'
    sb      t0, 0(s0)
    li      t0, 'h'
    sh      t0, 0(s0)
    li      t0, 'w'
    sw      t0, 0(s0)
    li      t0, 'd'
    sd      t0, 0(s0)
    li      t0, '\n'
    sb      t0, 0(s0)

    // line status, and registers that read zero, at widths up to a word
    lbu     a0, UART_LSR(s0)
    mln_check a0, 0x60, 1
    lb      a0, UART_LSR(s0)
    mln_check a0, 0x60, 2
    lb      a0, 0(s0)
    mln_check a0, 0, 3
    lhu     a0, 0(s0)
    mln_check a0, 0, 4
    lh      a0, 0(s0)
    mln_check a0, 0, 5
    lw      a0, 0(s0)
    mln_check a0, 0, 6
    lwu     a0, 0(s0)
    mln_check a0, 0, 7
    lbu     a0, UART_SCR(s0)
    mln_check a0, 0, 8

    // msip is a word register
    li      t0, 1
    sw      t0, 0(s1)
    lw      a0, 0(s1)
    mln_check a0, 1, 10
    lwu     a0, 0(s1)
    mln_check a0, 1, 11
    sw      zero, 0(s1)
    lw      a0, 0(s1)
    mln_check a0, 0, 12

    // mtimecmp as a doubleword and as two words, each half signed and unsigned
    li      t0, 0xfedcba9876543210
    sd      t0, 0(s2)
    ld      a0, 0(s2)
    mln_check_reg a0, t0, 20
    lw      a0, 0(s2)
    mln_check a0, 0x76543210, 21
    lw      a0, 4(s2)
    mln_check a0, 0xfffffffffedcba98, 22
    lwu     a0, 4(s2)
    mln_check a0, 0xfedcba98, 23
    li      t0, 0x89abcdef
    sw      t0, 0(s2)
    li      t0, 0x7fffffff
    sw      t0, 4(s2)
    ld      a0, 0(s2)
    mln_check a0, 0x7fffffff89abcdef, 24
    lwu     a0, 0(s2)
    mln_check a0, 0x89abcdef, 25

    // stores and loads to different devices stay in program order
    li      t0, 1
    sw      t0, 0(s1)
    sd      t0, 0(s2)
    li      t1, '.'
    sb      t1, 0(s0)
    lw      a0, 0(s1)
    ld      a1, 0(s2)
    sw      zero, 0(s1)
    li      t0, -1
    sd      t0, 0(s2)
    lw      a2, 0(s1)
    ld      a3, 0(s2)
    mln_check a0, 1, 30
    mln_check a1, 1, 31
    mln_check a2, 0, 32
    mln_check a3, -1, 33
    li      t1, '\n'
    sb      t1, 0(s0)
    mln_pass
