// Review S2: a taken beq that is predicted not taken pairs with a div on its fall-through, which is
// killed in E2 one cycle after the branch resolves. The correct path writes the same register at once
// and then runs divides of its own, which must finish with the right values. Every case is a new branch,
// so it is not yet in the predictor, and the pair starts at every offset of a fetch block.
#include "mln_test.h"

.macro kill_case offset, divide
    .balign 16
    .rept \offset
    addi    s9, s9, 1
    .endr
    beq     a4, a5, 1f
    \divide a0, a1, a2
    addi    s5, s5, 100
1:
    li      a0, 5
    add     s3, s3, a0
    \divide a3, a1, a6
    add     s3, s3, a3
    mln_check a0, 5, 1
.endm

// The branch waits for a load, so it resolves late in E1 with the divide beside it
.macro kill_after_load offset, divide
    ld      a4, 0(s0)
    .balign 16
    .rept \offset
    addi    s9, s9, 1
    .endr
    beq     a4, a5, 1f
    \divide a0, a1, a2
    addi    s5, s5, 100
1:
    li      a0, 7
    \divide a3, a0, a6
    add     s3, s3, a3
    mln_check a0, 7, 2
.endm

.macro kill_set divide
    kill_case 0, \divide
    kill_case 1, \divide
    kill_case 2, \divide
    kill_case 3, \divide
    kill_after_load 0, \divide
    kill_after_load 1, \divide
    kill_after_load 2, \divide
    kill_after_load 3, \divide
.endm

    .text
    .globl main
main:
    la      s0, equal
    li      a1, 1000003
    li      a2, 7
    li      a4, 42
    li      a5, 42
    li      a6, 3
    li      s3, 0
    li      s5, 0

    kill_set div
    kill_set divu
    kill_set rem
    kill_set remu
    kill_set divw
    kill_set divuw
    kill_set remw
    kill_set remuw

    mln_check s5, 0, 3
    li      a0, 0
    ret

    .data
    .balign 8
equal:
    .dword 42
