// hit0 after load, store and AMO hits on a word watched by a load-only and a store-only trigger, and after
// a load from its own address
#include "trig_test.h"

// Fail unless hit0 of trigger index reads as given (0 or HIT0), then clear it
.macro expect_hit index, value, code
    li      t0, \index
    csrw    tselect, t0
    csrr    t1, tdata1
    li      t2, HIT0
    and     t1, t1, t2
    mln_check t1, \value, \code
    csrc    tdata1, t2
.endm

    .text
    .globl main
main:
    csrwi   tcontrol, TCONTROL_MTE
    mln_resume MLN_RESUME_SKIP
    la      s0, watched
    trigger_on 1, s0, TYPE_MC6 | MODE_M | LOAD
    trigger_on 2, s0, TYPE_MC6 | MODE_M | STORE

    // A store hit marks the store trigger only
store_hit:
    sd      zero, 0(s0)
    expect_break store_hit, s0, 1, 0x10
    expect_hit 1, 0, 0x13
    expect_hit 2, HIT0, 0x14

    // A load hit marks the load trigger only
    li      a1, 0x55
load_hit:
    ld      a1, 0(s0)
    mln_check a1, 0x55, 0x20
    expect_break load_hit, s0, 2, 0x21
    expect_hit 1, HIT0, 0x24
    expect_hit 2, 0, 0x25

    // An AMO is a load and a store, so it marks both
    li      t3, 1
amo_hit:
    amoadd.d a2, t3, (s0)
    expect_break amo_hit, s0, 3, 0x30
    expect_hit 1, HIT0, 0x33
    expect_hit 2, HIT0, 0x34
    trigger_off 1
    trigger_off 2
    ld      t0, 0(s0)
    mln_check t0, 0x1234, 0x35

    // A load whose address equals its own PC is still a load hit
    la      s1, own_load
    trigger_on 1, s1, TYPE_MC6 | MODE_M | LOAD
    j       own_load
    .balign 8
own_load:
    ld      a3, 0(s1)
    expect_break own_load, s1, 4, 0x40
    expect_hit 1, HIT0, 0x43
    trigger_off 1
    mln_pass

    .data
    .balign 64
watched:
    .dword  0x1234
