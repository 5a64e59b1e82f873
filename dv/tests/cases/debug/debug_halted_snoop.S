// A halted hart answers snoops and drains its committed stores: sixteen stores to cold lines retire just
// before a halt request is taken, and the debug module snoops four of their lines while the hart waits in
// debug mode. Each store needs a write-allocate fill from DRAM, so most of them drain during the halt.
#include "mln_test.h"
#include "debug_test.h"

#define PAGE 0x1000

    .text
    .globl main
main:
    la      s2, lines
    li      s3, PAGE
    add     s4, s2, s3

    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action_reg DBG_SNOOP, 0, s2
    addi    t0, s2, 64
    dbg_action_reg DBG_SNOOP, 0, t0
    dbg_action_reg DBG_SNOOP, 0, s4
    addi    t0, s4, 64
    dbg_action_reg DBG_SNOOP, 0, t0
    dbg_action DBG_WAIT, 3000
    addi    t0, s2, 64
    dbg_action_reg DBG_READ_MEMORY, 0, t0
    addi    t0, s4, 448
    dbg_action_reg DBG_READ_MEMORY, 0, t0
    dbg_action DBG_RESUME, 0
    li      a2, 0x1111
    li      a3, 0x2222
    dbg_halt_after 40
    .set offset, 0
    .rept 8
    sd      a2, offset(s2)
    sd      a3, offset(s4)
    .set offset, offset + 64
    .endr
stores_done:
    li      s6, 1
    dbg_wait_halts_reg s6

    // the halt came after every store had retired
    dbg_result t0
    la      t1, stores_done
    bltu    t0, t1, early_halt
    dbg_expect 0x1111, 2
    dbg_expect 0x2222, 3
    dbg_count t0, DBG_HALTED_DRAINS
    beqz    t0, no_drain
    dbg_count t0, DBG_HALTED_SNOOPS
    sltiu   t0, t0, 4
    mln_check t0, 0, 5

    ld      t0, 0(s2)
    mln_check t0, 0x1111, 6
    ld      t0, 448(s2)
    mln_check t0, 0x1111, 7
    ld      t0, 64(s4)
    mln_check t0, 0x2222, 8
    ld      t0, 448(s4)
    mln_check t0, 0x2222, 9
    dbg_expect_no_results 10
    mln_pass

early_halt:
    mln_fail 1
no_drain:
    mln_fail 4

    .bss
    .balign 4096
lines:
    .skip 2 * PAGE
