// CSR writes right behind an ecall, an mret and an instruction that takes an interrupt, and a CSR write
// that itself takes the interrupt. Each csrrw reads the value the one before it wrote, so a write made in
// the shadow cycle and again when the instruction runs returns its own value, and one behind the mret
// changes what the next one reads.
#include "mln_test.h"
#include "flush_test.h"

#define ROUNDS      8

.macro write_scratch
    addi    s2, s2, 3
    csrrw   a1, sscratch, s2
    add     s4, s4, a1
.endm

.macro behind_ecall pad
    ecall
    .rept \pad
    c.nop
    .endr
    write_scratch
.endm

.macro behind_mret pad
    mret_to 1f
    .rept \pad
    c.nop
    .endr
    csrrw   a1, sscratch, zero
1:
    write_scratch
.endm

// The interrupt is pending while MIE is clear and is taken at the first instruction after csrsi
.macro interrupt_at pad
    interrupt_next
    .rept \pad
    addi    s5, s5, 1
    .endr
    write_scratch
    csrci   mstatus, 8
.endm

    .text
    .globl main
main:
    li      t0, MIE_MSIE
    csrs    mie, t0
    mln_resume MLN_RESUME_SKIP
    csrw    sscratch, zero
    li      s2, 0
    li      s4, 0
    li      s5, 0
    li      s8, ROUNDS
round:
    .irp pad, 0, 1, 2, 3
    behind_ecall \pad
    behind_mret \pad
    interrupt_at \pad
    .endr
    addi    s8, s8, -1
    bnez    s8, round

    li      a0, 0
    ret
