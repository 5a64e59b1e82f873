// Hardware A and D updates in S-mode and U-mode
#include "mln_test.h"

#define LEAF_ALL (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_X | MLN_PTE_A | MLN_PTE_D)
#define RW       (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W)

#define VA_WINDOW   0x40000000
#define USER_ALIAS  0x40000000
#define SUM         (1 << 18)

.macro window index, flags
    la      t2, pages + (\index * 4096)
    mln_set_pte pt_l0, \index, t2, \flags
.endm

// fail unless the A and D bits of window PTE index are bits
.macro expect_ad index, bits, code
    ld      t3, (\index * 8)(s7)
    andi    t3, t3, MLN_PTE_A | MLN_PTE_D
    mln_check t3, \bits, \code
.endm

    .text
    .globl main
main:
    // RAM at its own address for S, and again at 0xC000_0000 with U set for U-mode code
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, LEAF_ALL | MLN_PTE_G
    mln_set_pte pt_root, 3, t2, LEAF_ALL | MLN_PTE_U | MLN_PTE_G
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V

    window  0, RW
    window  1, RW
    window  2, RW | MLN_PTE_A
    window  3, RW | MLN_PTE_U
    window  4, RW | MLN_PTE_U
    window  5, MLN_PTE_V | MLN_PTE_R | MLN_PTE_X | MLN_PTE_U
    window  6, RW | MLN_PTE_U | MLN_PTE_A
    la      t0, user_leaf
    la      t1, pages + 5 * 4096
    ld      t2, 0(t0)
    sd      t2, 0(t1)
    ld      t2, 8(t0)
    sd      t2, 8(t1)
    fence.i

    la      s7, pt_l0
    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, (8 << 60) | (9 << 44)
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
    li      s0, VA_WINDOW
    li      s1, 0x1000

    // a load sets A, a later store sets D
    ld      a0, 0(s0)
    expect_ad 0, MLN_PTE_A, 1
    sd      s1, 8(s0)
    expect_ad 0, MLN_PTE_A | MLN_PTE_D, 2

    // a first store sets both
    add     s0, s0, s1
    sd      s1, 0(s0)
    expect_ad 1, MLN_PTE_A | MLN_PTE_D, 3

    // a store to a page with A already set
    add     s0, s0, s1
    sw      s1, 4(s0)
    expect_ad 2, MLN_PTE_A | MLN_PTE_D, 4
    lw      a0, 4(s0)
    mln_check a0, 0x1000, 5

    // the user pages are untouched so far, then U-mode runs
    expect_ad 3, 0, 6
    expect_ad 4, 0, 7
    expect_ad 5, 0, 8
    expect_ad 6, MLN_PTE_A, 9
    mln_resume_in_m to_user
    ecall
to_user:
    // set here, because a la in U-mode code would give its alias address
    mln_resume_in_m done
    li      t0, 3 << 11
    csrc    mstatus, t0
    la      t0, in_u + USER_ALIAS
    csrw    mepc, t0
    mret

in_u:
    li      s0, VA_WINDOW + 3 * 0x1000
    ld      a0, 0(s0)
    sd      s1, 8(s0)
    add     s0, s0, s1
    sh      s1, 2(s0)
    add     s0, s0, s1
    jalr    ra, s0
    add     s0, s0, s1
    sb      s1, 1(s0)
    lbu     a1, 1(s0)
    ecall

done:
    mln_check a0, 0x66, 10
    mln_check a1, 0, 11
    expect_ad 3, MLN_PTE_A | MLN_PTE_D, 12
    expect_ad 4, MLN_PTE_A | MLN_PTE_D, 13
    expect_ad 5, MLN_PTE_A, 14
    expect_ad 6, MLN_PTE_A | MLN_PTE_D, 15
    csrw    satp, zero
    sfence.vma
    la      t0, pages + 4 * 4096
    lhu     a0, 2(t0)
    mln_check a0, 0x1000, 16
    mln_pass

    // copied into window page 5 and run from there in U-mode
    .balign 8
user_leaf:
    .option push
    .option norvc
    addi    a0, zero, 0x66
    ret
    .option pop

    .bss
    .balign 4096
pt_root:
    .skip   4096
pt_l1:
    .skip   4096
pt_l0:
    .skip   4096
pages:
    .skip   7 * 4096
