// Loads and stores of every size, sign extension, and store-to-load forwarding
#include "mln_test.h"

    .text
    .globl main
main:
    la      s0, area

    // every size, both extensions
    li      t0, 0x8091a2b3c4d5e6f7
    sd      t0, 0(s0)
    lb      a0, 0(s0)
    mln_check a0, 0xfffffffffffffff7, 1
    lbu     a0, 0(s0)
    mln_check a0, 0xf7, 2
    lh      a0, 6(s0)
    mln_check a0, 0xffffffffffff8091, 3
    lhu     a0, 6(s0)
    mln_check a0, 0x8091, 4
    lw      a0, 4(s0)
    mln_check a0, 0xffffffff8091a2b3, 5
    lwu     a0, 4(s0)
    mln_check a0, 0x8091a2b3, 6
    lw      a0, 0(s0)
    mln_check a0, 0xffffffffc4d5e6f7, 7
    ld      a0, 0(s0)
    mln_check a0, 0x8091a2b3c4d5e6f7, 8
    lb      a0, 3(s0)
    mln_check a0, 0xffffffffffffffc4, 9
    lbu     a0, 1(s0)
    mln_check a0, 0xe6, 10

    // narrow stores into a wide word, loaded back at once
    sd      zero, 8(s0)
    li      t1, 0x11
    sb      t1, 8(s0)
    li      t1, 0x2233
    sh      t1, 10(s0)
    li      t1, 0x44556677
    sw      t1, 12(s0)
    ld      a0, 8(s0)
    mln_check a0, 0x4455667722330011, 11
    li      t1, 0x99
    sb      t1, 9(s0)
    ld      a0, 8(s0)
    mln_check a0, 0x4455667722339911, 12

    // wide store, narrow loads at once
    li      t1, 0x0102030405060708
    sd      t1, 16(s0)
    lbu     a0, 23(s0)
    mln_check a0, 0x01, 13
    lhu     a0, 20(s0)
    mln_check a0, 0x0304, 14
    lwu     a0, 16(s0)
    mln_check a0, 0x05060708, 15

    // two stores to one word, the younger wins
    li      t1, 0xaaaa
    sh      t1, 24(s0)
    li      t1, 0xbb
    sb      t1, 24(s0)
    lhu     a0, 24(s0)
    mln_check a0, 0xaabb, 16

    // load partly covered by an older store
    li      t1, -1
    sd      t1, 32(s0)
    sw      zero, 36(s0)
    ld      a0, 32(s0)
    mln_check a0, 0x00000000ffffffff, 17
    sh      zero, 30(s0)
    lw      a0, 28(s0)
    li      t1, 0x0000ffff
    and     t2, a0, t1
    lhu     t3, 28(s0)
    mln_check_reg t2, t3, 18

    // address formed by the instruction just before
    addi    t4, s0, 40
    li      t1, 0x1234
    sd      t1, 0(t4)
    addi    t5, t4, 0
    ld      a0, 0(t5)
    mln_check a0, 0x1234, 19

    // negative and large offsets
    addi    t4, s0, 2047
    sb      t1, -2047(t4)
    lbu     a0, 0(s0)
    mln_check a0, 0x34, 20
    addi    t4, s0, 1024
    sd      t1, 1024(t4)
    addi    t5, s0, 2040
    ld      a0, 8(t5)
    mln_check a0, 0x1234, 21

    // store data produced by the instruction just before
    li      t1, 5
    addi    t1, t1, 1
    sd      t1, 48(s0)
    ld      a0, 48(s0)
    mln_check a0, 6, 22

    // many stores in a row, then loads in reverse
    li      t0, 0
    addi    t1, s0, 64
1:
    sd      t0, 0(t1)
    addi    t0, t0, 1
    addi    t1, t1, 8
    li      t2, 64
    blt     t0, t2, 1b
2:
    addi    t1, t1, -8
    addi    t0, t0, -1
    ld      a0, 0(t1)
    bne     a0, t0, 3f
    bnez    t0, 2b
    j       4f
3:
    mln_fail 23
4:
    // store and load of x0
    sd      zero, 56(s0)
    ld      zero, 56(s0)
    ld      a0, 56(s0)
    mln_check a0, 0, 24
    mln_pass

    .bss
    .balign 64
area:
    .skip   4096
