// Three harts increment counters under an LR/SC lock, then one counter with AMOs
#include "mln_test.h"
#include "mln_mc.h"

#ifndef ROUNDS
#define ROUNDS 40
#endif
#ifndef HARTS
#define HARTS 3
#endif

// The lock word shares its line with one counter; the other two counters have lines of their own
#define LOCK        MC_LINE(8)
#define LOCK_COUNT  (LOCK + 8)
#define COUNT       MC_LINE(9)
#define AMO_COUNT   MC_LINE(10)

    .text
    .globl main
main:
    mc_set_policy
    csrr    s0, mhartid
    mc_barrier MC_START, HARTS

    li      s1, LOCK
    li      s2, COUNT
    li      s3, AMO_COUNT
    li      s4, 0
    li      s5, ROUNDS
    li      s7, 1

round:
    // Test and test-and-set: wait for a free lock with plain loads, then take it with LR/SC
spin:
    lw      t0, 0(s1)
    bnez    t0, spin
acquire:
    lr.w.aq t0, (s1)
    bnez    t0, spin
    sc.w    t1, s7, (s1)
    bnez    t1, acquire

    ld      t2, 8(s1)
    addi    t2, t2, 1
    sd      t2, 8(s1)
    ld      t3, 0(s2)
    addi    t3, t3, 1
    sd      t3, 0(s2)

    amoswap.w.rl zero, zero, (s1)

    // A short pause that differs per hart and round gives the other harts a chance at the lock
    add     t4, s4, s0
    andi    t4, t4, 3
    mc_delay t4

    addi    s4, s4, 1
    blt     s4, s5, round

    li      s4, 0
amo:
    amoadd.d zero, s7, (s3)
    addi    s4, s4, 1
    blt     s4, s5, amo

    mc_barrier MC_DONE, HARTS
    bnez    s0, done

    li      t0, HARTS * ROUNDS
    ld      t1, 8(s1)
    bne     t1, t0, bad_lock_count
    ld      t1, 0(s2)
    bne     t1, t0, bad_count
    ld      t1, 0(s3)
    bne     t1, t0, bad_amo_count
    lw      t1, 0(s1)
    bnez    t1, bad_lock
done:
    li      a0, 0
    ret

bad_lock_count:
    li      a0, 1
    j       mln_fail_exit
bad_count:
    li      a0, 2
    j       mln_fail_exit
bad_amo_count:
    li      a0, 3
    j       mln_fail_exit
bad_lock:
    li      a0, 4
    j       mln_fail_exit
