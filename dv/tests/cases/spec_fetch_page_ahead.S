// Instruction page faults found by the ahead thread behind a missing load, on an invalid page and on a
// page without execute permission. The fetch defers poisoned, replay of the entry fails every epoch, and
// the fault traps precisely without speculation.
#include "mln_test.h"

#define LEAF_ALL (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_X | MLN_PTE_A | MLN_PTE_D)

#define VA_WINDOW 0x40000000

// miss, independent work, then a jump to a page that faults; the handler resumes at label
.macro fetch_round offset, count, target, label
    mln_resume_at \label
    ld      a0, \offset(s0)
    addi    s3, s3, \count
    add     a1, s3, s2
    jalr    t3, \target
    mln_fail \count + 40
\label:
    add     s3, s3, a0
    add     s3, s3, a1
    mln_expect_trap MLN_CAUSE_FETCH_PAGE, \count, \count
    mln_expect_tval \target, \count + 20
.endm

    .text
    .globl main
main:
    // RAM at its own address, and a window whose page 0 is readable but not executable and page 1 invalid
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, LEAF_ALL
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    la      t2, pages
    mln_set_pte pt_l0, 0, t2, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D
    la      t2, pages + 4096
    mln_set_pte pt_l0, 1, t2, MLN_PTE_R | MLN_PTE_W | MLN_PTE_X | MLN_PTE_A | MLN_PTE_D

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
    la      s0, cold
    li      s1, VA_WINDOW + 4096
    li      s4, VA_WINDOW + 64
    li      s2, 5
    li      s3, 0

    fetch_round 0, 1, s1, after_1
    fetch_round 64, 2, s4, after_2
    .balign 16
    fetch_round 128, 3, s1, after_3
    fetch_round 192, 4, s4, after_4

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
    mln_cold_lines 4, 23

    .bss
    .balign 4096
pt_root:
    .skip 4096
pt_l1:
    .skip 4096
pt_l0:
    .skip 4096
pages:
    .skip 2 * 4096
