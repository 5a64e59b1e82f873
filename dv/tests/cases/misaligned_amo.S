// Misaligned LR, SC and AMOs trap with the address in mtval
#include "mln_test.h"

    .text
    .globl main
main:
    la      s0, cells
    mln_resume MLN_RESUME_SKIP
    li      a0, 0x55

    addi    s1, s0, 4
    lr.d    a0, (s1)
    mln_expect_trap MLN_CAUSE_LOAD_MISALIGNED, 1, 1
    mln_expect_tval s1, 2
    mln_check a0, 0x55, 3

    addi    s1, s0, 2
    lr.w    a0, (s1)
    mln_expect_trap MLN_CAUSE_LOAD_MISALIGNED, 2, 4
    mln_expect_tval s1, 5

    addi    s1, s0, 1
    sc.w    a0, a0, (s1)
    mln_expect_trap MLN_CAUSE_STORE_MISALIGNED, 3, 6
    mln_expect_tval s1, 7

    addi    s1, s0, 12
    amoadd.d a0, a0, (s1)
    mln_expect_trap MLN_CAUSE_STORE_MISALIGNED, 4, 8
    addi    s1, s0, 6
    amoswap.w a0, a0, (s1)
    mln_expect_trap MLN_CAUSE_STORE_MISALIGNED, 5, 9
    amomaxu.d zero, a0, (s1)
    mln_expect_trap MLN_CAUSE_STORE_MISALIGNED, 6, 10
    mln_expect_tval s1, 11
    mln_check a0, 0x55, 12

    // nothing was written
    ld      a1, 0(s0)
    ld      a2, 8(s0)
    or      a1, a1, a2
    mln_check a1, 0, 13
    mln_pass

    .bss
    .balign 64
cells:
    .skip   64
