// A second checkpoint taken with refetch while epoch 0 replays a deferred store and loads of its word and
// of the next word of its line, with older speculative stores to both words still in the store queue. The
// take comes from a deferred branch with no BTB entry (each round calls a stub of its own) or from the
// deferred queue reaching three-quarters full. The delay before the take is swept round by round, so that
// the take lands before, during and after the store's replay (large build, both speculating policies).
#include "mln_test.h"

#define ROUNDS 64
#define SECTIONS 17
#define STUBS (9 * ROUNDS)
#define CHAIN 44
// Spin of a split round between A and the second miss, so that replay stops after A
#define SPLIT_SPIN 30

// The stores to the word and the word after it, and after them the loads of both, all behind A (t0).
// Kind 0 stores A's value to a known address, so the load of the word covers a store without data and
// defers. Kind 1 stores a known value to an address made from A, and both loads use that address. Kind 2
// is kind 1 with the load of the word at its known address, on a line that is not in the L1D, so the load
// forwards past a store without address only once it has the line, and defers on the fill. Kinds 0 and 1
// use the word at s6, kind 2 a new line (s10) every round.
.macro store_half kind, word
    sd      a4, 0(\word)
    sd      a5, 8(\word)
.if \kind == 0
    sd      t0, 0(\word)
.else
    andi    t3, t0, 0
    add     t3, t3, \word
    sd      a1, 0(t3)
.endif
.endm

.macro load_half kind, word
.if \kind == 1
    ld      a2, 0(t3)
.else
    ld      a2, 0(\word)
.endif
.if \kind == 0
    andi    t3, t0, 0
    add     t3, t3, \word
.endif
    ld      a3, 8(t3)
    add     s3, s3, a2
    add     s4, s4, a3
.endm

// Spin base + round / 4 iterations of about two cycles, then jump into a sled of eight nops at round % 4,
// which moves the take by up to two cycles more
.macro delay base
    srli    t6, s2, 2
    addi    t6, t6, \base
    .balign 16
    mln_spin t6
    andi    t5, s2, 3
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

// Trigger 0: a branch on \source in a stub that no earlier round has run, so it has no BTB entry and takes
// the second checkpoint when it defers. Trigger 1: deferred ops on \source that fill the queue to
// three-quarters, each paired with an op that retires.
.macro trigger kind, source
.if \kind == 0
    andi    t4, \source, 1
    jalr    ra, 0(s9)
    addi    s9, s9, 16
.else
    .rept CHAIN
    addi    t5, \source, 1
    addi    s8, s8, 1
    .endr
    add     s5, s5, t5
.endif
.endm

// One section: ROUNDS rounds of one store kind, one layout and one trigger. An adjacent round has the store
// and the loads right behind A in the queue and triggers on A. A split round puts a second miss B (t4)
// between A and the store, and triggers on B while replay waits for it. The store does not depend on B,
// so it replays right behind B without a load-use gap, and the ahead ops issued last before B's fill
// reach W while the store is in E1 to W.
.macro section kind, split, kind_of_trigger, base
    li      s2, ROUNDS
1:
    ld      t0, 0(s0)
.if \split
    li      t6, SPLIT_SPIN
    .balign 16
    mln_spin t6
    ld      t4, 0(s1)
.endif
.if \kind == 2
    store_half \kind, s10
.else
    store_half \kind, s6
.endif
.if \kind == 2
    load_half \kind, s10
.else
    load_half \kind, s6
.endif
    delay   \base
.if \split
    trigger \kind_of_trigger, t4
.else
    trigger \kind_of_trigger, t0
.endif
    fence
    addi    s0, s0, 64
    addi    s1, s1, 64
    addi    s10, s10, 64
    addi    a1, a1, 7
    addi    a4, a4, 11
    addi    a5, a5, 13
    addi    s2, s2, -1
    bnez    s2, 1b
.endm

    .text
    .globl main
main:
    mv      s11, ra
    la      s0, cold_a
    la      s1, cold_b
    la      s10, cold_word
    la      s6, word
    la      s9, stubs
    li      a1, 0x100
    li      a4, 0x5000
    li      a5, 0x9000
    li      s3, 0
    li      s4, 0
    li      s5, 0
    li      s8, 0

    section 0, 0, 0, 78
    section 1, 0, 0, 80
    section 2, 0, 0, 80
    section 0, 1, 0, 62
    section 0, 1, 0, 70
    section 0, 1, 0, 78
    section 0, 1, 0, 86
    section 1, 1, 0, 78
    section 2, 1, 0, 78
    section 0, 0, 1, 60
    section 1, 0, 1, 60
    section 2, 0, 1, 60
    section 0, 1, 1, 46
    section 0, 1, 1, 54
    section 0, 1, 1, 62
    section 1, 1, 1, 54
    section 2, 1, 1, 54

    li      a0, 0
    mv      ra, s11
    ret

// Stubs of the branch trigger, one fetch block each
    .balign 64
stubs:
    .rept STUBS
    .balign 16
    beqz    t4, 4f
    addi    s5, s5, 1
4:
    ret
    .endr

    .data
    .balign 64
word:
    .dword 0, 0, 0, 0, 0, 0, 0, 0
cold_a:
    mln_cold_lines SECTIONS * ROUNDS, 41
cold_b:
    mln_cold_lines SECTIONS * ROUNDS, 43
cold_word:
    mln_cold_lines SECTIONS * ROUNDS, 47
