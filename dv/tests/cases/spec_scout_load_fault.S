// A deferred queue overflows into scout mode, where a load on the predicted path faults and must not trap;
// the same fault on the real path then traps precisely
#include "mln_test.h"

// More deferred instructions than the large build's queue holds
#define DEFERRED 72

// The scout reaches the faulting load through a cold branch predicted not taken, which is taken
.macro scout_case
    ld      t0, 0(s0)
    .rept DEFERRED
    add     t2, t2, t0
    .endr
    bnez    t0, .Lskip\@
    ld      t3, 0(s6)
    addi    t3, t3, 1
.Lskip\@:
    add     s3, s3, t2
    addi    s0, s0, 64
.endm

    .text
    .globl main
main:
    la      s0, cold_ones
    li      s6, MLN_ERROR_ADDR
    li      t2, 0
    li      s3, 0
    scout_case
    scout_case
    scout_case
    scout_case
    scout_case
    scout_case

    // on the real path the fault traps, once
    mln_resume MLN_RESUME_SKIP
    ld      t0, 0(s0)
    .rept DEFERRED
    add     t2, t2, t0
    .endr
    ld      t3, 0(s6)
    add     s3, s3, t2
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 1, 1
    mln_resume MLN_RESUME_NONE

    li      a0, 0
    ret

    .data
    .balign 64
cold_ones:
    .rept 8
    .dword 1
    .skip 56
    .endr
