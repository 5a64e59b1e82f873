// FP loads that miss the L1D feeding multiply-add chains, FP stores read back as integers, and long chains
// on one missing load with independent integer work between the links
#include "mln_test.h"

#define ENTRIES 512
#define STRIDE  64
#define CHAINS  16

// One link of a dependent chain, then integer work that does not wait for it
.macro link op, acc, loaded, scale
    \op    \acc, \acc, \scale, \loaded
    addi    s3, s3, 1
    xor     s4, s4, s3
    ld      t2, 0(s5)
    add     s4, s4, t2
.endm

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

    // One missing fld and one missing flw each feed a chain of 24 multiply-adds, while the integer work
    // between the links runs ahead of them
    fsflags zero
    li      a1, 0x3ff0000000000000
    fmv.d.x f12, a1
    li      a1, 0x3f800000
    fmv.w.x f13, a1
    fmv.d.x f14, zero
    fmv.w.x f15, zero
    la      s0, chain_lines
    la      s5, far_value
    li      s2, CHAINS
    li      s3, 0
    li      s4, 0
4:
    fld     f16, 0(s0)
    flw     f17, 32(s0)
    .rept 6
    link    fmadd.d, f14, f16, f12
    link    fmadd.s, f15, f17, f13
    link    fmsub.d, f14, f16, f12
    link    fnmsub.s, f15, f17, f13
    .endr
    fadd.d  f14, f14, f16
    fsd     f14, 8(s0)
    fsw     f15, 40(s0)
    addi    s0, s0, STRIDE
    addi    s2, s2, -1
    bnez    s2, 4b
    la      s0, chain_lines
    ld      a0, 8(s0)
    lwu     a2, 40(s0)
    fmv.x.d a3, f14
    fmv.x.w a4, f15
    frflags a5
    mln_pass

    .data
    .balign 64
far_value:
    .dword  0x40eff00000000000
    .dword  0, 0, 0

    // A double in [1, 2) at offset 0 and a single in [1, 2) at offset 32 of each cold line
    .balign 64
chain_lines:
    .set .Lseed, 71
    .rept CHAINS
    .dword 0x3ff0000000000000 | (.Lseed << 21)
    .skip 24
    .word 0x3f800000 | (.Lseed & 0x7fffff)
    .skip 28
    .set .Lseed, (.Lseed * 1103515245 + 12345) & 0x7fffffff
    .endr

    .bss
    .balign 64
values:
    .space  ENTRIES * STRIDE
flush_region:
    .space  2 * ENTRIES * STRIDE
