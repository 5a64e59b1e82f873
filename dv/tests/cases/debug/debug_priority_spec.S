// Debug entries whose causes meet on one instruction, each checked against the priority of dcsr.cause
#include "mln_test.h"
#include "debug_test.h"

#define DEBUG_EXECUTE_M (MC6_TYPE | TDATA1_DMODE | MC6_ACTION_DEBUG | MC6_EXECUTE | MC6_M)

// The request is raised while the hart sits in debug mode, where it is ignored, so it is pending when the
// resume reaches the instruction at dpc. HALT_AFTER counts from the write, so the ebreak that enters the
// halt must come well inside REQUEST_DELAY, and the halt waits past it.
#define REQUEST_DELAY   3000
#define HALTED_WAIT     5000

// The RISC-V Debug Specification ranks the halt request above the trigger in its table of dcsr.cause
// priorities, and for older versions lets it sit lower, so a request that meets a trigger or ebreak may
// give either cause. Trigger over ebreak over step is fixed.
.macro expect_either first, second, label, code
    dbg_result t4
    srli    t5, t4, DCSR_CAUSE_SHIFT
    andi    s7, t5, 7
    li      t6, \first
    beq     s7, t6, .Lcause_ok\@
    li      t6, \second
    beq     s7, t6, .Lcause_ok\@
    li      a0, \code
    j       mln_fail_exit
.Lcause_ok\@:
    dbg_expect_label \label, \code + 1
.endm

.macro expect_cause cause, label, code
    dbg_expect_dcsr \cause, 3, \code
    dbg_expect_label \label, \code + 1
.endm

.macro read_entry
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
.endm

// Execute trigger 2 on the address in reg, halting before the instruction runs
.macro arm_trigger reg
    dbg_action_imm DBG_WRITE_CSR, CSR_TSELECT, 2
    dbg_action_reg DBG_WRITE_CSR, CSR_TDATA2, \reg
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, DEBUG_EXECUTE_M
    dbg_action_imm DBG_WRITE_CSR, CSR_TCONTROL, TCONTROL_MTE
.endm

.macro disarm_trigger
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
.endm

// Report which cause won, from s7, on the UART
.macro report_winner loser_cause, text_won, text_lost
    li      t0, \loser_cause
    beq     s7, t0, .Lreport_lost\@
    mln_puts \text_won
    j       .Lreport_done\@
.Lreport_lost\@:
    mln_puts \text_lost
.Lreport_done\@:
.endm

    .text
    .option norvc
    .globl main
main:
    li      s3, 0
    li      s4, 0
    li      s5, 0

    // ebreakm on for the whole program
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 1
    dbg_wait_halts_reg s6

    // Halt request and ebreak. Either cause may win, and the ebreak must still be taken after a
    // request that won.
    read_entry
    dbg_action DBG_WAIT, HALTED_WAIT
    dbg_action DBG_RESUME, 0
    read_entry
    dbg_action DBG_RESUME, 0
    read_entry
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action DBG_RESUME, 0
    dbg_halt_after REQUEST_DELAY
request_ebreak:
    ebreak
    addi    s3, s3, 1
    li      s6, 4
    dbg_wait_halts_reg s6
    expect_cause CAUSE_EBREAK, request_ebreak, 0x10
    expect_either CAUSE_HALTREQ, CAUSE_EBREAK, request_ebreak, 0x12
    report_winner CAUSE_HALTREQ, ebreak_over_request, request_over_ebreak
    mv      s9, s7
    expect_cause CAUSE_EBREAK, request_ebreak, 0x14
    mln_check s3, 1, 0x16

    // Halt request and an execute trigger on an addi: the addi runs once, after the trigger
    la      s2, request_trigger
    arm_trigger s2
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action DBG_WAIT, HALTED_WAIT
    dbg_action DBG_RESUME, 0
    read_entry
    dbg_action DBG_RESUME, 0
    read_entry
    disarm_trigger
    dbg_action DBG_RESUME, 0
    dbg_halt_after REQUEST_DELAY
    ebreak
request_trigger:
    addi    s4, s4, 1
    li      s6, 7
    dbg_wait_halts_reg s6
    expect_either CAUSE_HALTREQ, CAUSE_TRIGGER, request_trigger, 0x20
    report_winner CAUSE_HALTREQ, trigger_over_request, request_over_trigger
    mv      s10, s7

    // The causes form one order, so a request that beats the trigger also beats the ebreak below it
    li      t0, CAUSE_HALTREQ
    bne     s10, t0, 1f
    mln_check s9, CAUSE_HALTREQ, 0x26
1:
    expect_cause CAUSE_TRIGGER, request_trigger, 0x22
    mln_check s4, 1, 0x24

    // An execute trigger on an ebreak wins over the ebreak, which follows once the trigger is off
    la      s2, trigger_ebreak
    arm_trigger s2
    dbg_action DBG_RESUME, 0
    read_entry
    disarm_trigger
    dbg_action DBG_RESUME, 0
    read_entry
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 8
    dbg_wait_halts_reg s6
trigger_ebreak:
    ebreak
    li      s6, 10
    dbg_wait_halts_reg s6
    expect_cause CAUSE_TRIGGER, trigger_ebreak, 0x30
    expect_cause CAUSE_EBREAK, trigger_ebreak, 0x32

    // All three on one ebreak: the ebreak can never win while the trigger is armed
    la      s2, request_trigger_ebreak
    arm_trigger s2
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action DBG_WAIT, HALTED_WAIT
    dbg_action DBG_RESUME, 0
    read_entry
    dbg_action DBG_RESUME, 0
    read_entry
    disarm_trigger
    dbg_action DBG_RESUME, 0
    read_entry
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action DBG_RESUME, 0
    dbg_halt_after REQUEST_DELAY
    ebreak
request_trigger_ebreak:
    ebreak
    li      s6, 14
    dbg_wait_halts_reg s6
    expect_either CAUSE_HALTREQ, CAUSE_TRIGGER, request_trigger_ebreak, 0x40
    report_winner CAUSE_HALTREQ, trigger_over_request_ebreak, request_over_trigger_ebreak
    mln_check_reg s7, s10, 0x46
    expect_cause CAUSE_TRIGGER, request_trigger_ebreak, 0x42
    expect_cause CAUSE_EBREAK, request_trigger_ebreak, 0x44

    // A step onto an ebreak halts for the ebreak, at the ebreak
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    read_entry
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STEP
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action DBG_RESUME, 0
    ebreak
step_ebreak:
    ebreak
    li      s6, 16
    dbg_wait_halts_reg s6
    expect_cause CAUSE_EBREAK, step_ebreak, 0x50

    // A step onto an instruction with an execute trigger halts for the trigger, before the addi runs
    la      s2, step_trigger
    arm_trigger s2
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    read_entry
    dbg_action DBG_READ_GPR, 21
    disarm_trigger
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    ebreak
step_trigger:
    addi    s5, s5, 1
    li      s6, 18
    dbg_wait_halts_reg s6
    expect_cause CAUSE_TRIGGER, step_trigger, 0x60
    dbg_expect 0, 0x62
    mln_check s5, 1, 0x63

    dbg_count t0, DBG_HALTS
    mln_check t0, 18, 0x70
    dbg_expect_no_results 0x71
    mln_pass

    .section .rodata
ebreak_over_request:
    .asciz "halt request and ebreak: ebreak taken first (cause 1)\n"
request_over_ebreak:
    .asciz "halt request and ebreak: halt request taken first (cause 3)\n"
trigger_over_request:
    .asciz "halt request and trigger: trigger taken first (cause 2)\n"
request_over_trigger:
    .asciz "halt request and trigger: halt request taken first (cause 3)\n"
trigger_over_request_ebreak:
    .asciz "halt request, trigger and ebreak: trigger taken first (cause 2)\n"
request_over_trigger_ebreak:
    .asciz "halt request, trigger and ebreak: halt request taken first (cause 3)\n"
