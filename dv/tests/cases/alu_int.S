// Integer register-register and immediate ops at edge values
#include "mln_test.h"

#define MAX   0x7fffffffffffffff
#define MIN   0x8000000000000000

    .text
    .globl main
main:
    li      s0, MAX
    li      s1, MIN
    li      s2, -1
    li      s3, 1

    // add, sub and their wrap-around
    add     a0, s0, s3
    mln_check a0, MIN, 1
    sub     a0, s1, s3
    mln_check a0, MAX, 2
    addi    a0, s2, 1
    mln_check a0, 0, 3
    addi    a0, zero, -2048
    mln_check a0, -2048, 4
    addi    a0, zero, 2047
    mln_check a0, 2047, 5

    // compares
    slt     a0, s1, s0
    mln_check a0, 1, 6
    sltu    a0, s1, s0
    mln_check a0, 0, 7
    slti    a0, s2, 0
    mln_check a0, 1, 8
    sltiu   a0, s2, -1
    mln_check a0, 0, 9
    sltiu   a0, zero, 1
    mln_check a0, 1, 10
    slt     a0, s2, s2
    mln_check a0, 0, 11

    // logic
    xor     a0, s0, s2
    mln_check a0, MIN, 12
    or      a0, s1, s3
    mln_check a0, 0x8000000000000001, 13
    and     a0, s0, s1
    mln_check a0, 0, 14
    xori    a0, s1, -1
    mln_check a0, MAX, 15
    ori     a0, zero, -1
    mln_check a0, -1, 16
    andi    a0, s2, 0x7ff
    mln_check a0, 0x7ff, 17

    // shifts by 0, 31, 32 and 63
    li      a1, 0x8000000080000001
    slli    a0, a1, 0
    mln_check a0, 0x8000000080000001, 18
    slli    a0, a1, 31
    mln_check a0, 0x4000000080000000, 19
    slli    a0, a1, 32
    mln_check a0, 0x8000000100000000, 20
    slli    a0, a1, 63
    mln_check a0, MIN, 21
    srli    a0, a1, 31
    mln_check a0, 0x0000000100000001, 22
    srli    a0, a1, 32
    mln_check a0, 0x0000000080000000, 23
    srli    a0, a1, 63
    mln_check a0, 1, 24
    srai    a0, a1, 31
    mln_check a0, 0xffffffff00000001, 25
    srai    a0, a1, 32
    mln_check a0, 0xffffffff80000000, 26
    srai    a0, a1, 63
    mln_check a0, -1, 27
    srai    a0, a1, 0
    mln_check a0, 0x8000000080000001, 28

    // register shift amounts use the low six bits only
    li      a2, 0x40
    sll     a0, a1, a2
    mln_check a0, 0x8000000080000001, 29
    li      a2, 0x7f
    srl     a0, a1, a2
    mln_check a0, 1, 30
    li      a2, 32
    sra     a0, a1, a2
    mln_check a0, 0xffffffff80000000, 31
    li      a2, 31
    sll     a0, a1, a2
    mln_check a0, 0x4000000080000000, 32

    // lui and auipc with the sign bit of the immediate
    lui     a0, 0x80000
    mln_check a0, 0xffffffff80000000, 33
    lui     a0, 0x7ffff
    mln_check a0, 0x7ffff000, 34
1:
    auipc   a0, 0
    la      a1, 1b
    mln_check_reg a0, a1, 35
2:
    auipc   a0, 0xfffff
    la      a1, 2b
    li      a2, -4096
    add     a1, a1, a2
    mln_check_reg a0, a1, 36

    // writes to x0 are dropped
    addi    zero, s3, 5
    add     a0, zero, zero
    mln_check a0, 0, 37

    // a write that keeps the old value is still a write
    li      a0, 7
    addi    a0, a0, 0
    mv      a0, a0
    mln_check a0, 7, 38

    mln_pass
