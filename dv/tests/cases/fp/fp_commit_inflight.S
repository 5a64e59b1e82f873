// Design review O1 with FP: one missing fld in the deferred queue and a multiply-add on it that issues
// about when the fill returns, swept over the delay between them, so that the multiply-add is in flight
// with an NA operand when the queue empties. A second loop does the same with an integer load whose value
// an fcvt.d.l takes, so that the NA operand of the FP op is an integer one. Run under every policy, the
// simultaneous one at fixed latency in the suite.
#include "mln_test.h"

#define ROUNDS 48

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    li      a1, 0x3ff8000000000000
    fmv.d.x f1, a1
    li      a1, 0x3fe0000000000000
    fmv.d.x f2, a1
    fmv.d.x f7, zero
    fmv.d.x f8, zero

    la      s0, cold_fp
    li      s7, 20
1:
    fld     f5, 0(s0)
    mv      t6, s7
    mln_spin t6
    fmadd.d f6, f5, f1, f2
    fadd.d  f7, f7, f6
    addi    s0, s0, 64
    addi    s7, s7, 3
    li      t5, 20 + 3 * ROUNDS
    bltu    s7, t5, 1b

    la      s0, cold_int
    li      s7, 20
1:
    ld      t0, 0(s0)
    mv      t6, s7
    mln_spin t6
    fcvt.d.l f9, t0
    fmadd.d f8, f9, f1, f8
    addi    s0, s0, 64
    addi    s7, s7, 3
    li      t5, 20 + 3 * ROUNDS
    bltu    s7, t5, 1b

    fmv.x.d a2, f7
    fmv.x.d a3, f8
    frflags a4
    mln_pass

    .data
    .balign 64
cold_fp:
    .set .Lseed, 83
    .rept ROUNDS
    .dword 0x3ff0000000000000 | (.Lseed << 21)
    .skip 56
    .set .Lseed, (.Lseed * 1103515245 + 12345) & 0x7fffffff
    .endr
cold_int:
    mln_cold_lines ROUNDS, 89
