/* Lodi-DBT CSRs: DBT control, stride prefetcher, firmware state, bus-error status, machine timer compare and the vector state */
#ifndef LOD_CSR_H
#define LOD_CSR_H

/* DBT CSRs, custom machine read/write space */
#define LOD_CSR_DBTCTRL         0x7C0
#define LOD_CSR_DBTHOT          0x7C1
#define LOD_CSR_DBTFLIP         0x7C2
#define LOD_CSR_DBTMISSTIMER    0x7C3
#define LOD_CSR_DBTTCBASE       0x7C4
#define LOD_CSR_DBTTCMASK       0x7C5
#define LOD_CSR_DBTHASHBASE     0x7C6
#define LOD_CSR_DBTHASHSIZE     0x7C7
#define LOD_CSR_DBTBITMAP       0x7C8
#define LOD_CSR_DBTUINTVEC      0x7C9
#define LOD_CSR_DBTFWVEC        0x7CA
#define LOD_CSR_DBTSTATUS       0x7CB

/* Stride prefetcher control and counters */
#define LOD_CSR_DBTPREFETCH     0x7CD
#define LOD_CSR_DBTPFISSUED     0x7CE
#define LOD_CSR_DBTPFDROPPED    0x7CF
#define LOD_CSR_DBTPFUSED       0x7D1

/* Machine timer compare */
#define LOD_CSR_MTIMECMP        0x7D0

/* Firmware CSRs */
#define LOD_CSR_FWRESUMEPC      0x7E0
#define LOD_CSR_FWRESUMEMODE    0x7E1
#define LOD_CSR_FWUINTCAUSE     0x7E2
#define LOD_CSR_FWUINTADDR      0x7E3
#define LOD_CSR_FWEXCCAUSE      0x7E4
#define LOD_CSR_FWEXCPC         0x7E5
#define LOD_CSR_FWEXCTVAL       0x7E6
#define LOD_CSR_FWEXCPRIV       0x7E7
#define LOD_CSR_FWCKPTPC        0x7E8
#define LOD_CSR_FWCKPTNATIVE    0x7E9

/* dbtctrl; reset value is LOD_DBTCTRL_GUEST alone, and only reset clears LOCK */
#define LOD_DBTCTRL_GUEST       (1ULL << 0)
#define LOD_DBTCTRL_NATIVE      (1ULL << 1)
#define LOD_DBTCTRL_RUNAHEAD    (1ULL << 2)
#define LOD_DBTCTRL_PROFILE     (1ULL << 3)
#define LOD_DBTCTRL_LOOKUP      (1ULL << 4)
#define LOD_DBTCTRL_LOCK        (1ULL << 63)

/* Profiling and runahead settings, bits 15:0 */
#define LOD_DBTHOT_MASK         0xFFFFULL
#define LOD_DBTFLIP_MASK        0xFFFFULL
#define LOD_DBTMISSTIMER_MASK   0xFFFFULL

/* Translation cache range [base, base | ~mask]; a mask of 0 disables it */
#define LOD_DBTTCBASE_MASK      0xFFFFFFF000ULL
#define LOD_DBTTCMASK_MASK      0xFFFFFFFFFFULL

/* Hash table of 2^size buckets of 64 bytes, and the translated-page bitmap */
#define LOD_DBTHASHBASE_MASK    0xFFFFFFFFC0ULL
#define LOD_DBTHASHSIZE_MASK    0x1FULL
#define LOD_DBTHASH_BUCKET_SIZE 64
#define LOD_DBTBITMAP_MASK      0xFFFFFFFFFFULL

/* Native vectors are 4-byte aligned */
#define LOD_DBTVEC_MASK         0xFFFFFFFFFFFFFFFCULL

/* dbtprefetch; reset value 0x440: off, distance 4, at most 4 MSHRs */
#define LOD_DBTPREFETCH_ENABLE         (1ULL << 0)
#define LOD_DBTPREFETCH_DISTANCE_SHIFT 4
#define LOD_DBTPREFETCH_DISTANCE_MASK  (0xFULL << LOD_DBTPREFETCH_DISTANCE_SHIFT)
#define LOD_DBTPREFETCH_LIMIT_SHIFT    8
#define LOD_DBTPREFETCH_LIMIT_MASK     (0xFULL << LOD_DBTPREFETCH_LIMIT_SHIFT)
#define LOD_DBTPREFETCH_RESET          0x440ULL

/* Prefetch counters: bits 31:0, reset 0, writable, wrap */
#define LOD_DBTPF_COUNT_MASK           0xFFFFFFFFULL

/* dbtstatus; software clears a bit by writing 0 */
#define LOD_DBTSTATUS_BUSERR    (1ULL << 0)
#define LOD_DBTSTATUS_LOOKUPERR (1ULL << 1)

/* Bus-error interrupt: mcause code, and its bit in mip and mie */
#define LOD_IRQ_BUSERR          16
#define LOD_MIP_BUSERR          (1ULL << LOD_IRQ_BUSERR)

/* fwresumemode */
#define LOD_FWRESUMEMODE_NATIVE     (1ULL << 0)
#define LOD_FWRESUMEMODE_PRIV_SHIFT 1
#define LOD_FWRESUMEMODE_PRIV_MASK  (3ULL << LOD_FWRESUMEMODE_PRIV_SHIFT)

/* fwuintcause values */
#define LOD_UINT_HOT            1
#define LOD_UINT_FLIP           2
#define LOD_UINT_CODE_MODIFIED  3

/* fwexccause holds an mcause exception code (bits 5:0), fwexcpriv a privilege (bits 1:0) */
#define LOD_FWEXCCAUSE_MASK     0x3FULL
#define LOD_FWEXCPRIV_MASK      0x3ULL

/* Privilege levels as the CSRs encode them */
#define LOD_PRIV_U              0
#define LOD_PRIV_S              1
#define LOD_PRIV_M              3

/* Vector CSRs; each is illegal while mstatus.VS is Off, and vl, vtype and vlenb are read-only */
#define LOD_CSR_VSTART          0x008
#define LOD_CSR_VXSAT           0x009
#define LOD_CSR_VXRM            0x00A
#define LOD_CSR_VCSR            0x00F
#define LOD_CSR_VL              0xC20
#define LOD_CSR_VTYPE           0xC21
#define LOD_CSR_VLENB           0xC22

#define LOD_VLEN                128
#define LOD_VLENB               16
#define LOD_ELEN                64

/* misa.V; misa reads 0x8000_0000_0014_112D, with V clear */
#define LOD_MISA_V              (1ULL << 21)

/* mstatus.VS, also in sstatus; SD is set while FS or VS is Dirty */
#define LOD_MSTATUS_VS_SHIFT    9
#define LOD_MSTATUS_VS_MASK     (3ULL << LOD_MSTATUS_VS_SHIFT)
#define LOD_MSTATUS_VS_OFF      (0ULL << LOD_MSTATUS_VS_SHIFT)
#define LOD_MSTATUS_VS_INITIAL  (1ULL << LOD_MSTATUS_VS_SHIFT)
#define LOD_MSTATUS_VS_CLEAN    (2ULL << LOD_MSTATUS_VS_SHIFT)
#define LOD_MSTATUS_VS_DIRTY    (3ULL << LOD_MSTATUS_VS_SHIFT)
#define LOD_MSTATUS_SD          (1ULL << 63)

/* vstart keeps bits 6:0 */
#define LOD_VSTART_MASK         0x7FULL

/* vxsat, vxrm and their vcsr view */
#define LOD_VXSAT_MASK          0x1ULL
#define LOD_VXRM_MASK           0x3ULL
#define LOD_VXRM_RNU            0
#define LOD_VXRM_RNE            1
#define LOD_VXRM_RDN            2
#define LOD_VXRM_ROD            3
#define LOD_VCSR_VXSAT          (1ULL << 0)
#define LOD_VCSR_VXRM_SHIFT     1
#define LOD_VCSR_VXRM_MASK      (3ULL << LOD_VCSR_VXRM_SHIFT)

/* vtype; reset value is vill alone, with vl = 0 */
#define LOD_VTYPE_VLMUL_MASK    0x7ULL
#define LOD_VTYPE_VSEW_SHIFT    3
#define LOD_VTYPE_VSEW_MASK     (0x7ULL << LOD_VTYPE_VSEW_SHIFT)
#define LOD_VTYPE_VTA           (1ULL << 6)
#define LOD_VTYPE_VMA           (1ULL << 7)
#define LOD_VTYPE_VILL          (1ULL << 63)
#define LOD_VTYPE_RESET         LOD_VTYPE_VILL

/* vl is 0 to 128 */
#define LOD_VL_MASK             0xFFULL

#ifndef __ASSEMBLER__

#define LOD_CSR_STRING(number)  #number
#define LOD_CSR_NAME(number)    LOD_CSR_STRING(number)

/* Access by number, for example lod_csr_read(LOD_CSR_DBTCTRL) */
#define lod_csr_read(number)                                                   \
  ({                                                                           \
    unsigned long lod_csr_value;                                               \
    __asm__ volatile("csrr %0, " LOD_CSR_NAME(number) : "=r"(lod_csr_value)); \
    lod_csr_value;                                                             \
  })

#define lod_csr_write(number, value)                                           \
  __asm__ volatile("csrw " LOD_CSR_NAME(number) ", %0" : : "r"((unsigned long)(value)))

#define lod_csr_set(number, value)                                             \
  __asm__ volatile("csrs " LOD_CSR_NAME(number) ", %0" : : "r"((unsigned long)(value)))

#define lod_csr_clear(number, value)                                           \
  __asm__ volatile("csrc " LOD_CSR_NAME(number) ", %0" : : "r"((unsigned long)(value)))

#endif /* __ASSEMBLER__ */

#endif /* LOD_CSR_H */
