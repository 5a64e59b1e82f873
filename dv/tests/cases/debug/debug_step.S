// Single steps through a loop, a load that faults and an ecall, entered from an ebreak with dcsr.ebreakm set
#include "mln_test.h"
#include "debug_test.h"

#define LOOP_STEPS 10

    .text
    .globl main
main:
    // first halt: let ebreak in M-mode enter debug mode
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 1
    dbg_wait_halts_reg s6

    // ebreak halt: step from the instruction after it, then one halt per step
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    .rept LOOP_STEPS - 1
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_RESUME, 0
    .endr
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0

    .option push
    .option norvc
    li      a1, 0
brk_loop:
    ebreak
step_li:
    li      a0, 3
step_1:
    addi    a1, a1, 5
step_2:
    addi    a0, a0, -1
step_3:
    bnez    a0, step_1
step_after:
    nop
    .option pop
    li      s6, 2 + LOOP_STEPS
    dbg_wait_halts_reg s6
    mln_check a1, 15, 1

    dbg_expect_dcsr CAUSE_EBREAK, 3, 2
    dbg_expect_label brk_loop, 3
    la      s2, step_pcs
    li      s3, LOOP_STEPS
1:
    ld      t0, 0(s2)
    dbg_expect_reg t0, 4
    dbg_expect_dcsr CAUSE_STEP, 3, 5
    addi    s2, s2, 8
    addi    s3, s3, -1
    bnez    s3, 1b

    // a load that faults: the trap is taken and the hart halts at the handler
    mln_resume MLN_RESUME_SKIP
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_MCAUSE
    dbg_action DBG_READ_CSR, CSR_MEPC
    dbg_action DBG_READ_CSR, CSR_MTVAL
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    li      s8, MLN_ERROR_ADDR
    li      a2, 0x77
    .option push
    .option norvc
    ebreak
fault_load:
    ld      a2, 0(s8)
    .option pop
    li      s6, 2 + LOOP_STEPS + 2
    dbg_wait_halts_reg s6
    mln_check a2, 0x77, 6
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 1, 7
    dbg_expect_label mln_trap_entry, 8
    dbg_expect_dcsr CAUSE_STEP, 3, 9
    dbg_expect MLN_CAUSE_LOAD_ACCESS, 10
    dbg_expect_label fault_load, 11
    dbg_expect MLN_ERROR_ADDR, 12

    // an ecall, the same way
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_MCAUSE
    dbg_action DBG_READ_CSR, CSR_MEPC
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    .option push
    .option norvc
    ebreak
step_ecall:
    ecall
    .option pop
    li      s6, 2 + LOOP_STEPS + 4
    dbg_wait_halts_reg s6
    mln_expect_trap MLN_CAUSE_ECALL_M, 2, 13
    dbg_expect_label mln_trap_entry, 14
    dbg_expect_dcsr CAUSE_STEP, 3, 15
    dbg_expect MLN_CAUSE_ECALL_M, 16
    dbg_expect_label step_ecall, 17
    dbg_expect_no_results 18
    mln_pass

    .data
    .balign 8
step_pcs:
    .dword step_1, step_2, step_3, step_1, step_2, step_3, step_1, step_2, step_3, step_after
