// Fences right behind memory ops, whose retire records must carry no physical address
#include "mln_test.h"

#define DATA_PA 0x80100000

    .text
    .globl main
main:
    li      s11, DATA_PA
    li      t0, 0x1234
    sd      t0, 0(s11)

    // load, then each fence
    ld      a0, 0(s11)
    fence
    ld      a1, 8(s11)
    fence.i
    ld      a2, 0(s11)
    fence   rw, rw
    sd      a0, 16(s11)
    fence
    amoadd.d a3, a0, (s11)
    fence.i
    mln_check a0, 0x1234, 1

    // identity gigapages, then a PTE edit and sfence.vma in S-mode
    li      t2, 0
    la      t1, pt_root
    srli    t0, t2, 12
    slli    t0, t0, 10
    ori     t0, t0, MLN_PTE_LEAF
    sd      t0, 0(t1)
    li      t2, 0x80000000
    srli    t0, t2, 12
    slli    t0, t0, 10
    ori     t0, t0, MLN_PTE_LEAF
    sd      t0, 16(t1)
    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, 8 << 60
    or      t0, t0, t1
    csrw    satp, t0
    sfence.vma

    mln_resume_in_m s_back
    li      t4, 3 << 11
    csrc    mstatus, t4
    li      t4, 1 << 11
    csrs    mstatus, t4
    la      t4, s_code
    csrw    mepc, t4
    mret

s_code:
    la      s10, pt_root
    ld      a4, 0(s11)
    ld      t0, 8(s10)
    sd      t0, 8(s10)
    sfence.vma
    ld      a5, 8(s11)
    sfence.vma zero, s11
    sw      a4, 24(s11)
    fence
    lw      a6, 24(s11)
    fence.i
    ecall
s_back:
    csrw    satp, zero
    sfence.vma
    mln_check a6, 0x2468, 2
    mln_pass

    .bss
    .balign 4096
pt_root:
    .skip 4096
