// A committed store whose write-allocate fill gets SLVERR is dropped, sets mlnerr bit 0 and raises interrupt 16
#include "mln_test.h"

#define BAD_LINE      0x80a00000
#define CSR_MLNERR    0x7c1
#define CAUSE_BUS_ERR (MLN_IRQ | 16)
#define BUS_ERR_IE    (1 << 16)

    .text
    .globl main
main:
    la      t0, error_handler
    csrw    mtvec, t0
    li      t0, BUS_ERR_IE
    csrs    mie, t0
    csrsi   mstatus, 8

    // the store retires; its fill errs later
    li      s0, BAD_LINE
    li      t1, 0x1234
    sd      t1, 8(s0)

    li      s1, 100000
1:
    la      t0, error_frame
    ld      t1, 16(t0)
    bnez    t1, 2f
    addi    s1, s1, -1
    bnez    s1, 1b
    mln_fail 1
2:
    mln_check t1, 1, 2
    ld      t1, 24(t0)
    andi    t1, t1, 1
    mln_check t1, 1, 3
    csrr    t1, CSR_MLNERR
    mln_check t1, 0, 4

    // the line was never allocated, so a load of it faults
    csrci   mstatus, 8
    la      t0, mln_trap_entry
    csrw    mtvec, t0
    mln_resume MLN_RESUME_SKIP
    ld      a0, 8(s0)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 1, 5
    addi    t2, s0, 8
    mln_expect_tval t2, 6

    // the lines around it still work
    li      t1, 0x5678
    sd      t1, 64(s0)
    ld      a0, 64(s0)
    mln_check a0, 0x5678, 7
    mln_pass

    // Records mlnerr, clears it and counts
    .balign 4
error_handler:
    csrw    mscratch, t0
    la      t0, error_frame
    sd      t1, 0(t0)
    sd      t2, 8(t0)
    csrr    t1, mcause
    li      t2, CAUSE_BUS_ERR
    bne     t1, t2, error_wrong
    csrr    t1, CSR_MLNERR
    sd      t1, 24(t0)
    csrw    CSR_MLNERR, t1
    ld      t1, 16(t0)
    addi    t1, t1, 1
    sd      t1, 16(t0)
    ld      t1, 0(t0)
    ld      t2, 8(t0)
    csrr    t0, mscratch
    mret
error_wrong:
    mln_fail 0x300

    .data
    .balign 8
error_frame:
    .dword 0, 0, 0, 0
