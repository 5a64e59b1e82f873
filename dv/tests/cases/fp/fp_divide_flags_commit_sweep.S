// A divide by zero and an inexact square root run ahead behind a deferred addi, with the number of filler
// addi in front of them swept so that the divide retires across the replay and commit of its epoch. The
// missing line is pushed out of the L1D by eight lines of its set first, so it comes from the L2 at a
// fixed delay. Each round reads and clears fflags, which must hold DZ and NX.
#include "mln_test.h"

#define SET_STRIDE  0x2000
#define EVICTORS    8
#define FLAGS_DZ_NX 0x09

.macro load_d freg, value
    li      t0, \value
    fmv.d.x \freg, t0
.endm

// Each count runs twice, the first time with its code cold in the I-cache
.macro sweep_round fillers
    li      s7, 2
1:
    mv      t2, s1
    .rept EVICTORS
    ld      t0, 0(t2)
    add     s5, s5, t0
    li      t3, SET_STRIDE
    add     t2, t2, t3
    .endr
    csrw    sscratch, s5

    ld      a0, 0(t1)
    addi    a1, a0, 1
    .rept \fillers
    addi    a2, a2, 1
    .endr
    fdiv.d  f1, f2, f0
    fsqrt.d f6, f5
    add     a3, a1, a2
    fsd     f1, 8(t1)
    csrrw   a4, fflags, x0
    mln_check a4, FLAGS_DZ_NX, 0x100 + \fillers
    addi    s7, s7, -1
    bnez    s7, 1b
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    load_d  f2, 0x3ff0000000000000
    load_d  f5, 0x4008000000000000
    fmv.d.x f0, zero
    li      a2, 0
    li      s5, 0

    // the target line and its evictors share one set of the L1D in both builds
    la      t1, sweep_lines
    li      t0, SET_STRIDE
    add     s1, t1, t0

    .irp fillers, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
    sweep_round \fillers
    .endr
    .irp fillers, 32,33,34,35,36,37,38,39,40,41,42,43,44,45,46,47,48,49,50,51,52,53,54,55,56,57,58,59,60,61,62,63
    sweep_round \fillers
    .endr
    mln_pass

    .bss
    .balign SET_STRIDE
sweep_lines:
    .skip SET_STRIDE * (EVICTORS + 1)
