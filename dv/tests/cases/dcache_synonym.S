// Two virtual pages that differ in bit 12 map one physical page: stores through one, loads through the other
#include "mln_test.h"

#define LEAF_RW  (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D)
#define LEAF_ALL (LEAF_RW | MLN_PTE_X)

#define PAGE_PA  0x80600000
#define VA_EVEN  0x40000000
#define VA_ODD   0x40001000
#define ROUNDS   32

    .text
    .globl main
main:
    // I/O and RAM as gigapages, and three levels for the two aliases
    li      t2, 0
    mln_set_pte pt_root, 0, t2, LEAF_RW | MLN_PTE_G
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, LEAF_ALL | MLN_PTE_G
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    li      t2, PAGE_PA
    mln_set_pte pt_l0, 0, t2, LEAF_RW
    mln_set_pte pt_l0, 1, t2, LEAF_RW

    // Sv39 with ASID 2, then S-mode; the ecall at the end resumes in M-mode
    mln_resume_in_m back_in_m
    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, (8 << 60) | (2 << 44)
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
    li      s0, VA_EVEN
    li      s1, VA_ODD
    li      s2, ROUNDS
    li      s3, 0x7000

round:
    // dirty through one alias, read at once through the other
    addi    s3, s3, 0x135
    sd      s3, 0(s0)
    ld      a0, 0(s1)
    mln_check_reg a0, s3, 1

    // and back the other way, on a second word of the line
    addi    s4, s3, 1
    sd      s4, 24(s1)
    ld      a0, 24(s0)
    mln_check_reg a0, s4, 2
    ld      a0, 0(s0)
    mln_check_reg a0, s3, 3

    // a store through each alias before either is read
    addi    s4, s4, 1
    sw      s4, 48(s0)
    sw      s3, 52(s1)
    lw      a0, 48(s1)
    sext.w  t2, s4
    mln_check_reg a0, t2, 4
    lw      a0, 52(s0)
    sext.w  t2, s3
    mln_check_reg a0, t2, 5

    addi    s0, s0, 64
    addi    s1, s1, 64
    addi    s2, s2, -1
    bnez    s2, round
    ecall

back_in_m:
    csrw    satp, zero
    sfence.vma
    li      t0, PAGE_PA + (ROUNDS - 1) * 64
    ld      a0, 0(t0)
    mln_check_reg a0, s3, 6
    mln_pass

    .bss
    .balign 4096
pt_root:
    .skip 4096
pt_l1:
    .skip 4096
pt_l0:
    .skip 4096
