// Instruction access faults found by the ahead thread behind a missing load. The fetch defers poisoned,
// replay of the entry fails every epoch, and the fault traps precisely without speculation.
#include "mln_test.h"

// miss, independent work, then a jump to a hole; the handler resumes at label
.macro fetch_round offset, count, label
    mln_resume_at \label
    ld      t0, \offset(s0)
    addi    s3, s3, \count
    add     t1, s3, s2
    jalr    t2, s1
    mln_fail \count + 40
\label:
    add     s3, s3, t0
    add     s3, s3, t1
    mln_expect_trap MLN_CAUSE_FETCH_ACCESS, \count, \count
    mln_expect_tval s1, \count + 20
.endm

    .text
    .globl main
main:
    la      s0, cold
    li      s1, MLN_ERROR_ADDR
    li      s2, 5
    li      s3, 0

    fetch_round 0, 1, after_1
    fetch_round 64, 2, after_2
    li      s1, MLN_ERROR_ADDR + 0x40
    fetch_round 128, 3, after_3
    // the miss and the jump in one fetch block
    .balign 16
    fetch_round 192, 4, after_4

    mln_resume MLN_RESUME_NONE
    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines 4, 11
