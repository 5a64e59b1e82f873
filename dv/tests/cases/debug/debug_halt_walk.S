// Halt requests raised 0 to 360 cycles into an S-mode load whose Sv39 walk reads three cold levels from
// DRAM, with the fetch side walking cold as well; each halt is checked through dcsr and dpc, and the
// load completes with the right value after the resume
#include "mln_test.h"
#include "debug_test.h"

#define VA        0x40000000
#define DATA_PA   0x80800000

    .text
    .globl main
main:
    li      s0, DATA_PA
    li      t1, 0x600d
    sd      t1, 0(s0)

    // identity gigapages for I/O and RAM, and three levels for the data page
    li      t2, 0
    mln_set_pte pt_root, 0, t2, MLN_PTE_LEAF
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, MLN_PTE_LEAF
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    mln_set_pte pt_l0, 0, s0, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D
    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, 8 << 60
    or      t0, t0, t1
    csrw    satp, t0
    sfence.vma

    la      s3, delays
    li      s6, 0
round:
    lw      s4, 0(s3)
    bltz    s4, done
    addi    s6, s6, 1
    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action DBG_RESUME, 0
    mln_cold_caches
    sfence.vma
    mln_resume_in_m s_back
    enter_mode 1, s_code

s_code:
    dbg_halt_after_reg s4
    li      a1, VA
    ld      a0, 0(a1)
    dbg_wait_halts_reg s6
    ecall
s_end:
s_back:
    mln_check a0, 0x600d, 1
    dbg_expect_dcsr CAUSE_HALTREQ, 1, 2
    dbg_result t0
    la      t1, s_code
    bltu    t0, t1, bad_dpc
    la      t1, s_end
    bgeu    t0, t1, bad_dpc
    addi    s3, s3, 4
    j       round

done:
    csrw    satp, zero
    sfence.vma
    dbg_expect_no_results 4
    mln_pass

bad_dpc:
    mln_fail 3

    .data
    .balign 4
delays:
    .word 0, 5, 20, 40, 70, 100, 140, 180, 230, 290, 360, -1

    .bss
    .balign 4096
pt_root:
    .skip 4096
pt_l1:
    .skip 4096
pt_l0:
    .skip 4096
