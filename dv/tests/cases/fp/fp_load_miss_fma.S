// FP loads that miss the L1D feeding multiply-add chains, FP stores read back as integers
#include "mln_test.h"

#define ENTRIES 512
#define STRIDE  64

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero

    // One double (i) and one single (i) per line of the first region
    la      s0, values
    li      s1, 0
    li      s2, ENTRIES
1:
    fcvt.d.l f0, s1
    fsd     f0, 0(s0)
    fcvt.s.l f1, s1
    fsw     f1, 8(s0)
    addi    s0, s0, STRIDE
    addi    s1, s1, 1
    bne     s1, s2, 1b

    // Push the region out of the L1D with stores to a region twice its size
    la      s0, flush_region
    li      s2, 2 * ENTRIES
2:
    sd      s2, 0(s0)
    addi    s0, s0, STRIDE
    addi    s2, s2, -1
    bnez    s2, 2b

    // Each load misses and feeds the multiply-add at once
    li      a1, 0x3fe0000000000000
    fmv.d.x f2, a1
    li      a1, 0x3e800000
    fmv.w.x f3, a1
    fmv.d.x f4, zero
    fmv.w.x f5, zero
    la      s0, values
    li      s2, ENTRIES
3:
    fld     f6, 0(s0)
    fmadd.d f4, f6, f2, f4
    flw     f7, 8(s0)
    fmadd.s f5, f7, f3, f5
    addi    s0, s0, STRIDE
    addi    s2, s2, -1
    bnez    s2, 3b
    fmv.x.d a0, f4
    mln_check a0, 0x40eff00000000000, 1
    fmv.x.d a0, f5
    mln_check a0, 0xffffffff46ff8000, 2

    // A missing load feeding a divide, its result stored and read back
    la      s0, far_value
    fld     f8, 0(s0)
    li      a1, 0x4008000000000000
    fmv.d.x f9, a1
    fdiv.d  f10, f8, f9, rne
    fsd     f10, 8(s0)
    ld      a0, 8(s0)
    mln_check a0, 0x40d54aaaaaaaaaab, 3
    fsw     f5, 16(s0)
    lwu     a0, 16(s0)
    mln_check a0, 0x46ff8000, 4

    // A single loaded from memory is NaN-boxed, and flw of an integer pattern keeps it
    li      a3, 0x7f800001
    sw      a3, 20(s0)
    flw     f11, 20(s0)
    fmv.x.d a0, f11
    mln_check a0, 0xffffffff7f800001, 5
    fclass.s a0, f11
    mln_check a0, 0x100, 6
    frflags a0
    mln_check a0, 0x01, 7
    mln_pass

    .data
    .balign 64
far_value:
    .dword  0x40eff00000000000
    .dword  0, 0, 0

    .bss
    .balign 64
values:
    .space  ENTRIES * STRIDE
flush_region:
    .space  2 * ENTRIES * STRIDE
