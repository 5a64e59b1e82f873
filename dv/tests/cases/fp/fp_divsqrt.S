// Divides and square roots: dependent chains, back to back, and special operands
#include "mln_test.h"

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero

    // Double chain: x = sqrt(x), y = y / x, once in each rounding mode
    li      a1, 0x4000000000000000
    fmv.d.x f0, a1
    li      a1, 0x4024000000000000
    fmv.d.x f1, a1
    fsqrt.d f0, f0, rne
    fdiv.d  f1, f1, f0, rne
    fsqrt.d f0, f0, rtz
    fdiv.d  f1, f1, f0, rtz
    fsqrt.d f0, f0, rdn
    fdiv.d  f1, f1, f0, rdn
    fsqrt.d f0, f0, rup
    fdiv.d  f1, f1, f0, rup
    fsqrt.d f0, f0, rmm
    fdiv.d  f1, f1, f0, rmm
    fmv.x.d a1, f0
    mln_check a1, 0x3ff059b0d3158574, 1
    fmv.x.d a1, f1
    mln_check a1, 0x4014701d07dae6d3, 2
    frflags a2
    mln_check a2, 0x01, 3
    fsflags zero

    // Single chain: y = y / x, x = sqrt(y)
    li      a1, 0x40400000
    fmv.w.x f2, a1
    li      a1, 0x40e00000
    fmv.w.x f3, a1
    fdiv.s  f3, f3, f2, rne
    fsqrt.s f2, f3, rne
    fdiv.s  f3, f3, f2, rtz
    fsqrt.s f2, f3, rtz
    fdiv.s  f3, f3, f2, rdn
    fsqrt.s f2, f3, rdn
    fdiv.s  f3, f3, f2, rup
    fsqrt.s f2, f3, rup
    fdiv.s  f3, f3, f2, rmm
    fsqrt.s f2, f3, rmm
    fmv.x.d a1, f2
    mln_check a1, 0xffffffff3f836f38, 4
    fmv.x.d a1, f3
    mln_check a1, 0xffffffff3f86f608, 5
    fsflags zero

    // A divide feeding a multiply-add that feeds a divide
    li      a1, 0x3ff0000000000000
    fmv.d.x f4, a1
    li      a1, 0x4008000000000000
    fmv.d.x f5, a1
    li      a1, 0x3fe0000000000000
    fmv.d.x f6, a1
    fdiv.d  f7, f4, f5, rne
    fmadd.d f8, f7, f5, f6, rne
    fdiv.d  f9, f8, f7, rup
    fmv.x.d a1, f7
    mln_check a1, 0x3fd5555555555555, 6
    fmv.x.d a1, f8
    mln_check a1, 0x3ff8000000000000, 7
    fmv.x.d a1, f9
    mln_check a1, 0x4012000000000001, 8

    // Four independent ones back to back, with integer work behind them
    li      a1, 0x3f800000
    fmv.w.x f20, a1
    li      a1, 0x40400000
    fmv.w.x f21, a1
    li      a1, 0x40000000
    fmv.w.x f22, a1
    li      a1, 0x3fd0000000000000
    fmv.d.x f23, a1
    fdiv.d  f10, f5, f4, rne
    fdiv.s  f11, f20, f21, rne
    fsqrt.s f12, f22, rne
    fsqrt.d f13, f23, rne
    li      a3, 0
    addi    a3, a3, 1
    addi    a3, a3, 2
    addi    a3, a3, 3
    mln_check a3, 6, 9
    fmv.x.d a1, f10
    mln_check a1, 0x4008000000000000, 10
    fmv.x.d a1, f11
    mln_check a1, 0xffffffff3eaaaaab, 11
    fmv.x.d a1, f12
    mln_check a1, 0xffffffff3fb504f3, 12
    fmv.x.d a1, f13
    mln_check a1, 0x3fe0000000000000, 13
    frflags a2
    mln_check a2, 0x01, 14
    fsflags zero

    // Division by zero, invalid operands and range edges
    fmv.d.x f24, zero
    fdiv.d  f14, f4, f24, rne
    fmv.x.d a1, f14
    mln_check a1, 0x7ff0000000000000, 15
    fsflags a2, zero
    mln_check a2, 0x08, 16
    fneg.d  f15, f4
    fdiv.d  f14, f15, f24, rne
    fmv.x.d a1, f14
    mln_check a1, 0xfff0000000000000, 17
    fmv.w.x f16, zero
    fdiv.s  f14, f16, f16, rne
    fmv.x.d a1, f14
    mln_check a1, 0xffffffff7fc00000, 18
    fsflags a2, zero
    mln_check a2, 0x18, 19
    fsqrt.d f14, f15, rne
    fmv.x.d a1, f14
    mln_check a1, 0x7ff8000000000000, 20
    fsflags a2, zero
    mln_check a2, 0x10, 21
    li      a1, 0x8000000000000000
    fmv.d.x f17, a1
    fsqrt.d f14, f17, rne
    fmv.x.d a1, f14
    mln_check a1, 0x8000000000000000, 22
    li      a1, 1
    fmv.w.x f18, a1
    fsqrt.s f14, f18, rne
    fmv.x.d a1, f14
    mln_check a1, 0xffffffff1a3504f3, 23
    fsflags a2, zero
    mln_check a2, 0x01, 24
    li      a1, 0x0010000000000000
    fmv.d.x f19, a1
    fdiv.d  f14, f19, f5, rne
    fmv.x.d a1, f14
    mln_check a1, 0x0005555555555555, 25
    fsflags a2, zero
    mln_check a2, 0x03, 26
    li      a1, 0x7fefffffffffffff
    fmv.d.x f25, a1
    fdiv.d  f14, f25, f6, rdn
    fmv.x.d a1, f14
    mln_check a1, 0x7fefffffffffffff, 27
    fdiv.d  f14, f25, f6, rup
    fmv.x.d a1, f14
    mln_check a1, 0x7ff0000000000000, 28
    fsflags a2, zero
    mln_check a2, 0x05, 29

    // A single operand that is not NaN-boxed reads as the canonical NaN
    li      a1, 0x3f800000
    fmv.d.x f26, a1
    fdiv.s  f14, f26, f22, rne
    fmv.x.d a1, f14
    mln_check a1, 0xffffffff7fc00000, 30
    frflags a2
    mln_check a2, 0x00, 31
    mln_pass
