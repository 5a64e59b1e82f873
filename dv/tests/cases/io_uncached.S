// Uncached I/O accesses: UART, CLINT registers of every width, test finisher last
#include "mln_test.h"

    .text
    .globl main
main:
    mln_puts hello

    li      s0, MLN_CLINT
    li      s1, MLN_CLINT_MTIMECMP

    // msip holds one bit
    li      t0, 1
    sw      t0, 0(s0)
    lw      a0, 0(s0)
    mln_check a0, 1, 1
    sw      zero, 0(s0)
    lw      a0, 0(s0)
    mln_check a0, 0, 2

    // mtimecmp as a doubleword and as two words
    li      t0, 0x0123456789abcdef
    sd      t0, 0(s1)
    ld      a0, 0(s1)
    mln_check a0, 0x0123456789abcdef, 3
    lw      a0, 0(s1)
    mln_check a0, 0xffffffff89abcdef, 4
    lwu     a0, 4(s1)
    mln_check a0, 0x01234567, 5
    li      t0, 0x7fffffff
    sw      t0, 4(s1)
    ld      a0, 0(s1)
    mln_check a0, 0x7fffffff89abcdef, 6
    li      t0, -1
    sd      t0, 0(s1)

    // back-to-back device writes keep their order
    li      t1, MLN_UART_TX
    li      t0, 'o'
    sb      t0, 0(t1)
    li      t0, 'k'
    sb      t0, 0(t1)
    li      t0, '\n'
    sb      t0, 0(t1)
    mln_pass

    .section .rodata
hello:
    .string "io_uncached\n"
