// Script registers of the testbench's debug module and the debug CSR fields
#ifndef DEBUG_TEST_H
#define DEBUG_TEST_H

#define DBG_SCRIPT          0x00200100
#define DBG_HALT_AFTER      0x00
#define DBG_HALT_ON         0x04
#define DBG_VALUE           0x08
#define DBG_ACTION          0x10
#define DBG_RESULT          0x18
#define DBG_HALTS           0x20
#define DBG_EXCEPTIONS      0x24
#define DBG_LATENCY         0x28
#define DBG_RESULTS         0x2c
#define DBG_HALTED_DRAINS   0x30
#define DBG_HALTED_SNOOPS   0x34
#define DBG_PENDING         0x38

// Actions, in bits 31:24 of ACTION; bits 23:0 hold the CSR, register or cycle count
#define DBG_READ_CSR        1
#define DBG_WRITE_CSR       2
#define DBG_SET_CSR         3
#define DBG_CLEAR_CSR       4
#define DBG_ADD_CSR         5
#define DBG_READ_GPR        6
#define DBG_WRITE_GPR       7
#define DBG_READ_MEMORY     8
#define DBG_EXECUTE         9
#define DBG_WAIT            10
#define DBG_SNOOP           11
#define DBG_RESUME          12
#define DBG_REQUEST         13

// Events of HALT_ON, in bits 7:0; bits 31:8 hold the delay after the event
#define DBG_ON_REPLAY       1
#define DBG_ON_SPECULATIVE  2
#define DBG_ON_FAIL         3
#define DBG_ON_FLUSH        4

#define CSR_TSELECT         0x7a0
#define CSR_TDATA1          0x7a1
#define CSR_TDATA2          0x7a2
#define CSR_TDATA3          0x7a3
#define CSR_TINFO           0x7a4
#define CSR_TCONTROL        0x7a5
#define CSR_DCSR            0x7b0
#define CSR_DPC             0x7b1
#define CSR_DSCRATCH0       0x7b2
#define CSR_DSCRATCH1       0x7b3
#define CSR_MCYCLE          0xb00
#define CSR_MINSTRET        0xb02
#define CSR_MSTATUS         0x300
#define CSR_MEPC            0x341
#define CSR_MCAUSE          0x342
#define CSR_MTVAL           0x343

#define DCSR_PRV_MASK       0x3
#define DCSR_STEP           (1 << 2)
#define DCSR_MPRVEN         (1 << 4)
#define DCSR_CAUSE_SHIFT    6
#define DCSR_CAUSE_MASK     (7 << 6)
#define DCSR_STOPTIME       (1 << 9)
#define DCSR_STOPCOUNT      (1 << 10)
#define DCSR_STEPIE         (1 << 11)
#define DCSR_EBREAKU        (1 << 12)
#define DCSR_EBREAKS        (1 << 13)
#define DCSR_EBREAKM        (1 << 15)
#define DCSR_DEBUGVER_SHIFT 28

#define CAUSE_EBREAK        1
#define CAUSE_TRIGGER       2
#define CAUSE_HALTREQ       3
#define CAUSE_STEP          4

// mcontrol6 (type 6) and icount (type 3) in tdata1
#define MC6_TYPE            (6 << 60)
#define TDATA1_DMODE        (1 << 59)
#define MC6_LOAD            (1 << 0)
#define MC6_STORE           (1 << 1)
#define MC6_EXECUTE         (1 << 2)
#define MC6_U               (1 << 3)
#define MC6_S               (1 << 4)
#define MC6_M               (1 << 6)
#define MC6_MATCH_SHIFT     7
#define MC6_ACTION_DEBUG    (1 << 12)
#define MC6_HIT0            (1 << 22)
#define IC_TYPE             (3 << 60)
#define IC_ACTION_DEBUG     1
#define IC_U                (1 << 6)
#define IC_S                (1 << 7)
#define IC_PENDING          (1 << 8)
#define IC_M                (1 << 9)
#define IC_COUNT_SHIFT      10
#define IC_HIT              (1 << 24)
#define TYPE_DISABLED       (15 << 60)
#define TCONTROL_MTE        (1 << 3)
#define TCONTROL_MPTE       (1 << 7)

#define INSN_EBREAK         0x00100073
#define INSN_DRET           0x7b200073

#ifdef __ASSEMBLER__

// The macros use t4 and t5, and t6 for the script base

// Halt request raised cycles after the write reaches the debug module
.macro dbg_halt_after cycles
    li      t6, DBG_SCRIPT
    li      t5, \cycles
    sw      t5, DBG_HALT_AFTER(t6)
.endm

.macro dbg_halt_after_reg reg
    li      t6, DBG_SCRIPT
    sw      \reg, DBG_HALT_AFTER(t6)
.endm

// Halt request raised cycles after the first event of the kind
.macro dbg_halt_on event, cycles
    li      t6, DBG_SCRIPT
    li      t5, (\cycles << 8) | \event
    sw      t5, DBG_HALT_ON(t6)
.endm

// Append one action to the script, with no value or with an immediate value
.macro dbg_action op, argument
    li      t6, DBG_SCRIPT
    li      t5, (\op << 24) | \argument
    sw      t5, DBG_ACTION(t6)
.endm

.macro dbg_action_imm op, argument, value
    li      t6, DBG_SCRIPT
    li      t5, \value
    sd      t5, DBG_VALUE(t6)
    li      t5, (\op << 24) | \argument
    sw      t5, DBG_ACTION(t6)
.endm

.macro dbg_action_reg op, argument, reg
    li      t6, DBG_SCRIPT
    sd      \reg, DBG_VALUE(t6)
    li      t5, (\op << 24) | \argument
    sw      t5, DBG_ACTION(t6)
.endm

// Next result of a read action
.macro dbg_result reg
    li      t6, DBG_SCRIPT
    ld      \reg, DBG_RESULT(t6)
.endm

// A 32-bit counter of the debug module
.macro dbg_count reg, offset
    li      t6, DBG_SCRIPT
    lwu     \reg, \offset(t6)
.endm

// Spin until the debug module has seen count halts and the hart runs again
.macro dbg_wait_halts count
    li      t6, DBG_SCRIPT
.Ldbg_wait\@:
    lwu     t5, DBG_HALTS(t6)
    li      t4, \count
    bltu    t5, t4, .Ldbg_wait\@
.endm

// Spin until the debug module has seen as many halts as reg holds
.macro dbg_wait_halts_reg reg
    li      t6, DBG_SCRIPT
.Ldbg_wait\@:
    lwu     t5, DBG_HALTS(t6)
    bltu    t5, \reg, .Ldbg_wait\@
.endm

// Fail with code unless the next result has dcsr.cause and dcsr.prv as given
.macro dbg_expect_dcsr cause, prv, code
    dbg_result t4
    srli    t5, t4, DCSR_CAUSE_SHIFT
    andi    t5, t5, 7
    li      t6, \cause
    bne     t5, t6, .Ldbg_bad\@
    andi    t5, t4, DCSR_PRV_MASK
    li      t6, \prv
    beq     t5, t6, .Ldbg_ok\@
.Ldbg_bad\@:
    li      a0, \code
    j       mln_fail_exit
.Ldbg_ok\@:
.endm

// Fail with code unless the next result equals reg
.macro dbg_expect_reg reg, code
    dbg_result t4
    beq     t4, \reg, .Ldbg_ok\@
    li      a0, \code
    j       mln_fail_exit
.Ldbg_ok\@:
.endm

// Fail with code unless the next result equals an immediate or a label
.macro dbg_expect value, code
    dbg_result t4
    li      t5, \value
    beq     t4, t5, .Ldbg_ok\@
    li      a0, \code
    j       mln_fail_exit
.Ldbg_ok\@:
.endm

.macro dbg_expect_label label, code
    dbg_result t4
    la      t5, \label
    beq     t4, t5, .Ldbg_ok\@
    li      a0, \code
    j       mln_fail_exit
.Ldbg_ok\@:
.endm

// Fail with code unless no result is left
.macro dbg_expect_no_results code
    dbg_count t4, DBG_RESULTS
    beqz    t4, .Ldbg_ok\@
    li      a0, \code
    j       mln_fail_exit
.Ldbg_ok\@:
.endm

// Enter mode (1 S, 0 U) at label, with the gigapage of RAM open to it through PMP entry 0 of crt0.S
.macro enter_mode mode, label
    li      t4, 3 << 11
    csrc    mstatus, t4
    li      t4, \mode << 11
    csrs    mstatus, t4
    la      t4, \label
    csrw    mepc, t4
    mret
.endm

#endif
#endif
