// Single steps over a load and an FP load that miss, which must each run without a checkpoint and advance dpc by one
#include "mln_test.h"
#include "debug_test.h"

.macro step_script
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0

    // first halt: let ebreak in M-mode enter debug mode
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 1
    dbg_wait_halts_reg s6

    // a load of a cold line, stepped from the ebreak in front of it
    step_script
    la      s5, cold_lines
    li      a2, 0
    .option push
    .option norvc
    ebreak
step_load:
    ld      a2, 0(s5)
step_load_after:
    nop
    .option pop
    li      s6, 3
    dbg_wait_halts_reg s6
    li      t0, 0x1122334455667788
    mln_check_reg a2, t0, 1
    dbg_expect_label step_load_after, 2
    dbg_expect_dcsr CAUSE_STEP, 3, 3

    // an FP load of another cold line, the same way; the debug programs are built without D
    step_script
    .option push
    .option arch, +d
    .option norvc
    fmv.d.x f1, zero
    ebreak
step_fp_load:
    fld     f1, 64(s5)
step_fp_load_after:
    nop
    li      s6, 5
    dbg_wait_halts_reg s6
    fmv.x.d a3, f1
    .option pop
    li      t0, 0x400921fb54442d18
    mln_check_reg a3, t0, 4
    dbg_expect_label step_fp_load_after, 5
    dbg_expect_dcsr CAUSE_STEP, 3, 6
    dbg_expect_no_results 7
    mln_pass

    .data
    .balign 64
cold_lines:
    .dword 0x1122334455667788
    .balign 64
    .dword 0x400921fb54442d18
