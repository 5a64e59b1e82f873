// Interrupts swept across the A/D swap of a store's cold Sv39 walk; D stays clear in front of the store
#include "mln_test.h"

#define IRQ_LEVEL   0x00200000
#define IRQ_RAISE   0x00200004
#define CAUSE_MEI   (MLN_IRQ | 11)
#define MEIE        (1 << 11)

#define VA_DATA   0x40000000
#define DATA_PA   0x80800000

// Delays of the raise after its write's B response, from a few cycles before the leaf line's first beat
// to a few past the swap at fixed latency
#define DELAY_FIRST 236
#define DELAY_LAST  258

// Fail codes, the first six with the delay of the round in the low 12 bits
#define CODE_D_BEFORE_STORE  0x1000
#define CODE_D_AFTER_STORE   0x2000
#define CODE_DATA            0x3000
#define CODE_D_AT_END        0x4000
#define CODE_IRQ_PC          0x5000
#define CODE_ROUND_TRAP      0x6000
#define CODE_NONE_IN_FRONT   0x7000
#define CODE_NONE_BEHIND     0x8000

// Fail with code plus the delay in s4
.macro fail_round code
    li      a0, \code
    or      a0, a0, s4
    j       mln_fail_exit
.endm

    .text
    .globl main
main:
    la      t0, trap_entry
    csrw    mtvec, t0
    li      t0, MEIE
    csrs    mie, t0

    // identity gigapages for I/O and RAM, and three levels for the page at VA_DATA
    li      s0, DATA_PA
    li      t2, 0
    mln_set_pte pt_root, 0, t2, MLN_PTE_LEAF & ~MLN_PTE_X
    li      t2, 0x80000000
    mln_set_pte pt_root, 2, t2, MLN_PTE_LEAF
    la      t2, pt_l1
    mln_set_pte pt_root, 1, t2, MLN_PTE_V
    la      t2, pt_l0
    mln_set_pte pt_l1, 0, t2, MLN_PTE_V
    la      t0, pt_root
    srli    t0, t0, 12
    li      t1, 8 << 60
    or      t0, t0, t1
    csrw    satp, t0

    // s5 and s8 count the interrupts taken in front of the store and behind it, s6 every round
    la      s9, pt_l0
    li      s2, IRQ_RAISE
    la      s3, irq_count
    li      s7, VA_DATA
    li      s6, 0

    // leaf PTE with A clear, then with A set
    li      s1, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W
section:
    li      s4, DELAY_FIRST
    li      s5, 0
    li      s8, 0
round:
    addi    s6, s6, 1

    // leaf PTE and data reset, TLBs emptied, every line cold, then the two upper levels warm again
    srli    t0, s0, 12
    slli    t0, t0, 10
    or      t0, t0, s1
    sd      t0, 0(s9)
    sd      zero, 0(s0)
    sfence.vma
    mln_cold_caches
    la      t0, pt_root
    ld      t0, 8(t0)
    la      t0, pt_l1
    ld      t0, 0(t0)

    li      a1, 0x5a000000
    or      a1, a1, s4
    mln_resume_in_m s_back
    li      t4, 3 << 11
    csrc    mstatus, t4
    li      t4, 1 << 11
    csrs    mstatus, t4
    la      t4, s_code
    csrw    mepc, t4
    mret

s_code:
    sw      s4, 0(s2)
the_store:
    sd      a1, 0(s7)
after_store:
    ld      t0, 0(s3)
    bne     t0, s6, after_store
s_ecall:
    ecall

s_back:
    // the ecall is the only trap to reach crt0's handler
    la      t0, mln_trap_frame
    ld      t1, MLN_TF_CAUSE(t0)
    li      t2, MLN_CAUSE_ECALL_S
    beq     t1, t2, 1f
    fail_round CODE_ROUND_TRAP
1:
    // the store landed and set D
    ld      t0, 0(s0)
    beq     t0, a1, 1f
    fail_round CODE_DATA
1:
    ld      t0, 0(s9)
    andi    t0, t0, MLN_PTE_A | MLN_PTE_D
    li      t1, MLN_PTE_A | MLN_PTE_D
    beq     t0, t1, 1f
    fail_round CODE_D_AT_END
1:
    addi    s4, s4, 1
    li      t0, DELAY_LAST
    bleu    s4, t0, round

    // the sweep must straddle the store
    bnez    s5, 1f
    mln_fail CODE_NONE_IN_FRONT
1:
    bnez    s8, 1f
    mln_fail CODE_NONE_BEHIND
1:
    andi    t0, s1, MLN_PTE_A
    ori     s1, s1, MLN_PTE_A
    beqz    t0, section

    csrw    satp, zero
    sfence.vma
    mln_pass

// The leaf PTE is loaded right after mcause. An interrupt at the store must find D clear, and one behind
// it must find D set. s10 and s11 belong to this handler.
    .balign 4
trap_entry:
    csrw    mscratch, t0
    csrr    t0, mcause
    ld      s10, 0(s9)
    bgez    t0, pass_on
    li      s11, CAUSE_MEI
    beq     t0, s11, 1f
    mln_fail 0x300
1:
    csrr    t0, mepc
    la      s11, the_store
    bne     t0, s11, behind
    andi    s11, s10, MLN_PTE_D
    beqz    s11, 1f
    fail_round CODE_D_BEFORE_STORE
1:
    addi    s5, s5, 1
    j       irq_clear
behind:
    la      s11, after_store
    bltu    t0, s11, irq_pc
    la      s11, s_ecall
    bgeu    t0, s11, irq_pc
    andi    s11, s10, MLN_PTE_D
    bnez    s11, 1f
    fail_round CODE_D_AFTER_STORE
1:
    addi    s8, s8, 1
irq_clear:
    li      t0, IRQ_LEVEL
    sw      zero, 0(t0)
1:
    lw      s11, 0(t0)
    bnez    s11, 1b
    ld      s11, 0(s3)
    addi    s11, s11, 1
    sd      s11, 0(s3)
    csrr    t0, mscratch
    mret
irq_pc:
    fail_round CODE_IRQ_PC
pass_on:
    csrr    t0, mscratch
    j       mln_trap_entry

    .data
    .balign 64
irq_count:
    .dword 0

    .bss
    .balign 4096
pt_root:
    .skip 4096
pt_l1:
    .skip 4096
pt_l0:
    .skip 4096
