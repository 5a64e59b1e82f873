// Illegal and reserved encodings trap with the encoding in mtval
#include "mln_test.h"

    .text
    .globl main
main:
    mln_resume MLN_RESUME_SKIP

    // reserved compressed encodings and compressed FP
    .half   0x0000                // c.addi4spn, zero immediate
    .half   0x6081                // c.lui, zero immediate
    .half   0x6101                // c.addi16sp, zero immediate
    .half   0x8002                // c.jr x0
    .half   0x4002                // c.lwsp x0
    .half   0x6002                // c.ldsp x0
    .half   0x2000                // c.fld
    .half   0x3002                // c.fldsp
    mln_expect_trap MLN_CAUSE_ILLEGAL, 8, 1

    // F and D until the FPU is present
    .word   0x00052007            // flw f0, 0(a0)
    .word   0x00a53027            // fsd f10, 0(a0)
    .word   0x00b50553            // fadd.s f10, f10, f11
    .word   0x003170d3            // fadd.s with rounding mode 7
    .word   0x00102573            // frflags a0
    mln_expect_trap MLN_CAUSE_ILLEGAL, 13, 2

    // reserved fields of base encodings
    .word   0xffffffff
    .word   0x0000000b            // custom-0
    .word   0x40b54533            // xor with funct7 0x20
    .word   0x14b54533            // xor with funct7 0x0a
    .word   0x0005451b            // OP-IMM-32, funct3 4
    .word   0x0200101b            // slliw, shift amount bit 5 set
    .word   0x00007003            // load, funct3 7
    .word   0x00004023            // store, funct3 4
    .word   0x00004073            // SYSTEM, funct3 4
    .word   0x105000f3            // wfi with rd set
    .word   0x00102063            // branch, funct3 2
    .word   0x00001067            // jalr, funct3 1
    .word   0xf800302f            // AMO, funct5 0x1f
    .word   0x0000402f            // AMO, funct3 4
    mln_expect_trap MLN_CAUSE_ILLEGAL, 27, 3

    // M-extension neighbours that are legal
    li      a1, 7
    li      a2, 2
    .word   0x02c5e53b            // remw a0, a1, a2
    mln_check a0, 1, 4
    .word   0x02c5c53b            // divw a0, a1, a2
    mln_check a0, 3, 5
    mln_expect_trap MLN_CAUSE_ILLEGAL, 27, 6
    mln_pass
