// Halt requests raised 0 to 300 cycles into cold misses with dependent work, each checked through dcsr,
// dpc and a second pass over the same lines
#include "mln_test.h"
#include "debug_test.h"

#define ROUND_BYTES 256

    .text
    .globl main
main:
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
    dbg_halt_after_reg s4

    // three cold lines, two of them on one chain
window_start:
    ld      a2, 0(s5)
    add     a3, a2, a2
    ld      a4, 64(s5)
    xor     a3, a3, a4
    ld      a5, 128(s5)
    add     a3, a3, a5
    slli    a6, a3, 3
    sub     a6, a6, a2
    mul     a7, a6, a4
    add     a7, a7, a5
    .rept 16
    addi    s7, s7, 1
    .endr
    dbg_wait_halts_reg s6
window_end:

    // dcsr.cause is a halt request from M-mode, and dpc lies in the window
    dbg_expect_dcsr CAUSE_HALTREQ, 3, 1
    dbg_result t0
    la      t1, window_start
    bltu    t0, t1, bad_dpc
    la      t1, window_end
    bgeu    t0, t1, bad_dpc

    // the same lines again, now warm
    ld      t0, 0(s5)
    add     t1, t0, t0
    ld      t2, 64(s5)
    xor     t1, t1, t2
    ld      t3, 128(s5)
    add     t1, t1, t3
    mln_check_reg a3, t1, 3
    slli    t1, t1, 3
    sub     t1, t1, t0
    mul     t1, t1, t2
    add     t1, t1, t3
    mln_check_reg a7, t1, 4

    addi    s3, s3, 4
    addi    s5, s5, ROUND_BYTES
    j       round

done:
    dbg_expect_no_results 5
    mln_pass

bad_dpc:
    mln_fail 2

    .data
    .balign 4
delays:
    .word 0, 1, 2, 3, 5, 8, 12, 17, 24, 32, 45, 60, 80, 100, 130, 160, 190, 210, 240, 280, 330, -1

    .balign 64
lines:
    mln_cold_lines 96, 4711
