// icount: a count of 3 in M-mode halts (action 1) before the fourth instruction after the resume, a cold
// miss among the three included; a count of 2 in U-mode traps (action 0) before the third U-mode
// instruction
#include "mln_test.h"
#include "debug_test.h"

    .text
    .option norvc
    .globl main
main:
    // the first trigger that offers icount
    li      s2, 0
1:
    csrw    CSR_TSELECT, s2
    csrr    t0, CSR_TINFO
    andi    t0, t0, 1 << 3
    bnez    t0, 2f
    addi    s2, s2, 1
    li      t0, 4
    bne     s2, t0, 1b
    mln_fail 1
2:
    la      s4, lines

    // let ebreak halt, then count 3 from the instruction after it
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 1
    dbg_wait_halts_reg s6
    dbg_action_reg DBG_WRITE_CSR, CSR_TSELECT, s2
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, IC_TYPE | TDATA1_DMODE | IC_M | (3 << IC_COUNT_SHIFT) | IC_ACTION_DEBUG
    dbg_action_imm DBG_WRITE_CSR, CSR_TCONTROL, TCONTROL_MTE
    dbg_action DBG_READ_CSR, CSR_TDATA1
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_TDATA1
    dbg_action DBG_READ_GPR, 12
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action DBG_RESUME, 0
    li      a2, 0
    ebreak
    addi    a2, a2, 1
    ld      a3, 0(s4)
    addi    a2, a2, 1
m_stop:
    addi    a2, a2, 1
    li      s6, 3
    dbg_wait_halts_reg s6
    mln_check a2, 3, 2

    dbg_result t0
    li      t1, IC_TYPE | TDATA1_DMODE | IC_M | (3 << IC_COUNT_SHIFT) | IC_ACTION_DEBUG
    mln_check_reg t0, t1, 3
    dbg_expect_dcsr CAUSE_TRIGGER, 3, 4
    dbg_expect_label m_stop, 5
    // count has reached 0 and hit is set
    dbg_result t0
    slli    t1, t0, 64 - IC_COUNT_SHIFT - 14
    srli    t1, t1, 64 - 14
    mln_check t1, 0, 6
    li      t1, IC_HIT
    and     t0, t0, t1
    mln_check_reg t0, t1, 7
    dbg_expect 2, 8

    // action 0 in U-mode, written from M-mode, with another cold miss counted
    li      a2, 0
    li      t0, IC_TYPE | IC_U | (2 << IC_COUNT_SHIFT)
    csrw    CSR_TDATA1, t0
    mln_resume_in_m u_back
    enter_mode 0, u_code
u_code:
    ld      a3, 64(s4)
    addi    a2, a2, 1
u_stop:
    addi    a2, a2, 1
    ecall
u_back:
    csrw    CSR_TDATA1, zero
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 1, 9
    la      t0, mln_trap_frame
    ld      t0, MLN_TF_EPC(t0)
    la      t1, u_stop
    mln_check_reg t0, t1, 10
    mln_check a2, 1, 11
    dbg_expect_no_results 12
    mln_pass

    .data
    .balign 64
lines:
    mln_cold_lines 2, 3571
