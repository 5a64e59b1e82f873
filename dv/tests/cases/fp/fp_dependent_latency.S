// Issue distance of an fmadd.d on the result of the one before, timed with mcycle over a short and a long chain
#include "mln_test.h"

#define SHORT_LINKS 256
#define LONG_LINKS  1280

.macro load_d freg, value
    li      a1, \value
    fmv.d.x \freg, a1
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

    // Both chains run once to bring their lines into the I-cache
    call    short_chain
    call    long_chain

    // The counter reads and the call around each chain are the same, so they cancel when the short
    // chain is taken from the long one. s8 to s11 take counter values and are never read again.
    csrr    s8, mcycle
    csrr    s9, minstret
    call    short_chain
    csrr    s10, mcycle
    csrr    s11, minstret

    csrr    s8, mcycle
    csrr    s9, minstret
    call    long_chain
    csrr    s10, mcycle
    csrr    s11, minstret

    // Each chain runs twice, so 2 * (SHORT_LINKS + LONG_LINKS) links of +0.5 give 1536
    fmv.x.d a0, f0
    li      a1, 0x4098000000000000
    mln_check_reg a0, a1, 1
    frflags a0
    mln_check a0, 0, 2
    ld      ra, 0(sp)
    addi    sp, sp, 16
    li      a0, 0
    ret

    .balign 64
short_chain:
    .rept SHORT_LINKS
    fmadd.d f0, f0, f1, f2
    .endr
    ret

    .balign 64
long_chain:
    .rept LONG_LINKS
    fmadd.d f0, f0, f1, f2
    .endr
    ret
