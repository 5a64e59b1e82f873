// A steady loop of ecalls, each behind a store to a cold line, a read of the snooped line and a load from
// a cold line. The testbench predicts each ecall's shadow cycle from the spacing of the last two and places
// a snoop of the line (+snoop_flush) or the next read response (+fill_flush) about that cycle. In a second
// loop each ecall comes a swept delay after stores to four cold lines, so that in some round one of their
// write-allocate fills writes its line in the shadow cycle of the ecall.
#include "mln_test.h"

#define ROUNDS 64
#define FILL_ROUNDS 64

// Spin base + round / 4 iterations, then jump into a sled of eight nops at round % 4
.macro delay base
    srli    t6, s8, 2
    addi    t6, t6, \base
    .balign 16
    mln_spin t6
    andi    t5, s8, 3
    slli    t5, t5, 2
    la      t6, 3f
    add     t6, t6, t5
    jr      t6
    .option push
    .option norvc
    .balign 16
3:
    .rept 8
    nop
    .endr
    .option pop
.endm

.macro fill_rounds base
    li      s8, FILL_ROUNDS
2:
    sd      s8, 0(s5)
    sd      s8, 64(s5)
    sd      s8, 128(s5)
    sd      s8, 192(s5)
    addi    s5, s5, 256
    delay   \base
    ecall
    addi    s8, s8, -1
    bnez    s8, 2b
.endm

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP
    li      s6, MLN_SNOOP_LINE
    li      t0, 1
    sd      t0, 0(s6)
    la      s0, cold_stores
    la      s1, cold_loads
    li      s3, 0
    li      s8, ROUNDS
1:
    sd      s8, 0(s0)
    ld      t2, 0(s6)
    add     s3, s3, t2
    ecall
    ld      t1, 0(s1)
    add     s3, s3, t1
    addi    s0, s0, 64
    addi    s1, s1, 64
    addi    s8, s8, -1
    bnez    s8, 1b

    la      s5, fill_stores
    fill_rounds 88
    fill_rounds 104

    li      a0, 0
    ret

    .data
    .balign 64
cold_stores:
    .skip ROUNDS * 64
cold_loads:
    mln_cold_lines ROUNDS, 149
fill_stores:
    .skip 2 * FILL_ROUNDS * 256
