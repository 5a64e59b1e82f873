// Design review L1, first store to a clean page: behind a missing load, the hardware D-bit update of each
// page is made once, without speculation, and an epoch that read the snooped line before the store fails
// (+snoop_line=80710000 +snoop_speculative=N)
#include "mln_test.h"

#define LEAF_ALL (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_X | MLN_PTE_A | MLN_PTE_D)
#define PAGES 16
#define VA_WINDOW 0x40000000

    .text
    .globl main
main:
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, LEAF_ALL
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    // window pages: readable and writable, A set on the even ones, D clear on all
    .set index, 0
    .rept PAGES
    la      t2, pages + index * 4096
    .if index % 2
    mln_set_pte pt_l0, index, t2, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W
    .else
    mln_set_pte pt_l0, index, t2, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_A
    .endif
    .set index, index + 1
    .endr

    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, (8 << 60) | (5 << 44)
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
    li      s6, MLN_SNOOP_LINE
    la      s0, cold
    li      s1, VA_WINDOW
    li      s3, 0
    li      s2, PAGES
    li      t3, 4096
1:
    // the line is cached before the epoch, so the epoch's load of it hits and marks it
    ld      t5, 8(s6)
    fence
    ld      t0, 0(s0)
    ld      t1, 0(s6)
    add     s3, s3, t1
    sd      s2, 8(s1)
    add     s3, s3, t0
    ld      t2, 8(s1)
    add     s3, s3, t2
    add     s1, s1, t3
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b

    // every leaf now has A and D
    la      s0, pt_l0
    li      s2, PAGES
2:
    ld      t0, 0(s0)
    andi    t0, t0, MLN_PTE_A | MLN_PTE_D
    mln_check t0, MLN_PTE_A | MLN_PTE_D, 1
    addi    s0, s0, 8
    addi    s2, s2, -1
    bnez    s2, 2b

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
    mln_cold_lines PAGES, 53

    .bss
    .balign 4096
pt_root:
    .skip 4096
pt_l1:
    .skip 4096
pt_l0:
    .skip 4096
pages:
    .skip PAGES * 4096
