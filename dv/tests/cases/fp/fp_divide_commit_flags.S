// Flags of a divide by zero run ahead, whose retire meets the commit of its epoch. A load miss opens the
// epoch and a deferred add keeps it open until the fill. A delay loop and zero to fifteen dependent adds in
// front of the divide put its retire at W before, in and after the commit cycle at fixed latency. The FP
// move in front of it cannot pair with it, so a divide held by the replay issues one cycle after the
// replay ends and reaches W with the commit. Every round must read DZ from the divide and NX from the
// square root behind it.
#include "mln_test.h"

#define FILLERS    16
#define FIRST_LOOP 94
#define LOOPS      8

.macro load_d freg, value
    li      a5, \value
    fmv.d.x \freg, a5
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
    la      s0, cold
    la      s3, sled_end
    li      s1, FIRST_LOOP
    li      s4, FIRST_LOOP + LOOPS

    // s1 loop iterations, s2 adds
outer:
    li      s2, 0
inner:
    slli    t0, s2, 2
    sub     s5, s3, t0
    ld      a0, 0(s0)
    addi    a1, a0, 1
    jr      s5
    .option push
    .option norvc
    .rept FILLERS - 1
    addi    a2, a2, 1
    .endr
    .option pop
sled_end:
    mv      t4, s1
1:
    addi    t4, t4, -1
    bgez    t4, 1b
    fmv.d   f7, f2
    fdiv.d  f1, f2, f0
    fsqrt.d f6, f5
    add     a3, a1, a2
    fsd     f1, 8(s0)
    csrrw   a4, fflags, x0
    mln_check a4, 0x09, 1
    addi    s0, s0, 64
    addi    s2, s2, 1
    li      t0, FILLERS
    bne     s2, t0, inner
    addi    s1, s1, 1
    bne     s1, s4, outer
    mln_pass

    .data
    .balign 64
cold:
    mln_cold_lines FILLERS * LOOPS, 83
