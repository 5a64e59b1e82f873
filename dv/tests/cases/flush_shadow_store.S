// Stores zero to seven halfwords behind an ecall, an mret, a device load that faults and a deferred branch
// that takes the second checkpoint, so that one of them is in E3 in the shadow cycle. The stores behind
// the ecall and the faulting load run again after the handler and the one behind the mret never runs, so
// a store written in the shadow cycle drains twice or drains without a commit. Only the faulting load and
// the take have younger work in flight when they flush, because the ecall and the mret issue alone.
#include "mln_test.h"
#include "flush_test.h"

#define ROUNDS      8

.macro behind_ecall pad
    ecall
    .rept \pad
    c.nop
    .endr
    sd      s2, 0(s3)
    addi    s2, s2, 1
    addi    s3, s3, 8
.endm

.macro behind_fault pad
    lw      t2, 0(zero)
    .rept \pad
    c.nop
    .endr
    sd      s2, 0(s3)
    addi    s2, s2, 1
    addi    s3, s3, 8
.endm

.macro behind_mret pad
    mret_to 1f
    .rept \pad
    c.nop
    .endr
    sd      s2, 0(s5)
1:
    addi    s2, s2, 1
.endm

// With speculation the branch on the cold value defers and takes the checkpoint, whose refetch flushes
// the store behind it; with speculation off it waits for the line
.macro behind_take pad
    ld      t1, 0(s0)
    addi    s0, s0, 64
    bnez    t1, 2f
    addi    s2, s2, 3
2:
    .rept \pad
    c.nop
    .endr
    sd      s2, 0(s3)
    addi    s2, s2, 1
    addi    s3, s3, 8
.endm

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP
    la      s3, stores
    la      s5, never
    la      s0, cold
    li      s2, 0x1000
    li      s8, ROUNDS
round:
    .irp pad, 0, 1, 2, 3, 4, 5, 6, 7
    behind_ecall \pad
    behind_mret \pad
    behind_fault \pad
    behind_take \pad
    .endr
    addi    s8, s8, -1
    bnez    s8, round

    ld      t0, 0(s5)
    mln_check t0, 0, 1
    li      a0, 0
    ret

    .data
    .balign 64
never:
    .dword 0
    .balign 64
stores:
    .skip ROUNDS * 24 * 8
    .balign 64
cold:
    mln_cold_lines ROUNDS * 8, 43
