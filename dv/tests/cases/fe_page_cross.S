// Code running across 4 KiB pages in scattered physical pages
#include "mln_test.h"

#define LEAF_ALL (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_X | MLN_PTE_A | MLN_PTE_D)

#define VA_CODE  0x40000000
#define LOOPS    4
#define CALLS    3

// addi a0, a0, 0x123 and addi a2, a2, 0x77, written as two halfwords each
#define SPLIT_A  0x12350513
#define SPLIT_B  0x07760613

.macro n32 insn:vararg
    .option push
    .option norvc
    \insn
    .option pop
.endm

    .text
    .globl main
main:
    // RAM as a gigapage, and three code pages at VA_CODE in reverse physical order
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, LEAF_ALL | MLN_PTE_G
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    la      t2, page_lo
    mln_set_pte pt_l0, 0, t2, MLN_PTE_V | MLN_PTE_X | MLN_PTE_A
    la      t2, page_hi
    mln_set_pte pt_l0, 1, t2, MLN_PTE_V | MLN_PTE_R | MLN_PTE_X | MLN_PTE_A
    la      t2, page_tail
    mln_set_pte pt_l0, 2, t2, MLN_PTE_V | MLN_PTE_X | MLN_PTE_A | MLN_PTE_G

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
    li      s3, VA_CODE + 0xfc2
    li      s4, VA_CODE + 0xfc0
    li      s5, CALLS
call_again:
    li      s2, LOOPS
    li      a1, 0
    li      a2, 0
    jalr    ra, s4
    mln_check a0, LOOPS * 0x124, 1
    mln_check a1, LOOPS * 16, 2
    mln_check a2, 7 + 9 + 11 + 3 + 0x77 + 1, 3
    addi    s5, s5, -1
    bnez    s5, call_again

    // the same code read as data through the readable page
    li      t0, VA_CODE + 0x1000
    lhu     a0, 0(t0)
    mln_check a0, SPLIT_A >> 16, 4

    mln_resume_in_m done
    ecall
done:
    csrw    satp, zero
    sfence.vma
    mln_pass

    // Physical order is tail, hi, lo, so no page is followed in memory by the one after it in VA
    .section .text.pages, "ax"
    .option push
    .option norelax
    .balign 4096
page_tail:
    .half   SPLIT_B >> 16
    c.addi  a2, 1
    ret

    .balign 4096
page_hi:
    .half   SPLIT_A >> 16
    c.addi  a0, 1
    n32 addi s2, s2, -1
    beqz    s2, 1f
    jr      s3
1:
    j       hi_end
    .org    page_hi + 0xff0
hi_end:
    n32 addi a2, a2, 7
    n32 addi a2, a2, 9
    n32 addi a2, a2, 11
    c.addi  a2, 3
    .half   SPLIT_B & 0xffff

    .balign 4096
page_lo:
    .org    page_lo + 0xfc0
    c.li    a0, 0
lo_loop:
    n32 addi a1, a1, 1
    n32 addi a1, a1, 1
    c.addi  a1, 1
    n32 addi a1, a1, 1
    n32 addi a1, a1, 1
    n32 addi a1, a1, 1
    n32 addi a1, a1, 1
    n32 addi a1, a1, 1
    n32 addi a1, a1, 1
    n32 addi a1, a1, 1
    c.addi  a1, 1
    n32 addi a1, a1, 1
    n32 addi a1, a1, 1
    n32 addi a1, a1, 1
    n32 addi a1, a1, 1
    n32 addi a1, a1, 1
    .org    page_lo + 0xffe
    .half   SPLIT_A & 0xffff
    .option pop

    .bss
    .balign 4096
pt_root:
    .skip   4096
pt_l1:
    .skip   4096
pt_l0:
    .skip   4096
