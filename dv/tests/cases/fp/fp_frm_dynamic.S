// frm writes followed at once by operations with the dynamic rounding mode, a frm write behind a dynamic
// operation that waits for a missing load, and the illegal-instruction cases of an invalid frm or rm
#include "mln_test.h"

#define ROUNDS 20

.macro load_d freg, value
    li      a1, \value
    fmv.d.x \freg, a1
.endm

.macro load_s freg, value
    li      a1, \value
    fmv.w.x \freg, a1
.endm

// Every rounding operation kind on operands that round differently in each mode
.macro dynamic_ops
    fadd.d  f10, f0, f1
    fadd.d  f11, f2, f3
    fmul.s  f12, f4, f5
    fmadd.d f13, f6, f6, f7
    fdiv.d  f14, f0, f8
    fsqrt.s f15, f9
    fcvt.w.d a0, f16
    fcvt.l.s a1, f17
    fcvt.s.d f18, f19
    fcvt.d.l f20, s4
    fcvt.s.w f21, s5
    fnmsub.s f25, f4, f5, f9
    fcvt.wu.d a2, f16
    frflags a3
    fsflags zero
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero

    load_d  f0, 0x3ff0000000000000
    load_d  f1, 0x3ca0000000000000
    fneg.d  f2, f0
    fneg.d  f3, f1
    load_s  f4, 0x3eaaaaab
    load_s  f5, 0x40400000
    load_d  f6, 0x3ff0000004000000
    load_d  f7, 0x3c00000000000000
    load_d  f8, 0x4008000000000000
    load_s  f9, 0x40000000
    load_d  f16, 0x4004000000000000
    load_s  f17, 0xc0200000
    load_d  f19, 0x3ff0000010000000
    li      s4, 0x20000000000001
    li      s5, 0x1000001

    // Each mode through fsrmi, then the immediate form that returns the old mode
    fsrmi   0
    dynamic_ops
    fsrmi   1
    dynamic_ops
    fsrmi   2
    dynamic_ops
    fsrmi   3
    dynamic_ops
    fsrmi   4
    dynamic_ops
    fsrmi   a4, 2
    dynamic_ops

    // Each way of writing frm: fsrm, fscsr, csrrwi, csrrsi and csrrci
    li      a5, 3
    fsrm    a5
    dynamic_ops
    li      a5, 0x9f
    fscsr   a5
    dynamic_ops
    csrrwi  a4, frm, 1
    dynamic_ops
    csrrsi  a4, frm, 2
    dynamic_ops
    csrrci  a4, frm, 1
    dynamic_ops
    csrrwi  a4, fcsr, 0x8
    dynamic_ops
    fsrmi   0

    // A dynamic add on a missing value, then a frm write: the add keeps the mode it was issued under
    la      s0, cold
    li      s2, ROUNDS
    li      s3, 0
1:
    li      t1, 5
    remu    t2, s2, t1
    addi    t3, t2, 1
    remu    t3, t3, t1
    fsrm    t2
    fld     f22, 0(s0)
    fadd.d  f23, f22, f1
    fmadd.d f26, f22, f22, f1
    fsrm    t3
    fadd.d  f24, f22, f1
    fadd.d  f27, f23, f24
    fsd     f27, 8(s0)
    frflags a0
    add     s3, s3, a0
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b
    fsrmi   0
    fsflags zero

    // An invalid frm traps only for the dynamic mode, whether the operation can round or not
    mln_resume MLN_RESUME_SKIP
    fsrmi   5
    fadd.d  f28, f0, f1, rup
    fadd.d  f28, f0, f1
    fsgnjn.d f29, f0, f0
    fmv.x.d a6, f29
    fmin.d  f30, f0, f8
    // fcvt.d.s and fcvt.d.w with rm = dyn, which the F and D chapters decode like any other rm
    .insn r OP_FP, 7, 0x21, f31, f4, f0
    .insn r OP_FP, 7, 0x69, f31, s5, x0
    fsrmi   6
    fmadd.s f28, f4, f5, f9
    fsrmi   7
    fcvt.w.s a7, f9
    fsrmi   0
    fadd.d  f28, f0, f1
    // rm 5 and 6 are reserved in the encoding of any operation
    .insn r OP_FP, 5, 0x01, f28, f0, f1
    .insn r OP_FP, 6, 0x21, f31, f4, f0
    mln_expect_trap MLN_CAUSE_ILLEGAL, 7, 1
    frcsr   a0
    mln_pass

    .data
    .balign 64
cold:
    .set .Lvalue, 0x3ff0000000000000
    .rept ROUNDS
    .dword .Lvalue
    .skip 56
    .set .Lvalue, .Lvalue + 3
    .endr
