// Calls and returns nested deeper than the 16-entry return stack
#include "mln_test.h"

    .text
    .globl main
main:
    addi    sp, sp, -16
    sd      ra, 8(sp)

    // recursion to depth 24, then 40
    li      a0, 24
    call    depth
    mln_check a0, 300, 1
    li      a0, 40
    call    depth
    mln_check a0, 820, 2

    // mutual recursion through compressed and indirect calls
    li      a0, 33
    call    ping
    mln_check a0, 33, 3

    // a return address overwritten before ret
    call    swap_return
    mln_fail 4
after_swap:

    // a call whose return is taken twice in a row (tail call)
    li      a0, 5
    call    tail_entry
    mln_check a0, 15, 5

    ld      ra, 8(sp)
    addi    sp, sp, 16
    mln_pass

// sum of 1..n, one frame per level
depth:
    addi    sp, sp, -16
    sd      ra, 8(sp)
    sd      s0, 0(sp)
    mv      s0, a0
    beqz    a0, 1f
    addi    a0, a0, -1
    call    depth
    add     a0, a0, s0
1:
    ld      s0, 0(sp)
    ld      ra, 8(sp)
    addi    sp, sp, 16
    ret

ping:
    beqz    a0, 1f
    addi    sp, sp, -16
    sd      ra, 8(sp)
    addi    a0, a0, -1
    la      t0, pong
    c.jalr  t0
    addi    a0, a0, 1
    ld      ra, 8(sp)
    addi    sp, sp, 16
1:
    ret

pong:
    beqz    a0, 1f
    addi    sp, sp, -16
    sd      ra, 8(sp)
    addi    a0, a0, -1
    jal     ping
    addi    a0, a0, 1
    ld      ra, 8(sp)
    addi    sp, sp, 16
1:
    c.jr    ra

swap_return:
    la      ra, after_swap
    ret

tail_entry:
    addi    a0, a0, 10
    tail    tail_leaf

tail_leaf:
    ret
