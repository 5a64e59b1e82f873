// Rounding-mode and flag registers: frm, fflags and fcsr against the operations that use them
#include "mln_test.h"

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

    // The dynamic rounding mode on a tie: 1 + 2^-53 and -1 - 2^-53 in each mode
    load_f  f0, 0x3ff0000000000000
    load_f  f1, 0x3ca0000000000000
    fneg.d  f2, f0
    fneg.d  f3, f1
    la      s0, tie_results
    la      s1, tie_expected
    li      s2, 0
1:
    fsrm    s2
    fadd.d  f4, f0, f1
    fadd.d  f5, f2, f3
    frrm    a0
    mln_check_reg a0, s2, 1
    fsd     f4, 0(s0)
    fsd     f5, 8(s0)
    ld      a3, 0(s0)
    ld      a4, 0(s1)
    mln_check_reg a3, a4, 2
    ld      a3, 8(s0)
    ld      a4, 8(s1)
    mln_check_reg a3, a4, 3
    addi    s0, s0, 16
    addi    s1, s1, 16
    addi    s2, s2, 1
    li      a5, 5
    bne     s2, a5, 1b
    frflags a0
    mln_check a0, 0x01, 4

    // A static rounding mode wins over frm
    fsrmi   2
    fadd.d  f4, f0, f1, rup
    fmv.x.d a0, f4
    mln_check a0, 0x3ff0000000000001, 5

    // fcsr holds frm in bits 7 to 5 and the flags in bits 4 to 0
    li      a3, 0x7f
    fscsr   a3
    frcsr   a0
    mln_check a0, 0x7f, 6
    frrm    a0
    mln_check a0, 3, 7
    frflags a0
    mln_check a0, 0x1f, 8
    li      a3, 0xfff
    fscsr   a0, a3
    mln_check a0, 0x7f, 9
    csrr    a0, fcsr
    mln_check a0, 0xff, 10
    fsrmi   a0, 1
    mln_check a0, 7, 11
    csrrci  a0, fflags, 0x1e
    mln_check a0, 0x1f, 12
    csrr    a0, fcsr
    mln_check a0, 0x21, 13
    csrrsi  a0, fflags, 0x08
    csrr    a0, fcsr
    mln_check a0, 0x29, 14
    fsrmi   4
    frflags a0
    mln_check a0, 0x09, 15
    fscsr   zero

    // Flags accrue across operations and are read right after the producer
    load_f  f6, 0x7fefffffffffffff
    load_f  f7, 0x4000000000000000
    fmul.d  f8, f6, f7, rne
    frflags a0
    mln_check a0, 0x05, 16
    fsub.d  f8, f0, f0, rne
    frflags a0
    mln_check a0, 0x05, 17
    fmadd.d f8, f1, f1, f1, rne
    frflags a0
    mln_check a0, 0x05, 18
    load_f  f9, 0x0000000000000003
    fmul.d  f8, f9, f1, rne
    frflags a0
    mln_check a0, 0x07, 19
    fsflags zero

    // A divide still iterating when the flags are read
    fmv.d.x f10, zero
    fdiv.d  f11, f0, f10, rne
    frflags a0
    mln_check a0, 0x08, 20
    fsqrt.d f11, f2, rne
    fsflags a0, zero
    mln_check a0, 0x18, 21
    fdiv.s  f11, f0, f0, rne
    fmv.x.d a0, f11
    mln_check a0, 0xffffffff7fc00000, 22
    frflags a0
    mln_check a0, 0x00, 23

    // A rounding-mode write between two uses of the dynamic mode
    fsrmi   3
    fadd.d  f12, f0, f1
    fsrmi   2
    fadd.d  f13, f2, f3
    fmv.x.d a0, f12
    mln_check a0, 0x3ff0000000000001, 24
    fmv.x.d a0, f13
    mln_check a0, 0xbff0000000000001, 25
    fsrmi   0
    fsflags zero

    // Comparisons and conversions raise flags through the same path
    load_f  f14, 0x7ff0000000000001
    fle.d   a0, f14, f0
    fcvt.w.d a0, f14, rtz
    fcvt.l.d a3, f1, rtz
    frflags a4
    mln_check a4, 0x11, 26
    mln_check a0, 0x7fffffff, 27
    mln_check a3, 0, 28
    mln_pass

    .data
    .balign 8
tie_expected:
    .dword  0x3ff0000000000000, 0xbff0000000000000
    .dword  0x3ff0000000000000, 0xbff0000000000000
    .dword  0x3ff0000000000000, 0xbff0000000000001
    .dword  0x3ff0000000000001, 0xbff0000000000000
    .dword  0x3ff0000000000001, 0xbff0000000000001
tie_results:
    .space  80
