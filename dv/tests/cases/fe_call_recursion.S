// Recursion past the return stack, and an escape that skips twenty returns
#include "mln_test.h"

.macro run_depth levels, expected, code
    li      s6, 0
    li      a0, \levels
    call    depth
    mln_check s6, \expected, \code
.endm

    .text
    .globl main
main:
    la      s7, leaf_xor

    // one level short of the return stack, one past it, and well past it
    run_depth 16, 0xf28, 1
    run_depth 17, 0x1094, 2
    run_depth 24, 0x1ec8, 3
    run_depth 40, 0x6848, 4

    li      a0, 10
    call    fib
    mln_check a0, 55, 5

    // leave twenty frames at once, then calls and returns must still work
    mv      s5, sp
    la      s4, escaped
    li      a0, 20
    call    dive
    mln_fail 6
escaped:
    run_depth 17, 0x1094, 7
    li      a0, 7
    call    fib
    mln_check a0, 13, 8
    mln_pass

// s6 += 1000 at the bottom, and leaf results on the way down and up
depth:
    beqz    a0, 1f
    addi    sp, sp, -16
    sd      ra, 8(sp)
    sd      a0, 0(sp)
    call    leaf_square
    add     s6, s6, a1
    ld      a0, 0(sp)
    addi    a0, a0, -1
    call    depth
    ld      a0, 0(sp)
    jalr    ra, s7
    add     s6, s6, a1
    ld      ra, 8(sp)
    addi    sp, sp, 16
    ret
1:
    addi    s6, s6, 1000
    ret

leaf_square:
    mul     a1, a0, a0
    ret

leaf_xor:
    xori    a1, a0, 0x5a
    ret

fib:
    li      t0, 2
    blt     a0, t0, 1f
    addi    sp, sp, -32
    sd      ra, 24(sp)
    sd      a0, 16(sp)
    addi    a0, a0, -1
    call    fib
    sd      a0, 8(sp)
    ld      a0, 16(sp)
    addi    a0, a0, -2
    call    fib
    ld      t0, 8(sp)
    add     a0, a0, t0
    ld      ra, 24(sp)
    addi    sp, sp, 32
1:
    ret

// a0 frames deep, then back to s4 with the stack pointer of the caller
dive:
    beqz    a0, 1f
    addi    sp, sp, -16
    sd      ra, 8(sp)
    addi    a0, a0, -1
    call    dive
    mln_fail 9
1:
    mv      sp, s5
    jr      s4
