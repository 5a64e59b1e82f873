// Protection of debug state: debug CSRs and dret outside debug mode, dmode triggers written from M-mode,
// WARL fields of dcsr, tselect and tdata1, fetches from the debug module's range, and exceptions and
// triggers inside debug mode
#include "mln_test.h"
#include "debug_test.h"

#define INERT_ADDRESS 0x1234

// Fail with code unless the csrr at the label traps as an illegal instruction; count is the trap count
.macro expect_illegal count, code
    mln_expect_trap MLN_CAUSE_ILLEGAL, \count, \code
.endm

    .text
    .globl main
main:
    // debug CSRs and dret are illegal outside debug mode
    mln_resume MLN_RESUME_SKIP
    csrr    a0, CSR_DCSR
    expect_illegal 1, 1
    csrr    a0, CSR_DPC
    expect_illegal 2, 2
    csrw    CSR_DSCRATCH0, a0
    expect_illegal 3, 3
    csrr    a0, CSR_DSCRATCH1
    expect_illegal 4, 4
    .word   INSN_DRET
    expect_illegal 5, 5

    // tinfo: version 1, mcontrol6 and disabled on trigger 0; some trigger has icount
    csrw    CSR_TSELECT, zero
    csrr    a0, CSR_TINFO
    srli    t0, a0, 24
    andi    t0, t0, 0xff
    mln_check t0, 1, 6
    li      t1, (1 << 6) | (1 << 15)
    and     t0, a0, t1
    mln_check_reg t0, t1, 7
    li      s2, 0
    li      s3, 0
1:
    csrw    CSR_TSELECT, s2
    csrr    t0, CSR_TINFO
    andi    t0, t0, 1 << 3
    or      s3, s3, t0
    addi    s2, s2, 1
    li      t0, 4
    bne     s2, t0, 1b
    mln_check s3, 1 << 3, 8

    // tselect holds only 0 to 3
    li      t0, 7
    csrw    CSR_TSELECT, t0
    csrr    t0, CSR_TSELECT
    sltiu   t0, t0, 4
    mln_check t0, 1, 9

    // unsupported types read back disabled; tdata3 reads 0
    csrw    CSR_TSELECT, zero
    li      t0, (2 << 60) | MC6_EXECUTE | MC6_U
    csrw    CSR_TDATA1, t0
    csrr    t0, CSR_TDATA1
    srli    t0, t0, 60
    mln_check t0, 15, 10
    li      t0, -1
    csrw    CSR_TDATA3, t0
    csrr    t0, CSR_TDATA3
    mln_check t0, 0, 11

    // from M-mode, dmode cannot be set and action 1 reads back as 0
    li      t0, MC6_TYPE | TDATA1_DMODE | MC6_EXECUTE | MC6_U
    csrw    CSR_TDATA1, t0
    csrr    t0, CSR_TDATA1
    srli    t1, t0, 59
    andi    t1, t1, 1
    mln_check t1, 0, 12
    li      t0, MC6_TYPE | MC6_ACTION_DEBUG | MC6_EXECUTE | MC6_U
    csrw    CSR_TDATA1, t0
    csrr    t0, CSR_TDATA1
    srli    t1, t0, 60
    mln_check t1, 6, 13
    srli    t1, t0, 12
    andi    t1, t1, 15
    mln_check t1, 0, 14
    csrw    CSR_TDATA1, zero

    // in debug mode: a dmode trigger on trigger 1, dcsr fields that do not change, and an execute
    // trigger on the program buffer that must not fire there
    dbg_action_imm DBG_WRITE_CSR, CSR_TSELECT, 1
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA2, INERT_ADDRESS
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, MC6_TYPE | TDATA1_DMODE | MC6_ACTION_DEBUG | MC6_LOAD | MC6_S
    dbg_action DBG_READ_CSR, CSR_TDATA1
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_STOPTIME | DCSR_CAUSE_MASK
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, DCSR_MPRVEN
    dbg_action_imm DBG_CLEAR_CSR, CSR_DCSR, 1
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action_imm DBG_SET_CSR, CSR_DCSR, 3
    dbg_action_imm DBG_WRITE_CSR, CSR_TSELECT, 2
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA2, 0x300
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, MC6_TYPE | TDATA1_DMODE | MC6_ACTION_DEBUG | MC6_EXECUTE | MC6_M
    dbg_action_imm DBG_WRITE_CSR, CSR_TCONTROL, TCONTROL_MTE
    dbg_action DBG_READ_CSR, CSR_TDATA2
    dbg_action DBG_READ_CSR, CSR_TDATA1
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
    dbg_action_imm DBG_WRITE_CSR, CSR_TCONTROL, 0
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 1
    dbg_wait_halts_reg s6
    dbg_result t0
    li      t1, MC6_TYPE | TDATA1_DMODE | MC6_ACTION_DEBUG | MC6_LOAD | MC6_S
    mln_check_reg t0, t1, 15
    dbg_expect_dcsr CAUSE_HALTREQ, 3, 16
    andi    t0, t4, DCSR_STOPTIME
    mln_check t0, 0, 17
    dbg_result t4
    andi    t0, t4, DCSR_MPRVEN
    mln_check t0, 0, 18
    andi    t0, t4, DCSR_PRV_MASK
    li      t1, 2
    beq     t0, t1, bad_prv
    dbg_expect 0x300, 19
    dbg_result t0
    li      t1, MC6_HIT0
    and     t1, t0, t1
    mln_check t1, 0, 35
    srli    t0, t0, 59
    mln_check t0, 0xd, 20
    dbg_count t0, DBG_HALTS
    mln_check t0, 1, 21

    // trigger 1 now has dmode set, so M-mode writes to it are ignored
    li      t0, 1
    csrw    CSR_TSELECT, t0
    csrw    CSR_TDATA1, zero
    li      t0, 0x5678
    csrw    CSR_TDATA2, t0
    csrr    t0, CSR_TDATA1
    li      t1, MC6_TYPE | TDATA1_DMODE | MC6_ACTION_DEBUG | MC6_LOAD | MC6_S
    mln_check_reg t0, t1, 22
    csrr    t0, CSR_TDATA2
    mln_check t0, INERT_ADDRESS, 23

    // exceptions in debug mode go to the exception entry and leave the trap CSRs alone
    csrw    mcause, zero
    csrw    mepc, zero
    dbg_action_imm DBG_EXECUTE, 0, 0
    dbg_action_imm DBG_EXECUTE, 0, 0x00000073
    dbg_action_imm DBG_EXECUTE, 0, 0x34002073
    dbg_action DBG_READ_CSR, CSR_MCAUSE
    dbg_action DBG_READ_CSR, CSR_MEPC
    dbg_action_imm DBG_WRITE_CSR, CSR_TSELECT, 1
    dbg_action_imm DBG_WRITE_CSR, CSR_TDATA1, 0
    dbg_action DBG_READ_CSR, CSR_TDATA1
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 2
    dbg_wait_halts_reg s6
    dbg_expect 1, 24
    dbg_expect 1, 25
    dbg_expect 0, 26
    dbg_expect 0, 27
    dbg_expect 0, 28
    dbg_result t0
    srli    t0, t0, 59
    mln_check t0, 0x1e, 29
    dbg_count t0, DBG_EXCEPTIONS
    mln_check t0, 2, 30

    // a fetch from the debug module's range outside debug mode is an access fault
    mln_resume_at fetch_back
    li      t0, 0x800
    jalr    t0
fetch_back:
    mln_expect_trap MLN_CAUSE_FETCH_ACCESS, 6, 31
    li      t0, 0x800
    mln_expect_tval t0, 32

    dbg_expect_no_results 33
    mln_pass

bad_prv:
    mln_fail 34
