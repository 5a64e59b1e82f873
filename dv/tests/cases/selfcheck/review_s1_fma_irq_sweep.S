// Review S1: the machine external interrupt is raised at a swept delay into a chain of dependent
// fmadd.d, so that W takes it at an fmadd.d in many of the rounds. Every round must end with the value
// of a first pass without interrupts, which a result written for the interrupted fmadd.d would change.
#include "mln_test.h"

#define IRQ_LEVEL   0x00200000
#define IRQ_RAISE   0x00200004
#define CAUSE_MEI   (MLN_IRQ | 11)
#define MEIE        (1 << 11)
#define ROUNDS      64
#define CHAIN       48

    .option arch, +d

.macro chain
    .rept CHAIN / 2
    fmadd.d f1, f1, f2, f3
    fmadd.d f1, f1, f2, f4
    .endr
.endm

.macro start_values
    fmv.d.x f1, s4
    fmv.d.x f2, s5
    fmv.d.x f3, s6
    fmv.d.x f4, s7
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    la      t0, irq_handler
    csrw    mtvec, t0
    li      t0, MEIE
    csrs    mie, t0
    li      s4, 0x3ff0000000000000
    li      s5, 0x3ff0400000000000
    li      s6, 0x3fb999999999999a
    li      s7, 0xbfa999999999999a

    // reference pass with interrupts closed
    start_values
    chain
    fmv.x.d s2, f1

    // interrupted passes, the raise 4 to 4 * ROUNDS + 3 cycles after the write is answered
    csrsi   mstatus, 8
    li      s3, 0
1:
    start_values
    li      t0, IRQ_RAISE
    slli    t1, s3, 2
    addi    t1, t1, 4
    sw      t1, 0(t0)
    chain
    // the raise may come after the chain, so wait for it
    la      t2, irq_frame
2:
    ld      t1, 16(t2)
    addi    t3, s3, 1
    bltu    t1, t3, 2b
    fmv.x.d t1, f1
    bne     t1, s2, wrong_value
    addi    s3, s3, 1
    li      t0, ROUNDS
    bltu    s3, t0, 1b
    csrci   mstatus, 8

    li      a0, 0
    ret

wrong_value:
    mln_fail 1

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
    .skip 24
