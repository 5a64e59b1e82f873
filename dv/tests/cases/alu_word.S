// 32-bit W forms: results are sign-extended from bit 31
#include "mln_test.h"

    .text
    .globl main
main:
    li      s0, 0x7fffffff
    li      s1, 0xffffffff80000000
    li      s2, 0x123456789abcdef0

    addw    a0, s0, s0
    mln_check a0, -2, 1
    addiw   a0, s0, 1
    mln_check a0, 0xffffffff80000000, 2
    addiw   a0, s2, 0
    mln_check a0, 0xffffffff9abcdef0, 3
    sext.w  a0, s0
    mln_check a0, 0x7fffffff, 4
    subw    a0, s1, s0
    mln_check a0, 1, 5
    subw    a0, zero, s1
    mln_check a0, 0xffffffff80000000, 6

    // shifts by 0 and 31, and register amounts use five bits
    slliw   a0, s2, 0
    mln_check a0, 0xffffffff9abcdef0, 7
    slliw   a0, s0, 31
    mln_check a0, 0xffffffff80000000, 8
    srliw   a0, s1, 31
    mln_check a0, 1, 9
    srliw   a0, s1, 0
    mln_check a0, 0xffffffff80000000, 10
    sraiw   a0, s1, 31
    mln_check a0, -1, 11
    sraiw   a0, s2, 4
    mln_check a0, 0xfffffffff9abcdef, 12
    li      a2, 32
    sllw    a0, s0, a2
    mln_check a0, 0x7fffffff, 13
    li      a2, 63
    srlw    a0, s1, a2
    mln_check a0, 1, 14
    sraw    a0, s1, a2
    mln_check a0, -1, 15
    li      a2, 1
    srlw    a0, s1, a2
    mln_check a0, 0x40000000, 16
    sraw    a0, s1, a2
    mln_check a0, 0xffffffffc0000000, 17
    sllw    a0, s2, a2
    mln_check a0, 0x3579bde0, 18

    mln_pass
