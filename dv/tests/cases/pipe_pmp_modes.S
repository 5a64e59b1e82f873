// PMP hits and misses on fetch, load and store from S and U
#include "mln_test.h"

#define PMP_R     0x01
#define PMP_W     0x02
#define PMP_X     0x04
#define PMP_NA4   0x10
#define PMP_NAPOT 0x18

// s7 counts the traps expected so far
.macro trapped cause, code
    addi    s7, s7, 1
    la      t3, mln_trap_frame
    ld      t5, MLN_TF_CAUSE(t3)
    mln_check t5, \cause, \code
    ld      t5, MLN_TF_COUNT(t3)
    mln_check_reg t5, s7, \code
.endm

.macro trapped_at cause, tval, code
    trapped \cause, \code
    la      t3, mln_trap_frame
    ld      t5, MLN_TF_TVAL(t3)
    mln_check_reg t5, \tval, \code
.endm

// fetch from target and expect an access fault with tval equal to tval
.macro fetch_denied target, tval, code
    mln_resume_at fetched\@
    jalr    ra, \target
    mln_fail \code
fetched\@:
    trapped_at MLN_CAUSE_FETCH_ACCESS, \tval, \code
    mln_resume MLN_RESUME_SKIP
.endm

.macro suite code
    // read-only page
    ld      a0, 0(s0)
    mln_check a0, 0x0123456789abcdef, \code + 1
    sd      a0, 0(s0)
    trapped_at MLN_CAUSE_STORE_ACCESS, s0, \code + 2
    fetch_denied s0, s0, \code + 3

    // execute-only page
    li      a0, 0
    jalr    ra, s1
    mln_check a0, 0x55, \code + 4
    ld      a0, 0(s1)
    trapped_at MLN_CAUSE_LOAD_ACCESS, s1, \code + 5

    // page without access
    lw      a0, 4(s2)
    trapped MLN_CAUSE_LOAD_ACCESS, \code + 6
    sb      a0, 3(s2)
    trapped MLN_CAUSE_STORE_ACCESS, \code + 7
    fetch_denied s2, s2, \code + 8

    // read-write page with one word denied by a lower entry
    li      a0, 0x77
    sd      a0, 8(s3)
    ld      a1, 8(s3)
    mln_check a1, 0x77, \code + 9
    fetch_denied s3, s3, \code + 10
    lw      a1, 0x100(s3)
    trapped MLN_CAUSE_LOAD_ACCESS, \code + 11
    sw      a0, 0x100(s3)
    trapped MLN_CAUSE_STORE_ACCESS, \code + 12
    sw      a0, 0x104(s3)
    lw      a1, 0x104(s3)
    mln_check a1, 0x77, \code + 13

    // a 32-bit instruction whose second half is in the page without access
    li      a0, 0
    li      t0, 0xff8
    add     t3, s1, t0
    fetch_denied t3, s2, \code + 14
    mln_check a0, 0x12, \code + 15
.endm

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP
    li      s7, 0
    la      s0, page_ro
    la      s1, page_xo
    la      s2, page_none
    la      s3, page_rw

    // e0 read-only, e1 execute-only, e2 nothing, e3 one denied word, e4 read-write, e5 everything else
    srli    t0, s0, 2
    ori     t0, t0, 0x1ff
    csrw    pmpaddr0, t0
    srli    t0, s1, 2
    ori     t0, t0, 0x1ff
    csrw    pmpaddr1, t0
    srli    t0, s2, 2
    ori     t0, t0, 0x1ff
    csrw    pmpaddr2, t0
    addi    t0, s3, 0x100
    srli    t0, t0, 2
    csrw    pmpaddr3, t0
    srli    t0, s3, 2
    ori     t0, t0, 0x1ff
    csrw    pmpaddr4, t0
    li      t0, -1
    csrw    pmpaddr5, t0
    li      t0, (PMP_NAPOT | PMP_R) | ((PMP_NAPOT | PMP_X) << 8) | (PMP_NAPOT << 16) | (PMP_NA4 << 24)
    li      t1, (PMP_NAPOT | PMP_R | PMP_W) | ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8)
    slli    t1, t1, 32
    or      t0, t0, t1
    csrw    pmpcfg0, t0

    // M-mode is not held by unlocked entries
    sd      zero, 0(s2)
    ld      a0, 0(s1)

    li      t0, 3 << 11
    csrc    mstatus, t0
    li      t0, 1 << 11
    csrs    mstatus, t0
    la      t0, in_s
    csrw    mepc, t0
    mret
in_s:
    suite   100
    mln_resume_in_m back_in_m
    ecall
back_in_m:
    addi    s7, s7, 1
    mln_resume MLN_RESUME_SKIP

    li      t0, 3 << 11
    csrc    mstatus, t0
    la      t0, in_u
    csrw    mepc, t0
    mret
in_u:
    suite   200
    mln_resume_in_m done
    ecall
done:
    addi    s7, s7, 1
    mln_check s7, 22, 300
    csrw    pmpcfg0, zero
    li      t0, -1
    csrw    pmpaddr0, t0
    li      t0, PMP_NAPOT | PMP_R | PMP_W | PMP_X
    csrw    pmpcfg0, t0
    mln_pass

    .section .text.pmp, "ax"
    .balign 4096
page_ro:
    .dword  0x0123456789abcdef
    .balign 4096
page_xo:
    li      a0, 0x55
    ret
    .org    page_xo + 0xff8
    .option push
    .option norvc
    addi    a0, zero, 0x11
    .option pop
    c.addi  a0, 1
    .half   0x0513
page_none:
    .half   0x1235
    ret
    .balign 4096
page_rw:
    .skip   4096
