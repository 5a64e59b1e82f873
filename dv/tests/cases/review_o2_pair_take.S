// Design review O2, first case: an addi in slot 0 pairs with a missing load in slot 1, whose checkpoint
// must include the addi. The epoch then reads the snooped line, and snoops aimed at speculative records
// (+snoop_line=80710000 +snoop_speculative=N) fail it.
#include "mln_test.h"

#define ROUNDS 32

// The pair starts a fetch block, or one instruction into it
.macro pair_case offset
    // the line is cached before the epoch, so the epoch's load of it hits and marks it
    ld      t5, 8(s6)
    fence
    .balign 16
    .if \offset
    addi    s5, s5, 1
    .endif
    addi    a0, a0, 8
    ld      t0, 0(s0)
    ld      t1, 0(s6)
    add     s3, s3, t1
    add     s4, s4, t0
    addi    s0, s0, 64
.endm

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x77
    sd      t0, 0(s6)
    la      s0, cold
    li      a0, 0
    li      s3, 0
    li      s4, 0
    li      s5, 0
    li      s2, ROUNDS / 4
1:
    pair_case 0
    pair_case 1
    pair_case 0
    pair_case 1
    addi    s2, s2, -1
    bnez    s2, 1b

    li      t0, 8 * ROUNDS
    mln_check_reg a0, t0, 1
    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS, 19
