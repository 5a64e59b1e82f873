// A load trigger on a load that the ahead thread runs behind a cold miss, 0 to 6 instructions after it.
// With action 1 the hart halts, and with action 0 it traps, at the load itself: the older miss has
// retired, and neither the load nor the younger store and add have.
#include "mln_test.h"
#include "debug_test.h"

#define OLD_A3   0x1111
#define YOUNGER  0x55

// The window: s5 cold line, s4 the watched word, s7 the younger word; a4 holds YOUNGER
.macro window gap, label
    li      a3, OLD_A3
    li      a5, 0
    sd      zero, 0(s7)
    fence
    ld      a2, 0(s5)
    .rept \gap
    addi    s9, s9, 1
    .endr
    .option push
    .option norvc
\label:
    ld      a3, 0(s4)
    .option pop
    sd      a4, 0(s7)
    addi    a5, a5, 1
.endm

// After the window has run in full: a2 is the cold line, a3 the watched word, and the younger work is done
.macro check_done code
    ld      t0, 0(s5)
    mln_check_reg a2, t0, \code
    ld      t0, 0(s4)
    mln_check_reg a3, t0, \code + 1
    ld      t0, 0(s7)
    mln_check t0, YOUNGER, \code + 2
    mln_check a5, 1, \code + 3
.endm

// Halt at the load: the trigger's state and the hart's are read, then the trigger is cleared
.macro halt_round gap, label, count, code
    dbg_action_imm DBG_WRITE_CSR, CSR_TSELECT, 0
    dbg_action_reg DBG_WRITE_CSR, CSR_TDATA2, s4
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, MC6_TYPE | TDATA1_DMODE | MC6_ACTION_DEBUG | MC6_LOAD | MC6_M
    dbg_action_imm DBG_WRITE_CSR, CSR_TCONTROL, TCONTROL_MTE
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_GPR, 12
    dbg_action DBG_READ_GPR, 13
    dbg_action DBG_READ_GPR, 15
    dbg_action_reg DBG_READ_MEMORY, 0, s7
    dbg_action DBG_READ_CSR, CSR_TDATA1
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, \count
    dbg_wait_halts_reg s6
    window  \gap, \label
    li      s6, \count + 1
    dbg_wait_halts_reg s6
    dbg_expect_dcsr CAUSE_TRIGGER, 3, \code
    dbg_expect_label \label, \code + 1
    ld      t0, 0(s5)
    dbg_expect_reg t0, \code + 2
    dbg_expect OLD_A3, \code + 3
    dbg_expect 0, \code + 4
    dbg_expect 0, \code + 5
    dbg_result t0
    li      t1, MC6_HIT0
    and     t0, t0, t1
    mln_check_reg t0, t1, \code + 6
    check_done \code + 7
    addi    s5, s5, 64
.endm

// Breakpoint exception at the load; the handler resumes after the younger work
.macro trap_round gap, label, traps, code
    csrw    CSR_TSELECT, zero
    csrw    CSR_TDATA2, s4
    li      t0, MC6_TYPE | MC6_LOAD | MC6_M
    csrw    CSR_TDATA1, t0
    li      t0, TCONTROL_MTE
    csrw    CSR_TCONTROL, t0
    mln_resume_at 1f
    window  \gap, \label
1:
    csrw    CSR_TDATA1, zero
    mln_expect_trap MLN_CAUSE_BREAKPOINT, \traps, \code
    la      t0, mln_trap_frame
    ld      t1, MLN_TF_EPC(t0)
    la      t2, \label
    mln_check_reg t1, t2, \code + 1
    mln_expect_tval s4, \code + 2
    mln_check a3, OLD_A3, \code + 3
    mln_check a5, 0, \code + 4
    ld      t0, 0(s7)
    mln_check t0, 0, \code + 5
    ld      t0, 0(s5)
    mln_check_reg a2, t0, \code + 6
    // mret restored mte from mpte
    csrr    t0, CSR_TCONTROL
    andi    t0, t0, TCONTROL_MTE | TCONTROL_MPTE
    mln_check t0, TCONTROL_MTE | TCONTROL_MPTE, \code + 7
    addi    s5, s5, 64
.endm

    .text
    .globl main
main:
    la      s4, watched
    la      s5, lines
    la      s7, younger
    li      a4, YOUNGER
    ld      t0, 0(s4)
    ld      t0, 0(s7)

    halt_round 0, halt_gap0, 1, 0x10
    halt_round 1, halt_gap1, 3, 0x20
    halt_round 3, halt_gap3, 5, 0x30
    halt_round 6, halt_gap6, 7, 0x40
    trap_round 0, trap_gap0, 1, 0x50
    trap_round 2, trap_gap2, 2, 0x60
    trap_round 5, trap_gap5, 3, 0x70
    dbg_expect_no_results 0x80
    mln_pass

    .data
    .balign 8
watched:
    .dword 0x0123456789abcdef
    .balign 64
younger:
    .dword 0
    .balign 64
lines:
    mln_cold_lines 8, 977
