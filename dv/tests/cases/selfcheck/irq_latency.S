// External interrupts raised by the testbench during a cold three-level walk, cold misses, divides and wfi
#include "mln_test.h"

#define IRQ_LEVEL   0x00200000
#define IRQ_RAISE   0x00200004
#define CAUSE_MEI   (MLN_IRQ | 11)
#define MEIE        (1 << 11)
#define MPRV        (1 << 17)
#define MPP         (3 << 11)

#define VA        0x40000000
#define DATA_PA   0x80800000
#define CHASE_PA  0x80900000

// The testbench raises the machine external interrupt this many cycles after the write
.macro raise_in cycles
    li      t0, IRQ_RAISE
    li      t1, \cycles
    sw      t1, 0(t0)
.endm

.macro expect_irqs count, code
    la      t0, irq_frame
    ld      t1, 16(t0)
    mln_check t1, \count, \code
.endm

    .text
    .globl main
main:
    la      t0, irq_handler
    csrw    mtvec, t0
    li      t0, MEIE
    csrs    mie, t0

    // data of the walk and a pointer chase over four pages
    li      s0, DATA_PA
    li      t1, 0x600d
    sd      t1, 0(s0)
    li      s1, CHASE_PA
    li      t2, 0x1000
    mv      t0, s1
    li      t3, 3
1:
    add     t1, t0, t2
    sd      t1, 0(t0)
    mv      t0, t1
    addi    t3, t3, -1
    bnez    t3, 1b
    li      t1, 0x5afe
    sd      t1, 0(t0)

    // three levels for one user page
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    mln_set_pte pt_l0, 0, s0, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_U | MLN_PTE_A | MLN_PTE_D
    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, 8 << 60
    or      t0, t0, t1
    csrw    satp, t0
    sfence.vma
    csrsi   mstatus, 8

    // a load that walks three cold levels, translated as U-mode through MPRV
    li      t0, MPP
    csrc    mstatus, t0
    mln_cold_caches
    raise_in 40
    li      t0, MPRV
    csrs    mstatus, t0
    li      a1, VA
    ld      a0, 0(a1)
    li      t0, MPRV
    csrc    mstatus, t0
    mln_check a0, 0x600d, 1
    expect_irqs 1, 2

    // four dependent cold misses
    mln_cold_caches
    raise_in 100
    ld      a0, 0(s1)
    ld      a0, 0(a0)
    ld      a0, 0(a0)
    ld      a0, 0(a0)
    mln_check a0, 0x5afe, 3
    expect_irqs 2, 4

    // a chain of divides
    li      a0, -1
    li      a2, 3
    raise_in 60
    .rept 24
    divu    a0, a0, a2
    .endr
    mln_check a0, 0x3e49ec4, 5
    expect_irqs 3, 6

    // wfi with the interrupt enabled
    raise_in 200
    wfi
    expect_irqs 4, 7
    mln_pass

    // Saves t0 to t2, drops the level and waits until the device reads it low
    .balign 4
irq_handler:
    csrw    mscratch, t0
    la      t0, irq_frame
    sd      t1, 0(t0)
    sd      t2, 8(t0)
    csrr    t1, mcause
    li      t2, CAUSE_MEI
    bne     t1, t2, irq_wrong
    li      t1, IRQ_LEVEL
    sw      zero, 0(t1)
1:
    lw      t2, 0(t1)
    bnez    t2, 1b
    ld      t1, 16(t0)
    addi    t1, t1, 1
    sd      t1, 16(t0)
    ld      t1, 0(t0)
    ld      t2, 8(t0)
    csrr    t0, mscratch
    mret
irq_wrong:
    mln_fail 0x300

    .data
    .balign 8
irq_frame:
    .dword 0, 0, 0

    .bss
    .balign 4096
pt_root:
    .skip 4096
pt_l1:
    .skip 4096
pt_l0:
    .skip 4096
