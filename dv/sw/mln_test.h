// Test program support for the Mullion test system
#ifndef MLN_TEST_H
#define MLN_TEST_H

// Memory map
#define MLN_RAM_BASE        0x80000000
#define MLN_RAM_SIZE        0x08000000
#define MLN_FINISHER        0x00100000
#define MLN_UART_TX         0x10000000
#define MLN_CLINT           0x02000000
#define MLN_CLINT_MSIP      (MLN_CLINT + 0x0)
#define MLN_CLINT_MTIMECMP  (MLN_CLINT + 0x4000)
#define MLN_CLINT_MTIME     (MLN_CLINT + 0xBFF8)

// Unmapped in the testbench and in QEMU's virt machine, so both fault
#define MLN_ERROR_ADDR      0x88000000

// Speculation programs: the line that aimed snoops target (+snoop_line), and the UART line-status register,
// whose uncached reads the testbench counts
#define MLN_SNOOP_LINE      0x80710000
#define MLN_UART_LSR        (MLN_UART_TX + 5)

// Test finisher codes
#define MLN_FINISH_PASS     0x5555
#define MLN_FINISH_FAIL     0x3333

// Cold flush of the testbench, which QEMU lacks, so only self-checking and debug programs use it
#define MLN_COLD_FLUSH      0x00200008

// Sv39 PTE bits
#define MLN_PTE_V           0x01
#define MLN_PTE_R           0x02
#define MLN_PTE_W           0x04
#define MLN_PTE_X           0x08
#define MLN_PTE_U           0x10
#define MLN_PTE_G           0x20
#define MLN_PTE_A           0x40
#define MLN_PTE_D           0x80
#define MLN_PTE_LEAF        (MLN_PTE_V | MLN_PTE_R | MLN_PTE_W | MLN_PTE_X | MLN_PTE_A | MLN_PTE_D)

// Trap frame kept by the default handler in crt0.S
#define MLN_TF_CAUSE        0
#define MLN_TF_EPC          8
#define MLN_TF_TVAL         16
#define MLN_TF_COUNT        24
#define MLN_TF_RESUME       32
#define MLN_TF_SAVE         40
#define MLN_TF_SIZE         64

// Values for MLN_TF_RESUME other than an address (an odd address resumes in M-mode)
#define MLN_RESUME_NONE     0
#define MLN_RESUME_SKIP     1

// Exception causes
#define MLN_CAUSE_FETCH_MISALIGNED  0
#define MLN_CAUSE_FETCH_ACCESS      1
#define MLN_CAUSE_ILLEGAL           2
#define MLN_CAUSE_BREAKPOINT        3
#define MLN_CAUSE_LOAD_MISALIGNED   4
#define MLN_CAUSE_LOAD_ACCESS       5
#define MLN_CAUSE_STORE_MISALIGNED  6
#define MLN_CAUSE_STORE_ACCESS      7
#define MLN_CAUSE_ECALL_U           8
#define MLN_CAUSE_ECALL_S           9
#define MLN_CAUSE_ECALL_M           11
#define MLN_CAUSE_FETCH_PAGE        12
#define MLN_CAUSE_LOAD_PAGE         13
#define MLN_CAUSE_STORE_PAGE        15
#define MLN_IRQ                     0x8000000000000000

// Fail codes that crt0.S itself uses
#define MLN_CODE_TRAP               0x100

#ifdef __ASSEMBLER__

// t6 is the scratch register of every check macro

.macro mln_pass
    li      t6, MLN_FINISHER
    li      t5, MLN_FINISH_PASS
    sw      t5, 0(t6)
.Lmln_hang\@:
    j       .Lmln_hang\@
.endm

.macro mln_fail code
    li      a0, \code
    j       mln_fail_exit
.endm

// Fail with code unless reg equals value
.macro mln_check reg, value, code
    li      t6, \value
    beq     \reg, t6, .Lmln_ok\@
    li      a0, \code
    j       mln_fail_exit
.Lmln_ok\@:
.endm

// Fail with code unless the two registers are equal
.macro mln_check_reg reg, other, code
    beq     \reg, \other, .Lmln_ok\@
    li      a0, \code
    j       mln_fail_exit
.Lmln_ok\@:
.endm

// Resume mode of the default handler (MLN_RESUME_* or an address register)
.macro mln_resume mode
    la      t6, mln_trap_frame
    li      t5, \mode
    sd      t5, MLN_TF_RESUME(t6)
.endm

.macro mln_resume_at label
    la      t6, mln_trap_frame
    la      t5, \label
    sd      t5, MLN_TF_RESUME(t6)
.endm

// Resume at label in M-mode, whatever mode trapped
.macro mln_resume_in_m label
    la      t6, mln_trap_frame
    la      t5, \label + 1
    sd      t5, MLN_TF_RESUME(t6)
.endm

// Fail unless the last trap had this cause and the trap count is count
.macro mln_expect_trap cause, count, code
    la      t6, mln_trap_frame
    ld      t5, MLN_TF_CAUSE(t6)
    li      t4, \cause
    bne     t5, t4, .Lmln_bad\@
    ld      t5, MLN_TF_COUNT(t6)
    li      t4, \count
    beq     t5, t4, .Lmln_ok\@
.Lmln_bad\@:
    li      a0, \code
    j       mln_fail_exit
.Lmln_ok\@:
.endm

// Fail unless the last trap value equals reg
.macro mln_expect_tval reg, code
    la      t6, mln_trap_frame
    ld      t5, MLN_TF_TVAL(t6)
    beq     t5, \reg, .Lmln_ok\@
    li      a0, \code
    j       mln_fail_exit
.Lmln_ok\@:
.endm

// One 8-byte value at the start of each of count 64-byte lines, drawn from a linear congruential sequence;
// the lines are cold when the program starts
.macro mln_cold_lines count, seed
    .set .Lmln_value\@, \seed
    .rept \count
    .dword .Lmln_value\@
    .skip 56
    .set .Lmln_value\@, (.Lmln_value\@ * 1103515245 + 12345) & 0x7fffffff
    .endr
.endm

// Spin for the count in reg, which ends at zero
.macro mln_spin reg
.Lmln_spin\@:
    addi    \reg, \reg, -1
    bnez    \reg, .Lmln_spin\@
.endm

.macro mln_putc char
    li      t6, MLN_UART_TX
    li      t5, \char
    sb      t5, 0(t6)
.endm

// Print a zero-terminated string
.macro mln_puts label
    la      t5, \label
    li      t6, MLN_UART_TX
.Lmln_next\@:
    lbu     t4, 0(t5)
    beqz    t4, .Lmln_done\@
    sb      t4, 0(t6)
    addi    t5, t5, 1
    j       .Lmln_next\@
.Lmln_done\@:
.endm

// Entry index of table to the page at the physical address in pa with flags; clobbers t0 and t1
.macro mln_set_pte table, index, pa, flags
    srli    t0, \pa, 12
    slli    t0, t0, 10
    ori     t0, t0, \flags
    la      t1, \table
    sd      t0, (\index * 8)(t1)
.endm

// Snoop every line out of the core and empty the L2, so the next accesses go to DRAM; clobbers t0 and t1
.macro mln_cold_caches
    li      t0, MLN_COLD_FLUSH
    li      t1, 1
    sw      t1, 0(t0)
.Lmln_cold\@:
    lw      t1, 0(t0)
    bnez    t1, .Lmln_cold\@
.endm

#else

#include <stdint.h>

extern volatile uint64_t mln_trap_frame[MLN_TF_SIZE / 8];
void mln_fail_exit(long code) __attribute__((noreturn));

static inline void mln_pass(void)
{
    *(volatile uint32_t *)MLN_FINISHER = MLN_FINISH_PASS;
    for (;;) {
    }
}

static inline void mln_fail(long code)
{
    mln_fail_exit(code);
}

static inline void mln_putc(char c)
{
    *(volatile uint8_t *)MLN_UART_TX = (uint8_t)c;
}

static inline void mln_puts(const char *text)
{
    while (*text) {
        mln_putc(*text++);
    }
}

#endif
#endif
