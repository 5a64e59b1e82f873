// Review S7: single steps over a load that misses, an fld that misses and a load whose line the debug
// module snoops out while the hart is halted before the step. Every step must run exactly its one
// instruction, so dpc moves to the next label each time and the loaded values arrive.
#include "mln_test.h"
#include "debug_test.h"

    .option arch, +d

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    la      s0, cold_int
    la      s1, cold_fp
    la      s2, warm

    // warm the third line, which the module snoops before its step
    ld      t0, 0(s2)
    li      a0, 0
    li      a2, 0
    fmv.d.x f1, zero

    // first halt: let ebreak in M-mode enter debug mode
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 1
    dbg_wait_halts_reg s6

    // ebreak halt, then one halt per step
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action_reg DBG_SNOOP, 0, s2
    dbg_action DBG_WAIT, 200
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_GPR, 10
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0

    .option push
    .option norvc
    ebreak
step_load:
    ld      a0, 0(s0)
step_fp_load:
    fld     f1, 0(s1)
step_snooped_load:
    ld      a2, 8(s2)
step_after:
    nop
    .option pop
    li      s6, 5
    dbg_wait_halts_reg s6

    dbg_expect_label step_fp_load, 1
    dbg_expect_dcsr CAUSE_STEP, 3, 2
    dbg_expect_label step_snooped_load, 3
    dbg_expect_dcsr CAUSE_STEP, 3, 4
    dbg_expect_label step_after, 5
    dbg_expect_dcsr CAUSE_STEP, 3, 6
    // a0 as the module read it after the last step
    dbg_expect 0x1234567, 7
    dbg_expect_no_results 8

    mln_check a0, 0x1234567, 9
    mln_check a2, 0x89abcdef, 10
    fmv.x.d t0, f1
    li      t1, 0x400921fb54442d18
    mln_check_reg t0, t1, 11
    mln_pass

    .data
    .balign 64
cold_int:
    .dword 0x1234567
    .balign 64
cold_fp:
    .dword 0x400921fb54442d18
    .balign 64
warm:
    .dword 0
    .dword 0x89abcdef
