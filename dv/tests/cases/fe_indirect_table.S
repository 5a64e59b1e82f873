// One jalr and one jr dispatching through tables of targets
#include "mln_test.h"

#define ROUNDS    128
#define PERIODIC  60

// s3 = xorshift64(s3)
.macro shuffle
    slli    t1, s3, 13
    xor     s3, s3, t1
    srli    t1, s3, 7
    xor     s3, s3, t1
    slli    t1, s3, 17
    xor     s3, s3, t1
.endm

    .text
    .globl main
main:
    // random order through one jalr, each target returning with ret
    la      s1, call_table
    li      s2, ROUNDS
    li      s3, 0x2545f4914f6cdd1d
    li      a0, 0
    li      a1, 1
random_loop:
    shuffle
    andi    t0, s3, 15
    slli    t0, t0, 3
    add     t0, t0, s1
    ld      t0, 0(t0)
    jalr    ra, t0
    addi    s2, s2, -1
    bnez    s2, random_loop
    mln_check a0, 0x4ad, 1
    li      t0, 0x6a95d37353d447a4
    mln_check_reg a1, t0, 2

    // period of eight through one jr, each target jumping back to the join
    la      s5, jump_table
    li      s2, 0
    li      s4, PERIODIC
    li      a2, 0
    li      a3, 0
periodic_loop:
    slli    t0, s2, 1
    add     t0, t0, s2
    andi    t0, t0, 7
    slli    t0, t0, 3
    add     t0, t0, s5
    ld      t0, 0(t0)
    jr      t0
join:
    addi    s2, s2, 1
    bne     s2, s4, periodic_loop
    mln_check a2, 0x10a0, 3
    mln_check a3, 0x70540200, 4
    mln_pass

    // call targets, odd ones placed at 2 mod 4

    .balign 4
call_0:
    addi    a0, a0, 1
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 0
    ret
    .balign 4
    c.nop
call_1:
    addi    a0, a0, 2
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 1
    ret
    .balign 4
call_2:
    addi    a0, a0, 3
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 2
    ret
    .balign 4
    c.nop
call_3:
    addi    a0, a0, 4
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 3
    ret
    .balign 4
call_4:
    addi    a0, a0, 5
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 4
    ret
    .balign 4
    c.nop
call_5:
    addi    a0, a0, 6
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 5
    ret
    .balign 4
call_6:
    addi    a0, a0, 7
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 6
    ret
    .balign 4
    c.nop
call_7:
    addi    a0, a0, 8
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 7
    ret
    .balign 4
call_8:
    addi    a0, a0, 9
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 8
    ret
    .balign 4
    c.nop
call_9:
    addi    a0, a0, 10
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 9
    ret
    .balign 4
call_10:
    addi    a0, a0, 11
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 10
    ret
    .balign 4
    c.nop
call_11:
    addi    a0, a0, 12
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 11
    ret
    .balign 4
call_12:
    addi    a0, a0, 13
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 12
    ret
    .balign 4
    c.nop
call_13:
    addi    a0, a0, 14
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 13
    ret
    .balign 4
call_14:
    addi    a0, a0, 15
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 14
    ret
    .balign 4
    c.nop
call_15:
    addi    a0, a0, 16
    slli    t1, a1, 1
    add     a1, a1, t1
    addi    a1, a1, 15
    ret

    // jump targets, some of them compressed
    .balign 4
jump_0:
    addi    a2, a2, 16
    li      t1, 0x0
    xor     a3, a3, t1
    j       join
    .balign 4
    c.nop
jump_1:
    addi    a2, a2, 32
    li      t1, 0x10
    xor     a3, a3, t1
    j       join
    .balign 4
jump_2:
    addi    a2, a2, 48
    li      t1, 0x200
    xor     a3, a3, t1
    j       join
    .balign 4
jump_3:
    addi    a2, a2, 64
    li      t1, 0x3000
    xor     a3, a3, t1
    j       join
    .balign 4
    c.nop
jump_4:
    addi    a2, a2, 80
    li      t1, 0x40000
    xor     a3, a3, t1
    j       join
    .balign 4
jump_5:
    addi    a2, a2, 96
    li      t1, 0x500000
    xor     a3, a3, t1
    j       join
    .balign 4
jump_6:
    addi    a2, a2, 112
    li      t1, 0x6000000
    xor     a3, a3, t1
    j       join
    .balign 4
    c.nop
jump_7:
    addi    a2, a2, 128
    li      t1, 0x70000000
    xor     a3, a3, t1
    j       join

    .section .rodata
    .balign 8
call_table:
    .dword  call_0
    .dword  call_1
    .dword  call_2
    .dword  call_3
    .dword  call_4
    .dword  call_5
    .dword  call_6
    .dword  call_7
    .dword  call_8
    .dword  call_9
    .dword  call_10
    .dword  call_11
    .dword  call_12
    .dword  call_13
    .dword  call_14
    .dword  call_15
jump_table:
    .dword  jump_0
    .dword  jump_1
    .dword  jump_2
    .dword  jump_3
    .dword  jump_4
    .dword  jump_5
    .dword  jump_6
    .dword  jump_7
