// Execute triggers: CSR fields, tcontrol, and each match kind in M-mode and U-mode
#include "trig_test.h"

#define TYPE_MCONTROL   (2 << 60)
#define DMODE           (1 << 59)
#define ACTION_DEBUG    (1 << 12)
#define TCONTROL_MPTE   (1 << 7)

// Select a trigger and write its tdata2 from a label, then its tdata1
.macro trigger_at index, label, control
    li      t0, \index
    csrw    tselect, t0
    la      t0, \label
    csrw    tdata2, t0
    li      t0, \control
    csrw    tdata1, t0
.endm

// Enter U-mode at label
.macro enter_user label
    li      t0, MSTATUS_MPP
    csrc    mstatus, t0
    la      t0, \label
    csrw    mepc, t0
    mret
.endm

    // No linker relaxation, so the alignment of the U-mode regions holds
    .option norelax
    .text
    .globl main
main:
    mv      s11, ra

    // tinfo, tdata3, tselect and the reset value
    csrw    tselect, zero
    csrr    a0, tinfo
    mln_check a0, 0x01008048, 1
    li      t0, 1
    csrw    tselect, t0
    csrr    a0, tinfo
    mln_check a0, 0x01008040, 2
    li      t0, 7
    csrw    tselect, t0
    csrr    a0, tselect
    mln_check a0, 1, 3
    li      t0, 3
    csrw    tselect, t0
    csrr    a0, tselect
    mln_check a0, 3, 4
    csrr    a0, tdata1
    mln_check a0, TYPE_DISABLED, 5
    csrr    a0, tdata3
    mln_check a0, 0, 6
    csrr    a0, tcontrol
    mln_check a0, 0, 7

    // Legal values of tdata1 writes: no mcontrol, no icount on trigger 3,
    // no dmode or debug action outside debug mode, no match value 5
    li      t0, TYPE_MCONTROL | MODE_M | EXECUTE
    csrw    tdata1, t0
    csrr    a0, tdata1
    mln_check a0, TYPE_DISABLED, 8
    li      t0, TYPE_ICOUNT | (5 << 10) | (1 << 9)
    csrw    tdata1, t0
    csrr    a0, tdata1
    mln_check a0, TYPE_DISABLED, 9
    li      t0, TYPE_MC6 | DMODE | ACTION_DEBUG | MATCH(5) | MODE_M | EXECUTE
    csrw    tdata1, t0
    csrr    a0, tdata1
    mln_check a0, TYPE_MC6 | MODE_M | EXECUTE, 10
    li      t0, TYPE_MC6 | MATCH(3) | MODE_S | MODE_U | 3
    csrw    tdata1, t0
    csrr    a0, tdata1
    mln_check a0, TYPE_MC6 | MATCH(3) | MODE_S | MODE_U | 3, 11
    li      t0, -1
    csrw    tdata2, t0
    csrr    a0, tdata2
    mln_check a0, -1, 12
    li      t0, TYPE_DISABLED
    csrw    tdata1, t0

    // M-mode execute trigger, held back while tcontrol.mte is clear
    trigger_at 0, m_target, TYPE_MC6 | MODE_M | EXECUTE
    li      a1, 0
    jal     ra, m_block
    mln_check a1, 2, 20
    mln_expect_trap 0, 0, 21

    // With mte set it fires at m_target, which the handler skips
    csrwi   tcontrol, TCONTROL_MTE
    mln_resume MLN_RESUME_SKIP
    li      a1, 0
    jal     ra, m_block
    mln_check a1, 1, 22
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 1, 23
    la      s0, m_target
    mln_expect_tval s0, 24
    la      t6, mln_trap_frame
    ld      t5, MLN_TF_EPC(t6)
    mln_check_reg t5, s0, 25

    // The trap saved mte in mpte and mret brought it back
    csrr    a0, tcontrol
    mln_check a0, TCONTROL_MTE | TCONTROL_MPTE, 26
    csrr    a0, tdata1
    mln_check a0, TYPE_MC6 | HIT0 | MODE_M | EXECUTE, 27
    li      t0, TYPE_MC6 | MODE_M | EXECUTE
    csrw    tdata1, t0
    csrr    a0, tdata1
    mln_check a0, TYPE_MC6 | MODE_M | EXECUTE, 28

    // Any trap into M-mode saves mte, here an ecall with mte set and mpte clear
    csrwi   tcontrol, TCONTROL_MTE
    ecall
    csrr    a0, tcontrol
    mln_check a0, TCONTROL_MTE | TCONTROL_MPTE, 29
    mln_expect_trap MLN_CAUSE_ECALL_M, 2, 30

    // A compressed target at an odd halfword
    trigger_at 1, c_target, TYPE_MC6 | MODE_M | EXECUTE
    li      a2, 0
    jal     ra, c_block
    mln_check a2, 1, 31
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 3, 32
    la      s0, c_target
    mln_expect_tval s0, 33

    // Disabled again, both run through
    li      t0, TYPE_DISABLED
    csrw    tdata1, t0
    csrw    tselect, zero
    csrw    tdata1, t0
    li      a1, 0
    li      a2, 0
    jal     ra, m_block
    jal     ra, c_block
    mln_check a1, 2, 34
    mln_check a2, 2, 35
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 3, 36

    // U-mode only: M-mode runs through, U-mode stops at shared_target
    trigger_at 0, shared_target, TYPE_MC6 | MODE_U | EXECUTE
    li      a3, 0
    la      s1, shared_target
    jal     ra, shared_block
    mln_check a3, 2, 40
    mln_resume_in_m after_u_equal
    li      a3, 0
    enter_user u_code
after_u_equal:
    mln_check a3, 1, 41
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 4, 42
    mln_expect_tval s1, 43

    // M and S only: U-mode runs through to its ecall
    li      t0, TYPE_MC6 | MODE_M | MODE_S | EXECUTE
    csrw    tdata1, t0
    csrwi   tcontrol, 0
    mln_resume_in_m after_u_none
    li      a3, 0
    enter_user u_code
after_u_none:
    mln_check a3, 2, 44
    mln_expect_trap MLN_CAUSE_ECALL_U, 5, 45

    // NAPOT over the 16 bytes at u_napot, entered in its middle
    la      t0, u_napot
    addi    t0, t0, 7
    csrw    tdata2, t0
    li      t0, TYPE_MC6 | MATCH(1) | MODE_U | EXECUTE
    csrw    tdata1, t0
    mln_resume_in_m after_napot
    li      a4, 0
    enter_user u_napot_entry
after_napot:
    mln_check a4, 1, 50
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 6, 51
    la      s1, u_napot_middle
    mln_expect_tval s1, 52

    // Greater or equal: the third instruction is the first at or above u_at_least
    trigger_at 0, u_at_least, TYPE_MC6 | MATCH(2) | MODE_U | EXECUTE
    mln_resume_in_m after_at_least
    li      a5, 0
    enter_user u_above
after_at_least:
    mln_check a5, 2, 53
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 7, 54
    la      s1, u_at_least
    mln_expect_tval s1, 55

    // Less than: code above the bound runs, the call below it stops
    trigger_at 0, u_bound, TYPE_MC6 | MATCH(3) | MODE_U | EXECUTE
    mln_resume_in_m after_less
    li      a6, 0
    enter_user u_bound
after_less:
    mln_check a6, 2, 56
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 8, 57
    la      s1, u_below
    mln_expect_tval s1, 58

    li      t0, TYPE_DISABLED
    csrw    tdata1, t0

    // Behind a missing load the hit is taken after the load and its user
    trigger_at 1, miss_target, TYPE_MC6 | MODE_M | EXECUTE
    csrwi   tcontrol, TCONTROL_MTE
    la      s5, cold
    li      a7, 0
    li      s6, 0
    mln_resume_at after_miss
    ld      t3, 0(s5)
    addi    a7, t3, 3
miss_target:
    li      s6, 1
after_miss:
    mln_expect_trap MLN_CAUSE_BREAKPOINT, 9, 60
    la      s1, miss_target
    mln_expect_tval s1, 61
    mln_check a7, 0x103, 62
    mln_check s6, 0, 63

    li      t0, TYPE_DISABLED
    csrw    tdata1, t0
    csrwi   tcontrol, 0
    mv      ra, s11
    li      a0, 0
    ret

// M-mode blocks
    .balign 4
m_block:
    addi    a1, a1, 1
m_target:
    addi    a1, a1, 1
    ret

    .balign 4
c_block:
    .option push
    .option rvc
    c.nop
c_target:
    c.addi  a2, 1
    c.addi  a2, 1
    .option pop
    ret

    .balign 4
shared_block:
    addi    a3, a3, 1
shared_target:
    addi    a3, a3, 1
    ret

// U-mode code, entered through mret and left through a trap. Fixed-size
// instructions keep the NAPOT region where the labels say.
    .balign 16
    .option push
    .option norvc
    .balign 4
u_below:
    addi    a6, a6, 8
    ecall

    .balign 4
u_code:
    jal     ra, shared_block
    ecall

    .balign 16
u_napot_entry:
    addi    a4, a4, 1
    j       u_napot_middle
    nop
    nop
u_napot:
    addi    a4, a4, 16
    addi    a4, a4, 16
u_napot_middle:
    addi    a4, a4, 16
    addi    a4, a4, 16
    ecall

u_above:
    addi    a5, a5, 1
    addi    a5, a5, 1
u_at_least:
    addi    a5, a5, 1
    ecall

    .balign 4
u_bound:
    addi    a6, a6, 1
    addi    a6, a6, 1
    jal     zero, u_below
    .option pop

// A line touched first by the load in front of an execute hit
    .data
    .balign 64
cold:
    .dword  0x100
