/* Matera-VPU vector CSRs and trap causes */
#ifndef MVU_CSR_H
#define MVU_CSR_H

/* Geometry */
#define MVU_VLEN  512
#define MVU_VLENB 64
#define MVU_ELEN  64

/* CSR numbers */
#define MVU_CSR_VSTART 0x008
#define MVU_CSR_VXSAT  0x009
#define MVU_CSR_VXRM   0x00A
#define MVU_CSR_VCSR   0x00F
#define MVU_CSR_VL     0xC20
#define MVU_CSR_VTYPE  0xC21
#define MVU_CSR_VLENB  0xC22

/* vtype fields */
#define MVU_VTYPE_VLMUL_SHIFT 0
#define MVU_VTYPE_VLMUL_MASK  (0x7ULL << MVU_VTYPE_VLMUL_SHIFT)
#define MVU_VTYPE_VSEW_SHIFT  3
#define MVU_VTYPE_VSEW_MASK   (0x7ULL << MVU_VTYPE_VSEW_SHIFT)
#define MVU_VTYPE_VTA_SHIFT   6
#define MVU_VTYPE_VTA         (1ULL << MVU_VTYPE_VTA_SHIFT)
#define MVU_VTYPE_VMA_SHIFT   7
#define MVU_VTYPE_VMA         (1ULL << MVU_VTYPE_VMA_SHIFT)
#define MVU_VTYPE_VILL_SHIFT  63
#define MVU_VTYPE_VILL        (1ULL << MVU_VTYPE_VILL_SHIFT)

#define MVU_VTYPE(vsew, vlmul, vta, vma)                        \
  ((((unsigned long long)(vlmul) << MVU_VTYPE_VLMUL_SHIFT) &     \
    MVU_VTYPE_VLMUL_MASK) |                                      \
   (((unsigned long long)(vsew) << MVU_VTYPE_VSEW_SHIFT) &       \
    MVU_VTYPE_VSEW_MASK) |                                       \
   ((vta) ? MVU_VTYPE_VTA : 0ULL) | ((vma) ? MVU_VTYPE_VMA : 0ULL))

/* vsew encodings */
#define MVU_VSEW_8  0
#define MVU_VSEW_16 1
#define MVU_VSEW_32 2
#define MVU_VSEW_64 3

/* vlmul encodings */
#define MVU_VLMUL_1  0
#define MVU_VLMUL_2  1
#define MVU_VLMUL_4  2
#define MVU_VLMUL_8  3
#define MVU_VLMUL_F8 5
#define MVU_VLMUL_F4 6
#define MVU_VLMUL_F2 7

/* vcsr fields */
#define MVU_VCSR_VXSAT_SHIFT 0
#define MVU_VCSR_VXSAT       (1U << MVU_VCSR_VXSAT_SHIFT)
#define MVU_VCSR_VXRM_SHIFT  1
#define MVU_VCSR_VXRM_MASK   (0x3U << MVU_VCSR_VXRM_SHIFT)

/* vxrm values */
#define MVU_VXRM_RNU 0
#define MVU_VXRM_RNE 1
#define MVU_VXRM_RDN 2
#define MVU_VXRM_ROD 3

/* vstart holds element indices 0 to VLEN-1 */
#define MVU_VSTART_MASK (MVU_VLEN - 1)

/* Trap causes */
#define MVU_CAUSE_ILLEGAL_INSN 2
#define MVU_CAUSE_LD_MISALIGN  4
#define MVU_CAUSE_LD_ACCESS    5
#define MVU_CAUSE_ST_MISALIGN  6
#define MVU_CAUSE_ST_ACCESS    7
#define MVU_CAUSE_LD_PAGE      13
#define MVU_CAUSE_ST_PAGE      15

#endif /* MVU_CSR_H */
