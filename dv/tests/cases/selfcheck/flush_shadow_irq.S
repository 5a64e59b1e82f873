// A steady loop of CSR writes with interrupts enabled, so that every write restarts the pipeline. Each
// round arms the delayed raise, which with +irq_flush waits for a predicted shadow cycle, and spins until
// the handler has run. Every interrupt must be taken exactly once and the loop's count must be whole.
#include "mln_test.h"

#define IRQ_LEVEL   0x00200000
#define IRQ_RAISE   0x00200004
#define CAUSE_MEI   (MLN_IRQ | 11)
#define MEIE        (1 << 11)
#define ROUNDS      32

    .text
    .globl main
main:
    la      t0, irq_handler
    csrw    mtvec, t0
    li      t0, MEIE
    csrs    mie, t0
    csrsi   mstatus, 8

    la      s1, irq_count
    li      s2, 0
    li      s4, 0
1:
    li      t0, IRQ_RAISE
    li      t1, 1
    sw      t1, 0(t0)
    addi    s5, s2, 1
2:
    csrw    sscratch, s4
    addi    s4, s4, 1
    ld      t4, 0(s1)
    bne     t4, s5, 2b
    mv      s2, s5
    li      t0, ROUNDS
    bne     s2, t0, 1b

    csrr    t0, sscratch
    addi    t0, t0, 1
    mln_check_reg t0, s4, 1
    ld      t4, 0(s1)
    mln_check t4, ROUNDS, 2
    mln_pass

// Drops the level, waits until the device reads it low and counts
    .balign 4
irq_handler:
    csrw    mscratch, t0
    la      t0, irq_save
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
    la      t1, irq_count
    ld      t2, 0(t1)
    addi    t2, t2, 1
    sd      t2, 0(t1)
    ld      t1, 0(t0)
    ld      t2, 8(t0)
    csrr    t0, mscratch
    mret
irq_wrong:
    mln_fail 0x300

    .data
    .balign 8
irq_count:
    .dword 0
irq_save:
    .dword 0, 0
