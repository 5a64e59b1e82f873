// CSR access checks by privilege, read-only CSRs and the TVM, TW and TSR traps
#include "mln_test.h"

#define MSTATUS_MPP   (3 << 11)
#define MSTATUS_MPP_S (1 << 11)
#define MSTATUS_TVM   (1 << 20)
#define MSTATUS_TW    (1 << 21)
#define MSTATUS_TSR   (1 << 22)

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP
    li      s0, 0

    // M-mode: writes to read-only CSRs and missing CSRs trap
    // identification values are the core's own, so they are read into x0
    csrr    zero, mvendorid
    csrr    zero, marchid
    csrr    zero, mimpid
    csrr    zero, mconfigptr
    csrr    a0, mhartid
    mln_check a0, 0, 1
    csrw    mhartid, zero
    mln_expect_trap MLN_CAUSE_ILLEGAL, 1, 2
    csrrs   zero, mvendorid, zero
    csrrsi  zero, mimpid, 0
    csrrci  zero, marchid, 0
    csrrw   zero, mvendorid, a0
    mln_expect_trap MLN_CAUSE_ILLEGAL, 2, 3
    csrrsi  a0, mhartid, 1
    mln_expect_trap MLN_CAUSE_ILLEGAL, 3, 4
    csrr    a0, 0x34b
    mln_expect_trap MLN_CAUSE_ILLEGAL, 4, 5
    csrr    a0, 0x14d
    mln_expect_trap MLN_CAUSE_ILLEGAL, 5, 6
    csrr    a0, 0x7b0
    mln_expect_trap MLN_CAUSE_ILLEGAL, 6, 7
    csrw    cycle, zero
    mln_expect_trap MLN_CAUSE_ILLEGAL, 7, 8

    // read-modify-write forms on a plain register
    li      t0, 0x5a5a
    csrw    mscratch, t0
    csrrs   a0, mscratch, 0x0f
    mln_check a0, 0x5a5a, 9
    csrrci  a0, mscratch, 0x1f
    mln_check a0, 0x5a5f, 10
    csrrwi  a0, mscratch, 3
    mln_check a0, 0x5a40, 11
    csrrc   a0, mscratch, zero
    mln_check a0, 3, 12
    csrrw   a0, mscratch, a0
    csrr    a1, mscratch
    mln_check a1, 3, 13
    csrw    sscratch, t0
    csrr    a0, sscratch
    mln_check a0, 0x5a5a, 14

    // counters open to S but not to U
    li      t0, 7
    csrw    mcounteren, t0
    csrw    scounteren, zero

    // S-mode with TVM, TW and TSR set
    li      t0, MSTATUS_MPP
    csrc    mstatus, t0
    li      t0, MSTATUS_MPP_S | MSTATUS_TVM | MSTATUS_TW | MSTATUS_TSR
    csrs    mstatus, t0
    la      t0, in_s
    csrw    mepc, t0
    mret
in_s:
    csrr    a0, sstatus
    csrr    a0, sscratch
    mln_check a0, 0x5a5a, 20
    csrr    a0, mstatus
    mln_expect_trap MLN_CAUSE_ILLEGAL, 8, 21
    csrw    mscratch, zero
    mln_expect_trap MLN_CAUSE_ILLEGAL, 9, 22
    csrr    a0, satp
    mln_expect_trap MLN_CAUSE_ILLEGAL, 10, 23
    csrw    satp, zero
    mln_expect_trap MLN_CAUSE_ILLEGAL, 11, 24
    sfence.vma
    mln_expect_trap MLN_CAUSE_ILLEGAL, 12, 25
    wfi
    mln_expect_trap MLN_CAUSE_ILLEGAL, 13, 26
    sret
    mln_expect_trap MLN_CAUSE_ILLEGAL, 14, 27
    mret
    mln_expect_trap MLN_CAUSE_ILLEGAL, 15, 28
    csrr    zero, instret
    mln_expect_trap MLN_CAUSE_ILLEGAL, 15, 29

    ecall
    mln_expect_trap MLN_CAUSE_ECALL_S, 16, 30

    // sstatus writes reach the shared mstatus bits only
    li      t0, (1 << 18)
    csrs    sstatus, t0
    csrr    a0, sstatus
    and     a0, a0, t0
    mln_check a0, (1 << 18), 31
    csrc    sstatus, t0

    // back to M, since TSR blocks sret
    mln_resume_in_m in_m_again
    ecall
in_m_again:
    mln_expect_trap MLN_CAUSE_ECALL_S, 17, 40
    mln_resume MLN_RESUME_SKIP

    li      t0, MSTATUS_TVM | MSTATUS_TW | MSTATUS_TSR | MSTATUS_MPP
    csrc    mstatus, t0
    la      t0, in_u
    csrw    mepc, t0
    mret
in_u:
    csrr    a0, sstatus
    mln_expect_trap MLN_CAUSE_ILLEGAL, 18, 41
    csrr    a0, mscratch
    mln_expect_trap MLN_CAUSE_ILLEGAL, 19, 42
    csrr    zero, cycle
    mln_expect_trap MLN_CAUSE_ILLEGAL, 20, 43
    sret
    mln_expect_trap MLN_CAUSE_ILLEGAL, 21, 44
    mret
    mln_expect_trap MLN_CAUSE_ILLEGAL, 22, 45
    sfence.vma
    mln_expect_trap MLN_CAUSE_ILLEGAL, 23, 46
    mln_resume_in_m done
    ecall
done:
    mln_expect_trap MLN_CAUSE_ECALL_U, 24, 47
    mln_pass
