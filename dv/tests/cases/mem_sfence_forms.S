// Page-table edits and each form of sfence.vma
#include "mln_test.h"

#define LEAF_RW  (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D)
#define LEAF_ALL (LEAF_RW | MLN_PTE_X)

#define VA_PAGE   0x40000000
#define VA_GLOBAL 0x40001000
#define ASID_A    1
#define ASID_B    2

// map index of table to data page number, without a fence
.macro map table, index, number, flags
    la      t2, data_pages + (\number * 4096)
    mln_set_pte \table, \index, t2, \flags
.endm

.macro expect_page va, number, code
    ld      a0, 0(\va)
    mln_check a0, 0x100 + \number, \code
.endm

.macro use_space root, asid
    la      t0, \root
    srli    t0, t0, 12
    li      t1, (8 << 60) | (\asid << 44)
    or      t0, t0, t1
    csrw    satp, t0
.endm

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP

    // a marker at the start of each data page
    la      t0, data_pages
    li      t1, 0x100
    li      t2, 0x104
1:
    sd      t1, 0(t0)
    li      t3, 4096
    add     t0, t0, t3
    addi    t1, t1, 1
    bne     t1, t2, 1b

    // space A: VA_PAGE to page 0, VA_GLOBAL global to page 2
    li      t2, 0x80000000
    mln_set_pte root_a, 2, t2, LEAF_ALL | MLN_PTE_G
    la      t2, l1_a
    mln_set_pte root_a, 1, t2, MLN_PTE_V
    la      t2, l0_a
    mln_set_pte l1_a, 0, t2, MLN_PTE_V
    map     l0_a, 0, 0, LEAF_RW
    map     l0_a, 1, 2, LEAF_RW | MLN_PTE_G
    // the replacement table of space A maps VA_PAGE to page 1
    map     l0_spare, 0, 1, LEAF_RW

    // space B: VA_PAGE to page 2
    li      t2, 0x80000000
    mln_set_pte root_b, 2, t2, LEAF_ALL | MLN_PTE_G
    la      t2, l1_b
    mln_set_pte root_b, 1, t2, MLN_PTE_V
    la      t2, l0_b
    mln_set_pte l1_b, 0, t2, MLN_PTE_V
    map     l0_b, 0, 2, LEAF_RW

    use_space root_a, ASID_A
    sfence.vma
    li      t0, 3 << 11
    csrc    mstatus, t0
    li      t0, 1 << 11
    csrs    mstatus, t0
    la      t0, in_s
    csrw    mepc, t0
    mret

in_s:
    li      s0, VA_PAGE
    li      s1, VA_GLOBAL
    li      s2, ASID_A
    la      s3, l0_a
    expect_page s0, 0, 1
    expect_page s1, 2, 2

    // a leaf edit, made visible by address and ASID
    map     l0_a, 0, 1, LEAF_RW
    sfence.vma s0, s2
    expect_page s0, 1, 3

    // by address in every address space
    map     l0_a, 0, 2, LEAF_RW
    sfence.vma s0, zero
    expect_page s0, 2, 4

    // every address of one ASID
    map     l0_a, 0, 3, LEAF_RW
    sfence.vma zero, s2
    expect_page s0, 3, 5

    // everything
    map     l0_a, 0, 0, LEAF_RW
    sfence.vma
    expect_page s0, 0, 6

    // a leaf made invalid, then valid again
    sd      zero, 0(s3)
    sfence.vma s0, s2
    ld      a0, 0(s0)
    mln_expect_trap MLN_CAUSE_LOAD_PAGE, 1, 7
    mln_expect_tval s0, 8
    map     l0_a, 0, 3, LEAF_RW
    sfence.vma s0, s2
    expect_page s0, 3, 9

    // a global leaf, retargeted by address and then by a full fence
    map     l0_a, 1, 3, LEAF_RW | MLN_PTE_G
    sfence.vma s1, zero
    expect_page s1, 3, 10
    map     l0_a, 1, 0, LEAF_RW | MLN_PTE_G
    sfence.vma
    expect_page s1, 0, 11

    // a non-leaf edit that swaps in another level-0 table needs a fence without an address
    la      t2, l0_spare
    mln_set_pte l1_a, 0, t2, MLN_PTE_V
    sfence.vma zero, s2
    expect_page s0, 1, 12

    // satp switches between the spaces without a fence, each keeping its own mapping
    use_space root_b, ASID_B
    expect_page s0, 2, 13
    use_space root_a, ASID_A
    expect_page s0, 1, 14
    use_space root_b, ASID_B
    expect_page s0, 2, 15

    // edit space A while running in B, flush A by ASID, then switch back
    map     l0_spare, 0, 3, LEAF_RW
    sfence.vma zero, s2
    expect_page s0, 2, 16
    use_space root_a, ASID_A
    expect_page s0, 3, 17

    mln_resume_in_m done
    ecall
done:
    csrw    satp, zero
    sfence.vma
    mln_pass

    .bss
    .balign 4096
root_a:
    .skip   4096
l1_a:
    .skip   4096
l0_a:
    .skip   4096
l0_spare:
    .skip   4096
root_b:
    .skip   4096
l1_b:
    .skip   4096
l0_b:
    .skip   4096
data_pages:
    .skip   4 * 4096
