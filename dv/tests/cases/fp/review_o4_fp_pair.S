// Design review O4 with FP: a missing fld paired with a younger fmadd.d, a multiply-add chain on the
// missing value, an older fdiv.d still running when the next miss takes its checkpoint, and a missing fld
// paired with a younger fdiv.d that divides its own destination, so that a result captured by the
// checkpoint would be divided twice after a fail. The epochs read the snooped line for forced fails.
#include "mln_test.h"

#define ROUNDS 32

.macro fp_case offset
    // the line is cached before the epoch, so the epoch's load of it hits and marks it
    ld      t5, 8(s6)
    fence
    .balign 16
    .if \offset
    addi    s5, s5, 1
    .endif
    fld     f0, 0(s0)
    fmadd.d f7, f3, f5, f7
    ld      t3, 0(s6)
    fmadd.d f4, f0, f2, f4
    fmadd.d f4, f4, f3, f7
    fmadd.d f8, f4, f5, f8
    add     s3, s3, t3
    // an older divide still running when the next miss takes its checkpoint
    fdiv.d  f9, f8, f5
    fld     f10, 64(s0)
    fmadd.d f11, f9, f3, f10
    fsd     f11, 8(s0)
    addi    s0, s0, 128
.endm

.macro fp_divide_case offset
    ld      t5, 8(s6)
    fence
    .balign 16
    .if \offset
    addi    s5, s5, 1
    .endif
    fld     f0, 0(s1)
    fdiv.d  f12, f12, f5
    ld      t3, 0(s6)
    fmadd.d f13, f0, f2, f13
    add     s3, s3, t3
    fsd     f12, 8(s1)
    addi    s1, s1, 64
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x42
    sd      t0, 0(s6)
    la      s0, cold
    li      s3, 0
    li      s5, 0
    // The cold lines hold small integers, which read as subnormal doubles, so scale them up
    li      a1, 0x6000000000000000
    fmv.d.x f2, a1
    li      a1, 0x3ff0000000000000
    fmv.d.x f3, a1
    li      a1, 0x3ff8000000000000
    fmv.d.x f5, a1
    fmv.d.x f4, zero
    fmv.d.x f7, zero
    fmv.d.x f8, zero
    li      s2, ROUNDS / 2
1:
    fp_case 0
    fp_case 1
    addi    s2, s2, -1
    bnez    s2, 1b

    la      s1, cold_divide
    li      a1, 0x4202a05f20000000
    fmv.d.x f12, a1
    fmv.d.x f13, zero
    li      s2, ROUNDS / 2
2:
    fp_divide_case 0
    fp_divide_case 1
    addi    s2, s2, -1
    bnez    s2, 2b
    fmv.x.d a2, f12
    fmv.x.d a3, f13

    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines 2 * ROUNDS, 41
cold_divide:
    mln_cold_lines ROUNDS, 43
