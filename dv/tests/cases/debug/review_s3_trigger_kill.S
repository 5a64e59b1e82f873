// Review S3 with a trigger, compared with QEMU: behind a missing load, an ahead bnez on a pseudo-random
// bit falls through to an instruction watched by an execute trigger (action 0, S-mode). When the branch is
// taken but predicted not taken, the poisoned instruction is killed in E1 and the ahead thread must go on.
// When it is not taken, the instruction runs and takes its breakpoint in both models.
#include "mln_test.h"
#include "debug_test.h"

#define ROUNDS 64

    .text
    .globl main
main:
    csrw    CSR_TSELECT, zero
    la      t0, watched
    csrw    CSR_TDATA2, t0
    li      t0, MC6_TYPE | MC6_EXECUTE | MC6_S
    csrw    CSR_TDATA1, t0
    la      s0, cold
    li      s2, ROUNDS
    li      s3, 0
    li      s4, 0
    li      s5, 0x2545f491
    enter_mode 1, s_rounds

s_rounds:
    mln_resume MLN_RESUME_SKIP
1:
    ld      t0, 0(s0)
    add     s4, s4, t0
    // next pseudo-random bit, from registers only, so the branch resolves in the ahead thread
    slli    t1, s5, 13
    xor     s5, s5, t1
    srli    t1, s5, 7
    xor     s5, s5, t1
    andi    a1, s5, 0x10
    bnez    a1, 2f
watched:
    addi    s3, s3, 1
2:
    addi    s0, s0, 64
    addi    s2, s2, -1
    bnez    s2, 1b
    mln_resume_in_m m_done
    ecall

m_done:
    csrw    CSR_TDATA1, zero
    mln_resume MLN_RESUME_NONE
    li      a0, 0
    ret

    .data
    .balign 64
cold:
    mln_cold_lines ROUNDS, 59
