// Sv39 page faults found by the ahead thread behind a missing load, and by a replayed access whose base
// came from the miss. Each traps precisely once the core runs it without speculation.
#include "mln_test.h"

#define LEAF_ALL (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_X | MLN_PTE_A | MLN_PTE_D)

#define VA_WINDOW 0x40000000

    .text
    .globl main
main:
    // RAM at its own address, and a window whose page 0 is readable, page 1 invalid and page 2 read-only
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, LEAF_ALL
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    la      t2, pages
    mln_set_pte pt_l0, 0, t2, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D
    la      t2, pages + 4096
    mln_set_pte pt_l0, 1, t2, MLN_PTE_R | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D
    la      t2, pages + 8192
    mln_set_pte pt_l0, 2, t2, MLN_PTE_V | MLN_PTE_R | MLN_PTE_A

    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, (8 << 60) | (3 << 44)
    or      t0, t0, t1
    csrw    satp, t0
    sfence.vma
    li      t0, 3 << 11
    csrc    mstatus, t0
    li      t0, 1 << 11
    csrs    mstatus, t0
    la      t0, in_s
    csrw    mepc, t0
    mret

in_s:
    mln_resume MLN_RESUME_SKIP
    la      s0, cold
    li      s1, VA_WINDOW
    li      s7, VA_WINDOW + 4096
    li      s8, VA_WINDOW + 8192
    li      s3, 0

    // load page fault, independent of the miss
    ld      a0, 0(s0)
    addi    s3, s3, 1
    ld      a1, 0(s7)
    add     s3, s3, a0
    mln_expect_trap MLN_CAUSE_LOAD_PAGE, 1, 1

    // store page fault on the read-only page
    ld      a0, 64(s0)
    add     s3, s3, a0
    sd      s3, 0(s8)
    addi    s3, s3, 3
    mln_expect_trap MLN_CAUSE_STORE_PAGE, 2, 2

    // a page fault of a load whose base waits for the miss, found at replay
    ld      a0, 128(s0)
    andi    a2, a0, 0
    add     a2, a2, s7
    ld      a3, 0(a2)
    add     s3, s3, a3
    mln_expect_trap MLN_CAUSE_LOAD_PAGE, 3, 3

    // a fault on a path the ahead thread takes, followed by a good access
    ld      a0, 192(s0)
    sd      a0, 0(s1)
    ld      a1, 8(s7)
    ld      a2, 0(s1)
    add     s3, s3, a2
    mln_expect_trap MLN_CAUSE_LOAD_PAGE, 4, 4

    mln_resume_in_m back_in_m
    ecall
back_in_m:
    mln_resume MLN_RESUME_NONE
    csrw    satp, zero
    sfence.vma
    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines 8, 9

    .bss
    .balign 4096
pt_root:
    .skip 4096
pt_l1:
    .skip 4096
pt_l0:
    .skip 4096
pages:
    .skip 3 * 4096
