// Halt requests raised 0 to 12 cycles after the first replayed record of a cold miss's dependent chain,
// so that the halt meets re-execution. With speculation off the request counts from the write instead.
// Each round checks dcsr, dpc and the chain against a second pass.
#include "mln_test.h"
#include "debug_test.h"

#define CSR_MLNSPEC 0x7c0

// The chain on a2, with independent work between its links
.macro chain
    add     a3, a2, a2
    addi    s9, s9, 1
    xor     a3, a3, a2
    slli    a4, a3, 5
    addi    s9, s9, 3
    sub     a4, a4, a2
    mul     a5, a4, a3
    addi    s9, s9, -2
    add     a5, a5, a4
    srli    a6, a5, 7
    or      a6, a6, a3
    add     a7, a6, a5
.endm

    .text
    .globl main
main:
    csrr    s8, CSR_MLNSPEC
    la      s3, delays
    la      s5, lines
    li      s6, 0

round:
    lw      s4, 0(s3)
    bltz    s4, done
    addi    s6, s6, 1
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_RESUME, 0
    li      t6, DBG_SCRIPT
    beqz    s8, 1f
    slli    t5, s4, 8
    ori     t5, t5, DBG_ON_REPLAY
    sw      t5, DBG_HALT_ON(t6)
    j       window_start
1:
    sw      s4, DBG_HALT_AFTER(t6)

window_start:
    ld      a2, 0(s5)
    chain
    dbg_wait_halts_reg s6
window_end:
    mv      s10, a7

    dbg_expect_dcsr CAUSE_HALTREQ, 3, 1
    dbg_result t0
    la      t1, window_start
    bltu    t0, t1, bad_dpc
    la      t1, window_end
    bgeu    t0, t1, bad_dpc

    // the same chain on the warm line
    ld      a2, 0(s5)
    chain
    mln_check_reg s10, a7, 3
    addi    s3, s3, 4
    addi    s5, s5, 64
    j       round

done:
    dbg_expect_no_results 4
    mln_pass

bad_dpc:
    mln_fail 2

    .data
    .balign 4
delays:
    .word 0, 1, 2, 3, 4, 5, 6, 8, 10, 12, -1

    .balign 64
lines:
    mln_cold_lines 12, 2213
