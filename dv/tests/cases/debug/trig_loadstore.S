// Load and store triggers: match kinds, exception priority, AMOs, and hits behind missing loads
#include "trig_test.h"

    .text
    .globl main
main:
    mv      s11, ra
    csrwi   tcontrol, TCONTROL_MTE
    mln_resume MLN_RESUME_SKIP
    la      s0, watched

    // Load trigger: the load traps and keeps its destination
    trigger_on 1, s0, TYPE_MC6 | MODE_M | LOAD
    li      a1, 0x55
load_hit:
    ld      a1, 0(s0)
    mln_check a1, 0x55, 1
    expect_break load_hit, s0, 1, 2
    ld      a2, 8(s0)
    mln_check a2, 0x2222, 5
    sd      zero, 0(s0)
    csrr    a0, tdata1
    mln_check a0, TYPE_MC6 | HIT0 | MODE_M | LOAD, 6

    // Store trigger: the store traps and memory keeps its value
    li      t0, TYPE_MC6 | MODE_M | STORE
    csrw    tdata1, t0
    li      t1, 0x1234
store_hit:
    sd      t1, 0(s0)
    expect_break store_hit, s0, 2, 10
    sb      t1, 3(s0)
    trigger_off 1
    ld      a3, 0(s0)
    mln_check a3, 0x34000000, 13
    sd      zero, 0(s0)

    // A breakpoint comes before misalignment and before an access fault
    addi    s1, s0, 1
    trigger_on 1, s1, TYPE_MC6 | MODE_M | LOAD
misaligned_hit:
    ld      a4, 1(s0)
    expect_break misaligned_hit, s1, 3, 20
    li      s1, MLN_ERROR_ADDR
    csrw    tdata2, s1
fault_hit:
    ld      a4, 0(s1)
    expect_break fault_hit, s1, 4, 23
    trigger_off 1

    // NAPOT over the 64 bytes of table
    la      s2, table
    addi    t1, s2, 31
    trigger_on 2, t1, TYPE_MC6 | MATCH(1) | MODE_M | LOAD | STORE
    lw      a5, 64(s2)
    lw      a5, -4(s2)
    mln_check a5, 0x77, 30
napot_hit:
    lw      a5, 40(s2)
    addi    s3, s2, 40
    expect_break napot_hit, s3, 5, 31

    // Greater or equal, then less than, both from table + 32. Each also
    // matches the trap frame, so mte is cleared before the checks read it.
    addi    t1, s2, 32
    csrw    tdata2, t1
    li      t0, TYPE_MC6 | MATCH(2) | MODE_M | LOAD
    csrw    tdata1, t0
    lw      a5, 28(s2)
at_least_hit:
    lw      a5, 36(s2)
    csrci   tcontrol, TCONTROL_MTE
    addi    s3, s2, 36
    expect_break at_least_hit, s3, 6, 34
    li      t0, TYPE_MC6 | MATCH(3) | MODE_M | LOAD
    csrw    tdata1, t0
    csrsi   tcontrol, TCONTROL_MTE
    lw      a5, 32(s2)
less_hit:
    lw      a5, 0(s2)
    csrci   tcontrol, TCONTROL_MTE
    expect_break less_hit, s2, 7, 37
    trigger_off 2
    csrsi   tcontrol, TCONTROL_MTE

    // An AMO is a load and a store, LR a load and SC a store
    trigger_on 0, s0, TYPE_MC6 | MODE_M | LOAD
    li      t1, 5
amo_hit:
    amoadd.d a6, t1, (s0)
    expect_break amo_hit, s0, 8, 40
    li      t0, TYPE_MC6 | MODE_M | STORE
    csrw    tdata1, t0
    lr.d    a6, (s0)
sc_hit:
    sc.d    a7, t1, (s0)
    expect_break sc_hit, s0, 9, 43
    trigger_off 0
    ld      a3, 0(s0)
    mln_check a3, 0, 46

    // U-mode only: M-mode loads run through
    trigger_on 3, s0, TYPE_MC6 | MODE_U | LOAD
    ld      a3, 0(s0)
    mln_resume_in_m after_user
    li      t0, MSTATUS_MPP
    csrc    mstatus, t0
    la      t0, user_load
    csrw    mepc, t0
    mret
after_user:
    expect_break user_load, s0, 10, 50
    trigger_off 3
    mln_resume MLN_RESUME_SKIP

    // Behind a missing load: the hit is taken in order, younger work is dropped
    la      s4, watched_hot
    ld      t3, 0(s4)
    trigger_on 1, s4, TYPE_MC6 | MODE_M | LOAD
    la      s5, cold
    li      a6, 0
    li      a7, 0x99
    li      s6, 0
    mln_resume_at after_ahead
    ld      t3, 0(s5)
    addi    a6, t3, 7
ahead_hit:
    ld      a7, 0(s4)
    li      s6, 1
after_ahead:
    expect_break ahead_hit, s4, 11, 60
    mln_check a6, 0x107, 63
    mln_check a7, 0x99, 64
    mln_check s6, 0, 65

    // A store whose data waits for a missing load
    li      t0, TYPE_MC6 | MODE_M | STORE
    csrw    tdata1, t0
    mln_resume_at after_data_na
    ld      t3, 64(s5)
deferred_data_hit:
    sd      t3, 0(s4)
    li      s6, 2
after_data_na:
    expect_break deferred_data_hit, s4, 12, 70
    mln_check s6, 0, 73

    // A store whose address comes from a missing load
    mln_resume_at after_base_na
    ld      t4, 128(s5)
deferred_base_hit:
    sd      a6, 0(t4)
    li      s6, 3
after_base_na:
    expect_break deferred_base_hit, s4, 13, 75
    mln_check s6, 0, 78
    trigger_off 1
    ld      a3, 0(s4)
    mln_check a3, 0x4444, 79

    csrwi   tcontrol, 0
    mv      ra, s11
    li      a0, 0
    ret

user_load:
    ld      a3, 0(s0)
    ecall

    .data
    .balign 64
watched:
    .dword  0x1111
    .dword  0x2222
watched_hot:
    .dword  0x4444
    .balign 64
    .skip   56
    .word   0
    .word   0x77
table:
    .rept   16
    .word   0x5a
    .endr
    .word   0x66

// Lines touched first by the loads behind which the triggers hit
    .balign 64
cold:
    .dword  0x100
    .balign 64
    .dword  0x200
    .balign 64
    .dword  watched_hot
