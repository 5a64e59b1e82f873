// External interrupts raised after a delay swept by one cycle a round, so that W takes one while amoadd.d,
// lr.d or sc.d waits in E3 as the oldest op. Every round must add exactly one to the AMO word and one to
// the LR/SC word, and take its interrupt once.
#include "mln_test.h"

#define IRQ_LEVEL   0x00200000
#define IRQ_RAISE   0x00200004
#define CAUSE_MEI   (MLN_IRQ | 11)
#define MEIE        (1 << 11)
#define ROUNDS      64

    .text
    .globl main
main:
    la      t0, irq_handler
    csrw    mtvec, t0
    li      t0, MEIE
    csrs    mie, t0
    csrsi   mstatus, 8

    la      s1, amo_word
    la      s3, lrsc_word
    la      s5, irq_count
    li      s2, 1
    li      s4, 0
round:
    addi    s4, s4, 1
    li      t0, IRQ_RAISE
    sw      s4, 0(t0)
    amoadd.d t3, s2, (s1)
1:
    lr.d    t1, (s3)
    addi    t1, t1, 1
    sc.d    t2, t1, (s3)
    bnez    t2, 1b
2:
    ld      t4, 0(s5)
    bne     t4, s4, 2b

    // each word exactly once more
    ld      t0, 0(s1)
    mln_check_reg t0, s4, 1
    addi    t3, t3, 1
    mln_check_reg t3, s4, 2
    ld      t0, 0(s3)
    mln_check_reg t0, s4, 3
    li      t0, ROUNDS
    bne     s4, t0, round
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
    .balign 64
amo_word:
    .dword 0
    .balign 64
lrsc_word:
    .dword 0
    .balign 8
irq_count:
    .dword 0
irq_save:
    .dword 0, 0
