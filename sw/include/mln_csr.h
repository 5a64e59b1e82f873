/* Mullion-CPU custom CSRs, interrupt and counter numbers */

#ifndef MLN_CSR_H
#define MLN_CSR_H

/*
 * Every value is a plain integer so that the header can be included from
 * assembly (.S) as well as from C.
 */

/* Custom machine-mode CSRs */
#define MLN_CSR_MLNSPEC 0x7C0
#define MLN_CSR_MLNERR  0x7C1

/*
 * mlnspec: speculation policy in bits [1:0]. Writing 3 leaves the field
 * unchanged. The small build has no simultaneous policy and reads a written
 * 2 back as 1.
 */
#define MLN_MLNSPEC_POLICY_SHIFT        0
#define MLN_MLNSPEC_POLICY_MASK         0x3
#define MLN_MLNSPEC_POLICY_OFF          0
#define MLN_MLNSPEC_POLICY_EXCLUSIVE    1
#define MLN_MLNSPEC_POLICY_SIMULTANEOUS 2

/*
 * mlnerr: sticky bus error status. The bits are set by hardware and cleared
 * by writing ones with csrw; any bit set raises the bus-error interrupt. With
 * csrs and csrc the written value is formed from the old value first, as for
 * every CSR, and its ones then clear, so csrw is the instruction to use.
 */
#define MLN_MLNERR_FILL_STORE 0x1 /* committed store dropped after its fill erred */
#define MLN_MLNERR_WRITE_RESP 0x2 /* write response error */

/*
 * Bus-error local interrupt (mcause/scause 16 with the interrupt bit set),
 * enabled by mie bit 16. mideleg bit 16 is writable, so the interrupt can be
 * handed to S mode like SSI, STI and SEI; sie and sip then show bit 16. It has
 * the lowest priority among the interrupts of one mode.
 */
#define MLN_IRQ_BUS_ERROR 16
#define MLN_MIP_BUS_ERROR 0x10000

/* Counters: mhpmcounter3..10 count; 11..31 and their events read zero */
#define MLN_HPM_COUNTER_FIRST 3
#define MLN_HPM_COUNTER_LAST  10

/* PMP: 16 entries in pmpcfg0 and pmpcfg2, 4-byte granularity */
#define MLN_PMP_ENTRIES 16

/* mhpmevent values; a value above 35 is written as MLN_HPM_NONE */
#define MLN_HPM_NONE                       0
#define MLN_HPM_CYCLES_NON_SPEC            1
#define MLN_HPM_CYCLES_SPEC                2
#define MLN_HPM_CYCLES_REEXECUTE           3
#define MLN_HPM_CYCLES_SCOUT               4
#define MLN_HPM_CHECKPOINT_TAKE            5
#define MLN_HPM_COMMIT                     6
#define MLN_HPM_FAIL_MISPREDICT            7
#define MLN_HPM_FAIL_SNOOP                 8
#define MLN_HPM_FAIL_ALIAS                 9
#define MLN_HPM_FAIL_POISON                10
#define MLN_HPM_FAIL_INTERRUPT             11
#define MLN_HPM_FAIL_OTHER                 12
#define MLN_HPM_DEFERRED                   13
#define MLN_HPM_REPLAYED                   14
#define MLN_HPM_SCOUT_ENTRY                15
#define MLN_HPM_CASCADED_PAIR              16
#define MLN_HPM_MSHR_OCCUPANCY             17
#define MLN_HPM_MISS_OUTSTANDING           18
#define MLN_HPM_REDIRECT_LATENCY_CKPT      19
#define MLN_HPM_REDIRECT_COUNT_CKPT        20
#define MLN_HPM_REDIRECT_LATENCY_COMMITTED 21
#define MLN_HPM_REDIRECT_COUNT_COMMITTED   22
#define MLN_HPM_L1D_MISS                   23
#define MLN_HPM_L1I_MISS                   24
#define MLN_HPM_DTLB_MISS                  25
#define MLN_HPM_ITLB_MISS                  26
#define MLN_HPM_BRANCH_MISPREDICT          27
#define MLN_HPM_DUAL_ISSUE                 28
#define MLN_HPM_LOAD_USE_BUBBLE            29
#define MLN_HPM_STORE_DRAIN                30
#define MLN_HPM_WALK                       31
#define MLN_HPM_FP_RETIRED                 32
#define MLN_HPM_FP_FMA_ISSUED              33
#define MLN_HPM_FP_DIV_BUSY                34
#define MLN_HPM_FP_REPLAYED                35

/* C accessors; the CSR argument is a number or one of the names above */
#if !defined(__ASSEMBLER__)

#define MLN_CSR_STRING_(x) #x
#define MLN_CSR_STRING(x)  MLN_CSR_STRING_(x)

#define MLN_CSR_READ(csr)                                                      \
  ({                                                                           \
    unsigned long mln_csr_value_;                                              \
    __asm__ volatile("csrr %0, " MLN_CSR_STRING(csr) : "=r"(mln_csr_value_));  \
    mln_csr_value_;                                                            \
  })

#define MLN_CSR_WRITE(csr, value)                                              \
  __asm__ volatile("csrw " MLN_CSR_STRING(csr) ", %0" : : "r"(value))

#endif

#endif /* MLN_CSR_H */
