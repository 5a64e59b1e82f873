// Loads of warm lines zero to seven halfwords behind a deferred branch that takes the second checkpoint,
// and behind an ecall, so that one of them is in E2 in the shadow cycle. With speculation it would set the
// line's read bit for the new epoch. The runs also snoop the line at 0x8071_0000, which each round reads
// in its epoch, so that fails meet the loads too.
#include "mln_test.h"

#define ROUNDS 8

.macro behind_take pad
    ld      t1, 0(s0)
    addi    s0, s0, 64
    ld      t2, 0(s6)
    add     s4, s4, t2
    bnez    t1, 1f
    addi    s4, s4, 3
1:
    .rept \pad
    c.nop
    .endr
    ld      t3, 0(s1)
    ld      t4, 64(s1)
    add     s4, s4, t3
    add     s4, s4, t4
.endm

.macro behind_ecall pad
    ecall
    .rept \pad
    c.nop
    .endr
    ld      t3, 128(s1)
    add     s4, s4, t3
.endm

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP
    li      s6, MLN_SNOOP_LINE
    li      t0, 9
    sd      t0, 0(s6)
    la      s1, warm
    ld      t0, 0(s1)
    ld      t0, 64(s1)
    ld      t0, 128(s1)
    la      s0, cold
    li      s4, 0
    li      s8, ROUNDS
round:
    .irp pad, 0, 1, 2, 3, 4, 5, 6, 7
    behind_take \pad
    behind_ecall \pad
    .endr
    addi    s8, s8, -1
    bnez    s8, round

    li      a0, 0
    ret

    .data
    .balign 64
warm:
    .dword 11
    .skip 56
    .dword 13
    .skip 56
    .dword 17
    .skip 56
    .balign 64
cold:
    mln_cold_lines ROUNDS * 8, 59
