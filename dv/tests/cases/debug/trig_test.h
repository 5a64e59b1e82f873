// Trigger fields and the helpers the trig_ programs share
#include "mln_test.h"

#define TYPE_DISABLED   (15 << 60)
#define TYPE_MC6        (6 << 60)
#define TYPE_ICOUNT     (3 << 60)
#define HIT0            (1 << 22)
#define MATCH(value)    ((value) << 7)
#define MODE_M          (1 << 6)
#define MODE_S          (1 << 4)
#define MODE_U          (1 << 3)
#define EXECUTE         (1 << 2)
#define STORE           (1 << 1)
#define LOAD            (1 << 0)
#define MSTATUS_MPP     (3 << 11)
#define TCONTROL_MTE    (1 << 3)

// Select a trigger, point it at an address register, and write its tdata1
.macro trigger_on index, reg, control
    li      t0, \index
    csrw    tselect, t0
    csrw    tdata2, \reg
    li      t0, \control
    csrw    tdata1, t0
.endm

.macro trigger_off index
    li      t0, \index
    csrw    tselect, t0
    li      t0, TYPE_DISABLED
    csrw    tdata1, t0
.endm

// Fail unless the last trap was a breakpoint at label with this tval and count
.macro expect_break label, tval_reg, count, code
    mln_expect_trap MLN_CAUSE_BREAKPOINT, \count, \code
    mln_expect_tval \tval_reg, \code + 1
    la      t6, mln_trap_frame
    ld      t5, MLN_TF_EPC(t6)
    la      t4, \label
    beq     t4, t5, .Lepc_ok\@
    li      a0, \code + 2
    j       mln_fail_exit
.Lepc_ok\@:
.endm
