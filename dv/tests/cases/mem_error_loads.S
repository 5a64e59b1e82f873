// Precise load access faults from the error region
#include "mln_test.h"

// load from base + offset, expect the fault with that address and the destination kept
.macro faulting load, base, offset, count, code
    li      a0, 0x77
    \load   a0, \offset(\base)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, \count, \code
    addi    t3, \base, \offset
    mln_expect_tval t3, \code + 1
    mln_check a0, 0x77, \code + 2
.endm

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP
    li      s0, MLN_ERROR_ADDR
    li      s1, 0xf00000000
    li      s2, 0x100
    la      s3, cold
    la      s4, buffer

    // every size, several lines and three regions that fault
    faulting ld, s0, 0, 1, 10
    faulting lw, s0, 0x44, 2, 20
    faulting lhu, s0, 0x86, 3, 30
    faulting lb, s0, 0x7ff, 4, 40
    faulting lwu, s1, 0x40, 5, 50
    faulting ld, s2, 8, 6, 60

    // an older miss to RAM retires, the faulting load does not, the next op runs after the handler
    li      a2, 0
    ld      a1, 0(s3)
at_fault:
    ld      a0, 0(s0)
    addi    a2, a2, 1
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 7, 70
    la      t3, at_fault
    la      t6, mln_trap_frame
    ld      t5, MLN_TF_EPC(t6)
    mln_check_reg t5, t3, 71
    mln_check a1, 0x5a5a, 72
    mln_check a2, 1, 73

    // two faulting loads back to back
    ld      a0, 64(s0)
    ld      a0, 128(s0)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 9, 80

    // the address comes from a load that misses
    ld      t0, 8(s3)
    ld      a0, 0(t0)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 10, 90
    mln_expect_tval s0, 91

    // a younger store and ALU op never take effect when the handler resumes past them
    li      t0, 0x1234
    mln_resume_at after_store
    ld      a0, 0(s0)
    sd      t0, 0(s4)
    li      a3, 1
after_store:
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 11, 100
    ld      a0, 0(s4)
    mln_check a0, 0, 101
    mln_check a3, 0, 102
    mln_resume MLN_RESUME_SKIP

    // a load to the error region behind a branch that is always taken never faults
    li      t1, 16
1:
    bnez    t1, 2f
    ld      a0, 0(s0)
2:
    addi    t1, t1, -1
    bnez    t1, 1b
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 11, 110
    mln_pass

    .data
    .balign 64
cold:
    .dword  0x5a5a
    .dword  MLN_ERROR_ADDR
    .balign 64
buffer:
    .dword  0
