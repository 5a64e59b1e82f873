// Halt requests swept across an S-mode Sv39 walk whose root line is warm and whose middle-level line comes
// from DRAM, for a load, a store to an I/O page and a fetch. The debug module resumes at once, so the
// access runs again after dret and must complete as if no halt had come.
#include "mln_test.h"
#include "debug_test.h"

#define VA_DATA   0x40000000
#define VA_IO     0x40001000
#define VA_CODE   0x40002000
#define DATA_PA   0x80800000

#define KIND_LOAD   0
#define KIND_STORE  1
#define KIND_FETCH  2

    .text
    .globl main
main:
    li      s0, DATA_PA
    li      t1, 0x600d
    sd      t1, 0(s0)

    // identity gigapages for I/O and RAM, and three levels for the window at VA_DATA
    li      t2, 0
    mln_set_pte pt_root, 0, t2, MLN_PTE_LEAF
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, MLN_PTE_LEAF
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    mln_set_pte pt_l0, 0, s0, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D
    li      t2, MLN_CLINT_MTIMECMP & ~0xfff
    mln_set_pte pt_l0, 1, t2, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_A | MLN_PTE_D
    la      t2, far_code
    mln_set_pte pt_l0, 2, t2, MLN_PTE_V | MLN_PTE_R | MLN_PTE_X | MLN_PTE_A
    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, 8 << 60
    or      t0, t0, t1
    csrw    satp, t0
    sfence.vma

    li      s6, 0
    li      s7, KIND_LOAD
kind:
    la      s3, delays
round:
    lw      s4, 0(s3)
    bltz    s4, next_kind
    addi    s6, s6, 1

    // every line cold, then the root line warm again, so the walk waits on the middle level
    mln_cold_caches
    la      t0, pt_root
    ld      t0, 8(t0)
    sfence.vma
    li      a0, 0
    li      a1, -1
    sub     a1, a1, s6
    mln_resume_in_m s_back
    enter_mode 1, s_code

s_code:
    dbg_halt_after_reg s4
    li      t2, KIND_STORE
    beq     s7, t2, s_store
    li      t2, KIND_FETCH
    beq     s7, t2, s_fetch
    li      t3, VA_DATA
    ld      a0, 0(t3)
    j       s_wait
s_store:
    li      t3, VA_IO
    sd      a1, 0(t3)
    j       s_wait
s_fetch:
    li      t3, VA_CODE
    jalr    ra, 0(t3)
s_wait:
    dbg_wait_halts_reg s6
    ecall
s_back:
    // only the ecall may have trapped
    la      t0, mln_trap_frame
    ld      t1, MLN_TF_CAUSE(t0)
    li      t2, MLN_CAUSE_ECALL_S
    addi    a2, s7, 0x10
    bne     t1, t2, bad
    li      t2, KIND_STORE
    beq     s7, t2, check_store
    mln_check a0, 0x600d, 1
    j       round_done
check_store:
    li      t0, MLN_CLINT_MTIMECMP
    ld      t1, 0(t0)
    mln_check_reg t1, a1, 2
round_done:
    addi    s3, s3, 4
    j       round

next_kind:
    addi    s7, s7, 1
    li      t0, KIND_FETCH
    bleu    s7, t0, kind

    csrw    satp, zero
    sfence.vma
    li      t0, MLN_CLINT_MTIMECMP
    li      t1, -1
    sd      t1, 0(t0)
    dbg_expect_no_results 4
    mln_pass

bad:
    mv      a0, a2
    j       mln_fail_exit

    // fetched only through VA_CODE
    .balign 4096
far_code:
    li      a0, 0x600d
    ret
    .balign 4096

    .data
    .balign 4
delays:
    .word 0, 16, 32, 48, 64, 80, 96, 112, 128, 144, 160, 176, 192, 208, 224, 240
    .word 256, 272, 288, 304, 320, 336, 352, 368, 384, 400, 416, 432, 448, 464, 480, 496
    .word 512, 528, 544, 560, 576, 592, 608, 624, 640, -1

    .bss
    .balign 4096
pt_root:
    .skip 4096
pt_l1:
    .skip 4096
pt_l0:
    .skip 4096
