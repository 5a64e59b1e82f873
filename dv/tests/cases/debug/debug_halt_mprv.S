// A halt request while M-mode loads run through mstatus.MPRV with MPP = U under Sv39. dcsr.mprven reads 0,
// so MPRV must not apply to the ROM's stores to the debug module's range, which U-mode cannot reach: the
// ROM reports HALTED, and the halt reads back MPRV still set in mstatus.
#include "mln_test.h"
#include "debug_test.h"

#define MPRV   (1 << 17)
#define MPP    (3 << 11)

    .text
    .globl main
main:
    li      s0, 0x80800000
    li      t1, 0x600d
    sd      t1, 0(s0)
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    mln_set_pte pt_l0, 0, s0, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_U | MLN_PTE_A | MLN_PTE_D
    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, 8 << 60
    or      t0, t0, t1
    csrw    satp, t0
    sfence.vma
    li      t0, MPP
    csrc    mstatus, t0

    dbg_action DBG_READ_CSR, CSR_DCSR
    dbg_action DBG_READ_CSR, CSR_MSTATUS
    dbg_action DBG_RESUME, 0
    dbg_halt_after 40
    li      t0, MPRV
    csrs    mstatus, t0
    li      a1, 0x40000000
    .rept 40
    ld      a0, 0(a1)
    .endr
    li      t0, MPRV
    csrc    mstatus, t0
    mln_check a0, 0x600d, 1
    li      s6, 1
    dbg_wait_halts_reg s6
    dbg_expect_dcsr CAUSE_HALTREQ, 3, 2
    dbg_result t0
    li      t1, MPRV
    and     t0, t0, t1
    mln_check_reg t0, t1, 3
    csrw    satp, zero
    sfence.vma
    dbg_expect_no_results 4
    mln_pass

    .bss
    .balign 4096
pt_root:
    .skip 4096
pt_l1:
    .skip 4096
pt_l0:
    .skip 4096
