// Review S5: an epoch reads the snooped line and commits at thread sync, and the snoops aimed at replay
// records (+snoop_replay) land about the commit. The number of deferred instructions is swept from one to
// four, so that a snoop meets the commit cycle or one of the two after it. The epoch increments a word in
// memory, and a fence then holds the UART status read until the commit, so that it is made just after
// it. Neither may be done twice. The second half keeps epoch 1 open across epoch 0's commit, with both
// reading the line.
#include "mln_test.h"

#define ROUNDS 12

// Deferred instructions, then the increment and the device read. With two_epochs set, the branch on the
// missing load takes the CPF, so epoch 1 reads the line as well.
.macro sync_case deferred, two_epochs
    ld      t5, 8(s6)
    fence
    ld      t0, 0(s0)
    ld      t1, 0(s6)
    .rept \deferred
    add     s4, s4, t0
    .endr
    .if \two_epochs
    beqz    t0, 1f
    ld      t3, 8(s6)
    add     s3, s3, t3
1:
    .endif
    add     s3, s3, t1
    ld      a0, 0(s1)
    addi    a0, a0, 1
    sd      a0, 0(s1)
    fence
    lbu     t2, 5(s2)
    add     s3, s3, t2
    addi    s0, s0, 64
.endm

    .text
    .globl main
main:
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x65
    sd      t0, 0(s6)
    sd      t0, 8(s6)
    la      s0, cold
    la      s1, counter
    li      s2, MLN_UART_TX
    li      s3, 0
    li      s4, 0
    li      s5, ROUNDS / 2
9:
    sync_case 1, 0
    sync_case 2, 0
    sync_case 3, 0
    sync_case 4, 0
    sync_case 1, 1
    sync_case 2, 1
    sync_case 3, 1
    sync_case 4, 1
    addi    s5, s5, -1
    bnez    s5, 9b

    ld      a0, 0(s1)
    mln_check a0, 4 * ROUNDS, 1
    li      a0, 0
    ret

    .data
    .balign 64
counter:
    .dword 0
    .balign 64
cold:
    mln_cold_lines 4 * ROUNDS, 43
