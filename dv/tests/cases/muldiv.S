// Multiply and divide, every form, with zero divisors and overflow
#include "mln_test.h"

#define MAX   0x7fffffffffffffff
#define MIN   0x8000000000000000

    .text
    .globl main
main:
    li      s0, MAX
    li      s1, MIN
    li      s2, -1
    li      s3, 3
    li      s4, -7

    // low and high products of every signedness
    mul     a0, s0, s0
    mln_check a0, 1, 1
    mulh    a0, s0, s0
    mln_check a0, 0x3fffffffffffffff, 2
    mulh    a0, s1, s1
    mln_check a0, 0x4000000000000000, 3
    mulh    a0, s1, s2
    mln_check a0, 0, 4
    mulhu   a0, s2, s2
    mln_check a0, -2, 5
    mulhu   a0, s1, s3
    mln_check a0, 1, 6
    mulhsu  a0, s2, s2
    mln_check a0, -1, 7
    mulhsu  a0, s4, s3
    mln_check a0, -1, 8
    mulhsu  a0, s3, s2
    mln_check a0, 2, 9
    mul     a0, s4, s3
    mln_check a0, -21, 10
    mulw    a0, s0, s3
    mln_check a0, -3, 11
    li      a1, 0x10000
    mulw    a0, a1, a1
    mln_check a0, 0, 12

    // signed and unsigned division with rounding toward zero
    div     a0, s4, s3
    mln_check a0, -2, 13
    rem     a0, s4, s3
    mln_check a0, -1, 14
    divu    a0, s4, s3
    mln_check a0, 0x5555555555555553, 15
    remu    a0, s4, s3
    mln_check a0, 0, 16

    // divide by zero
    div     a0, s3, zero
    mln_check a0, -1, 17
    divu    a0, s3, zero
    mln_check a0, -1, 18
    rem     a0, s4, zero
    mln_check a0, -7, 19
    remu    a0, s4, zero
    mln_check a0, -7, 20
    divw    a0, s3, zero
    mln_check a0, -1, 21
    divuw   a0, s3, zero
    mln_check a0, -1, 22
    remw    a0, s4, zero
    mln_check a0, -7, 23
    remuw   a0, s4, zero
    mln_check a0, -7, 24

    // signed overflow
    div     a0, s1, s2
    mln_check a0, MIN, 25
    rem     a0, s1, s2
    mln_check a0, 0, 26
    li      a1, 0xffffffff80000000
    divw    a0, a1, s2
    mln_check a0, 0xffffffff80000000, 27
    remw    a0, a1, s2
    mln_check a0, 0, 28

    // W forms read the low 32 bits only
    li      a1, 0x1234567800000010
    li      a2, 0xfffffffff0000004
    divw    a0, a1, s3
    mln_check a0, 5, 29
    divuw   a0, a2, s3
    mln_check a0, 0x50000001, 30
    remuw   a0, a2, s3
    mln_check a0, 1, 31
    remw    a0, a2, s3
    mln_check a0, 0, 32

    // back-to-back dependent multiply and divide
    li      a1, 12345
    mul     a2, a1, a1
    mul     a2, a2, a1
    div     a2, a2, a1
    div     a2, a2, a1
    mln_check a2, 12345, 33

    mln_pass
