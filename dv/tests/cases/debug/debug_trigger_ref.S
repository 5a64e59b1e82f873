// Breakpoint exceptions (action 0) from triggers in S-mode, compared with QEMU: an execute trigger, a load
// trigger on a load that runs behind a cold miss, and a store trigger on a store whose address and one
// whose data come from cold misses. QEMU has two triggers and no tcontrol, and it matches any access that
// overlaps the eight bytes at tdata2, so every watched doubleword is touched only at its own address.
#include "mln_test.h"
#include "debug_test.h"

    .text
    .globl main
main:
    csrw    CSR_TSELECT, zero
    la      t0, exec_target
    csrw    CSR_TDATA2, t0
    li      t0, MC6_TYPE | MC6_EXECUTE | MC6_S
    csrw    CSR_TDATA1, t0
    li      t0, 1
    csrw    CSR_TSELECT, t0
    la      s4, watched_load
    csrw    CSR_TDATA2, s4
    li      t0, MC6_TYPE | MC6_LOAD | MC6_S
    csrw    CSR_TDATA1, t0
    la      s5, lines
    la      s7, younger
    li      a2, 0
    li      a5, 0
    enter_mode 1, s_loads

s_loads:
    mln_resume_at exec_back
    nop
exec_target:
    addi    a2, a2, 1
exec_back:
    mln_resume_at load_back
    ld      a3, 0(s5)
    ld      a4, 0(s4)
    addi    a5, a5, 1
    sd      a5, 0(s7)
load_back:
    ld      a3, 64(s5)
    addi    a5, a5, 2
    sd      a5, 8(s7)
    mln_resume_in_m m_stores
    ecall

m_stores:
    li      t0, 1
    csrw    CSR_TSELECT, t0
    la      s4, watched_store
    csrw    CSR_TDATA2, s4
    li      t0, MC6_TYPE | MC6_STORE | MC6_S
    csrw    CSR_TDATA1, t0
    li      a6, 0x66
    enter_mode 1, s_stores

s_stores:
    mln_resume_at address_back
    la      t0, pointer
    ld      a7, 0(t0)
    sd      a6, 0(a7)
    sd      a6, 16(s7)
address_back:
    mln_resume_at data_back
    ld      a3, 128(s5)
    sd      a3, 0(s4)
    sd      a3, 24(s7)
data_back:
    mln_resume_in_m m_end
    ecall

m_end:
    csrw    CSR_TDATA1, zero
    csrw    CSR_TSELECT, zero
    csrw    CSR_TDATA1, zero
    mln_check a2, 0, 1
    mln_expect_trap MLN_CAUSE_ECALL_S, 6, 2
    mln_pass

    .data
    .balign 64
watched_load:
    .dword 0x1234
    .balign 64
watched_store:
    .dword 0x4321
    .balign 64
younger:
    .dword 0, 0, 0, 0
    .balign 64
pointer:
    .dword watched_store
    .balign 64
lines:
    mln_cold_lines 3, 8191
