// Producer to consumer at every distance up to seven
#include "mln_test.h"

.macro filler count
    .rept   \count
    addi    a7, a7, 1
    .endr
.endm

// ALU producer, consumer reading it as rs1 or as rs2
.macro alu_distance distance, expect_rs1, expect_rs2, code
    add     a0, s1, s2
    filler  \distance
    xor     a1, a0, s3
    add     a0, s1, s2
    filler  \distance
    sub     a2, s3, a0
    li      t0, \expect_rs1
    mln_check_reg a1, t0, \code
    li      t0, \expect_rs2
    mln_check_reg a2, t0, \code
.endm

// two producers at different distances feeding one consumer
.macro two_sources first, second, expect, code
    sub     a0, s1, s2
    filler  \first
    xor     a3, s1, s3
    filler  \second
    add     a4, a0, a3
    li      t0, \expect
    mln_check_reg a4, t0, \code
.endm

// load and multiply producers
.macro long_distance op, distance, expect, code
    \op
    filler  \distance
    add     a1, a0, s3
    li      t0, \expect
    mln_check_reg a1, t0, \code
.endm

// store data and store address from a producer at a distance
.macro store_distance distance, slot, code
    addi    a0, s1, \slot
    filler  \distance
    sd      a0, (\slot * 8)(s0)
    addi    a5, s0, (\slot * 8) + 512
    filler  \distance
    sd      s2, 0(a5)
    ld      a1, (\slot * 8)(s0)
    addi    t0, s1, \slot
    mln_check_reg a1, t0, \code
    ld      a1, (\slot * 8) + 512(s0)
    mln_check_reg a1, s2, \code
.endm

    .text
    .globl main
main:
    li      s1, 0x923456789abcdef1
    li      s2, 0x000000007fffffa5
    li      s3, -29
    la      s0, buffer
    li      a7, 0
    ld      zero, 0(s0)

    // ALU to ALU
    alu_distance 0, 0x6dcba986e5432175, 0x6dcba986e543214d, 1
    alu_distance 1, 0x6dcba986e5432175, 0x6dcba986e543214d, 2
    alu_distance 2, 0x6dcba986e5432175, 0x6dcba986e543214d, 3
    alu_distance 3, 0x6dcba986e5432175, 0x6dcba986e543214d, 4
    alu_distance 4, 0x6dcba986e5432175, 0x6dcba986e543214d, 5
    alu_distance 5, 0x6dcba986e5432175, 0x6dcba986e543214d, 6
    alu_distance 6, 0x6dcba986e5432175, 0x6dcba986e543214d, 7
    alu_distance 7, 0x6dcba986e5432175, 0x6dcba986e543214d, 8

    // two sources
    two_sources 0, 0, 0xffffffff8000005e, 9
    two_sources 0, 1, 0xffffffff8000005e, 10
    two_sources 0, 2, 0xffffffff8000005e, 11
    two_sources 0, 3, 0xffffffff8000005e, 12
    two_sources 1, 0, 0xffffffff8000005e, 13
    two_sources 1, 1, 0xffffffff8000005e, 14
    two_sources 1, 2, 0xffffffff8000005e, 15
    two_sources 1, 3, 0xffffffff8000005e, 16
    two_sources 2, 0, 0xffffffff8000005e, 17
    two_sources 2, 1, 0xffffffff8000005e, 18
    two_sources 2, 2, 0xffffffff8000005e, 19
    two_sources 2, 3, 0xffffffff8000005e, 20
    two_sources 3, 0, 0xffffffff8000005e, 21
    two_sources 3, 1, 0xffffffff8000005e, 22
    two_sources 3, 2, 0xffffffff8000005e, 23
    two_sources 3, 3, 0xffffffff8000005e, 24

    // load and multiply producers
    long_distance "ld a0, 0(s0)", 0, 0x112233445566776b, 25
    long_distance "ld a0, 0(s0)", 1, 0x112233445566776b, 26
    long_distance "ld a0, 0(s0)", 2, 0x112233445566776b, 27
    long_distance "ld a0, 0(s0)", 3, 0x112233445566776b, 28
    long_distance "ld a0, 0(s0)", 4, 0x112233445566776b, 29
    long_distance "ld a0, 0(s0)", 5, 0x112233445566776b, 30
    long_distance "ld a0, 0(s0)", 6, 0x112233445566776b, 31
    long_distance "ld a0, 0(s0)", 7, 0x112233445566776b, 32
    long_distance "mul a0, s1, s2", 0, 0x54c3b2997edcc038, 33
    long_distance "mul a0, s1, s2", 1, 0x54c3b2997edcc038, 34
    long_distance "mul a0, s1, s2", 2, 0x54c3b2997edcc038, 35
    long_distance "mul a0, s1, s2", 3, 0x54c3b2997edcc038, 36
    long_distance "mul a0, s1, s2", 4, 0x54c3b2997edcc038, 37
    long_distance "mul a0, s1, s2", 5, 0x54c3b2997edcc038, 38
    long_distance "mul a0, s1, s2", 6, 0x54c3b2997edcc038, 39
    long_distance "mul a0, s1, s2", 7, 0x54c3b2997edcc038, 40

    // stores
    store_distance 0, 1, 41
    store_distance 1, 2, 42
    store_distance 2, 3, 43
    store_distance 3, 4, 44
    store_distance 4, 5, 45
    store_distance 5, 6, 46
    store_distance 6, 7, 47
    store_distance 7, 8, 48

    mln_check a7, 216, 49
    mln_pass

    .data
    .balign 64
buffer:
    .dword  0x1122334455667788
    .skip   1024
