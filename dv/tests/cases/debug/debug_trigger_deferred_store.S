// A store trigger on deferred stores: one whose address comes from a cold miss, so that it resolves only
// at replay, and one whose data does. With action 1 the hart halts, and with action 0 it traps, at the
// store: the watched word and the younger store are unchanged, and the younger add has not run.
#include "mln_test.h"
#include "debug_test.h"

#define OLD_WORD    0x0badc0de
#define YOUNGER     0x55

// Sets the watched word, which must happen before the trigger is armed
.macro reset_watched
    li      t0, OLD_WORD
    sd      t0, 0(s4)
.endm

// The window: s5 a cold line that holds the watched address (s4), s7 the younger word, a4 holds YOUNGER.
// kind 0 takes the address from the miss, kind 1 the data.
// The watched word is set before the trigger is armed.
.macro window kind, label
    sd      zero, 0(s7)
    li      a5, 0
    mln_cold_caches
    ld      a2, 0(s5)
    .option push
    .option norvc
\label:
    .if \kind == 0
    sd      a4, 0(a2)
    .else
    sd      a2, 0(s4)
    .endif
    .option pop
    sd      a4, 0(s7)
    addi    a5, a5, 1
.endm

// Nothing younger than the store has happened, and the store itself has not
.macro check_precise code
    ld      t0, 0(s4)
    mln_check t0, OLD_WORD, \code
    ld      t0, 0(s7)
    mln_check t0, 0, \code + 1
    mln_check a5, 0, \code + 2
    mln_check_reg a2, s4, \code + 3
.endm

.macro halt_round kind, label, count, code
    reset_watched
    dbg_action_imm DBG_WRITE_CSR, CSR_TSELECT, 3
    dbg_action_reg DBG_WRITE_CSR, CSR_TDATA2, s4
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, MC6_TYPE | TDATA1_DMODE | MC6_ACTION_DEBUG | MC6_STORE | MC6_M
    dbg_action_imm DBG_WRITE_CSR, CSR_TCONTROL, TCONTROL_MTE
    dbg_action DBG_RESUME, 0
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_READ_GPR, 15
    dbg_action_reg DBG_READ_MEMORY, 0, s4
    dbg_action_reg DBG_READ_MEMORY, 0, s7
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, \count
    dbg_wait_halts_reg s6
    window  \kind, \label
    li      s6, \count + 1
    dbg_wait_halts_reg s6
    dbg_expect_dcsr CAUSE_TRIGGER, 3, \code
    dbg_expect_label \label, \code + 1
    dbg_expect 0, \code + 2
    dbg_expect OLD_WORD, \code + 3
    dbg_expect 0, \code + 4
    // the store and the younger work ran after the resume
    ld      t0, 0(s7)
    mln_check t0, YOUNGER, \code + 5
    mln_check a5, 1, \code + 6
.endm

.macro trap_round kind, label, traps, code
    reset_watched
    li      t0, 3
    csrw    CSR_TSELECT, t0
    csrw    CSR_TDATA2, s4
    li      t0, MC6_TYPE | MC6_STORE | MC6_M
    csrw    CSR_TDATA1, t0
    li      t0, TCONTROL_MTE
    csrw    CSR_TCONTROL, t0
    mln_resume_at 1f
    window  \kind, \label
1:
    csrw    CSR_TDATA1, zero
    mln_expect_trap MLN_CAUSE_BREAKPOINT, \traps, \code
    la      t0, mln_trap_frame
    ld      t1, MLN_TF_EPC(t0)
    la      t2, \label
    mln_check_reg t1, t2, \code + 1
    mln_expect_tval s4, \code + 2
    check_precise \code + 3
.endm

    .text
    .globl main
main:
    la      s4, watched
    la      s5, pointer
    la      s7, younger
    li      a4, YOUNGER
    sd      s4, 0(s5)

    halt_round 0, halt_address, 1, 0x10
    halt_round 1, halt_data, 3, 0x20
    trap_round 0, trap_address, 1, 0x30
    trap_round 1, trap_data, 2, 0x40
    dbg_expect_no_results 0x50
    mln_pass

    .data
    .balign 64
watched:
    .dword 0
    .balign 64
younger:
    .dword 0
    .balign 64
pointer:
    .dword 0
