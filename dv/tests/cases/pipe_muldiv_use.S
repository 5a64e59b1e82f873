// Multiplies and divides followed by dependent operations
#include "mln_test.h"

// op, then distance independent ops, then consumers on rs1 and rs2
.macro op_use op, rs1, rs2, distance, sum, diff, code
    \op     a0, \rs1, \rs2
    .rept   \distance
    addi    a7, a7, 1
    .endr
    add     a1, a0, s3
    sub     a2, s3, a0
    li      t0, \sum
    mln_check_reg a1, t0, \code
    li      t0, \diff
    mln_check_reg a2, t0, \code
.endm

// divide, a run of independent ALU work, then the dependent op
.macro div_stream op, rs1, rs2, length, sum, code
    \op     a0, \rs1, \rs2
    .rept   \length
    addi    a3, a3, 1
    xori    a4, a4, 0x33
    .endr
    add     a1, a0, s3
    li      t0, \sum
    mln_check_reg a1, t0, \code
.endm

    .text
    .globl main
main:
    li      s1, 0x923456789abcdef1
    li      s2, 0x000000007fffffa5
    li      s3, -29
    li      s4, 0
    li      s5, 0x8000000000000000
    li      s6, -1
    li      a7, 0
    li      a3, 0
    li      a4, 0

    // every multiply at distances zero to three, operands swapped between distances
    op_use mul, s1, s2, 0, 0x54c3b2997edcc038, 0xab3c4d6681233f8e, 1
    op_use mul, s2, s3, 1, 0xfffffff180000a32, 0xe7ffff594, 2
    op_use mul, s3, s1, 2, 0x70123456789abe96, 0x8fedcba987654130, 3
    op_use mul, s1, s1, 3, 0xca4ab582281edec4, 0x35b54a7dd7e12102, 4
    op_use mulh, s1, s2, 0, 0xffffffffc91a2b46, 0x36e5d480, 5
    op_use mulh, s2, s3, 1, 0xffffffffffffffe2, 0xffffffffffffffe4, 6
    op_use mulh, s3, s1, 2, 0xffffffffffffffef, 0xffffffffffffffd7, 7
    op_use mulh, s1, s1, 3, 0x2f1710639939cdce, 0xd0e8ef9c66c631f8, 8
    op_use mulhsu, s1, s2, 0, 0xffffffffc91a2b46, 0x36e5d480, 9
    op_use mulhsu, s2, s3, 1, 0x7fffff87, 0xffffffff8000003f, 10
    op_use mulhsu, s3, s1, 2, 0xffffffffffffffd2, 0xfffffffffffffff4, 11
    op_use mulhsu, s1, s1, 3, 0xc14b66dc33f6acbf, 0x3eb49923cc095307, 12
    op_use mulhu, s1, s2, 0, 0x491a2aeb, 0xffffffffb6e5d4db, 13
    op_use mulhu, s2, s3, 1, 0x7fffff87, 0xffffffff8000003f, 14
    op_use mulhu, s3, s1, 2, 0x923456789abcdec3, 0x6dcba98765432103, 15
    op_use mulhu, s1, s1, 3, 0x537fbd54ceb38bb0, 0xac8042ab314c7416, 16
    op_use mulw, s1, s2, 0, 0x7edcc038, 0xffffffff81233f8e, 17
    op_use mulw, s2, s3, 1, 0xffffffff80000a32, 0x7ffff594, 18
    op_use mulw, s3, s1, 2, 0x789abe96, 0xffffffff87654130, 19
    op_use mulw, s1, s1, 3, 0x281edec4, 0xffffffffd7e12102, 20

    // every divide at distance zero, including by zero and signed overflow
    op_use div, s1, s2, 0, 0xffffffff2468ac39, 0xdb97538d, 21
    op_use div, s3, s2, 0, 0xffffffffffffffe3, 0xffffffffffffffe3, 22
    op_use div, s1, s4, 0, 0xffffffffffffffe2, 0xffffffffffffffe4, 23
    op_use div, s5, s6, 0, 0x7fffffffffffffe3, 0x7fffffffffffffe3, 24
    op_use divu, s1, s2, 0, 0x12468ada4, 0xfffffffedb975222, 25
    op_use divu, s3, s2, 0, 0x20000014f, 0xfffffffdfffffe77, 26
    op_use divu, s1, s4, 0, 0xffffffffffffffe2, 0xffffffffffffffe4, 27
    op_use divu, s5, s6, 0, 0xffffffffffffffe3, 0xffffffffffffffe3, 28
    op_use rem, s1, s2, 0, 0xffffffff8bf22166, 0x740dde60, 29
    op_use rem, s3, s2, 0, 0xffffffffffffffc6, 0x0, 30
    op_use rem, s1, s4, 0, 0x923456789abcded4, 0x6dcba987654320f2, 31
    op_use rem, s5, s6, 0, 0xffffffffffffffe3, 0xffffffffffffffe3, 32
    op_use remu, s1, s2, 0, 0xbf2a26f, 0xfffffffff40d5d57, 33
    op_use remu, s3, s2, 0, 0x812a, 0xffffffffffff7e9c, 34
    op_use remu, s1, s4, 0, 0x923456789abcded4, 0x6dcba987654320f2, 35
    op_use remu, s5, s6, 0, 0x7fffffffffffffe3, 0x7fffffffffffffe3, 36
    op_use divw, s1, s2, 0, 0xffffffffffffffe3, 0xffffffffffffffe3, 37
    op_use divw, s3, s2, 0, 0xffffffffffffffe3, 0xffffffffffffffe3, 38
    op_use divw, s1, s4, 0, 0xffffffffffffffe2, 0xffffffffffffffe4, 39
    op_use divw, s5, s6, 0, 0xffffffffffffffe3, 0xffffffffffffffe3, 40
    op_use divuw, s1, s2, 0, 0xffffffffffffffe4, 0xffffffffffffffe2, 41
    op_use divuw, s3, s2, 0, 0xffffffffffffffe5, 0xffffffffffffffe1, 42
    op_use divuw, s1, s4, 0, 0xffffffffffffffe2, 0xffffffffffffffe4, 43
    op_use divuw, s5, s6, 0, 0xffffffffffffffe3, 0xffffffffffffffe3, 44
    op_use remw, s1, s2, 0, 0xffffffff9abcded4, 0x654320f2, 45
    op_use remw, s3, s2, 0, 0xffffffffffffffc6, 0x0, 46
    op_use remw, s1, s4, 0, 0xffffffff9abcded4, 0x654320f2, 47
    op_use remw, s5, s6, 0, 0xffffffffffffffe3, 0xffffffffffffffe3, 48
    op_use remuw, s1, s2, 0, 0x1abcdf2f, 0xffffffffe5432097, 49
    op_use remuw, s3, s2, 0, 0x7c, 0xffffffffffffff4a, 50
    op_use remuw, s1, s4, 0, 0xffffffff9abcded4, 0x654320f2, 51
    op_use remuw, s5, s6, 0, 0xffffffffffffffe3, 0xffffffffffffffe3, 52

    // divides followed by independent streams of growing length
    div_stream div, s1, s3, 2, 0x3c93acfb40b2456, 53
    div_stream divu, s1, s2, 8, 0x12468ada4, 54
    div_stream rem, s1, s3, 20, 0xffffffffffffffdb, 55
    div_stream remuw, s1, s2, 40, 0x1abcdf2f, 56
    div_stream divw, s5, s6, 64, 0xffffffffffffffe3, 57

    // two divides back to back, a multiply fed by a divide, and a multiply chain
    divu    a0, s1, s2
    div     a1, s1, s3
    mul     a2, a0, s3
    li      t0, 0xffffffdee0245123
    mln_check_reg a2, t0, 58
    li      t0, 0x3c93acfb40b2473
    mln_check_reg a1, t0, 59
    mul     a0, s1, s1
    mul     a0, a0, s1
    mul     a0, a0, s3
    li      t0, 0xf384b26a825ad553
    mln_check_reg a0, t0, 60
    mln_check a3, 134, 61
    mln_check a7, 30, 62
    mln_pass
