// Review S3: behind a missing load, an ahead bnez that is predicted not taken is taken, and its
// fall-through holds an op that is poisoned at issue (an illegal halfword, an unimp word, an all-ones word, an
// ecall or an ebreak). The poisoned op can issue while the branch resolves and is then killed, and the
// ahead thread must go on along the correct path. No trap may be taken, and a hang fails the run on the
// testbench's watchdog. The scout rounds overflow the deferred queue first.
#include "mln_test.h"

// More deferred instructions than the large build's queue holds
#define DEFERRED 72

.macro ahead_case offset, bad:vararg
    ld      t0, 0(s0)
    add     s4, s4, t0
    .balign 16
    .rept \offset
    .2byte  0x0001
    .endr
    bnez    a1, 1f
    \bad
    addi    s5, s5, 100
1:
    addi    s3, s3, 1
    addi    s0, s0, 64
.endm

.macro scout_case offset, bad:vararg
    ld      t0, 0(s0)
    .rept DEFERRED
    add     t2, t2, t0
    .endr
    .balign 16
    .rept \offset
    .2byte  0x0001
    .endr
    bnez    a1, 1f
    \bad
    addi    s5, s5, 100
1:
    addi    s3, s3, 1
    add     s4, s4, t2
    addi    s0, s0, 64
.endm

// Four offsets in a fetch block, counted in compressed nops
.macro ahead_set bad:vararg
    ahead_case 0, \bad
    ahead_case 1, \bad
    ahead_case 2, \bad
    ahead_case 3, \bad
    ahead_case 4, \bad
    ahead_case 5, \bad
    ahead_case 6, \bad
    ahead_case 7, \bad
.endm

    .text
    .globl main
main:
    la      s0, cold
    li      a1, 1
    li      t2, 0
    li      s3, 0
    li      s4, 0
    li      s5, 0

    ahead_set .2byte 0x0000
    ahead_set .4byte 0xc0001073
    ahead_set .4byte 0xffffffff
    ahead_set ecall
    ahead_set ebreak
    scout_case 0, .2byte 0x0000
    scout_case 3, .2byte 0x0000
    scout_case 0, ecall
    scout_case 5, ecall

    mln_check s3, 44, 1
    mln_check s5, 0, 2
    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines 44, 29
