// Execute triggers: halts (action 1) on an equal match in M-mode, a NAPOT range in S-mode, a
// greater-or-equal match in U-mode and a less-than match in S-mode, each before the instruction runs;
// breakpoint exceptions (action 0) in M-mode and U-mode; no match in M-mode while tcontrol.mte is clear
#include "mln_test.h"
#include "debug_test.h"

#define MATCH_NAPOT    (1 << MC6_MATCH_SHIFT)
#define MATCH_AT_LEAST (2 << MC6_MATCH_SHIFT)
#define MATCH_LESS     (3 << MC6_MATCH_SHIFT)
#define DEBUG_EXECUTE  (MC6_TYPE | TDATA1_DMODE | MC6_ACTION_DEBUG | MC6_EXECUTE)

// Arm trigger 2 in debug mode with tdata2 from a register, then run to the next halt
.macro arm_halt tdata1, address_reg, count
    dbg_action_imm DBG_WRITE_CSR, CSR_TSELECT, 2
    dbg_action_reg DBG_WRITE_CSR, CSR_TDATA2, \address_reg
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, \tdata1
    dbg_action_imm DBG_WRITE_CSR, CSR_TCONTROL, TCONTROL_MTE
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, \count
    dbg_wait_halts_reg s6
.endm

// At the trigger's halt: dcsr, dpc and a2, then the trigger is cleared
.macro read_hit
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_GPR, 12
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
    dbg_action DBG_RESUME, 0
.endm

.macro expect_hit prv, label, code
    dbg_expect_dcsr CAUSE_TRIGGER, \prv, \code
    dbg_expect_label \label, \code + 1
    dbg_expect 0, \code + 2
.endm

    .text
    .option norvc
    // Below every address of main, for the less-than match
low_function:
    li      a2, 1
    ret

    .globl main
main:
    // equal match in M-mode; a2 is still 0 at the halt
    li      a2, 0
    la      s2, m_target
    arm_halt DEBUG_EXECUTE | MC6_M, s2, 1
    read_hit
    nop
m_target:
    li      a2, 1
    li      s6, 2
    dbg_wait_halts_reg s6
    mln_check a2, 1, 1
    expect_hit 3, m_target, 0x10

    // NAPOT over 16 bytes in S-mode, entered at its third instruction
    li      a2, 0
    la      s2, napot_range
    ori     s2, s2, 7
    arm_halt DEBUG_EXECUTE | MC6_S | MATCH_NAPOT, s2, 3
    read_hit
    mln_resume_in_m napot_back
    enter_mode 1, napot_range + 8
    .balign 16
napot_range:
    nop
    nop
    li      a2, 1
    ecall
napot_back:
    mln_expect_trap MLN_CAUSE_ECALL_S, 1, 2
    expect_hit 1, napot_range + 8, 0x20

    // greater or equal in U-mode: the code below the address runs, the first one at it halts
    li      a2, 0
    li      a3, 0
    la      s2, ge_target
    arm_halt DEBUG_EXECUTE | MC6_U | MATCH_AT_LEAST, s2, 5
    read_hit
    mln_resume_in_m ge_back
    enter_mode 0, ge_code
ge_code:
    li      a3, 1
ge_target:
    li      a2, 1
    ecall
ge_back:
    mln_expect_trap MLN_CAUSE_ECALL_U, 2, 3
    mln_check a3, 1, 4
    expect_hit 0, ge_target, 0x30

    // less than in S-mode: the call down to low_function halts there
    li      a2, 0
    la      s2, lt_code
    arm_halt DEBUG_EXECUTE | MC6_S | MATCH_LESS, s2, 7
    read_hit
    mln_resume_in_m lt_back
    enter_mode 1, lt_code
lt_code:
    call    low_function
    ecall
lt_back:
    mln_expect_trap MLN_CAUSE_ECALL_S, 3, 5
    mln_check a2, 1, 6
    expect_hit 1, low_function, 0x40

    // action 0 in M-mode: a breakpoint exception with mepc and mtval at the instruction
    li      a2, 0
    csrw    CSR_TSELECT, zero
    la      s2, m_break
    csrw    CSR_TDATA2, s2
    li      t0, MC6_TYPE | MC6_EXECUTE | MC6_M
    csrw    CSR_TDATA1, t0
    li      t0, TCONTROL_MTE
    csrw    CSR_TCONTROL, t0
    mln_resume_at m_break_back
m_break:
    li      a2, 1
m_break_back:
    csrr    s3, CSR_TDATA1
    csrw    CSR_TDATA1, zero
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 4, 7
    mln_expect_tval s2, 8
    la      t0, mln_trap_frame
    ld      t0, MLN_TF_EPC(t0)
    mln_check_reg t0, s2, 9
    mln_check a2, 0, 10
    li      t0, MC6_HIT0
    and     t1, s3, t0
    mln_check_reg t1, t0, 11
    csrr    t0, CSR_TCONTROL
    andi    t0, t0, TCONTROL_MTE
    mln_check t0, TCONTROL_MTE, 12

    // action 0 in U-mode
    la      s2, u_break
    csrw    CSR_TDATA2, s2
    li      t0, MC6_TYPE | MC6_EXECUTE | MC6_U
    csrw    CSR_TDATA1, t0
    mln_resume_in_m u_break_back
    enter_mode 0, u_code
u_code:
    nop
u_break:
    nop
    ecall
u_break_back:
    csrw    CSR_TDATA1, zero
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 5, 13
    mln_expect_tval s2, 14

    // with mte clear an M-mode trigger does not match
    csrw    CSR_TCONTROL, zero
    la      s2, m_quiet
    csrw    CSR_TDATA2, s2
    li      t0, MC6_TYPE | MC6_EXECUTE | MC6_M
    csrw    CSR_TDATA1, t0
m_quiet:
    nop
    csrw    CSR_TDATA1, zero
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 5, 15
    dbg_expect_no_results 16
    mln_pass
