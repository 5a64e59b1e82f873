// Dirty 256 KiB footprint evicted and read back
#include "mln_test.h"

#define FOOTPRINT  (256 * 1024)
#define GROUP      512

    .text
    .globl main
main:
    // checkpoint takes, commits, fails by cause and scout entries in mhpmcounter3 to 10 (hpm events 5 to
    // 10, 12 and 15); interrupt fails are the rest of the testbench's fail count
    li      t0, 5
    csrw    mhpmevent3, t0
    li      t0, 6
    csrw    mhpmevent4, t0
    li      t0, 7
    csrw    mhpmevent5, t0
    li      t0, 8
    csrw    mhpmevent6, t0
    li      t0, 9
    csrw    mhpmevent7, t0
    li      t0, 10
    csrw    mhpmevent8, t0
    li      t0, 12
    csrw    mhpmevent9, t0
    li      t0, 15
    csrw    mhpmevent10, t0

    // line k of each 512-byte group holds the group address at byte 8k
    la      s0, footprint
    li      t0, FOOTPRINT
    add     s1, s0, t0
1:
    sd      s0, 0(s0)
    sd      s0, 72(s0)
    sd      s0, 144(s0)
    sd      s0, 216(s0)
    sd      s0, 288(s0)
    sd      s0, 360(s0)
    sd      s0, 432(s0)
    sd      s0, 504(s0)
    addi    s0, s0, GROUP
    bne     s0, s1, 1b

    // read everything back, oldest lines first, with two accumulators
    la      s0, footprint
    li      a0, 0
    li      a1, 0
2:
    ld      t0, 0(s0)
    ld      t1, 72(s0)
    ld      t2, 144(s0)
    ld      t3, 216(s0)
    add     a0, a0, t0
    add     a1, a1, t1
    add     a0, a0, t2
    add     a1, a1, t3
    ld      t0, 288(s0)
    ld      t1, 360(s0)
    ld      t2, 432(s0)
    ld      t3, 504(s0)
    add     a0, a0, t0
    add     a1, a1, t1
    add     a0, a0, t2
    add     a1, a1, t3
    addi    s0, s0, GROUP
    bne     s0, s1, 2b

    csrr    s2, mhpmcounter3
    csrr    s3, mhpmcounter4
    csrr    s4, mhpmcounter5
    csrr    s5, mhpmcounter6
    csrr    s6, mhpmcounter7
    csrr    s7, mhpmcounter8
    csrr    s8, mhpmcounter9
    csrr    s9, mhpmcounter10

    // each half sums 4 x (512 x base + 512 x 511 x 256)
    la      t0, footprint
    slli    t0, t0, 11
    li      t1, 4 * 512 * 511 * 256
    add     t0, t0, t1
    mln_check_reg a0, t0, 1
    mln_check_reg a1, t0, 2

    // a line in the middle was written back and must still hold its bytes
    la      s0, footprint + FOOTPRINT / 2
    ld      a0, 72(s0)
    mln_check_reg a0, s0, 3
    ld      a0, 8(s0)
    mln_check a0, 0, 4
    mln_pass

    .bss
    .balign 4096
footprint:
    .skip   FOOTPRINT
