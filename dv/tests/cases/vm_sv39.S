// Sv39 in S-mode: 4 KiB, 2 MiB and 1 GiB pages, page faults, A/D updates and sfence.vma
#include "mln_test.h"

#define LEAF_RW  (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D)
#define LEAF_ALL (LEAF_RW | MLN_PTE_X)

#define MEGA_PA  0x80400000
#define VA_MEGA  0x40000000
#define VA_4K    0x40200000
#define VA_MISALIGNED_MEGA 0x40400000
#define SUM      (1 << 18)
#define MXR      (1 << 19)

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP

    // data seen through each mapping, written by physical address
    la      s0, page_a
    li      t2, 0x1111
    sd      t2, 0(s0)
    la      s1, page_b
    li      t2, 0x2222
    sd      t2, 0(s1)
    li      s2, MEGA_PA
    li      t2, 0x3333
    li      t3, MEGA_PA + 0x1008
    sd      t2, 0(t3)
    la      s3, page_x
    li      t2, 0x4444
    sd      t2, 0(s3)
    la      s4, page_d

    // root: I/O and RAM as gigapages, and a pointer for 0x4000_0000
    li      t2, 0
    mln_set_pte pt_root, 0, t2, LEAF_RW
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, LEAF_ALL | MLN_PTE_G
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V

    // level 1: one megapage, one table, one megapage with a misaligned PPN
    mln_set_pte pt_l1, 0, s2, LEAF_RW
    la      t2, pt_l0
    mln_set_pte pt_l1, 1, t2, MLN_PTE_V
    li      t2, MEGA_PA + 0x1000
    mln_set_pte pt_l1, 2, t2, LEAF_RW

    // level 0
    mln_set_pte pt_l0, 0, s0, LEAF_RW
    mln_set_pte pt_l0, 1, s1, MLN_PTE_V | MLN_PTE_R | MLN_PTE_A
    mln_set_pte pt_l0, 2, s0, LEAF_RW | MLN_PTE_U
    mln_set_pte pt_l0, 4, s3, MLN_PTE_V | MLN_PTE_X | MLN_PTE_A
    mln_set_pte pt_l0, 5, s4, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W
    mln_set_pte pt_l0, 6, s4, MLN_PTE_V | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D
    la      t2, vm_code
    mln_set_pte pt_l0, 7, t2, MLN_PTE_V | MLN_PTE_R | MLN_PTE_X | MLN_PTE_A

    // satp with ASID 1, then S-mode
    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, (8 << 60) | (1 << 44)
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
    // one page of each size
    li      s5, VA_4K
    ld      a0, 0(s5)
    mln_check a0, 0x1111, 1
    li      s6, VA_MEGA + 0x1008
    ld      a0, 0(s6)
    mln_check a0, 0x3333, 2
    la      t0, page_a
    ld      a0, 0(t0)
    mln_check a0, 0x1111, 3

    // a store through the 4 KiB page, read back through the U alias with SUM
    li      t2, 0x5555
    sd      t2, 8(s5)
    li      t0, SUM
    li      t3, VA_4K + 0x2008
    csrs    sstatus, t0
    ld      a0, 0(t3)
    mln_check a0, 0x5555, 4
    csrc    sstatus, t0
    ld      a0, 0(t3)
    mln_expect_trap MLN_CAUSE_LOAD_PAGE, 1, 5
    mln_expect_tval t3, 6

    // read-only, invalid, execute-only, write-only and misaligned megapage
    li      t3, VA_4K + 0x1000
    sd      t2, 0(t3)
    mln_expect_trap MLN_CAUSE_STORE_PAGE, 2, 7
    ld      a0, 0(t3)
    mln_check a0, 0x2222, 8
    li      t0, 0x3000
    add     t3, s5, t0
    ld      a0, 0(t3)
    mln_expect_trap MLN_CAUSE_LOAD_PAGE, 3, 9
    mln_expect_tval t3, 10
    amoadd.d a0, t2, (t3)
    mln_expect_trap MLN_CAUSE_STORE_PAGE, 4, 11
    li      t0, 0x4000
    add     t3, s5, t0
    ld      a0, 0(t3)
    mln_expect_trap MLN_CAUSE_LOAD_PAGE, 5, 12
    li      t0, MXR
    csrs    sstatus, t0
    ld      a0, 0(t3)
    mln_check a0, 0x4444, 13
    csrc    sstatus, t0
    li      t0, 0x6000
    add     t3, s5, t0
    ld      a0, 0(t3)
    mln_expect_trap MLN_CAUSE_LOAD_PAGE, 6, 14
    li      t3, VA_MISALIGNED_MEGA
    ld      a0, 0(t3)
    mln_expect_trap MLN_CAUSE_LOAD_PAGE, 7, 15
    li      t0, 0x8000
    add     t3, s5, t0
    sw      t2, 0(t3)
    mln_expect_trap MLN_CAUSE_STORE_PAGE, 8, 16

    // fetch from a page without X, and a call into an executable page
    mln_resume_at after_fetch
    jalr    ra, s5
after_fetch:
    mln_expect_trap MLN_CAUSE_FETCH_PAGE, 9, 17
    mln_expect_tval s5, 18
    mln_resume MLN_RESUME_SKIP
    li      t0, 0x7000
    add     t3, s5, t0
    jalr    ra, t3
    mln_check a0, 0x42, 19

    // A and D set by hardware on first read and first write
    la      s7, pt_l0
    li      t0, 0x5000
    add     t3, s5, t0
    ld      a0, 0(t3)
    ld      a1, 40(s7)
    andi    a1, a1, MLN_PTE_A | MLN_PTE_D
    mln_check a1, MLN_PTE_A, 20
    sd      a0, 8(t3)
    ld      a1, 40(s7)
    andi    a1, a1, MLN_PTE_A | MLN_PTE_D
    mln_check a1, MLN_PTE_A | MLN_PTE_D, 21

    // retarget a page, and make it visible with sfence.vma of that address and ASID
    ld      a0, 0(s5)
    la      t0, page_b
    srli    t0, t0, 12
    slli    t0, t0, 10
    ori     t0, t0, LEAF_RW
    sd      t0, 0(s7)
    li      t1, 1
    sfence.vma s5, t1
    ld      a0, 0(s5)
    mln_check a0, 0x2222, 22

    // invalidate it, then a global sfence.vma
    sd      zero, 0(s7)
    sfence.vma
    ld      a0, 0(s5)
    mln_expect_trap MLN_CAUSE_LOAD_PAGE, 10, 23

    // back to M-mode, translation off
    mln_resume_in_m done
    ecall
done:
    csrw    satp, zero
    sfence.vma
    mln_pass

    .section .text.vm_code, "ax"
    .balign 4096
vm_code:
    li      a0, 0x42
    ret

    .bss
    .balign 4096
pt_root:
    .skip   4096
pt_l1:
    .skip   4096
pt_l0:
    .skip   4096
page_a:
    .skip   4096
page_b:
    .skip   4096
page_x:
    .skip   4096
page_d:
    .skip   4096
