// PMP regions of every kind (TOR, NA4, NAPOT) checked from S-mode, and a locked entry in M-mode
#include "mln_test.h"

#define PMP_R     0x01
#define PMP_W     0x02
#define PMP_X     0x04
#define PMP_TOR   0x08
#define PMP_NA4   0x10
#define PMP_NAPOT 0x18
#define PMP_L     0x80

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP

    // e0 NA4 read-only, e1 NAPOT 4 KiB no access, e2 and e3 TOR read-only,
    // e4 NA4 locked read-only, e5 everything
    la      s0, na4_word
    srli    t0, s0, 2
    csrw    pmpaddr0, t0
    la      s1, napot_page
    srli    t0, s1, 2
    ori     t0, t0, 0x1ff
    csrw    pmpaddr1, t0
    la      s2, tor_area
    srli    t0, s2, 2
    csrw    pmpaddr2, t0
    addi    t0, s2, 256
    srli    t0, t0, 2
    csrw    pmpaddr3, t0
    la      s3, lock_word
    srli    t0, s3, 2
    csrw    pmpaddr4, t0
    li      t0, -1
    csrw    pmpaddr5, t0
    li      t0, (PMP_NA4 | PMP_R) | (PMP_NAPOT << 8) | ((PMP_TOR | PMP_R) << 24)
    li      t1, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8) | PMP_NA4 | PMP_R | PMP_L
    slli    t1, t1, 32
    or      t0, t0, t1
    csrw    pmpcfg0, t0
    csrr    a0, pmpcfg0
    mln_check_reg a0, t0, 1

    // M-mode ignores unlocked entries and obeys the locked one
    li      t2, 0x99
    sw      t2, 0(s0)
    sd      t2, 0(s1)
    sd      t2, 0(s2)
    mln_expect_trap 0, 0, 2
    lw      a0, 0(s3)
    sw      t2, 0(s3)
    mln_expect_trap MLN_CAUSE_STORE_ACCESS, 1, 3
    mln_expect_tval s3, 4

    // a locked entry ignores writes to its address and configuration
    csrw    pmpaddr4, zero
    csrr    a0, pmpaddr4
    srli    t0, s3, 2
    mln_check_reg a0, t0, 5
    li      t0, 0xff << 32
    csrc    pmpcfg0, t0
    csrr    a0, pmpcfg0
    srli    a0, a0, 32
    andi    a0, a0, 0xff
    mln_check a0, PMP_NA4 | PMP_R | PMP_L, 6

    // S-mode
    li      t0, 3 << 11
    csrc    mstatus, t0
    li      t0, 1 << 11
    csrs    mstatus, t0
    la      t0, in_s
    csrw    mepc, t0
    mret
in_s:
    lw      a0, 0(s0)
    mln_check a0, 0x99, 7
    sw      a0, 0(s0)
    mln_expect_trap MLN_CAUSE_STORE_ACCESS, 2, 8
    lw      a0, 4(s0)
    sw      a0, 4(s0)
    mln_expect_trap MLN_CAUSE_STORE_ACCESS, 2, 9

    ld      a0, 0(s1)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 3, 10
    li      t0, 4088
    add     t0, s1, t0
    ld      a0, 0(t0)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 4, 11
    amoswap.d a0, a0, (s1)
    mln_expect_trap MLN_CAUSE_STORE_ACCESS, 5, 12

    ld      a0, 0(s2)
    mln_check a0, 0x99, 14
    ld      a0, 248(s2)
    sd      a0, 248(s2)
    mln_expect_trap MLN_CAUSE_STORE_ACCESS, 6, 15
    sd      a0, 256(s2)
    addi    t0, s2, -8
    sd      a0, 0(t0)
    mln_expect_trap MLN_CAUSE_STORE_ACCESS, 7, 16

    // a doubleword that only partly overlaps the NA4 word fails as a whole
    addi    t0, s0, -4
    ld      a0, 0(t0)
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 8, 17
    sd      zero, 0(t0)
    mln_expect_trap MLN_CAUSE_STORE_ACCESS, 9, 18

    // fetch from a region without X
    mln_resume_at after_fetch
    jalr    ra, s2
after_fetch:
    mln_expect_trap MLN_CAUSE_FETCH_ACCESS, 10, 19
    mln_resume MLN_RESUME_SKIP

    lw      a0, 0(s3)
    sw      a0, 0(s3)
    mln_expect_trap MLN_CAUSE_STORE_ACCESS, 11, 20
    mln_pass

    .bss
    .balign 4096
napot_page:
    .skip   4096
tor_area:
    .skip   512
    .balign 8
    .skip   4
na4_word:
    .skip   4
    .skip   8
lock_word:
    .skip   8
