// dcsr.cause when two reasons to halt meet at one instruction: a halt request held over the resume in
// front of an ebreak, an execute trigger and a load trigger, and in front of a step; a step that ends on
// an ebreak or on a trigger; an execute trigger on an ebreak
#include "mln_test.h"
#include "debug_test.h"

#define DEBUG_EXECUTE (MC6_TYPE | TDATA1_DMODE | MC6_ACTION_DEBUG | MC6_EXECUTE | MC6_M)
#define DEBUG_LOAD    (MC6_TYPE | TDATA1_DMODE | MC6_ACTION_DEBUG | MC6_LOAD | MC6_M)
#define LOAD_VALUE    0x5a5a1234

// Arm trigger 2 in debug mode on the address in a register
.macro arm_trigger tdata1, address_reg
    dbg_action_imm DBG_WRITE_CSR, CSR_TSELECT, 2
    dbg_action_reg DBG_WRITE_CSR, CSR_TDATA2, \address_reg
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, \tdata1
    dbg_action_imm DBG_WRITE_CSR, CSR_TCONTROL, TCONTROL_MTE
.endm

// Halt now; the script of this halt sends the hart to its dpc, so the spin never ends otherwise
.macro halt_here
    dbg_halt_after 0
.Lspin\@:
    j       .Lspin\@
.endm

.macro expect_halt cause, label, code
    dbg_expect_dcsr \cause, 3, \code
    dbg_expect_label \label, \code + 1
.endm

    .text
    .option norvc
    .globl main
main:
    la      s3, load_data
    li      a2, 0
    li      a3, 0
    li      a4, 0
    li      a5, 0
    li      a6, 0

    // Halt request over an ebreak: the request first with the ebreak not run, then the ebreak itself
    la      s2, a_ebreak
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action_reg DBG_WRITE_CSR, CSR_DPC, s2
    dbg_action DBG_REQUEST, 0
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action DBG_RESUME, 0
    halt_here
a_ebreak:
    ebreak
    li      s6, 3
    dbg_wait_halts_reg s6
    expect_halt CAUSE_HALTREQ, a_ebreak, 0x10
    expect_halt CAUSE_EBREAK, a_ebreak, 0x12

    // Halt request over an execute trigger with action 1: hit0 stays clear until the trigger fires
    la      s2, b_target
    arm_trigger DEBUG_EXECUTE, s2
    dbg_action_reg DBG_WRITE_CSR, CSR_DPC, s2
    dbg_action DBG_REQUEST, 0
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_TDATA1
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_CSR, CSR_TDATA1
    dbg_action DBG_READ_GPR, 12
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
    dbg_action DBG_RESUME, 0
    halt_here
b_target:
    li      a2, 1
    li      s6, 6
    dbg_wait_halts_reg s6
    mln_check a2, 1, 0x20
    expect_halt CAUSE_HALTREQ, b_target, 0x21
    dbg_result t0
    li      t1, MC6_HIT0
    and     t0, t0, t1
    mln_check t0, 0, 0x23
    expect_halt CAUSE_TRIGGER, b_target, 0x24
    dbg_result t0
    and     t0, t0, t1
    mln_check_reg t0, t1, 0x26
    dbg_expect 0, 0x27

    // Halt request over a load trigger with action 1: the load has not written a3 at either halt
    la      s2, c_load
    arm_trigger DEBUG_LOAD, s3
    dbg_action_reg DBG_WRITE_CSR, CSR_DPC, s2
    dbg_action DBG_REQUEST, 0
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_GPR, 13
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_GPR, 13
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
    dbg_action DBG_RESUME, 0
    halt_here
c_load:
    ld      a3, 0(s3)
    li      s6, 9
    dbg_wait_halts_reg s6
    mln_check a3, LOAD_VALUE, 0x30
    expect_halt CAUSE_HALTREQ, c_load, 0x31
    dbg_expect 0, 0x33
    expect_halt CAUSE_TRIGGER, c_load, 0x34
    dbg_expect 0, 0x36

    // Halt request over a step: the halt comes before the stepped instruction runs
    la      s2, d_step
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEP
    dbg_action_reg DBG_WRITE_CSR, CSR_DPC, s2
    dbg_action DBG_REQUEST, 0
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_GPR, 14
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    halt_here
d_step:
    addi    a4, a4, 1
    li      s6, 11
    dbg_wait_halts_reg s6
    mln_check a4, 1, 0x40
    expect_halt CAUSE_HALTREQ, d_step, 0x41
    dbg_expect 0, 0x43

    // Step onto an ebreak with ebreakm set
    la      s2, e_ebreak
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKM | DCSR_STEP
    dbg_action_reg DBG_WRITE_CSR, CSR_DPC, s2
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_EBREAKM | DCSR_STEP
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action DBG_RESUME, 0
    halt_here
e_ebreak:
    ebreak
    li      s6, 13
    dbg_wait_halts_reg s6
    expect_halt CAUSE_EBREAK, e_ebreak, 0x50

    // Step onto an execute trigger with action 1: the instruction does not run in the step
    la      s2, f_target
    arm_trigger DEBUG_EXECUTE, s2
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEP
    dbg_action_reg DBG_WRITE_CSR, CSR_DPC, s2
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_GPR, 15
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    halt_here
f_target:
    li      a5, 1
    li      s6, 15
    dbg_wait_halts_reg s6
    mln_check a5, 1, 0x60
    expect_halt CAUSE_TRIGGER, f_target, 0x61
    dbg_expect 0, 0x63

    // Step onto a load that hits a load trigger with action 1
    la      s2, g_load
    arm_trigger DEBUG_LOAD, s3
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STEP
    dbg_action_reg DBG_WRITE_CSR, CSR_DPC, s2
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_GPR, 16
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_STEP
    dbg_action DBG_RESUME, 0
    halt_here
g_load:
    ld      a6, 0(s3)
    li      s6, 17
    dbg_wait_halts_reg s6
    mln_check a6, LOAD_VALUE, 0x70
    expect_halt CAUSE_TRIGGER, g_load, 0x71
    dbg_expect 0, 0x73

    // Execute trigger with action 1 on an ebreak with ebreakm set: the trigger, then the ebreak
    la      s2, h_ebreak
    arm_trigger DEBUG_EXECUTE, s2
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action_reg DBG_WRITE_CSR, CSR_DPC, s2
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action_imm DBG_ADD_CSR, CSR_DPC, 4
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, DCSR_EBREAKM
    dbg_action DBG_RESUME, 0
    halt_here
h_ebreak:
    ebreak
    li      s6, 20
    dbg_wait_halts_reg s6
    expect_halt CAUSE_TRIGGER, h_ebreak, 0x80
    expect_halt CAUSE_EBREAK, h_ebreak, 0x82

    dbg_count t0, DBG_HALTS
    mln_check t0, 20, 0x90
    dbg_count t0, DBG_EXCEPTIONS
    mln_check t0, 0, 0x91
    dbg_expect_no_results 0x92
    mln_pass

    .data
    .balign 64
load_data:
    .dword LOAD_VALUE
