// Issue distance of an fmadd.d on the result of the one before, through each of its three operands
#include "mln_test.h"

#define SHORT_LINKS 256
#define LONG_LINKS  1280

.macro load_d freg, value
    li      a1, \value
    fmv.d.x \freg, a1
.endm

// Every link adds 0.5 to f0 (f1 is 1.0 and f2 is 0.5), with f0 in the operand given
.macro chain name, links, operand
    .balign 64
\name:
    .rept \links
    .if \operand == 1
    fmadd.d f0, f0, f1, f2
    .elseif \operand == 2
    fmadd.d f0, f1, f0, f2
    .else
    fmadd.d f0, f1, f2, f0
    .endif
    .endr
    ret
.endm

// s8 to s11 take counter values and are never read again
.macro time_chain name
    csrr    s8, mcycle
    csrr    s9, minstret
    call    \name
    csrr    s10, mcycle
    csrr    s11, minstret
.endm

    .text
    .globl main
main:
    addi    sp, sp, -16
    sd      ra, 0(sp)
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    fmv.d.x f0, zero
    load_d  f1, 0x3ff0000000000000
    load_d  f2, 0x3fe0000000000000

    // Every chain runs once to bring its lines into the I-cache
    call    short_rs1
    call    long_rs1
    call    short_rs2
    call    long_rs2
    call    short_rs3
    call    long_rs3

    // The counter reads and the call around each chain are the same, so they cancel when the short chain
    // is taken from the long one
    time_chain short_rs1
    time_chain long_rs1
    time_chain short_rs2
    time_chain long_rs2
    time_chain short_rs3
    time_chain long_rs3

    // Each chain ran twice: 6 * (SHORT_LINKS + LONG_LINKS) links of 0.5 give 4608
    fmv.x.d a0, f0
    li      a1, 0x40b2000000000000
    mln_check_reg a0, a1, 1
    frflags a0
    mln_check a0, 0, 2
    ld      ra, 0(sp)
    addi    sp, sp, 16
    li      a0, 0
    ret

    chain short_rs1, SHORT_LINKS, 1
    chain long_rs1, LONG_LINKS, 1
    chain short_rs2, SHORT_LINKS, 2
    chain long_rs2, LONG_LINKS, 2
    chain short_rs3, SHORT_LINKS, 3
    chain long_rs3, LONG_LINKS, 3
