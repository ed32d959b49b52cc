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

#define LOD_BUNDLE_HEADER(len, slots, commit, gpc, gcount)                       \
  ((((unsigned)(len) & LOD_BUNDLE_LEN_MASK) << LOD_BUNDLE_LEN_SHIFT) |           \
   (((unsigned)(slots) & LOD_BUNDLE_SLOTS_MASK) << LOD_BUNDLE_SLOTS_SHIFT) |     \
   ((commit) ? LOD_BUNDLE_COMMIT : 0u) |                                          \
   (((unsigned)(gpc) & LOD_BUNDLE_GPC_MASK) << LOD_BUNDLE_GPC_SHIFT) |           \
   (((unsigned)(gcount) & LOD_BUNDLE_GCOUNT_MASK) << LOD_BUNDLE_GCOUNT_SHIFT))

#endif
