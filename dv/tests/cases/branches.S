// Every branch condition both ways, forward and backward, and every jump form
#include "mln_test.h"

    .text
    .globl main
main:
    li      s0, -1
    li      s1, 1
    li      s2, 0x8000000000000000
    li      s3, 0x7fffffffffffffff
    li      s4, 0

    // taken forms count into s4
    beq     s1, s1, 1f
    mln_fail 1
1:  addi    s4, s4, 1
    bne     s0, s1, 1f
    mln_fail 2
1:  addi    s4, s4, 1
    blt     s2, s3, 1f
    mln_fail 3
1:  addi    s4, s4, 1
    bge     s3, s2, 1f
    mln_fail 4
1:  addi    s4, s4, 1
    bge     s1, s1, 1f
    mln_fail 5
1:  addi    s4, s4, 1
    bltu    s3, s2, 1f
    mln_fail 6
1:  addi    s4, s4, 1
    bgeu    s0, s3, 1f
    mln_fail 7
1:  addi    s4, s4, 1
    bgeu    s1, s1, 1f
    mln_fail 8
1:  addi    s4, s4, 1
    mln_check s4, 8, 9

    // not-taken forms
    beq     s0, s1, 9f
    bne     s1, s1, 9f
    blt     s3, s2, 9f
    blt     s1, s1, 9f
    bge     s2, s3, 9f
    bltu    s2, s3, 9f
    bltu    s1, s1, 9f
    bgeu    s3, s2, 9f
    beqz    s1, 9f
    bnez    zero, 9f
    j       2f
9:
    mln_fail 10

    // backward loops with a loop-carried branch pattern
2:
    li      t0, 50
    li      t1, 0
    li      t2, 0
3:
    andi    t3, t0, 3
    bnez    t3, 4f
    addi    t2, t2, 1
4:
    addi    t1, t1, 1
    addi    t0, t0, -1
    bgtz    t0, 3b
    mln_check t1, 50, 11
    mln_check t2, 12, 12

    // jal and jalr link values, jalr with an offset and an odd target
    jal     ra, 5f
5:
    la      t0, 5b
    mln_check_reg ra, t0, 13
    la      t0, target_a
    jalr    ra, 4(t0)
    mln_check a0, 2, 14
    la      t0, target_a
    addi    t0, t0, 1
    jalr    ra, 0(t0)
    mln_check a0, 1, 15
    la      t0, target_t0
    jalr    t0, 0(t0)
    mln_check a0, 5, 16
    jal     zero, 6f
    mln_fail 17
6:
    // jalr with rd equal to rs1
    la      t1, target_t1
    jalr    t1, t1
    mln_check a0, 6, 18

    // indirect jumps through a table, changing targets each time
    li      s5, 0
    li      s6, 0
7:
    andi    t0, s5, 3
    slli    t0, t0, 3
    la      t1, jump_table
    add     t1, t1, t0
    ld      t1, 0(t1)
    jalr    ra, t1
    add     s6, s6, a0
    addi    s5, s5, 1
    li      t2, 20
    blt     s5, t2, 7b
    mln_check s6, 50, 19

    mln_pass

    .balign 4
target_a:
    li      a0, 1
    jr      ra
    li      a0, 2
    jr      ra
target_b:
    li      a0, 3
    jr      ra
target_c:
    li      a0, 4
    jr      ra
target_t0:
    li      a0, 5
    jr      t0
target_t1:
    li      a0, 6
    jr      t1

    .section .rodata
    .balign 8
jump_table:
    .dword  target_a
    .dword  target_a + 4
    .dword  target_b
    .dword  target_c
