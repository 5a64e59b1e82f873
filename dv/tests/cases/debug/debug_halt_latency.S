// Halt requests against the slowest work the core can have in flight: a chain of four cold misses, 24
// dependent divides, wfi, an uncached read, and eight committed stores to cold lines of one page that still
// wait for their write-allocate fills. The testbench fails any halt whose HALTED write comes more than 512 cycles
// after the request.
#include "mln_test.h"
#include "debug_test.h"

// Every halt checks dcsr and resumes
.macro halt_in cycles, count
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_RESUME, 0
    dbg_halt_after \cycles
.endm

.macro wait_halt count, code
    li      s6, \count
    dbg_wait_halts_reg s6
    dbg_expect_dcsr CAUSE_HALTREQ, 3, \code
.endm

    .text
    .globl main
main:
    // a pointer chase over four cold lines
    la      s2, chase
    mv      t0, s2
    li      t2, 3
    li      t3, 0x1000
1:
    add     t1, t0, t3
    sd      t1, 0(t0)
    mv      t0, t1
    addi    t2, t2, -1
    bnez    t2, 1b
    li      t1, 0x5afe
    sd      t1, 0(t0)

    mln_cold_caches
    halt_in 60
    ld      a0, 0(s2)
    ld      a0, 0(a0)
    ld      a0, 0(a0)
    ld      a0, 0(a0)
    mln_check a0, 0x5afe, 1
    wait_halt 1, 2

    halt_in 40
    li      a0, -1
    li      a2, 3
    .rept 24
    divu    a0, a0, a2
    .endr
    mln_check a0, 0x3e49ec4, 3
    wait_halt 2, 4

    halt_in 30
    wfi
    wait_halt 3, 5

    halt_in 2
    li      t0, MLN_UART_LSR
    lbu     a0, 0(t0)
    mln_check a0, 0x60, 6
    wait_halt 4, 7

    // committed stores that drain one write-allocate fill at a time; the halt is taken at the wait
    // loop behind them
    mln_cold_caches
    la      s3, store_lines
    li      a2, 0x77
    halt_in 30
    .set offset, 0
    .rept 8
    sd      a2, offset(s3)
    .set offset, offset + 64
    .endr
    wait_halt 5, 8
    ld      t0, 448(s3)
    mln_check t0, 0x77, 9
    dbg_expect_no_results 10
    mln_pass

    .bss
    .balign 4096
chase:
    .skip 4 * 4096
store_lines:
    .skip 4096
