// Dependent FP chains through every bypass source, then a timed chain of dependent fmadd.d between counter reads
#include "mln_test.h"

#ifndef CHAIN
#define CHAIN 128
#endif

.macro load_d freg, value
    li      a1, \value
    fmv.d.x \freg, a1
.endm

.macro load_s freg, value
    li      a1, \value
    fmv.w.x \freg, a1
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    load_d  f1, 0x3ff8000000000000
    load_d  f2, 0x4000000000000000
    load_d  f3, 0x3fd0000000000000
    load_s  f4, 0x3fc00000
    load_s  f5, 0x40000000
    load_s  f6, 0x3e800000

    // FMA to FMA, each op on the one before
    fmadd.d f10, f1, f2, f3
    fmadd.d f10, f10, f2, f3
    fmsub.d f10, f10, f2, f1
    fnmadd.d f10, f10, f3, f3
    fmul.d  f10, f10, f10
    fadd.d  f10, f10, f1
    fmv.x.d a0, f10
    mln_check a0, 0x4028200000000000, 1
    fmadd.s f11, f4, f5, f6
    fmsub.s f11, f11, f11, f6
    fmadd.s f11, f11, f5, f4
    fmv.x.w a0, f11
    mln_check a0, 0x41b10000, 2

    // FP load to FMA, on a line made resident first
    la      s0, warm
    ld      t0, 0(s0)
    fld     f12, 0(s0)
    fmadd.d f13, f12, f2, f3
    flw     f14, 8(s0)
    fmadd.s f15, f14, f5, f6
    fmv.x.d a0, f13
    mln_check a0, 0x4006000000000000, 3
    fmv.x.w a0, f15
    mln_check a0, 0x40e80000, 4

    // FMA to FP store, read back as integers
    fmadd.d f16, f13, f3, f2
    fsd     f16, 16(s0)
    fmadd.s f17, f15, f6, f5
    fsw     f17, 24(s0)
    ld      a0, 16(s0)
    mln_check a0, 0x4005800000000000, 5
    lwu     a0, 24(s0)
    mln_check a0, 0x40740000, 6

    // Integer to FP and back: ALU, load, multiply and divide results into moves and conversions, and FP
    // moves, conversions, compares and fclass into integer ops
    li      a1, 4
    addi    a1, a1, 3
    fcvt.d.l f18, a1
    fadd.d  f19, f18, f18
    fcvt.l.d a2, f19
    addi    a3, a2, 1
    fcvt.d.w f20, a3
    fmul.d  f21, f20, f20
    fmv.x.d a4, f21
    mln_check a4, 0x406c200000000000, 7
    feq.d   a5, f21, f21
    add     a5, a5, a3
    mln_check a5, 16, 8
    fclass.d a6, f21
    addi    a6, a6, 1
    mln_check a6, 0x41, 9
    ld      a7, 32(s0)
    fmv.d.x f22, a7
    fadd.d  f22, f22, f1
    fmv.x.d a0, f22
    mln_check a0, 0x400e000000000000, 10
    li      t1, 12
    mul     t2, t1, a3
    fcvt.s.l f23, t2
    fmv.x.w a0, f23
    mln_check a0, 0x43340000, 11
    li      t1, 1000
    li      t3, 7
    div     t2, t1, t3
    fcvt.d.w f24, t2
    fmv.x.d a0, f24
    mln_check a0, 0x4061c00000000000, 12
    fmv.w.x f25, a3
    fsgnj.s f25, f25, f4
    fmv.x.w a0, f25
    addi    a0, a0, -15
    mln_check a0, 0, 13
    flt.d   a0, f18, f19
    fle.d   a1, f19, f18
    sub     a0, a0, a1
    mln_check a0, 1, 14

    // FP divide and square root to FMA, to a store and to an integer move
    fdiv.d  f26, f1, f2
    fmadd.d f27, f26, f2, f3
    fmv.x.d a0, f27
    mln_check a0, 0x3ffc000000000000, 15
    fsqrt.d f28, f21
    fmsub.d f29, f28, f28, f21
    fmv.x.d a0, f29
    mln_check a0, 0, 16
    fdiv.s  f30, f4, f5
    fsw     f30, 40(s0)
    lwu     a0, 40(s0)
    mln_check a0, 0x3f400000, 17
    fsqrt.d f31, f2
    fmv.x.d a0, f31
    mln_check a0, 0x3ff6a09e667f3bcd, 18

    // A missing fld feeds every kind of consumer, with integer work between them, so that under
    // speculation the NA flag goes through each bypass source and the chain is replayed
    la      s1, cold
    fld     f12, 0(s1)
    fmadd.d f13, f12, f2, f3
    addi    s2, zero, 5
    fmadd.d f13, f13, f2, f3
    addi    s2, s2, 5
    fsd     f13, 8(s1)
    fmv.x.d t4, f13
    addi    t4, t4, 1
    fcvt.l.d t5, f13
    fcvt.d.l f14, t5
    fdiv.d  f15, f13, f2
    fmadd.d f16, f15, f2, f3
    fmv.x.d a0, f16
    mln_check a0, 0x4024000000000000, 19
    ld      a0, 8(s1)
    mln_check a0, 0x4023800000000000, 20
    mln_check t4, 0x4023800000000001, 21
    fmv.x.d a0, f14
    mln_check a0, 0x4024000000000000, 22
    mln_check s2, 10, 23
    frflags a0
    mln_check a0, 0x01, 24

    // Timed chain: every fmadd.d reads the one before, so the cycles between the counter reads give the
    // latency of a dependent multiply-add. A first pass brings the chain into the I-cache.
    load_d  f7, 0x3ff0000000000000
    fmv.d.x f8, zero
    call    chain
    fmv.d.x f8, zero
    csrr    s8, mcycle
    csrr    s9, minstret
    call    chain
    csrr    s10, mcycle
    csrr    s11, minstret
    fcvt.l.d a0, f8
    mln_check a0, CHAIN, 25
    mln_pass

    .balign 64
chain:
    .rept CHAIN
    fmadd.d f8, f8, f7, f7
    .endr
    ret

    .data
    .balign 64
warm:
    .dword  0x3ff4000000000000
    .word   0x40600000
    .word   0
    .dword  0, 0
    .dword  0x4002000000000000
    .dword  0, 0, 0

    .balign 64
cold:
    .dword  0x4002000000000000
    .dword  0, 0, 0, 0, 0, 0, 0
