// Dependent multiply-add chains in both formats and every rounding mode
#include "mln_test.h"

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero

    // Double chain, one static rounding mode per step
    la      a0, fma_double
    fld     f0, 0(a0)
    fld     f1, 8(a0)
    fld     f2, 16(a0)
    fmadd.d f0, f0, f1, f2, rne
    fmadd.d f0, f0, f1, f2, rtz
    fmsub.d f0, f0, f1, f2, rdn
    fnmsub.d f0, f0, f1, f2, rup
    fnmadd.d f0, f0, f1, f2, rmm
    fmadd.d f0, f0, f0, f2, rne
    fadd.d  f0, f0, f1, rtz
    fmul.d  f0, f0, f1, rup
    fsub.d  f0, f0, f2, rdn
    fmv.x.d a1, f0
    mln_check a1, 0x402ff729bb14f935, 1
    frflags a2
    mln_check a2, 0x01, 2
    fsflags zero

    // Single chain, results NaN-boxed
    la      a0, fma_single
    flw     f0, 0(a0)
    flw     f1, 4(a0)
    flw     f2, 8(a0)
    fmadd.s f0, f0, f1, f2, rne
    fmadd.s f0, f0, f1, f2, rtz
    fmsub.s f0, f0, f1, f2, rdn
    fnmsub.s f0, f0, f1, f2, rup
    fnmadd.s f0, f0, f1, f2, rmm
    fmadd.s f0, f0, f0, f2, rne
    fadd.s  f0, f0, f1, rtz
    fmul.s  f0, f0, f1, rup
    fsub.s  f0, f0, f2, rdn
    fmv.x.d a1, f0
    mln_check a1, 0xffffffff417fb947, 3
    fmv.x.w a1, f0
    mln_check a1, 0x417fb947, 4
    frflags a2
    mln_check a2, 0x01, 5
    fsflags zero

    // Two interleaved chains under the dynamic rounding mode (round up)
    li      a1, 0x3fb999999999999a
    fmv.d.x f4, a1
    li      a1, 0xc00d99999999999a
    fmv.d.x f5, a1
    li      a1, 0x3fd5555555555555
    fmv.d.x f6, a1
    li      a1, 0x3feccccccccccccd
    fmv.d.x f7, a1
    fsrmi   3
    li      a3, 8
1:
    fmadd.d f4, f4, f6, f7
    fnmsub.d f5, f5, f7, f6
    addi    a3, a3, -1
    bnez    a3, 1b
    fsrmi   0
    fmv.x.d a1, f4
    mln_check a1, 0x3ff598d1d358e84e, 6
    fmv.x.d a1, f5
    mln_check a1, 0xbff7e28d69dab467, 7
    fsflags zero

    // Rounded once: the error of a rounded product, recovered exactly
    li      a1, 0x3ff0000000400000
    fmv.d.x f8, a1
    fmul.d  f9, f8, f8, rne
    fmsub.d f10, f8, f8, f9, rne
    fmv.x.d a1, f9
    mln_check a1, 0x3ff0000000800000, 8
    fmv.x.d a1, f10
    mln_check a1, 0x3c30000000000000, 9
    fsflags zero

    // A product past the largest normal that the addend brings back
    li      a1, 0x7fefffffffffffff
    fmv.d.x f11, a1
    li      a1, 0x4000000000000000
    fmv.d.x f12, a1
    fmsub.d f13, f11, f12, f11, rne
    fmv.x.d a1, f13
    mln_check a1, 0x7fefffffffffffff, 10
    frflags a2
    mln_check a2, 0x00, 11
    fmul.d  f14, f11, f12, rtz
    fmv.x.d a1, f14
    mln_check a1, 0x7fefffffffffffff, 12
    frflags a2
    mln_check a2, 0x05, 13
    fsflags zero

    // A multiply-add feeding conversions and a branch
    li      a1, 0x4004000000000000
    fmv.d.x f15, a1
    li      a1, 0x4010000000000000
    fmv.d.x f16, a1
    li      a1, 0x3fe0000000000000
    fmv.d.x f17, a1
    fmadd.d f18, f15, f16, f17, rne
    fcvt.l.d a1, f18, rne
    mln_check a1, 10, 14
    fcvt.l.d a1, f18, rmm
    mln_check a1, 11, 15
    feq.d   a2, f18, f18
    beqz    a2, 2f
    frflags a2
    mln_check a2, 0x01, 16
    mln_pass
2:
    mln_fail 17

    .data
    .balign 8
fma_double:
    .dword  0x3ff199999999999a
    .dword  0x3ff4cccccccccccd
    .dword  0xbfe6666666666666
fma_single:
    .word   0x3f8ccccd
    .word   0x3fa66666
    .word   0xbf333333
