// Each cycle's pair of a loop holds an independent FP op and an integer op, measured between counter reads
#include "mln_test.h"

#ifndef ITERATIONS
#define ITERATIONS 200
#endif

.macro load_d freg, value
    li      a1, \value
    fmv.d.x \freg, a1
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    load_d  f20, 0x3ff8000000000000
    load_d  f21, 0x4004000000000000
    load_d  f22, 0x3fe0000000000000
    load_d  f23, 0xc010000000000000
    li      a1, 0x3fc00000
    fmv.w.x f24, a1
    li      a1, 0x40200000
    fmv.w.x f25, a1
    li      s0, ITERATIONS
    li      a0, 0
    li      a2, 0
    li      a4, 0
    li      a6, 0

    // s8 to s11 take counter values and are never read again
    csrr    s8, mcycle
    csrr    s9, minstret

    .balign 16
1:
    fadd.d  f0, f20, f21
    addi    a0, a0, 1
    fmul.d  f1, f20, f22
    addi    a2, a2, 2
    fmadd.d f2, f20, f21, f22
    addi    a4, a4, 3
    fsub.d  f3, f21, f23
    addi    a6, a6, 4
    fadd.s  f4, f24, f25
    xor     a1, a0, a2
    fmul.s  f5, f24, f25
    or      a3, a4, a6
    fmin.d  f6, f20, f23
    add     a5, a0, a4
    fsgnjn.d f7, f21, f23
    sub     a7, a6, a2
    fmadd.s f8, f24, f25, f24
    addi    a0, a0, 1
    fmax.d  f9, f21, f22
    addi    a2, a2, 2
    fnmsub.d f10, f20, f22, f21
    addi    a4, a4, 3
    fsgnj.s f11, f24, f25
    addi    a6, a6, 4
    fadd.d  f12, f22, f23
    xor     a1, a0, a6
    fmul.d  f13, f21, f21
    or      a3, a2, a4
    fmsub.d f14, f21, f22, f20
    addi    s0, s0, -1
    fadd.s  f15, f25, f25
    bnez    s0, 1b

    csrr    s10, mcycle
    csrr    s11, minstret

    mln_check a0, 2 * ITERATIONS, 1
    mln_check a6, 8 * ITERATIONS, 2
    fmv.x.d a5, f14
    mln_check a5, 0xbfd0000000000000, 3
    frflags a5
    mln_check a5, 0, 4
    mln_pass
