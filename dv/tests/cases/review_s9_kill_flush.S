// Review S9: an epoch reads the snooped line, and after a swept delay an ahead ret, whose return address
// was changed after the call, mispredicts in E1. The snoops aimed at speculative records fail the epoch,
// so in some rounds the fail of every epoch and the ret's kill act in the same cycle. The fail's restore
// of the history and return stack must win, and the calls after the round must still return correctly.
#include "mln_test.h"

#define ROUNDS 48

    .text
    .globl main
main:
    mv      s11, ra
    li      s6, MLN_SNOOP_LINE
    li      t0, 0x29
    sd      t0, 0(s6)
    la      s0, cold
    li      s3, 0
    li      s4, 0
    li      s5, 0
    li      s7, 1
1:
    ld      t5, 8(s6)
    fence
    ld      t0, 0(s0)
    ld      t1, 0(s6)
    mv      t6, s7
    mln_spin t6
    la      a7, 2f
    call    return_elsewhere
    addi    s5, s5, 100
2:
    add     s3, s3, t1
    add     s4, s4, t0
    // nested calls after the round, whose returns the return stack must predict again
    call    depth_two
    addi    s0, s0, 64
    addi    s7, s7, 1
    li      t5, ROUNDS + 1
    bltu    s7, t5, 1b

    mln_check s5, 0, 1
    mv      ra, s11
    li      a0, 0
    ret

// Returns to a7 instead of the call's next instruction
return_elsewhere:
    mv      ra, a7
    ret

depth_two:
    mv      a6, ra
    call    depth_one
    addi    s4, s4, 1
    mv      ra, a6
    ret

depth_one:
    addi    s4, s4, 2
    ret

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS, 47
