/*
 * wk_csr.h: CSR addresses and fields of Wicklow-CPU for software (see doc/registers.rst).
 * The standard machine and supervisor CSRs are listed with the fields whose behaviour the
 * core defines; the custom machine-mode registers wkctrl, wkbuserr and wkbuserraddr are at
 * 0x7C0 to 0x7C2.
 */
#ifndef WK_CSR_H
#define WK_CSR_H

/* ---- Custom machine-mode registers ------------------------------------------------------ */
#define WK_CSR_WKCTRL 0x7C0       /* control: prefetch enables, reset all ones */
#define WK_CSR_WKBUSERR 0x7C1     /* bus-error status of write-backs */
#define WK_CSR_WKBUSERRADDR 0x7C2 /* physical line address of the recorded error */

/* wkctrl fields (1 = enabled) */
#define WK_WKCTRL_BTB_PREFETCH (1UL << 0)    /* L1-BTB prefetcher */
#define WK_WKCTRL_STREAM_PREFETCH (1UL << 1) /* D-cache stream prefetcher */
#define WK_WKCTRL_FETCH_PREFETCH (1UL << 2)  /* fetch-directed I-cache prefetch */
#define WK_WKCTRL_TAGE (1UL << 3)            /* TAGE-class direction predictor */
#define WK_WKCTRL_ITTAGE (1UL << 4)          /* indirect target predictor */
#define WK_WKCTRL_LOAD_WAIT (1UL << 5)       /* load-wait predictor */
#define WK_WKCTRL_L3BTB (1UL << 6)           /* L3-BTB (no effect without one) */
#define WK_WKCTRL_PF_SUPPRESS (1UL << 7)     /* bias-aware prefetch suppression */
#define WK_WKCTRL_ALL                                                                  \
  (WK_WKCTRL_BTB_PREFETCH | WK_WKCTRL_STREAM_PREFETCH | WK_WKCTRL_FETCH_PREFETCH |   \
   WK_WKCTRL_TAGE | WK_WKCTRL_ITTAGE | WK_WKCTRL_LOAD_WAIT | WK_WKCTRL_L3BTB |       \
   WK_WKCTRL_PF_SUPPRESS)

/* wkbuserr fields */
#define WK_WKBUSERR_PENDING (1UL << 0)  /* an error is recorded; write 1 to clear (also OVERFLOW) */
#define WK_WKBUSERR_OVERFLOW (1UL << 1) /* a further error arrived; write 1 to clear */
#define WK_WKBUSERR_RESP_SHIFT 2        /* BRESP of the recorded error: 2 SLVERR, 3 DECERR */
#define WK_WKBUSERR_RESP_MASK (0x3UL << WK_WKBUSERR_RESP_SHIFT)
#define WK_WKBUSERR_ID_SHIFT 4 /* AXI write ID of the recorded error */
#define WK_WKBUSERR_ID_MASK (0xFUL << WK_WKBUSERR_ID_SHIFT)
#define WK_BRESP_SLVERR 2
#define WK_BRESP_DECERR 3

/* wkbuserraddr: line address in bits [55:6] */
#define WK_WKBUSERRADDR_MASK 0x00FFFFFFFFFFFFC0UL

/* ---- Unprivileged counters and FP ------------------------------------------------------- */
#define WK_CSR_FFLAGS 0x001 /* only with the FPU */
#define WK_CSR_FRM 0x002
#define WK_CSR_FCSR 0x003
#define WK_CSR_CYCLE 0xC00
#define WK_CSR_TIME 0xC01
#define WK_CSR_INSTRET 0xC02
#define WK_CSR_HPMCOUNTER3 0xC03 /* hpmcounterN = WK_CSR_HPMCOUNTER3 + N - 3, N up to 31 */

/* ---- Supervisor ------------------------------------------------------------------------- */
#define WK_CSR_SSTATUS 0x100
#define WK_CSR_SIE 0x104
#define WK_CSR_STVEC 0x105
#define WK_CSR_SCOUNTEREN 0x106
#define WK_CSR_SENVCFG 0x10A
#define WK_CSR_SSCRATCH 0x140
#define WK_CSR_SEPC 0x141
#define WK_CSR_SCAUSE 0x142
#define WK_CSR_STVAL 0x143
#define WK_CSR_SIP 0x144
#define WK_CSR_SATP 0x180

/* ---- Machine ---------------------------------------------------------------------------- */
#define WK_CSR_MVENDORID 0xF11
#define WK_CSR_MARCHID 0xF12
#define WK_CSR_MIMPID 0xF13
#define WK_CSR_MHARTID 0xF14
#define WK_CSR_MCONFIGPTR 0xF15
#define WK_CSR_MSTATUS 0x300
#define WK_CSR_MISA 0x301
#define WK_CSR_MEDELEG 0x302
#define WK_CSR_MIDELEG 0x303
#define WK_CSR_MIE 0x304
#define WK_CSR_MTVEC 0x305
#define WK_CSR_MCOUNTEREN 0x306
#define WK_CSR_MENVCFG 0x30A
#define WK_CSR_MCOUNTINHIBIT 0x320
#define WK_CSR_MHPMEVENT3 0x323 /* mhpmeventN = WK_CSR_MHPMEVENT3 + N - 3 */
#define WK_CSR_MSCRATCH 0x340
#define WK_CSR_MEPC 0x341
#define WK_CSR_MCAUSE 0x342
#define WK_CSR_MTVAL 0x343
#define WK_CSR_MIP 0x344
#define WK_CSR_PMPCFG0 0x3A0 /* even pmpcfg only; entries 0 to 7 */
#define WK_CSR_PMPCFG2 0x3A2 /* entries 8 to 15 */
#define WK_CSR_PMPADDR0 0x3B0 /* pmpaddrN = WK_CSR_PMPADDR0 + N */
#define WK_CSR_MCYCLE 0xB00
#define WK_CSR_MINSTRET 0xB02
#define WK_CSR_MHPMCOUNTER3 0xB03 /* mhpmcounterN = WK_CSR_MHPMCOUNTER3 + N - 3 */

/* mstatus and sstatus fields */
#define WK_MSTATUS_SIE (1UL << 1)
#define WK_MSTATUS_MIE (1UL << 3)
#define WK_MSTATUS_SPIE (1UL << 5)
#define WK_MSTATUS_MPIE (1UL << 7)
#define WK_MSTATUS_SPP (1UL << 8)
#define WK_MSTATUS_MPP_SHIFT 11
#define WK_MSTATUS_MPP_MASK (0x3UL << WK_MSTATUS_MPP_SHIFT)
#define WK_MSTATUS_FS_SHIFT 13
#define WK_MSTATUS_FS_MASK (0x3UL << WK_MSTATUS_FS_SHIFT)
#define WK_MSTATUS_MPRV (1UL << 17)
#define WK_MSTATUS_SUM (1UL << 18)
#define WK_MSTATUS_MXR (1UL << 19)
#define WK_MSTATUS_TVM (1UL << 20)
#define WK_MSTATUS_TW (1UL << 21)
#define WK_MSTATUS_TSR (1UL << 22)
#define WK_MSTATUS_UXL_SHIFT 32 /* read-only 2 */
#define WK_MSTATUS_SXL_SHIFT 34 /* read-only 2 */
#define WK_MSTATUS_SD (1UL << 63)
#define WK_PRIV_U 0
#define WK_PRIV_S 1
#define WK_PRIV_M 3

/* misa value (read-only): RV64 A C I M S U; D and F are added with the FPU */
#define WK_MISA_VALUE 0x8000000000141105UL

/* Delegable causes (medeleg writable bits) and interrupts (mideleg writable bits) */
#define WK_MEDELEG_MASK 0x00000000000CB3FEUL
#define WK_MIDELEG_MASK 0x0000000000000222UL

/* mip and mie bits */
#define WK_IRQ_SSI 1
#define WK_IRQ_MSI 3
#define WK_IRQ_STI 5
#define WK_IRQ_MTI 7
#define WK_IRQ_SEI 9
#define WK_IRQ_MEI 11
#define WK_MIP_BIT(n) (1UL << (n))

/* mcause and scause */
#define WK_CAUSE_INTERRUPT (1UL << 63)
#define WK_EXC_INSN_MISALIGNED 0
#define WK_EXC_INSN_ACCESS 1
#define WK_EXC_ILLEGAL 2
#define WK_EXC_BREAKPOINT 3
#define WK_EXC_LOAD_MISALIGNED 4
#define WK_EXC_LOAD_ACCESS 5
#define WK_EXC_STORE_MISALIGNED 6
#define WK_EXC_STORE_ACCESS 7
#define WK_EXC_ECALL_U 8
#define WK_EXC_ECALL_S 9
#define WK_EXC_ECALL_M 11
#define WK_EXC_INSN_PAGE 12
#define WK_EXC_LOAD_PAGE 13
#define WK_EXC_STORE_PAGE 15

/* mtvec and stvec MODE */
#define WK_TVEC_DIRECT 0UL
#define WK_TVEC_VECTORED 1UL

/* satp */
#define WK_SATP_MODE_SHIFT 60
#define WK_SATP_MODE_BARE 0UL
#define WK_SATP_MODE_SV39 8UL
#define WK_SATP_ASID_SHIFT 44
#define WK_SATP_ASID_MASK (0xFFFFUL << WK_SATP_ASID_SHIFT)
#define WK_SATP_PPN_MASK 0x00000FFFFFFFFFFFUL

/* menvcfg and senvcfg */
#define WK_ENVCFG_FIOM (1UL << 0)

/* counter enables and inhibit */
#define WK_COUNTER_CY (1UL << 0)
#define WK_COUNTER_TM (1UL << 1) /* not in mcountinhibit */
#define WK_COUNTER_IR (1UL << 2)
#define WK_COUNTER_HPM(n) (1UL << (n))

/* pmpcfg byte */
#define WK_PMPCFG_R (1U << 0)
#define WK_PMPCFG_W (1U << 1)
#define WK_PMPCFG_X (1U << 2)
#define WK_PMPCFG_A_SHIFT 3
#define WK_PMPCFG_A_OFF (0U << WK_PMPCFG_A_SHIFT)
#define WK_PMPCFG_A_TOR (1U << WK_PMPCFG_A_SHIFT)
#define WK_PMPCFG_A_NA4 (2U << WK_PMPCFG_A_SHIFT)
#define WK_PMPCFG_A_NAPOT (3U << WK_PMPCFG_A_SHIFT)
#define WK_PMPCFG_L (1U << 7)
#define WK_PMP_ENTRIES 8

/* Performance events (mhpmevent values) */
#define WK_EVT_NONE 0
#define WK_EVT_L1BTB_DEMAND_MISS 1
#define WK_EVT_PFB_HIT 2
#define WK_EVT_L2BTB_OVERRIDE 3
#define WK_EVT_TAGE_OVERRIDE 4
#define WK_EVT_ICACHE_MISS 5
#define WK_EVT_DCACHE_MISS 6
#define WK_EVT_BR_MISPREDICT 7
#define WK_EVT_ITLB_MISS 8
#define WK_EVT_DTLB_MISS 9
#define WK_EVT_ORDER_REPLAY 10
#define WK_EVT_RESTEER 11
#define WK_EVT_LOAD_REPLAY 12
#define WK_EVT_L3BTB_READ 18   /* L3-BTB demand lookups */
#define WK_EVT_L3BTB_HIT 19    /* L3-BTB demand hits (the L2-BTB missed) */
#define WK_EVT_L3BTB_PF_HIT 20 /* prefetch reads answered by the L3-BTB */
#define WK_EVT_PF_SUPPRESS 21  /* prefetch triggers dropped by the suppression table */
#define WK_EVT_PFB_UNUSED 22   /* prefetch-buffer entries evicted or dropped unused */
#define WK_EVT_LSU_RP_MSHR 23  /* LQ replay after waiting for a free MSHR */
#define WK_EVT_LSU_RP_LINE 24  /* LQ replay: access not performed, parked load, no slot */
#define WK_EVT_LSU_RP_BANK 25  /* LQ replay after a fill write took its banks */
#define WK_EVT_LSU_RP_DTLB 26  /* LQ replay after waiting for the DTLB */
#define WK_EVT_LSU_RP_STORE 27 /* LQ replay after waiting for an older store */
#define WK_EVT_DC_PROBE 28     /* prefetch presence check read of the D-cache tag copy */
#define WK_EVT_DC_WALK_OP 29   /* page-table walker op in the D-cache slot */
#define WK_EVT_DC_INSTALL 30   /* D-cache line install */
#define WK_HPM_COUNTERS 8 /* mhpmcounter3 to mhpmcounter10 count */

/* ---- Access (GCC or Clang for RISC-V) --------------------------------------------------- */
#define WK_STR_(x) #x
#define WK_STR(x) WK_STR_(x)
#define wk_csr_read(csr)                                             \
  ({                                                                 \
    unsigned long wk_v_;                                             \
    __asm__ volatile("csrr %0, " WK_STR(csr) : "=r"(wk_v_)::"memory"); \
    wk_v_;                                                           \
  })
/* csrrw: writes val and returns the old value in one instruction. */
#define wk_csr_swap(csr, val)                                                          \
  ({                                                                                   \
    unsigned long wk_v_;                                                               \
    __asm__ volatile("csrrw %0, " WK_STR(csr) ", %1" : "=r"(wk_v_) : "r"((unsigned long)(val)) \
                     : "memory");                                                      \
    wk_v_;                                                                             \
  })
#define wk_csr_write(csr, val) \
  __asm__ volatile("csrw " WK_STR(csr) ", %0" ::"r"((unsigned long)(val)) : "memory")
#define wk_csr_set(csr, bits) \
  __asm__ volatile("csrs " WK_STR(csr) ", %0" ::"r"((unsigned long)(bits)) : "memory")
#define wk_csr_clear(csr, bits) \
  __asm__ volatile("csrc " WK_STR(csr) ", %0" ::"r"((unsigned long)(bits)) : "memory")

#endif /* WK_CSR_H */
