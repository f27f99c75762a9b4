/* Pilcomayo-VPU CSR addresses and fields, for software running on the host core. */
#ifndef PV_VPU_REGS_H
#define PV_VPU_REGS_H

/* VECTOR CSRS */
#define PV_CSR_VSTART 0x008u
#define PV_CSR_VXSAT 0x009u
#define PV_CSR_VXRM 0x00Au
#define PV_CSR_VCSR 0x00Fu
#define PV_CSR_VL 0xC20u
#define PV_CSR_VTYPE 0xC21u
#define PV_CSR_VLENB 0xC22u

/* vcsr fields */
#define PV_VCSR_VXSAT_MASK 0x1u
#define PV_VCSR_VXRM_SHIFT 1u
#define PV_VCSR_VXRM_MASK (0x3u << PV_VCSR_VXRM_SHIFT)

/* vxrm values */
#define PV_VXRM_RNU 0u
#define PV_VXRM_RNE 1u
#define PV_VXRM_RDN 2u
#define PV_VXRM_ROD 3u

/* ERROR LOG */
#define PV_CSR_ERRINFO 0x8C0u
#define PV_CSR_ERRADDR 0x8C1u
#define PV_CSR_ERRPOP 0x8C2u
#define PV_CSR_ERROVF 0x8C3u

#define PV_ERRINFO_VALID (1ull << 63)
#define PV_ERRINFO_IRQ (1ull << 62)
#define PV_ERRINFO_KIND(v) ((unsigned)((v) & 0x7u))
#define PV_ERRINFO_VREG(v) ((unsigned)(((v) >> 3) & 0x1Fu))
#define PV_ERRINFO_WORD(v) ((unsigned)(((v) >> 8) & 0xFu))
#define PV_ERRINFO_LANE(v) ((unsigned)(((v) >> 12) & 0x3u))
#define PV_ERRINFO_COPY(v) ((unsigned)(((v) >> 14) & 0x3u))
#define PV_ERRINFO_SYNDROME(v) ((unsigned)(((v) >> 16) & 0xFFu))
#define PV_ERRINFO_TAG(v) ((unsigned)(((v) >> 24) & 0x1Fu))

#define PV_ERR_KIND_CORRECTED 0u
#define PV_ERR_KIND_UNCORRECTABLE 1u
#define PV_ERR_KIND_POISON_STORE 2u
#define PV_ERR_KIND_BUS_WRITE 3u
#define PV_ERR_KIND_SCRUB_CORRECTED 4u
#define PV_ERR_KIND_SCRUB_UNCORRECTABLE 5u

#define PV_ERRINFO_COPY_MASK 3u

/* SCRUBBER */
#define PV_CSR_SCRUB 0x8C4u
#define PV_SCRUB_ENABLE 0x1u
#define PV_SCRUB_INTERVAL_SHIFT 16u
#define PV_SCRUB_INTERVAL_MASK (0xFFFFull << PV_SCRUB_INTERVAL_SHIFT)

/* PV-E RANGE REGIONS */
#define PV_RGN_COUNT 4u
#define PV_CSR_RGNB(i) (0x8D0u + 2u * (i))
#define PV_CSR_RGNC(i) (0x8D1u + 2u * (i))
#define PV_RGNC_READ 0x1u
#define PV_RGNC_WRITE 0x2u
#define PV_RGNC_ENABLE 0x4u
#define PV_RGNB_ADDR_MASK 0xFFFFF000ull  /* base bits kept */
#define PV_RGNC_LIMIT_MASK 0x1FFFFF000ull /* limit bits kept */

/* TRAP CAUSES */
#define PV_CAUSE_ILLEGAL 2u
#define PV_CAUSE_LOAD_ACCESS 5u
#define PV_CAUSE_STORE_ACCESS 7u
#define PV_CAUSE_LOAD_PAGE 13u
#define PV_CAUSE_STORE_PAGE 15u
#define PV_CAUSE_HW_ERROR 19u

#endif
