/* -------------------------------------------------------------------------- */
/* iv_l2_regs.h : Ivrea-L2 APB register offsets and fields                    */
/* -------------------------------------------------------------------------- */

#ifndef IV_L2_REGS_H
#define IV_L2_REGS_H

/* ========================================================================== */
/* Sizes                                                                      */
/* ========================================================================== */

#define IV_L2_NUM_TABLES             16u
#define IV_L2_NUM_CLASSES            4u
#define IV_L2_MAX_PORTS              16u
#define IV_L2_MAX_BANKS              8u
#define IV_L2_ERR_LOG_DEPTH          16u

/* ========================================================================== */
/* Identification and build                                                   */
/* ========================================================================== */

#define IV_L2_ID                     0x0000u  /* RO */
#define IV_L2_VERSION                0x0004u  /* RO */
#define IV_L2_BUILD0                 0x0008u  /* RO */
#define IV_L2_BUILD1                 0x000Cu  /* RO */
#define IV_L2_STATUS                 0x0010u  /* RO */

#define IV_L2_ID_RESET               0x49564C32u
#define IV_L2_VERSION_RESET          0x00010000u

#define IV_L2_VERSION_MAJOR_SHIFT    16u
#define IV_L2_VERSION_MAJOR_MASK     0xFFFF0000u
#define IV_L2_VERSION_MINOR_SHIFT    0u
#define IV_L2_VERSION_MINOR_MASK     0x0000FFFFu

#define IV_L2_BUILD0_PORTS_SHIFT     0u
#define IV_L2_BUILD0_PORTS_MASK      0x0000001Fu
#define IV_L2_BUILD0_BANKS_SHIFT     8u
#define IV_L2_BUILD0_BANKS_MASK      0x00000F00u
#define IV_L2_BUILD0_WAYS_SHIFT      16u
#define IV_L2_BUILD0_WAYS_MASK       0x001F0000u
#define IV_L2_BUILD0_MSHRS_SHIFT     24u
#define IV_L2_BUILD0_MSHRS_MASK      0x1F000000u

#define IV_L2_BUILD1_SETS_SHIFT      0u
#define IV_L2_BUILD1_SETS_MASK       0x000001FFu
#define IV_L2_BUILD1_CREDITS_SHIFT   16u
#define IV_L2_BUILD1_CREDITS_MASK    0x000F0000u
#define IV_L2_BUILD1_TABLES_SHIFT    24u
#define IV_L2_BUILD1_TABLES_MASK     0x1F000000u

#define IV_L2_STATUS_READY           0x00000001u

/* ========================================================================== */
/* Table descriptors                                                          */
/* ========================================================================== */

#define IV_L2_DESC_BASE              0x0100u
#define IV_L2_DESC_STRIDE            0x0020u
#define IV_L2_DESC(t)                (IV_L2_DESC_BASE + (t) * IV_L2_DESC_STRIDE)

#define IV_L2_DESC_CTRL(t)           (IV_L2_DESC(t) + 0x00u)  /* RW */
#define IV_L2_BASE_LO(t)             (IV_L2_DESC(t) + 0x04u)  /* RW */
#define IV_L2_BASE_HI(t)             (IV_L2_DESC(t) + 0x08u)  /* RW */
#define IV_L2_OVF_BASE_LO(t)         (IV_L2_DESC(t) + 0x0Cu)  /* RW */
#define IV_L2_OVF_BASE_HI(t)         (IV_L2_DESC(t) + 0x10u)  /* RW */
#define IV_L2_OVF_LINES_LO(t)        (IV_L2_DESC(t) + 0x14u)  /* RW */
#define IV_L2_OVF_LINES_HI(t)        (IV_L2_DESC(t) + 0x18u)  /* RW */

#define IV_L2_DESC_CTRL_ENABLE               0x00000001u
#define IV_L2_DESC_CTRL_KEY16                0x00000002u
#define IV_L2_DESC_CTRL_CHAIN_LIMIT_M1_SHIFT 4u
#define IV_L2_DESC_CTRL_CHAIN_LIMIT_M1_MASK  0x00000030u
#define IV_L2_DESC_CTRL_LOG2_BUCKETS_SHIFT   8u
#define IV_L2_DESC_CTRL_LOG2_BUCKETS_MASK    0x00001F00u

#define IV_L2_OVF_LINES_HI_MASK      0x00000003u

/* 40-bit byte addresses split over a _LO and a _HI register */
#define IV_L2_ADDR_LO_MASK           0xFFFFFFC0u
#define IV_L2_ADDR_HI_MASK           0x000000FFu
#define IV_L2_ADDR_LO(a)             ((unsigned)((a) & IV_L2_ADDR_LO_MASK))
#define IV_L2_ADDR_HI(a)             ((unsigned)(((a) >> 32) & IV_L2_ADDR_HI_MASK))

/* ========================================================================== */
/* Partitions, classes, quotas, prefetch                                      */
/* ========================================================================== */

#define IV_L2_PART_MASK(c)           (0x0300u + (c) * 4u)  /* RW */
#define IV_L2_REQ_CLASS0             0x0310u               /* RW */
#define IV_L2_REQ_CLASS1             0x0314u               /* RW */
#define IV_L2_QUOTA(p)               (0x0340u + (p) * 4u)  /* RW */
#define IV_L2_PF_CTRL                0x0380u               /* RW */

#define IV_L2_REQ_CLASS0_ENGINE_SHIFT(p) (2u * (p))
#define IV_L2_REQ_CLASS0_ENGINE_MASK(p)  (0x3u << (2u * (p)))
#define IV_L2_REQ_CLASS1_HOST_SHIFT      0u
#define IV_L2_REQ_CLASS1_HOST_MASK       0x00000003u
#define IV_L2_REQ_CLASS1_PREFETCH_SHIFT  2u
#define IV_L2_REQ_CLASS1_PREFETCH_MASK   0x0000000Cu

#define IV_L2_QUOTA_LIMIT_MASK       0x0000FFFFu

#define IV_L2_PF_CTRL_ENABLE         0x00000001u
#define IV_L2_PF_CTRL_DISTANCE_SHIFT 4u
#define IV_L2_PF_CTRL_DISTANCE_MASK  0x000000F0u

/* ========================================================================== */
/* Maintenance and error injection                                            */
/* ========================================================================== */

#define IV_L2_MAINT_CTRL             0x0400u  /* RW */
#define IV_L2_MAINT_STATUS           0x0404u  /* RO, W1C */
#define IV_L2_MAINT_START_LO         0x0408u  /* RW */
#define IV_L2_MAINT_START_HI         0x040Cu  /* RW */
#define IV_L2_MAINT_END_LO           0x0410u  /* RW */
#define IV_L2_MAINT_END_HI           0x0414u  /* RW */
#define IV_L2_MAINT_PINNED_COUNT     0x0418u  /* RO */
#define IV_L2_MAINT_PINNED_ADDR_LO   0x041Cu  /* RO */
#define IV_L2_MAINT_PINNED_ADDR_HI   0x0420u  /* RO */
#define IV_L2_RAS_INJECT             0x0430u  /* RW */

#define IV_L2_MAINT_CTRL_START       0x00000001u
#define IV_L2_MAINT_CTRL_OP_SHIFT    4u
#define IV_L2_MAINT_CTRL_OP_MASK     0x00000030u
#define IV_L2_MAINT_CTRL_BY_TABLE    0x00000100u
#define IV_L2_MAINT_CTRL_TABLE_SHIFT 12u
#define IV_L2_MAINT_CTRL_TABLE_MASK  0x0000F000u

#define IV_L2_MAINT_OP_CLEAN         1u
#define IV_L2_MAINT_OP_INVALIDATE    2u
#define IV_L2_MAINT_OP_CLEAN_INV     3u

#define IV_L2_MAINT_STATUS_BUSY      0x00000001u
#define IV_L2_MAINT_STATUS_DONE      0x00000002u

#define IV_L2_MAINT_PINNED_ADDR_HI_VALID 0x80000000u

#define IV_L2_RAS_INJECT_ARM           0x00000001u
#define IV_L2_RAS_INJECT_TARGET_SHIFT  4u
#define IV_L2_RAS_INJECT_TARGET_MASK   0x00000030u
#define IV_L2_RAS_INJECT_DOUBLE        0x00000100u
#define IV_L2_RAS_INJECT_BANK_SHIFT    12u
#define IV_L2_RAS_INJECT_BANK_MASK     0x00007000u

#define IV_L2_RAS_TARGET_DATA        0u
#define IV_L2_RAS_TARGET_TAG         1u
#define IV_L2_RAS_TARGET_STATE       2u

/* ========================================================================== */
/* Error counters and log                                                     */
/* ========================================================================== */

#define IV_L2_ERR_COUNT(n)           (0x0500u + (n) * 4u)  /* WC */
#define IV_L2_ERR_LOG_STATUS         0x0600u               /* RO */
#define IV_L2_ERR_LOG_OVERFLOW       0x0604u               /* WC */
#define IV_L2_ERR_LOG_CODE           0x0608u               /* RO */
#define IV_L2_ERR_LOG_INFO           0x060Cu               /* RO */
#define IV_L2_ERR_LOG_ADDR_LO        0x0610u               /* RO */
#define IV_L2_ERR_LOG_ADDR_HI        0x0614u               /* RO */
#define IV_L2_ERR_LOG_POP            0x0618u               /* WO */

#define IV_L2_ERR_LOG_STATUS_COUNT_MASK    0x0000001Fu
#define IV_L2_ERR_LOG_CODE_CODE_SHIFT      0u
#define IV_L2_ERR_LOG_CODE_CODE_MASK       0x0000001Fu
#define IV_L2_ERR_LOG_CODE_UNIT_SHIFT      8u
#define IV_L2_ERR_LOG_CODE_UNIT_MASK       0x00001F00u
#define IV_L2_ERR_LOG_CODE_VALID           0x80000000u
#define IV_L2_ERR_LOG_INFO_ID_SHIFT        0u
#define IV_L2_ERR_LOG_INFO_ID_MASK         0x0000001Fu
#define IV_L2_ERR_LOG_INFO_OPCODE_SHIFT    8u
#define IV_L2_ERR_LOG_INFO_OPCODE_MASK     0x00000F00u
#define IV_L2_ERR_LOG_INFO_ATOMIC_OP_SHIFT 12u
#define IV_L2_ERR_LOG_INFO_ATOMIC_OP_MASK  0x0000F000u
#define IV_L2_ERR_LOG_ADDR_HI_MASK         0x000000FFu

/* error codes */
#define IV_L2_ERR_DUP_ID             1u
#define IV_L2_ERR_NO_CREDIT          2u
#define IV_L2_ERR_BAD_OPCODE         3u
#define IV_L2_ERR_TABLE_DISABLED     4u
#define IV_L2_ERR_MISALIGNED         5u
#define IV_L2_ERR_MEM_READ           6u
#define IV_L2_ERR_MEM_WRITE          7u
#define IV_L2_ERR_DATA_CORRECTED     8u
#define IV_L2_ERR_DATA_UNCORR        9u
#define IV_L2_ERR_TAG_PARITY         10u
#define IV_L2_ERR_TAG_UNCORR         11u
#define IV_L2_ERR_STATE_CORRECTED    12u
#define IV_L2_ERR_STATE_UNCORR       13u
#define IV_L2_ERR_UNPIN_UNPINNED     14u
#define IV_L2_ERR_QUOTA_UNDERFLOW    15u
#define IV_L2_ERR_CORRUPT_CHAIN      16u
#define IV_L2_ERR_IO_FIXED_BURST     17u
#define IV_L2_ERR_PART_WIDENED       18u
#define IV_L2_ERR_PINNED_IN_SWEEP    19u

/* unit numbers */
#define IV_L2_UNIT_PORT(p)           (p)
#define IV_L2_UNIT_HOST              16u
#define IV_L2_UNIT_MEM               17u
#define IV_L2_UNIT_BANK(b)           (24u + (b))

/* ========================================================================== */
/* Interrupt                                                                  */
/* ========================================================================== */

#define IV_L2_IRQ_STATUS             0x0700u  /* W1C */
#define IV_L2_IRQ_ENABLE             0x0704u  /* RW */

#define IV_L2_IRQ_UNCORRECTED        0x00000001u
#define IV_L2_IRQ_CORRECTED          0x00000002u
#define IV_L2_IRQ_PROTOCOL           0x00000004u
#define IV_L2_IRQ_MEMORY             0x00000008u
#define IV_L2_IRQ_TABLE              0x00000010u
#define IV_L2_IRQ_HOST               0x00000020u
#define IV_L2_IRQ_LOG_OVERFLOW       0x00000040u
#define IV_L2_IRQ_MAINT_DONE         0x00000080u

/* ========================================================================== */
/* Bump pointers                                                              */
/* ========================================================================== */

#define IV_L2_BUMP_LO(b, t)          (0x1000u + (b) * 0x100u + (t) * 0x10u)  /* RW */
#define IV_L2_BUMP_HI(b, t)          (0x1004u + (b) * 0x100u + (t) * 0x10u)  /* RW */
#define IV_L2_BUMP_LO_RESET(b)       ((b) * 0x40u)

#endif
