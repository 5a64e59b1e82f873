// dcsr.stopcount: mcycle and minstret hold still in debug mode while it is set and count while it is clear
#include "mln_test.h"
#include "debug_test.h"

#define WAIT_CYCLES 400

    .text
    .globl main
main:
    csrw    mcountinhibit, zero
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STOPCOUNT
    dbg_action DBG_READ_CSR, CSR_MCYCLE
    dbg_action DBG_READ_CSR, CSR_MINSTRET
    dbg_action DBG_WAIT, WAIT_CYCLES
    dbg_action DBG_READ_CSR, CSR_MCYCLE
    dbg_action DBG_READ_CSR, CSR_MINSTRET
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STOPCOUNT
    dbg_action DBG_READ_CSR, CSR_MCYCLE
    dbg_action DBG_READ_CSR, CSR_MINSTRET
    dbg_action DBG_WAIT, WAIT_CYCLES
    dbg_action DBG_READ_CSR, CSR_MCYCLE
    dbg_action DBG_READ_CSR, CSR_MINSTRET
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 1
    dbg_wait_halts_reg s6

    // stopped: both counters read the same twice
    dbg_result s2
    dbg_result s3
    dbg_expect_reg s2, 1
    dbg_expect_reg s3, 2

    // running: the wait shows in mcycle, the program-buffer runs in minstret
    dbg_result s2
    dbg_result s3
    dbg_result t0
    sub     t0, t0, s2
    sltiu   t0, t0, WAIT_CYCLES
    mln_check t0, 0, 3
    dbg_result t0
    sub     t0, t0, s3
    sltiu   t0, t0, 3
    mln_check t0, 0, 4
    dbg_expect_no_results 5
    mln_pass
