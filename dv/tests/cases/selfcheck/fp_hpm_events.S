// FP performance events (32 to 35) over straight-line FP work, a run of divides and square roots, and a
// chain that defers behind a missing FP load, each checked against the counts the pipeline allows
#include "mln_test.h"

#define CSR_MLNSPEC         0x7c0
#define EVENT_FP_RETIRED    32
#define EVENT_FMA_ISSUED    33
#define EVENT_DIV_BUSY      34
#define EVENT_FP_REPLAYED   35
#define MSTATUS_FS_INITIAL  (1 << 13)

// Divider cycles from acceptance to the cycle its result is taken, when it is taken at once
#define DIV_BUSY_DOUBLE     58
#define DIV_BUSY_SINGLE     29

#define CHAIN               8

    .option arch, +d

// Counters 3 to 6 into four registers
.macro read_counts r0, r1, r2, r3
    csrr    \r0, mhpmcounter3
    csrr    \r1, mhpmcounter4
    csrr    \r2, mhpmcounter5
    csrr    \r3, mhpmcounter6
.endm

// The next instruction is fetched again after a CSR write, so nothing behind the start reads issues
// before they have read
.macro start_region
    read_counts s0, s1, s2, s3
    csrw    mscratch, zero
.endm

// Counts of the region into s4 to s7
.macro end_region
    read_counts s4, s5, s6, s7
    sub     s4, s4, s0
    sub     s5, s5, s1
    sub     s6, s6, s2
    sub     s7, s7, s3
.endm

// Fail with code unless low <= reg <= high
.macro check_range reg, low, high, code
    li      t6, \low
    blt     \reg, t6, .Lbad\@
    li      t6, \high
    ble     \reg, t6, .Lok\@
.Lbad\@:
    li      a0, \code
    j       mln_fail_exit
.Lok\@:
.endm

// Nine ops on the multiply-add datapath and six others
.macro mixed_ops
    fmadd.d  f10, f1, f2, f3
    fmsub.d  f11, f2, f3, f4
    fnmadd.d f12, f3, f4, f1
    fnmsub.s f13, f5, f6, f7
    fadd.d   f14, f1, f2
    fsub.s   f15, f5, f6
    fmul.d   f16, f3, f4
    fcvt.d.l f17, s8
    fcvt.s.d f18, f1
    fsgnj.d  f19, f1, f2
    feq.d    t0, f1, f2
    fclass.d t1, f3
    fmin.s   f20, f5, f6
    fcvt.l.d t2, f1, rtz
    fmv.x.d  t3, f4
.endm

    .text
    .globl main
main:
    li      t0, MSTATUS_FS_INITIAL
    csrs    mstatus, t0

    li      t0, EVENT_FP_RETIRED
    csrw    mhpmevent3, t0
    li      t0, EVENT_FMA_ISSUED
    csrw    mhpmevent4, t0
    li      t0, EVENT_DIV_BUSY
    csrw    mhpmevent5, t0
    li      t0, EVENT_FP_REPLAYED
    csrw    mhpmevent6, t0

    // Operands: doubles in f1 to f4, NaN-boxed singles in f5 to f7
    li      t0, 0x3ff4000000000000
    fmv.d.x f1, t0
    li      t0, 0x4008000000000000
    fmv.d.x f2, t0
    li      t0, 0xc01c000000000000
    fmv.d.x f3, t0
    li      t0, 0x3fe8000000000000
    fmv.d.x f4, t0
    li      t0, 0x40a00000
    fmv.w.x f5, t0
    li      t0, 0xbfc00000
    fmv.w.x f6, t0
    li      t0, 0x41100000
    fmv.w.x f7, t0
    li      s8, -12345

    // Straight-line ops: every one retires and each multiply-add op enters the FPU once
    start_region
    mixed_ops
    mixed_ops
    end_region
    mln_check s4, 30, 0x11
    mln_check s5, 18, 0x12
    mln_check s6, 0, 0x13
    mln_check s7, 0, 0x14

    // Divides and square roots one after another, each result taken as it comes
    start_region
    fdiv.d  f21, f1, f2
    fdiv.d  f22, f3, f4
    fsqrt.s f23, f5
    fdiv.d  f24, f2, f3
    fsqrt.s f25, f7
    end_region
    mln_check s4, 5, 0x21
    mln_check s5, 0, 0x22
    mln_check s6, 3 * DIV_BUSY_DOUBLE + 2 * DIV_BUSY_SINGLE, 0x23
    mln_check s7, 0, 0x24

    // A chain on a missing FP load. With speculation the chain defers behind the load, and at least its
    // first op is replayed, but each op still retires and enters the FPU exactly once.
    csrr    s9, CSR_MLNSPEC
    la      s10, cold
    start_region
    fld     f26, 0(s10)
    fadd.d  f27, f26, f1
    .rept CHAIN - 1
    fmadd.d f27, f27, f4, f2
    .endr
    end_region
    mln_check s4, CHAIN, 0x31
    mln_check s5, CHAIN, 0x32
    mln_check s6, 0, 0x33
    bnez    s9, 1f
    mln_check s7, 0, 0x34
    j       2f
1:
    check_range s7, 1, CHAIN, 0x35
2:

    // The chain's value, so that a wrong replay shows too
    fmv.x.d t0, f27
    la      t1, expected
    ld      t1, 0(t1)
    mln_check_reg t0, t1, 0x36
    mln_pass

    .data
    .balign 8
expected:
    .dword 0x402587d200000000
    .balign 64
cold:
    .dword 0x3ff8000000000000
