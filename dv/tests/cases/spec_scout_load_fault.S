// A deferred queue overflows into scout mode, where a load on the predicted path faults and must not trap;
// the same fault on the real path then traps precisely. The load to the erroring line misses in scout, so
// its fault comes with a fill and never reaches W. The misaligned load of the later rounds faults in the
// pipeline and is dropped at W in scout; it never runs on the real path, where the reference would not
// trap on it.
#include "mln_test.h"

// More deferred instructions than the large build's queue holds
#define DEFERRED 72
// More than both queues of the large build hold, since the second checkpoint is taken once the first is
// three-quarters full. They come from a loop, so that the scout does not wait for I-cache fills.
#define DEFERRED_PAIRS 80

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

.macro scout_misaligned
    ld      t0, 0(s0)
    li      t6, DEFERRED_PAIRS
.Lloop\@:
    add     t2, t0, t0
    add     t5, t0, t0
    addi    t6, t6, -1
    bnez    t6, .Lloop\@
    bnez    t0, .Lskip\@
    ld      t3, 4(s7)
    addi    t3, t3, 1
.Lskip\@:
    add     s3, s3, t2
    addi    s0, s0, 64
    // Stops the scout here, so that the next round's miss is not prefetched
    fence
.endm

    .text
    .globl main
main:
    la      s0, cold_ones
    li      s6, MLN_ERROR_ADDR
    la      s7, warm
    ld      t3, 0(s7)
    li      t2, 0
    li      s3, 0
    scout_case
    scout_case
    scout_case
    scout_case
    scout_case
    scout_case
    scout_misaligned
    scout_misaligned
    scout_misaligned
    scout_misaligned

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
warm:
    .dword 0, 0
    .balign 64
cold_ones:
    .rept 12
    .dword 1
    .skip 56
    .endr
