// Self-modifying code made visible with fence.i
#include "mln_test.h"

    .text
    .globl main
main:
    la      s0, patch_site

    // run the routine once as built
    jal     ra, patch_site
    mln_check a0, 1, 1

    // rewrite its first instruction to li a0, 2 (addi a0, zero, 2)
    li      t0, 0x00200513
    sw      t0, 0(s0)
    fence.i
    jal     ra, patch_site
    mln_check a0, 2, 2

    // rewrite as a compressed pair: c.li a0, 3 then c.nop
    li      t0, 0x0001450d
    sw      t0, 0(s0)
    fence.i
    jal     ra, patch_site
    mln_check a0, 3, 3

    // patch in a loop, the new code running right after each fence.i
    li      s1, 0
    li      s2, 10
1:
    addi    t0, s1, 4
    slli    t0, t0, 20
    li      t1, 0x00000513
    or      t0, t0, t1
    sw      t0, 0(s0)
    fence.i
    jal     ra, patch_site
    addi    t1, s1, 4
    mln_check_reg a0, t1, 4
    addi    s1, s1, 1
    blt     s1, s2, 1b

    // patch code that lies in the same fetch block as the store
    la      s3, near_site
    li      t0, 0x00700513
    sw      t0, 0(s3)
    fence.i
    .option push
    .option norvc
near_site:
    addi    a0, zero, 6
    .option pop
    mln_check a0, 7, 5

    // a fence between ordinary stores and loads
    la      t0, scratch
    li      t1, 9
    sd      t1, 0(t0)
    fence   rw, rw
    ld      a0, 0(t0)
    fence   w, r
    fence
    mln_check a0, 9, 6
    mln_pass

    // routine rewritten at run time, kept four bytes wide
    .balign 16
    .option push
    .option norvc
patch_site:
    addi    a0, zero, 1
    ret
    .option pop

    .bss
scratch:
    .skip   8
