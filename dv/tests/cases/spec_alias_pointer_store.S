// A deferred store writes a new pointer into a word that a younger ahead load has already read, so the
// epoch fails on the alias, and the store through the pointer goes to another page when it runs again.
// Both targets have the same page offset and get the same value, so only their physical page tells the
// failed store from the committed one.
#include "mln_test.h"

#define OFFSET  0x128
#define VALUE   0x5a5a
#define ROUNDS  4

    .text
    .globl main
main:
    la      s0, cold
    la      s6, slot
    li      s3, VALUE
    li      s2, ROUNDS
1:
    // the slot names the old target again, and every line but the cold one is in. The old target
    // itself is never read, so that only the bus side can tell where its store went.
    la      t0, page_a + OFFSET
    sd      t0, 0(s6)
    ld      t1, -8(t0)
    la      s4, page_b + OFFSET
    fence

    ld      t0, 0(s0)
    andi    t1, t0, 0
    add     t1, t1, s6
    sd      s4, 0(t1)
    ld      t2, 0(s6)
    sd      s3, 0(t2)

    // no store until the replay has failed the epoch
    li      t6, 400
    mln_spin t6

    ld      t3, 0(s6)
    mln_check_reg t3, s4, 1
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    li      a0, 0
    ret

    .data
    .balign 4096
page_a:
    .skip 4096
page_b:
    .skip 4096
    .balign 64
slot:
    .dword 0
    .balign 64
cold:
    mln_cold_lines ROUNDS, 57
