// Review S10: a deferred branch takes the CPF, and epoch 1 reads the snooped line and then runs a div
// that retires with a late write. The snoops aimed at speculative records fail epoch 1 alone, and the
// delay before the div and the size of its dividend are swept, so that the divider finishes about the
// cycle of the fail. A late record of the failed epoch matches no held record and fails the run.
#include "mln_test.h"

#define DELAYS 16

.macro late_case dividend_shift
    ld      t5, 8(s6)
    fence
    ld      t0, 0(s0)
    beqz    t0, 1f
    ld      t1, 0(s6)
    add     s3, s3, t1
    mv      t6, s7
    mln_spin t6
    li      a4, 1
    slli    a4, a4, \dividend_shift
    addi    a4, a4, 13
    div     a3, a4, a5
    add     s3, s3, a3
1:
    add     s4, s4, t0
    addi    s0, s0, 64
.endm

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x3b
    sd      t0, 0(s6)
    la      s0, cold
    li      a5, 3
    li      s3, 0
    li      s4, 0
    li      s7, 1
2:
    late_case 4
    late_case 20
    late_case 40
    late_case 62
    addi    s7, s7, 1
    li      t5, DELAYS + 1
    bltu    s7, t5, 2b

    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines 4 * DELAYS, 53
