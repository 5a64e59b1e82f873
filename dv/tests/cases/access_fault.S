// Loads, stores, AMOs and fetches to unmapped addresses raise access faults
#include "mln_test.h"

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP
    li      a0, 0x77

    // above RAM
    li      s0, MLN_ERROR_ADDR
    ld      a0, 0(s0)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 1, 1
    mln_expect_tval s0, 2
    lbu     a0, 5(s0)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 2, 3
    // A committed store to missing cacheable memory is dropped with an error interrupt and never faults,
    // so the store probe goes to a hole in the I/O region, which faults in QEMU as well
    li      s1, 0x8
    sw      a0, 0(s1)
    mln_expect_trap MLN_CAUSE_STORE_ACCESS, 3, 4
    mln_expect_tval s1, 15
    amoadd.w a0, a0, (s0)
    mln_expect_trap MLN_CAUSE_STORE_ACCESS, 4, 5
    lr.d    a0, (s0)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 5, 6
    mln_check a0, 0x77, 7

    // holes in the I/O region
    li      s0, 0
    lw      a0, 0(s0)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 6, 8
    li      s0, 0x00200000
    sd      a0, 0(s0)
    mln_expect_trap MLN_CAUSE_STORE_ACCESS, 7, 9
    mln_expect_tval s0, 10

    // beyond the physical address width
    li      s0, 0x10000000000
    ld      a0, 0(s0)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 8, 11

    // fetch from above RAM, returning through the link register
    la      t0, after_fetch
    mln_resume_at after_fetch
    li      s0, MLN_ERROR_ADDR
    jalr    ra, s0
after_fetch:
    mln_expect_trap MLN_CAUSE_FETCH_ACCESS, 9, 12
    mln_expect_tval s0, 13

    // RAM right below the top still works
    li      s0, MLN_RAM_BASE + MLN_RAM_SIZE - 0x400000
    li      t0, 0x1234
    sd      t0, 0(s0)
    ld      a0, 0(s0)
    mln_check a0, 0x1234, 14
    mln_pass
