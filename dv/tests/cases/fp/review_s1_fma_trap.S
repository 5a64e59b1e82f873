// Review S1: an fmadd.d that does not retire because W takes an interrupt at it, or because the load
// paired ahead of it faults, must leave f1 untouched. Each case runs at every alignment of the pair, and
// f1 is stored after each so that a second application shows at once.
#include "mln_test.h"

#define MSIE    (1 << 3)
#define MTIE    (1 << 7)

// A load that faults in slot 0 with the fmadd.d in slot 1, at offset 0 to 3 in its fetch block
.macro fault_pair offset, base
    .balign 16
    .rept \offset
    addi    s5, s5, 1
    .endr
    ld      a0, 0(\base)
    fmadd.d f1, f1, f2, f3
    fsd     f1, 0(s1)
    addi    s1, s1, 8
.endm

// Software interrupt made pending while MIE is clear and opened just ahead of the fmadd.d
.macro soft_irq_case offset
    li      t0, 1
    sw      t0, 0(s2)
    wfi
    .balign 16
    .rept \offset
    addi    s5, s5, 1
    .endr
    csrsi   mstatus, 8
    fmadd.d f1, f1, f2, f3
    csrci   mstatus, 8
    fsd     f1, 0(s1)
    addi    s1, s1, 8
.endm

// The same with the timer, whose handler moves mtimecmp out of reach
.macro timer_irq_case offset
    sd      zero, 0(s3)
    wfi
    .balign 16
    .rept \offset
    addi    s5, s5, 1
    .endr
    csrsi   mstatus, 8
    fmadd.d f1, f1, f2, f3
    fmadd.d f4, f1, f2, f3
    csrci   mstatus, 8
    fsd     f1, 0(s1)
    fsd     f4, 8(s1)
    addi    s1, s1, 16
.endm

    .text
    .globl main
main:
    li      t0, 0x2000
    csrs    mstatus, t0
    fscsr   zero
    la      s1, results
    li      s2, MLN_CLINT_MSIP
    li      s3, MLN_CLINT_MTIMECMP
    li      s5, 0
    li      a1, 0x3ff8000000000000
    fmv.d.x f1, a1
    fmv.d.x f2, a1
    li      a1, 0x3ff0000000000000
    fmv.d.x f3, a1

    // faulting loads: the bus hole and the debug-module hole (no debug module in these runs)
    mln_resume MLN_RESUME_SKIP
    li      s8, MLN_ERROR_ADDR
    li      s9, 0x100
    fault_pair 0, s8
    fault_pair 1, s8
    fault_pair 2, s8
    fault_pair 3, s8
    fault_pair 0, s9
    fault_pair 1, s9
    fault_pair 2, s9
    fault_pair 3, s9
    mln_expect_trap MLN_CAUSE_LOAD_ACCESS, 8, 1
    mln_resume MLN_RESUME_NONE

    // interrupts taken at the fmadd.d
    li      t0, MSIE | MTIE
    csrs    mie, t0
    soft_irq_case 0
    soft_irq_case 1
    soft_irq_case 2
    soft_irq_case 3
    timer_irq_case 0
    timer_irq_case 1
    timer_irq_case 2
    timer_irq_case 3
    li      t0, MSIE | MTIE
    csrc    mie, t0

    li      a0, 0
    ret

    .data
    .balign 64
results:
    .skip 8 * 32
