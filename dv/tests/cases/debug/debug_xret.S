// mret and sret run from the program buffer are illegal instructions: each ends its command at the
// exception entry, and the privilege, mstatus, the trap CSRs and tcontrol keep their values. xRET
// outside debug mode still works.
#include "mln_test.h"
#include "debug_test.h"

#define CSR_SEPC       0x141
#define CSR_SCAUSE     0x142
#define INSN_MRET      0x30200073
#define INSN_SRET      0x10200073
#define MSTATUS_SPP    (1 << 8)
#define MSTATUS_MPIE   (1 << 7)
#define MSTATUS_SPIE   (1 << 5)
#define MSTATUS_MPP    (3 << 11)
#define OLD_CAUSE      5

    .text
    .option norvc
    .globl main
main:
    // State that an mret or sret would change: MPP = U, MPIE, SPP = S, SPIE, both EPCs and mpte
    li      t0, MSTATUS_MPP
    csrc    mstatus, t0
    li      t0, MSTATUS_SPP | MSTATUS_MPIE | MSTATUS_SPIE
    csrs    mstatus, t0
    la      t0, x_bad
    csrw    mepc, t0
    csrw    CSR_SEPC, t0
    li      t0, OLD_CAUSE
    csrw    mcause, t0
    csrw    CSR_SCAUSE, t0
    li      t0, TCONTROL_MPTE
    csrw    CSR_TCONTROL, t0
    csrr    s4, mstatus

    // Halt in M-mode and run both
    dbg_action_imm DBG_EXECUTE, 0, INSN_MRET
    dbg_action_imm DBG_EXECUTE, 0, INSN_SRET
    dbg_action DBG_READ_CSR, CSR_MSTATUS
    dbg_action DBG_READ_CSR, CSR_MEPC
    dbg_action DBG_READ_CSR, CSR_MCAUSE
    dbg_action DBG_READ_CSR, CSR_SEPC
    dbg_action DBG_READ_CSR, CSR_SCAUSE
    dbg_action DBG_READ_CSR, CSR_TCONTROL
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_RESUME, 0
    dbg_halt_after 0
    li      s6, 1
    dbg_wait_halts_reg s6
    dbg_expect 1, 1
    dbg_expect 1, 2
    dbg_expect_reg s4, 3
    dbg_expect_label x_bad, 4
    dbg_expect OLD_CAUSE, 5
    dbg_expect_label x_bad, 6
    dbg_expect OLD_CAUSE, 7
    dbg_expect TCONTROL_MPTE, 8
    dbg_expect_dcsr CAUSE_HALTREQ, 3, 9
    dbg_count t0, DBG_EXCEPTIONS
    mln_check t0, 2, 10

    // Back in M-mode: these CSR accesses would trap in any other mode
    csrr    t0, mstatus
    mln_check_reg t0, s4, 11
    csrr    t0, mepc
    la      t1, x_bad
    mln_check_reg t0, t1, 12
    la      t0, mln_trap_frame
    ld      t0, MLN_TF_COUNT(t0)
    mln_check t0, 0, 13

    // Halt in U-mode: an mret in the program buffer does not raise the privilege the hart resumes in
    dbg_action_imm DBG_EXECUTE, 0, INSN_MRET
    dbg_action DBG_READ_CSR, CSR_DCSR
    la      s2, u_after
    dbg_action_reg DBG_WRITE_CSR, CSR_DPC, s2
    dbg_action DBG_RESUME, 0
    dbg_halt_after 2000
    mln_resume_in_m u_back
    enter_mode 0, u_spin
u_spin:
    j       u_spin
u_after:
    ecall
u_back:
    mln_expect_trap MLN_CAUSE_ECALL_U, 1, 14
    dbg_expect 1, 15
    dbg_expect_dcsr CAUSE_HALTREQ, 0, 16
    dbg_count t0, DBG_EXCEPTIONS
    mln_check t0, 3, 17

    // Outside debug mode mret and sret still return: to S-mode, then to U-mode
    li      t0, MSTATUS_MPP
    csrc    mstatus, t0
    li      t0, 1 << 11
    csrs    mstatus, t0
    la      t0, s_code
    csrw    mepc, t0
    mln_resume_in_m x_back
    mret
s_code:
    li      t0, MSTATUS_SPP
    csrc    sstatus, t0
    la      t0, su_code
    csrw    CSR_SEPC, t0
    sret
su_code:
    ecall
x_back:
    mln_expect_trap MLN_CAUSE_ECALL_U, 2, 18

    dbg_count t0, DBG_HALTS
    mln_check t0, 2, 19
    dbg_expect_no_results 20
    mln_pass

x_bad:
    mln_fail 21
