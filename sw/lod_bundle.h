/* Lodi-DBT native bundle encoding: header and micro-op word fields */
#ifndef LOD_BUNDLE_H
#define LOD_BUNDLE_H

/* Bundle header */
#define LOD_BUNDLE_LEN_SHIFT      0   /* length in 32-bit words, header included, 1 to 8 */
#define LOD_BUNDLE_LEN_MASK       0xFu
#define LOD_BUNDLE_SLOTS_SHIFT    4   /* used slots, bit 4 + s for slot s */
#define LOD_BUNDLE_SLOTS_MASK     0x7Fu
#define LOD_BUNDLE_COMMIT         (1u << 11)
#define LOD_BUNDLE_GPC_SHIFT      12  /* integer register holding the next guest PC */
#define LOD_BUNDLE_GPC_MASK       0x3Fu
#define LOD_BUNDLE_GCOUNT_SHIFT   18  /* guest instructions completed since the last commit */
#define LOD_BUNDLE_GCOUNT_MASK    0xFFu
#define LOD_BUNDLE_RSV_SHIFT      26  /* reserved, must be zero */
#define LOD_BUNDLE_MAX_BYTES      32

/* Slots */
#define LOD_SLOT_LS0              0
#define LOD_SLOT_LS1              1
#define LOD_SLOT_ALU0             2
#define LOD_SLOT_ALU1             3
#define LOD_SLOT_MD               4
#define LOD_SLOT_FP0              5
#define LOD_SLOT_FP1              6

/* Micro-op word */
#define LOD_UOP_EXT               (1u << 0)  /* an extension word follows */
#define LOD_UOP_MODIFIER          (1u << 1)  /* I, P or R4 by class */
#define LOD_UOP_OPC_SHIFT         2
#define LOD_UOP_OPC_MASK          0x3Fu
#define LOD_UOP_RD_SHIFT          8
#define LOD_UOP_RS1_SHIFT         14
#define LOD_UOP_RS2_SHIFT         20
#define LOD_UOP_F_SHIFT           26
#define LOD_UOP_REG_MASK          0x3Fu

/* Vector arithmetic in FP0 or FP1: OPC = {vm, 2'b11, funct3}, RD vd, RS1 vs1, RS2 vs2, F funct6 */
#define LOD_VOP_OPC(vm, funct3)   ((((unsigned)(vm) & 1u) << 5) | 0x18u | ((unsigned)(funct3) & 7u))
#define LOD_VOP_FUNCT3_MASK       0x7u
#define LOD_VOP_VM                (1u << 5)  /* within OPC */

/* Vector load or store in LS0 or LS1: OPC = {store, native_class, 4'b1000} */
#define LOD_VMEM_OPC(store, native) \
  ((((unsigned)(store) & 1u) << 5) | (((unsigned)(native) & 1u) << 4) | 0x08u)
#define LOD_VMEM_F_VM             (1u << 0)  /* within F */
#define LOD_VMEM_F_MOP_SHIFT      1          /* unit, indexed unordered, strided, indexed ordered */
#define LOD_VMEM_F_MOP_MASK       0x3u
#define LOD_VMEM_F_NF_SHIFT       3          /* fields or registers minus one */
#define LOD_VMEM_F_NF_MASK        0x7u
#define LOD_VMEM_MOP_UNIT         0
#define LOD_VMEM_MOP_INDEXED      1
#define LOD_VMEM_MOP_STRIDED      2
#define LOD_VMEM_MOP_ORDERED      3
#define LOD_VMEM_LUMOP_WHOLE      0x08u      /* RS2 of a unit-stride access */
#define LOD_VMEM_LUMOP_MASK       0x0Bu
#define LOD_VMEM_LUMOP_FIRST      0x10u

/* Vector part fields, extension word bits 15:0 */
#define LOD_VPART_PART_SHIFT      0
#define LOD_VPART_SRC_SHIFT       3   /* source register of a pairwise part, field of a segment part */
#define LOD_VPART_INDEX_MASK      0x7u
#define LOD_VPART_SEW_SHIFT       6   /* vsew: 8, 16, 32, 64 */
#define LOD_VPART_SEW_MASK        0x3u
#define LOD_VPART_LMUL_SHIFT      8   /* vlmul as in vtype */
#define LOD_VPART_LMUL_MASK       0x7u
#define LOD_VPART_EEW_SHIFT       11  /* data or index EEW of an access */
#define LOD_VPART_EEW_MASK        0x3u
#define LOD_VPART_TA              (1u << 13)
#define LOD_VPART_MA              (1u << 14)
#define LOD_VPART_ALIAS_SHIFT     16  /* protected vector load: first of two entries */
#define LOD_VPART_ALIAS_MASK      0xFu
#define LOD_VPART_CHECK_SHIFT     16  /* checking vector store: entry mask; a pair entry also checks the next */
#define LOD_VPART_CHECK_MASK      0xFFFFu

#define LOD_VPART(part, src, vsew, vlmul, eew, ta, ma)                          \
  ((((unsigned)(part) & LOD_VPART_INDEX_MASK) << LOD_VPART_PART_SHIFT) |        \
   (((unsigned)(src) & LOD_VPART_INDEX_MASK) << LOD_VPART_SRC_SHIFT) |          \
   (((unsigned)(vsew) & LOD_VPART_SEW_MASK) << LOD_VPART_SEW_SHIFT) |           \
   (((unsigned)(vlmul) & LOD_VPART_LMUL_MASK) << LOD_VPART_LMUL_SHIFT) |        \
   (((unsigned)(eew) & LOD_VPART_EEW_MASK) << LOD_VPART_EEW_SHIFT) |            \
   ((ta) ? LOD_VPART_TA : 0u) | ((ma) ? LOD_VPART_MA : 0u))

/* Set length and vtype guard in ALU0 or ALU1; the extension word holds vtype bits 7:0 */
#define LOD_ALU_SETVL             0x19u
#define LOD_ALU_VGUARD            0x1Au
#define LOD_SETVL_VTYPE_MASK      0xFFu
#define LOD_SETVL_AVL_SHIFT       8
#define LOD_SETVL_AVL_REGISTER    0u
#define LOD_SETVL_AVL_IMMEDIATE   1u
#define LOD_SETVL_AVL_VLMAX       2u
#define LOD_SETVL_AVL_KEEP        3u

/* Guest vtype at an EXIT's target, in its RD field; vlmul 4 stands for vill */
#define LOD_EXIT_VTYPE_VALID      0x20u
#define LOD_EXIT_VTYPE(vsew, vlmul) \
  (LOD_EXIT_VTYPE_VALID | (((unsigned)(vsew) & 3u) << 3) | ((unsigned)(vlmul) & 7u))
#define LOD_EXIT_VTYPE_VILL       (LOD_EXIT_VTYPE_VALID | 4u)

#define LOD_BUNDLE_HEADER(len, slots, commit, gpc, gcount)                       \
  ((((unsigned)(len) & LOD_BUNDLE_LEN_MASK) << LOD_BUNDLE_LEN_SHIFT) |           \
   (((unsigned)(slots) & LOD_BUNDLE_SLOTS_MASK) << LOD_BUNDLE_SLOTS_SHIFT) |     \
   ((commit) ? LOD_BUNDLE_COMMIT : 0u) |                                          \
   (((unsigned)(gpc) & LOD_BUNDLE_GPC_MASK) << LOD_BUNDLE_GPC_SHIFT) |           \
   (((unsigned)(gcount) & LOD_BUNDLE_GCOUNT_MASK) << LOD_BUNDLE_GCOUNT_SHIFT))

#endif
