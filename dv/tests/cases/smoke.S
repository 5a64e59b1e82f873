// Smallest program: a few instructions, then pass
#include "mln_test.h"

    .text
    .globl main
main:
    li      a1, 5
    addi    a2, a1, 3
    mln_check a2, 8, 1
    mln_pass
