// A steady loop of csrrw to sscratch with interrupts enabled, where each csrrw reads the value the one before
// it wrote. Each round arms the delayed raise, which with +irq_flush waits for a predicted shadow cycle, so
// that some interrupts are taken while a csrrw is on its way to W and it reaches W dead in the shadow
// cycle. A write made there and again when the csrrw runs reads back its own value, and a lost write
// breaks the chain. Every interrupt must be taken exactly once. The ecall, mret and csrsi that the older
// version flushed with all meet an empty pipeline, since a CSR instruction issues alone.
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
    csrw    sscratch, zero
    csrsi   mstatus, 8

    la      s1, irq_count
    li      s2, 0
    li      s4, 0
    li      s6, 0
1:
    li      t0, IRQ_RAISE
    li      t1, 1
    sw      t1, 0(t0)
    addi    s5, s2, 1
2:
    addi    s3, s4, 7
    csrrw   a1, sscratch, s3
    bne     a1, s4, chain_broken
    mv      s4, s3
    addi    s6, s6, 1
    ld      t4, 0(s1)
    bne     t4, s5, 2b
    mv      s2, s5
    li      t0, ROUNDS
    bne     s2, t0, 1b

    csrr    t0, sscratch
    mln_check_reg t0, s4, 1
    li      t1, 7
    mul     t1, t1, s6
    mln_check_reg t0, t1, 2
    ld      t4, 0(s1)
    mln_check t4, ROUNDS, 3
    mln_pass

chain_broken:
    mln_fail 4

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
