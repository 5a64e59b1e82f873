// ebreak in M, S and U: a breakpoint exception while dcsr.ebreakm, ebreaks and ebreaku are clear, and an
// entry into debug mode with cause 1 and the mode in dcsr.prv while the bit of that mode is set
#include "mln_test.h"
#include "debug_test.h"

    .text
    .globl main
main:
    // reset values: debugver 4, every ebreak bit clear, mprven clear
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 1
    dbg_wait_halts_reg s6
    dbg_expect_dcsr CAUSE_HALTREQ, 3, 1
    srli    t0, t4, DCSR_DEBUGVER_SHIFT
    andi    t0, t0, 15
    mln_check t0, 4, 2
    li      t1, DCSR_EBREAKM | DCSR_EBREAKS | DCSR_EBREAKU | DCSR_STEP
    and     t0, t4, t1
    mln_check t0, 0, 3
    andi    t0, t4, DCSR_MPRVEN
    mln_check t0, 0, 4

    // ebreak in M-mode with ebreakm clear traps
    mln_resume MLN_RESUME_SKIP
    .option push
    .option norvc
m_trap:
    ebreak
    .option pop
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 1, 5
    la      t0, m_trap
    mln_expect_tval t0, 6

    // ebreakm set: the 32-bit and the compressed ebreak halt at their own address and touch no trap CSR
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 2
    dbg_wait_halts_reg s6
    csrw    mepc, zero
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 2
    dbg_action DBG_RESUME, 0
    .option push
    .option norvc
m_halt:
    ebreak
    .option pop
m_halt_compressed:
    c.ebreak
    li      s6, 4
    dbg_wait_halts_reg s6
    dbg_expect_dcsr CAUSE_EBREAK, 3, 7
    dbg_expect_label m_halt, 8
    dbg_expect_dcsr CAUSE_EBREAK, 3, 9
    dbg_expect_label m_halt_compressed, 10
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 1, 11
    csrr    t0, mepc
    mln_check t0, 0, 12

    // only ebreaks: S-mode halts and resumes in S-mode, U-mode still traps
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKS
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 5
    dbg_wait_halts_reg s6
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action DBG_RESUME, 0
    mln_resume_in_m s_back
    enter_mode 1, s_code
s_code:
    .option push
    .option norvc
s_halt:
    ebreak
    .option pop
    ecall
s_back:
    mln_expect_trap MLN_CAUSE_ECALL_S, 2, 13
    dbg_expect_dcsr CAUSE_EBREAK, 1, 14
    dbg_expect_label s_halt, 15
    mln_resume_in_m u_trap_back
    enter_mode 0, u_trap_code
u_trap_code:
    .option push
    .option norvc
u_trap:
    ebreak
    .option pop
u_trap_back:
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 3, 16
    la      t0, u_trap
    mln_expect_tval t0, 17

    // only ebreaku: U-mode halts and resumes in U-mode
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_EBREAKS
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKU
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 7
    dbg_wait_halts_reg s6
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action DBG_RESUME, 0
    mln_resume_in_m u_back
    enter_mode 0, u_code
u_code:
    .option push
    .option norvc
u_halt:
    ebreak
    .option pop
    ecall
u_back:
    mln_expect_trap MLN_CAUSE_ECALL_U, 4, 18
    dbg_expect_dcsr CAUSE_EBREAK, 0, 19
    dbg_expect_label u_halt, 20
    dbg_count t0, DBG_HALTS
    mln_check t0, 8, 21
    dbg_expect_no_results 22
    mln_pass
