// A late-mark fail of a synonym eviction, counted as other after a flush dropped a snooped entry
#include "mln_test.h"

// Each round leaves a load of the snooped line in the older slot of the late-mark queue, held in E3 behind
// a load that waits for the drain of a store it overlaps, and the snoops aimed at the CSR write's shadow
// cycle (+snoop_line=80710000 +snoop_flush=N) take that line while the entry waits. The CSR write then
// flushes the queue. Behind it a load through the odd alias misses and opens an epoch, and its synonym
// probe evicts the line that the load through the even alias has just read, in the first cycle of the
// epoch, before that load's late mark is in place. The fail must be counted as other (event 12), never as
// a snoop (event 8). The small build's sets hold both aliases, so there it must see no fail of either kind.

#define CSR_MLNSPEC     0x7c0
#define EVENT_SNOOP     8
#define EVENT_OTHER     12

#define LEAF_RW         (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D)
#define LEAF_ALL        (LEAF_RW | MLN_PTE_X)
#define PAGE_PA         0x80600000
#define VA_EVEN         0x40000000
#define VA_ODD          0x40001000
#define WAIT_LINE       (MLN_SNOOP_LINE + 0x1000)
#define ROUNDS          32

    .text
    .globl main
main:
    li      t0, EVENT_SNOOP
    csrw    mhpmevent3, t0
    li      t0, EVENT_OTHER
    csrw    mhpmevent4, t0

    // I/O and RAM as gigapages, and one physical page under two virtual pages that differ in bit 12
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

    li      s11, 0
    csrr    s9, mhpmcounter3
    csrr    s10, mhpmcounter4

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
    li      s5, WAIT_LINE
    li      s6, MLN_SNOOP_LINE
    li      s7, 5
1:
    // warm lines, and no epoch open
    ld      t0, 0(s0)
    sd      zero, 8(s6)
    sd      zero, 8(s5)
    fence
    li      t6, 100
    mln_spin t6

    // the overlapping load parks at W, and the load of the snooped line waits in E3 behind it
    sb      s7, 3(s5)
    ld      t1, 0(s5)
    ld      t2, 0(s6)
    li      t6, 60
    mln_spin t6
    csrw    sscratch, zero

    // opening miss through the odd alias, and the hit through the even one
    ld      a0, 0(s1)
    ld      a1, 0(s0)
    beq     a0, a1, 2f
    li      s11, 1
2:
    li      t6, 150
    mln_spin t6

    addi    s0, s0, 64
    addi    s1, s1, 64
    addi    s2, s2, -1
    bnez    s2, 1b
    ecall

back_in_m:
    csrw    satp, zero
    sfence.vma
    csrr    t0, mhpmcounter3
    sub     s9, t0, s9
    csrr    t0, mhpmcounter4
    sub     s10, t0, s10

    // Only the large build reads a policy of 2 back. The policy is put back at once.
    csrr    s4, CSR_MLNSPEC
    csrwi   CSR_MLNSPEC, 2
    csrr    s8, CSR_MLNSPEC
    csrw    CSR_MLNSPEC, s4

    mln_check s11, 0, 1
    mln_check s9, 0, 2
    beqz    s4, speculation_off
    li      t0, 2
    bne     s8, t0, small_build
    beqz    s10, no_fail
    li      a0, 0
    ret

speculation_off:
small_build:
    mln_check s10, 0, 3
    li      a0, 0
    ret

no_fail:
    li      a0, 4
    ret

    .bss
    .balign 4096
pt_root:
    .skip 4096
pt_l1:
    .skip 4096
pt_l0:
    .skip 4096
