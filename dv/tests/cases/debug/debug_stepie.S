// A machine software interrupt stays pending while two instructions are stepped with dcsr.stepie clear,
// one of them the csrsi that enables it; with stepie set the next step takes it and halts at the handler
#include "mln_test.h"
#include "debug_test.h"

#define MSIE (1 << 3)
#define MSI_CAUSE 0x8000000000000003

    .text
    .option norvc
    .globl main
main:
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 1
    dbg_wait_halts_reg s6

    // pending and enabled in mie, masked by mstatus.MIE
    li      t0, MSIE
    csrs    mie, t0
    li      t0, MLN_CLINT_MSIP
    li      t1, 1
    sw      t1, 0(t0)
    fence

    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_GPR, 12
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEPIE
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_MCAUSE
    dbg_action DBG_READ_CSR, CSR_MEPC
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STEP | DCSR_STEPIE | DCSR_EBREAKM
    dbg_action DBG_RESUME, 0
    li      a2, 0
    ebreak
step_enable:
    csrsi   mstatus, 8
step_masked:
    addi    a2, a2, 1
step_taken:
    addi    a2, a2, 1
    li      s6, 5
    dbg_wait_halts_reg s6

    // the handler ran once, after the last halt, and returned to step_taken
    mln_check a2, 2, 1
    la      t0, mln_trap_frame
    ld      t1, MLN_TF_COUNT(t0)
    mln_check t1, 1, 2
    csrci   mstatus, 8

    dbg_expect_label step_masked, 3
    dbg_expect_dcsr CAUSE_STEP, 3, 4
    dbg_expect_label step_taken, 5
    dbg_expect 1, 6
    dbg_expect_label mln_trap_entry, 7
    dbg_expect_dcsr CAUSE_STEP, 3, 8
    dbg_expect MSI_CAUSE, 9
    dbg_expect_label step_taken, 10
    dbg_expect_no_results 11
    mln_pass
