// Conversions, moves, comparisons, classification, minimum and maximum, sign injection
#include "mln_test.h"

// Fail unless the bits of FP register freg equal value
.macro check_f freg, value, code
    fmv.x.d a1, \freg
    mln_check a1, \value, \code
.endm

// Fail unless the accrued flags equal value, then clear them
.macro check_flags value, code
    fsflags a2, zero
    mln_check a2, \value, \code
.endm

// Load FP register freg with the bits of value
.macro load_f freg, value
    li      a1, \value
    fmv.d.x \freg, a1
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero

    // FP to integer, saturating
    load_f  f0, 0xffffffff4f32d05e
    fcvt.w.s a0, f0, rtz
    mln_check a0, 0x7fffffff, 1
    check_flags 0x10, 2
    fcvt.wu.s a0, f0, rtz
    mln_check a0, 0xffffffffb2d05e00, 3
    check_flags 0x00, 4
    load_f  f1, 0xffffffffbf000000
    fcvt.wu.s a0, f1, rtz
    mln_check a0, 0, 5
    check_flags 0x01, 6
    fcvt.wu.s a0, f1, rdn
    mln_check a0, 0, 7
    check_flags 0x10, 8
    load_f  f2, 0xc3e0000000000000
    fcvt.l.d a0, f2, rne
    mln_check a0, 0x8000000000000000, 9
    check_flags 0x00, 10
    load_f  f3, 0x43e0000000000000
    fcvt.l.d a0, f3, rne
    mln_check a0, 0x7fffffffffffffff, 11
    check_flags 0x10, 12
    load_f  f4, 0x7ff8000000000000
    fcvt.lu.d a0, f4, rne
    mln_check a0, 0xffffffffffffffff, 13
    check_flags 0x10, 14
    load_f  f5, 0xfff0000000000000
    fcvt.w.d a0, f5, rne
    mln_check a0, 0xffffffff80000000, 15
    check_flags 0x10, 16
    load_f  f6, 0xc004000000000000
    fcvt.w.d a0, f6, rne
    mln_check a0, -2, 17
    fcvt.w.d a0, f6, rmm
    mln_check a0, -3, 18
    fcvt.w.d a0, f6, rup
    mln_check a0, -2, 19
    check_flags 0x01, 20
    load_f  f7, 0xffffffff3fc00000
    fcvt.l.s a0, f7, rdn
    mln_check a0, 1, 21
    check_flags 0x01, 22

    // Integer to FP
    li      a3, -7
    fcvt.s.w f8, a3, rne
    check_f f8, 0xffffffffc0e00000, 23
    li      a3, 0xffffffff
    fcvt.s.wu f8, a3, rne
    check_f f8, 0xffffffff4f800000, 24
    check_flags 0x01, 25
    li      a3, 0x1000001
    fcvt.s.l f8, a3, rne
    check_f f8, 0xffffffff4b800000, 26
    fcvt.s.l f8, a3, rup
    check_f f8, 0xffffffff4b800001, 27
    li      a3, 0x20000000000001
    fcvt.d.l f8, a3, rmm
    check_f f8, 0x4340000000000001, 28
    li      a3, -1
    fcvt.d.lu f8, a3, rtz
    check_f f8, 0x43efffffffffffff, 29
    check_flags 0x01, 30
    li      a3, 0x12345678fffffff0
    fcvt.d.w f8, a3
    check_f f8, 0xc030000000000000, 31
    check_flags 0x00, 32

    // Between the formats
    load_f  f9, 0x3fd5555555555555
    fcvt.s.d f10, f9, rne
    check_f f10, 0xffffffff3eaaaaab, 33
    fcvt.s.d f10, f9, rdn
    check_f f10, 0xffffffff3eaaaaaa, 34
    check_flags 0x01, 35
    load_f  f11, 0x7e37e43c8800759c
    fcvt.s.d f10, f11, rne
    check_f f10, 0xffffffff7f800000, 36
    check_flags 0x05, 37
    load_f  f12, 0x37fffffff0000000
    fcvt.s.d f10, f12, rne
    check_f f10, 0xffffffff00400000, 38
    check_flags 0x03, 39
    load_f  f13, 0x7ff0000000000001
    fcvt.s.d f10, f13, rne
    check_f f10, 0xffffffff7fc00000, 40
    check_flags 0x10, 41
    load_f  f14, 0xffffffff3dcccccd
    fcvt.d.s f10, f14
    check_f f10, 0x3fb99999a0000000, 42
    load_f  f15, 0xffffffff7f800001
    fcvt.d.s f10, f15
    check_f f10, 0x7ff8000000000000, 43
    check_flags 0x10, 44
    load_f  f16, 0x000000003f800000
    fcvt.d.s f10, f16
    check_f f10, 0x7ff8000000000000, 45
    check_flags 0x00, 46

    // Comparisons: feq is quiet, flt and fle signal
    load_f  f17, 0x3ff0000000000000
    feq.d   a0, f13, f17
    mln_check a0, 0, 47
    check_flags 0x10, 48
    feq.d   a0, f4, f17
    mln_check a0, 0, 49
    check_flags 0x00, 50
    load_f  f18, 0xffffffff7fc00000
    load_f  f19, 0xffffffff3f800000
    flt.s   a0, f18, f19
    mln_check a0, 0, 51
    check_flags 0x10, 52
    load_f  f20, 0x8000000000000000
    fmv.d.x f21, zero
    fle.d   a0, f20, f21
    mln_check a0, 1, 53
    flt.d   a0, f20, f21
    mln_check a0, 0, 54
    feq.d   a0, f20, f21
    mln_check a0, 1, 55

    // Minimum and maximum
    fmin.d  f22, f21, f20
    check_f f22, 0x8000000000000000, 56
    fmax.d  f22, f20, f21
    check_f f22, 0x0000000000000000, 57
    load_f  f23, 0xffffffff40000000
    fmax.s  f22, f15, f23
    check_f f22, 0xffffffff40000000, 58
    check_flags 0x10, 59
    load_f  f24, 0x7ff8000000000001
    load_f  f25, 0xfff8000000000000
    fmin.d  f22, f24, f25
    check_f f22, 0x7ff8000000000000, 60
    check_flags 0x00, 61

    // Classification
    load_f  f26, 0x800fffffffffffff
    fclass.d a0, f26
    mln_check a0, 0x004, 62
    fclass.s a0, f15
    mln_check a0, 0x100, 63
    load_f  f27, 0x000000007f800000
    fclass.s a0, f27
    mln_check a0, 0x200, 64
    fclass.d a0, f5
    mln_check a0, 0x001, 65

    // Sign injection and moves copy bits and raise nothing
    fsgnjn.s f28, f16, f19
    check_f f28, 0xffffffffffc00000, 66
    load_f  f29, 0xc000000000000000
    load_f  f30, 0xc008000000000000
    fsgnjx.d f28, f29, f30
    check_f f28, 0x4000000000000000, 67
    fneg.d  f28, f13
    check_f f28, 0xfff0000000000001, 68
    load_f  f31, 0xffffffff80000001
    fmv.x.w a0, f31
    mln_check a0, 0xffffffff80000001, 69
    li      a3, 0x1234567880000001
    fmv.w.x f28, a3
    check_f f28, 0xffffffff80000001, 70
    fmv.x.w a0, f16
    mln_check a0, 0x3f800000, 71
    check_flags 0x00, 72
    mln_pass
