// Halt requests swept cycle by cycle across the end of an S-mode store's Sv39 walk, whose leaf has D clear
// and sits in a line that comes from DRAM, so the walk ends with an A/D swap
#include "mln_test.h"
#include "debug_test.h"

#define VA_DATA   0x40000000
#define DATA_PA   0x80800000

// Fail codes. A dirty leaf at a halt in front of the store fails with CODE_DIRTY plus the round number.
#define CODE_TRAP      1
#define CODE_DATA      2
#define CODE_NOT_SET   3
#define CODE_RESULTS   4
#define CODE_NONE      5
#define CODE_CLEAN     6
#define CODE_DIRTY     100

    .text
    .globl main
main:
    // identity gigapages for I/O and RAM, and three levels for the page at VA_DATA
    li      t2, 0
    mln_set_pte pt_root, 0, t2, MLN_PTE_LEAF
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

    li      s0, DATA_PA
    la      s5, pt_l0
    la      s3, delays
    li      s6, 0
    li      s8, 0
    li      s9, 0
round:
    lw      s4, 0(s3)
    bltz    s4, done
    addi    s6, s6, 1

    // leaf with D clear, and A set in odd rounds
    srli    t0, s0, 12
    slli    t0, t0, 10
    ori     t0, t0, MLN_PTE_V | MLN_PTE_R | MLN_PTE_W
    andi    t2, s6, 1
    beqz    t2, leaf_ready
    ori     t0, t0, MLN_PTE_A
leaf_ready:
    sd      t0, 0(s5)
    sfence.vma

    // dpc and the leaf as the debug module sees them at the halt
    dbg_action DBG_READ_CSR, CSR_DPC
    dbg_action_reg DBG_READ_MEMORY, 0, s5
    dbg_action DBG_RESUME, 0

    // every line cold, then the two upper table lines warm, so the walk waits on the leaf's line alone
    mln_cold_caches
    la      t0, pt_root
    ld      t0, 8(t0)
    la      t0, pt_l1
    ld      t0, 0(t0)
    li      a1, -1
    sub     a1, a1, s6
    li      s7, VA_DATA
    mln_resume_in_m s_back
    enter_mode 1, s_code

s_code:
    dbg_halt_after_reg s4
store:
    sd      a1, 0(s7)
    dbg_wait_halts_reg s6
    ecall

s_back:
    // only the ecall may have trapped
    la      t0, mln_trap_frame
    ld      t1, MLN_TF_CAUSE(t0)
    li      t2, MLN_CAUSE_ECALL_S
    li      a0, CODE_TRAP
    bne     t1, t2, bad

    // A halt in front of the store must find D clear, and one behind it D set. Each round prints a letter
    // (f in front, F in front with D set, b behind), and the first F round gives the fail code.
    dbg_result t1
    dbg_result t2
    andi    t2, t2, MLN_PTE_D
    la      t3, store
    bne     t1, t3, behind
    addi    s8, s8, 1
    bnez    t2, dirty
    mln_putc 'f'
    j       landed
dirty:
    mln_putc 'F'
    bnez    s9, landed
    addi    s9, s6, CODE_DIRTY
    j       landed
behind:
    li      a0, CODE_CLEAN
    beqz    t2, bad
    mln_putc 'b'

landed:
    ld      t1, 0(s0)
    mln_check_reg t1, a1, CODE_DATA
    ld      t1, 0(s5)
    andi    t1, t1, MLN_PTE_A | MLN_PTE_D
    mln_check t1, MLN_PTE_A | MLN_PTE_D, CODE_NOT_SET
    addi    s3, s3, 4
    j       round

done:
    mln_putc '\n'
    csrw    satp, zero
    sfence.vma
    dbg_expect_no_results CODE_RESULTS
    mv      a0, s9
    bnez    a0, bad
    li      a0, CODE_NONE
    beqz    s8, bad
    mln_pass

bad:
    j       mln_fail_exit

    .data
    .balign 4
// One cycle apart around the end of the store's walk. At fixed latency the requests of 256 and 257 cycles
// on the large build, and of 254 and 255 on the small one, meet the cycles in which the swap is decided and
// offered.
delays:
    .word 244, 245, 246, 247, 248, 249, 250, 251, 252, 253, 254, 255
    .word 256, 257, 258, 259, 260, 261, 262, 263, 264, 265, 266, 267, -1

    .bss
    .balign 4096
pt_root:
    .skip 4096
pt_l1:
    .skip 4096
pt_l0:
    .skip 4096
