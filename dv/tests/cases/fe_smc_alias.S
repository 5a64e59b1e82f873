// Code rewritten through a second virtual mapping, then run after fence.i
#include "mln_test.h"

#define LEAF_ALL (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_X | MLN_PTE_A | MLN_PTE_D)

// The two mappings differ in address bit 12, so they index different L1 sets
#define VA_EXEC  0x40000000
#define VA_WRITE 0x40003000
#define PATCHES  12

    .text
    .globl main
main:
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, LEAF_ALL | MLN_PTE_G
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    la      t2, code_page
    mln_set_pte pt_l0, 0, t2, MLN_PTE_V | MLN_PTE_R | MLN_PTE_X | MLN_PTE_A
    mln_set_pte pt_l0, 3, t2, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D

    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, (8 << 60) | (7 << 44)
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
    li      s0, VA_EXEC
    li      s1, VA_WRITE
    jalr    ra, s0
    mln_check a0, 1, 1

    // li a0, n for n = 2 to PATCHES + 1, each run right after its fence.i
    li      s2, 2
    li      s3, PATCHES + 2
1:
    slli    t0, s2, 20
    li      t1, 0x00000513
    or      t0, t0, t1
    sw      t0, 0(s1)
    fence.i
    jalr    ra, s0
    mln_check_reg a0, s2, 2
    lw      a1, 0(s0)
    mln_check_reg a1, t0, 3
    addi    s2, s2, 1
    bne     s2, s3, 1b

    // replace the return with c.addi a0, 5 and c.jr ra, in the same line as the first patch
    li      t0, 0x80820515
    sw      t0, 4(s1)
    fence.i
    jalr    ra, s0
    mln_check a0, PATCHES + 1 + 5, 4

    // a patch in the next line of the page, reached by a jump from the first line
    li      t0, 0x03c0006f
    sw      t0, 4(s1)
    li      t0, 0x06300513
    sw      t0, 64(s1)
    li      t0, 0x00008067
    sw      t0, 68(s1)
    fence.i
    jalr    ra, s0
    mln_check a0, 0x63, 5

    mln_resume_in_m done
    ecall
done:
    csrw    satp, zero
    sfence.vma
    mln_pass

    .section .text.patch, "ax"
    .balign 4096
    .option push
    .option norvc
code_page:
    addi    a0, zero, 1
    ret
    .option pop
    .balign 4096

    .bss
    .balign 4096
pt_root:
    .skip   4096
pt_l1:
    .skip   4096
pt_l0:
    .skip   4096
