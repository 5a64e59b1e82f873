// External interrupts raised at a sweep of delays while missing loads and their dependent chains defer
// and replay, so that some arrive during re-execution. The results must match a second pass without
// interrupts, and every interrupt must be taken once.
#include "mln_test.h"

#define IRQ_LEVEL   0x00200000
#define IRQ_RAISE   0x00200004
#define CAUSE_MEI   (MLN_IRQ | 11)
#define MEIE        (1 << 11)
#define ROUNDS      40

// A missing load, a chain that defers behind it and independent work; sums in s3 and s4
.macro body
    ld      t0, 0(s0)
    add     t1, t0, s2
    .rept 12
    add     t1, t1, t0
    xor     t2, t1, s2
    .endr
    add     s3, s3, t1
    addi    s4, s4, 3
    addi    s5, s5, 5
    add     s4, s4, t2
.endm

    .text
    .globl main
main:
    la      t0, irq_handler
    csrw    mtvec, t0
    li      t0, MEIE
    csrs    mie, t0
    csrsi   mstatus, 8

    // first pass: each round raises the interrupt 100 to 295 cycles ahead, then waits until it was taken
    la      s0, cold
    li      s2, 0
    li      s3, 0
    li      s4, 0
    li      s5, 0
    li      s6, 100
1:
    li      t0, IRQ_RAISE
    sw      s6, 0(t0)
    body
    la      t3, irq_frame
2:
    ld      t4, 16(t3)
    addi    t5, s2, 1
    bne     t4, t5, 2b
    addi    s0, s0, 64
    addi    s6, s6, 5
    addi    s2, s2, 1
    li      t0, ROUNDS
    bne     s2, t0, 1b
    mv      s7, s3
    mv      s8, s4

    // second pass over the same lines, without interrupts
    csrci   mstatus, 8
    la      s0, cold
    li      s2, 0
    li      s3, 0
    li      s4, 0
3:
    body
    addi    s0, s0, 64
    addi    s2, s2, 1
    li      t0, ROUNDS
    bne     s2, t0, 3b

    mln_check_reg s3, s7, 1
    mln_check_reg s4, s8, 2
    la      t3, irq_frame
    ld      t4, 16(t3)
    mln_check t4, ROUNDS, 3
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
    .balign 64
cold:
    mln_cold_lines ROUNDS, 13
