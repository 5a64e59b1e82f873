// Fetch faults on the second half of a 32-bit instruction
#include "mln_test.h"

#define LEAF_ALL (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_X | MLN_PTE_A | MLN_PTE_D)

#define VA_CODE   0x40000000
#define VA_SPLIT  (VA_CODE + 0xffe)
#define VA_NEXT   (VA_CODE + 0x1000)
#define VA_SHORT  (VA_CODE + 0x2ffc)
#define VA_AFTER  (VA_CODE + 0x3000)

// addi a0, a0, 0x123, written as two halfwords
#define SPLIT_A  0x12350513

.macro n32 insn:vararg
    .option push
    .option norvc
    \insn
    .option pop
.endm

// point the second code page at page_next with these flags, then flush its address
.macro next_page flags
    la      t2, page_next
    mln_set_pte pt_l0, 1, t2, \flags
    li      t0, VA_NEXT
    sfence.vma t0, zero
.endm

// run from VA_CODE + 0xff8 and expect a fetch fault at the split instruction
.macro run_split_fault label, count, code
    mln_resume_at \label
    li      a0, 0
    li      t3, VA_CODE + 0xff8
    jalr    ra, t3
    mln_fail \code
\label:
    mln_check a0, 0x12, \code + 1
    mln_expect_trap MLN_CAUSE_FETCH_PAGE, \count, \code + 2
    li      t3, VA_NEXT
    mln_expect_tval t3, \code + 3
    la      t6, mln_trap_frame
    ld      t5, MLN_TF_EPC(t6)
    li      t3, VA_SPLIT
    mln_check_reg t5, t3, \code + 4
.endm

    .text
    .globl main
main:
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, LEAF_ALL | MLN_PTE_G
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    la      t2, page_split
    mln_set_pte pt_l0, 0, t2, MLN_PTE_V | MLN_PTE_X | MLN_PTE_A
    la      t2, page_short
    mln_set_pte pt_l0, 2, t2, MLN_PTE_V | MLN_PTE_X | MLN_PTE_A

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
    // second page invalid, then readable only, then a user page
    run_split_fault invalid, 1, 10
    next_page MLN_PTE_V | MLN_PTE_R | MLN_PTE_A
    run_split_fault no_execute, 2, 20
    next_page MLN_PTE_V | MLN_PTE_R | MLN_PTE_X | MLN_PTE_U | MLN_PTE_A
    run_split_fault user_page, 3, 30

    // executable with A clear: the split instruction completes and A is set
    next_page MLN_PTE_V | MLN_PTE_X
    mln_resume MLN_RESUME_NONE
    li      a0, 0
    li      t3, VA_CODE + 0xff8
    jalr    ra, t3
    mln_check a0, 0x12 + 0x123 + 1, 40
    la      t0, pt_l0
    ld      a1, 8(t0)
    andi    a1, a1, MLN_PTE_A | MLN_PTE_D
    mln_check a1, MLN_PTE_A, 41

    // a compressed instruction ends the page and the next fetch faults at the page start
    mln_resume_at short_fault
    li      a0, 0
    li      t3, VA_SHORT
    jalr    ra, t3
    mln_fail 50
short_fault:
    mln_check a0, 6, 51
    mln_expect_trap MLN_CAUSE_FETCH_PAGE, 4, 52
    li      t3, VA_AFTER
    mln_expect_tval t3, 53

    mln_resume_in_m done
    ecall
done:
    csrw    satp, zero
    sfence.vma
    mln_pass

    .section .text.pages, "ax"
    .option push
    .option norelax
    .balign 4096
page_next:
    .half   SPLIT_A >> 16
    c.addi  a0, 1
    ret

    .balign 4096
page_split:
    .org    page_split + 0xff8
    n32 addi a0, zero, 0x11
    c.addi  a0, 1
    .half   SPLIT_A & 0xffff

    .balign 4096
page_short:
    .org    page_short + 0xffc
    c.li    a0, 5
    c.addi  a0, 1
    .option pop

    .bss
    .balign 4096
pt_root:
    .skip   4096
pt_l1:
    .skip   4096
pt_l0:
    .skip   4096
