// Debug ROM of the testbench's debug module, linked at 0x800 (dm_halt_addr_i)
//
// Every entry saves s0 in dscratch0 and reports HALTED. A program buffer that uses s0 restores it from
// dscratch0 before its final ebreak, so a re-entry saves the right value again.

#define HALTED          0x100
#define GOING           0x104
#define RESUMING        0x108
#define EXCEPTION       0x10c
#define PROGRAM_BUFFER  0x300
#define FLAGS           0x400
#define FLAG_GO         1

    .option norvc
    .text
    .globl _start
_start:
    j       halt_entry
    nop

// dm_exception_addr_i = 0x808
exception_entry:
    sw      zero, EXCEPTION(zero)
    ebreak

halt_entry:
    csrw    dscratch0, s0
    csrr    s0, mhartid
    sw      s0, HALTED(zero)

poll:
    lw      s0, FLAGS(zero)
    andi    s0, s0, 3
    beqz    s0, poll
    andi    s0, s0, FLAG_GO
    bnez    s0, go

    sw      zero, RESUMING(zero)
    csrr    s0, dscratch0
    dret

// The program buffer may have changed since the last run
go:
    sw      zero, GOING(zero)
    csrr    s0, dscratch0
    fence.i
    j       PROGRAM_BUFFER
