// Review S2 with FP: a taken beq that is predicted not taken pairs with an fdiv.d, fsqrt.d or fmadd.d on
// its fall-through. The killed op must neither write its register nor keep the divider, so the correct
// path's write of the same register and its own divide must be the ones seen.
#include "mln_test.h"

.macro fp_kill_case offset, op:vararg
    .balign 16
    .rept \offset
    addi    s9, s9, 1
    .endr
    beq     a4, a5, 1f
    \op
    addi    s5, s5, 100
1:
    fmv.d.x f1, s2
    fdiv.d  f6, f2, f3
    fadd.d  f7, f1, f6
    fsd     f1, 0(s1)
    fsd     f7, 8(s1)
    addi    s1, s1, 16
.endm

.macro fp_kill_set op:vararg
    fp_kill_case 0, \op
    fp_kill_case 1, \op
    fp_kill_case 2, \op
    fp_kill_case 3, \op
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    la      s1, results
    li      a4, 9
    li      a5, 9
    li      s5, 0
    li      s2, 0x4014000000000000
    li      a1, 0x4022000000000000
    fmv.d.x f2, a1
    li      a1, 0x4008000000000000
    fmv.d.x f3, a1
    li      a1, 0x3ff8000000000000
    fmv.d.x f4, a1

    fp_kill_set fdiv.d f1, f2, f3
    fp_kill_set fsqrt.d f1, f2
    fp_kill_set fmadd.d f1, f2, f3, f4
    fp_kill_set fdiv.s f1, f2, f3
    fp_kill_set fsqrt.s f1, f3

    // the flags of the killed ops must not show either
    frflags a0
    fsd     f1, 0(s1)
    mln_check s5, 0, 1
    li      a0, 0
    ret

    .data
    .balign 64
results:
    .skip 16 * 24
