#ifndef CB_SLC_REGS_H
#define CB_SLC_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define CB_CTRL                 0x000u
#define CB_STATUS               0x004u
#define CB_IRQ_STATUS           0x008u
#define CB_IRQ_ENABLE           0x00Cu
#define CB_REKEY_SHARE          0x010u
#define CB_HW_CONFIG            0x014u
#define CB_HW_FEATURES          0x01Cu
#define CB_KEY_NEXT(i)          (0x020u + 4u * (uint32_t)(i))
#define CB_RAND_KEY(i)          (0x030u + 4u * (uint32_t)(i))
#define CB_MAINT_CMD            0x040u
#define CB_MAINT_ADDR_LO        0x044u
#define CB_MAINT_ADDR_HI        0x048u
#define CB_DRAIN_LO             0x050u
#define CB_DRAIN_HI             0x054u
#define CB_ERR_INFO             0x060u
#define CB_ERR_WHERE            0x064u
#define CB_SAE_COUNT            0x080u
#define CB_REKEY_COUNT          0x084u
#define CB_ECC_CORR_COUNT       0x088u
#define CB_ECC_UNCORR_COUNT     0x08Cu
#define CB_MEM_ERR_COUNT        0x090u

#define CB_NUM_PARTITIONS       16u
#define CB_KEY_WORDS            4u

/* PART_CFG[p] */
#define CB_PART_CFG(p)          (0x200u + 0x20u * (uint32_t)(p))
#define CB_PART_CLUSTERS_LO(p)  (CB_PART_CFG(p) + 0x00u)
#define CB_PART_CLUSTERS_HI(p)  (CB_PART_CFG(p) + 0x04u)
#define CB_PART_WEIGHT(p)       (CB_PART_CFG(p) + 0x08u)
#define CB_PART_MSHR(p)         (CB_PART_CFG(p) + 0x0Cu)
#define CB_PART_TOKENS(p)       (CB_PART_CFG(p) + 0x10u)

/* PART_CNT[p] */
#define CB_PART_CNT(p)          (0x400u + 0x40u * (uint32_t)(p))
#define CB_PART_HITS(p)         (CB_PART_CNT(p) + 0x00u)
#define CB_PART_MISSES(p)       (CB_PART_CNT(p) + 0x04u)
#define CB_PART_OCCUPANCY(p)    (CB_PART_CNT(p) + 0x08u)
#define CB_PART_WRITEBACKS(p)   (CB_PART_CNT(p) + 0x0Cu)
#define CB_PART_STALL_MSHR(p)   (CB_PART_CNT(p) + 0x10u)
#define CB_PART_STALL_HAZARD(p) (CB_PART_CNT(p) + 0x14u)
#define CB_PART_STALL_TOKEN(p)  (CB_PART_CNT(p) + 0x18u)
#define CB_PART_STALL_RAND(p)   (CB_PART_CNT(p) + 0x1Cu)
#define CB_PART_STALL_QFULL(p)  (CB_PART_CNT(p) + 0x20u)

/* FIELD HELPERS */
#define CB_FIELD_GET(reg, name) \
  (((uint32_t)(reg) & name##_MASK) >> name##_SHIFT)
#define CB_FIELD_SET(name, value) \
  (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* CTRL */
#define CB_CTRL_REKEY_SHIFT        0u
#define CB_CTRL_REKEY_MASK         0x00000001u
#define CB_CTRL_CNT_CLEAR_SHIFT    1u
#define CB_CTRL_CNT_CLEAR_MASK     0x00000002u
#define CB_CTRL_RSV_WAYS_SHIFT     8u
#define CB_CTRL_RSV_WAYS_MASK      0x00000F00u

/* STATUS */
#define CB_STATUS_REKEY_BUSY_SHIFT 0u
#define CB_STATUS_REKEY_BUSY_MASK  0x00000001u
#define CB_STATUS_MAINT_BUSY_SHIFT 1u
#define CB_STATUS_MAINT_BUSY_MASK  0x00000002u
#define CB_STATUS_INIT_DONE_SHIFT  2u
#define CB_STATUS_INIT_DONE_MASK   0x00000004u

/* IRQ_STATUS and IRQ_ENABLE */
#define CB_IRQ_SAE                 0x00000001u
#define CB_IRQ_REKEY_DONE          0x00000002u
#define CB_IRQ_MAINT_DONE          0x00000004u
#define CB_IRQ_UNCORR              0x00000008u
#define CB_IRQ_MEM_ERR             0x00000010u
#define CB_IRQ_LOST                0x00000020u
#define CB_IRQ_ALL                 0x0000003Fu

/* REKEY_SHARE */
#define CB_REKEY_SHARE_SHIFT       0u
#define CB_REKEY_SHARE_MASK        0x0000001Fu
#define CB_REKEY_SHARE_MAX         16u

/* HW_CONFIG */
#define CB_HW_CONFIG_CLUSTERS_SHIFT   0u
#define CB_HW_CONFIG_CLUSTERS_MASK    0x000000FFu
#define CB_HW_CONFIG_MSHRS_SHIFT      8u
#define CB_HW_CONFIG_MSHRS_MASK       0x0000FF00u
#define CB_HW_CONFIG_BASE_WAYS_SHIFT  16u
#define CB_HW_CONFIG_BASE_WAYS_MASK   0x000F0000u
#define CB_HW_CONFIG_RSV_WAYS_SHIFT   20u
#define CB_HW_CONFIG_RSV_WAYS_MASK    0x00F00000u
#define CB_HW_CONFIG_LINES_LOG2_SHIFT 24u
#define CB_HW_CONFIG_LINES_LOG2_MASK  0x0F000000u
#define CB_HW_CONFIG_SETS_LOG2_SHIFT  28u
#define CB_HW_CONFIG_SETS_LOG2_MASK   0xF0000000u

/* HW_FEATURES */
#define CB_HW_FEATURES_REKEY_ENGINE 0x00000001u
#define CB_HW_FEATURES_MAINT_ENGINE 0x00000002u

/* MAINT_CMD */
#define CB_MAINT_OP_SHIFT          0u
#define CB_MAINT_OP_MASK           0x00000003u
#define CB_MAINT_SCOPE_SHIFT       4u
#define CB_MAINT_SCOPE_MASK        0x00000030u
#define CB_MAINT_PID_SHIFT         8u
#define CB_MAINT_PID_MASK          0x00000F00u
#define CB_MAINT_CLUSTER_SHIFT     16u
#define CB_MAINT_CLUSTER_MASK      0x003F0000u
#define CB_MAINT_NEW_PID_SHIFT     24u
#define CB_MAINT_NEW_PID_MASK      0x0F000000u
#define CB_MAINT_NEW_NONE_SHIFT    28u
#define CB_MAINT_NEW_NONE_MASK     0x10000000u

#define CB_MAINT_OP_CLEAN          0u
#define CB_MAINT_OP_INVAL          1u
#define CB_MAINT_OP_CLEAN_INVAL    2u
#define CB_MAINT_OP_REASSIGN       3u

#define CB_MAINT_SCOPE_ADDR        0u
#define CB_MAINT_SCOPE_PARTITION   1u
#define CB_MAINT_SCOPE_ALL         2u

/* MAINT_ADDR_LO holds address bits 31:6, MAINT_ADDR_HI bits 47:32 */
#define CB_MAINT_ADDR_LO_MASK      0xFFFFFFC0u
#define CB_MAINT_ADDR_HI_MASK      0x0000FFFFu

/* ERR_INFO */
#define CB_ERR_INFO_VALID_SHIFT    0u
#define CB_ERR_INFO_VALID_MASK     0x00000001u
#define CB_ERR_INFO_OVERFLOW_SHIFT 1u
#define CB_ERR_INFO_OVERFLOW_MASK  0x00000002u
#define CB_ERR_INFO_KIND_SHIFT     4u
#define CB_ERR_INFO_KIND_MASK      0x000000F0u
#define CB_ERR_INFO_SLICE_SHIFT    8u
#define CB_ERR_INFO_SLICE_MASK     0x00000300u

#define CB_ERR_KIND_TAG            1u
#define CB_ERR_KIND_RPTR           2u
#define CB_ERR_KIND_DATA           3u
#define CB_ERR_KIND_MEM_READ       4u
#define CB_ERR_KIND_MEM_WRITE      5u
#define CB_ERR_KIND_POISON_WB      6u
#define CB_ERR_KIND_XBAR           7u
#define CB_ERR_KIND_LOST           8u

/* ERR_WHERE for kind TAG */
#define CB_ERR_WHERE_WAY_SHIFT     0u
#define CB_ERR_WHERE_WAY_MASK      0x0000000Fu
#define CB_ERR_WHERE_SET_SHIFT     4u
#define CB_ERR_WHERE_SET_MASK      0x0000FFF0u
#define CB_ERR_WHERE_SKEW_SHIFT    16u
#define CB_ERR_WHERE_SKEW_MASK     0x00010000u

/* ERR_WHERE for kinds XBAR and LOST */
#define CB_ERR_WHERE_XBAR_POS_SHIFT   0u
#define CB_ERR_WHERE_XBAR_POS_MASK    0x0000001Fu
#define CB_ERR_WHERE_XBAR_PART_SHIFT  8u
#define CB_ERR_WHERE_XBAR_PART_MASK   0x00000F00u
#define CB_ERR_WHERE_XBAR_PORT_SHIFT  12u
#define CB_ERR_WHERE_XBAR_PORT_MASK   0x00003000u
#define CB_ERR_WHERE_XBAR_STORE_SHIFT 16u
#define CB_ERR_WHERE_XBAR_STORE_MASK  0x00070000u

#define CB_XBAR_STORE_QUEUE_REQUEST   0u
#define CB_XBAR_STORE_QUEUE_ROUTE     1u
#define CB_XBAR_STORE_RELEASE         2u
#define CB_XBAR_STORE_WRITE_DATA      3u
#define CB_XBAR_STORE_RESPONSE        4u

/* PART_CFG fields */
#define CB_PART_WEIGHT_SHIFT       0u
#define CB_PART_WEIGHT_MASK        0x000000FFu
#define CB_PART_MSHR_MIN_SHIFT     0u
#define CB_PART_MSHR_MIN_MASK      0x0000007Fu
#define CB_PART_MSHR_MAX_SHIFT     16u
#define CB_PART_MSHR_MAX_MASK      0x007F0000u
/* MSHR_MIN summed over all partitions, at most HW_CONFIG.MSHRS - 1 */
#define CB_PART_MSHR_MIN_SUM_MAX(mshrs) ((uint32_t)(mshrs) - 1u)
#define CB_PART_RD_TOKENS_SHIFT    0u
#define CB_PART_RD_TOKENS_MASK     0x000001FFu
#define CB_PART_WR_TOKENS_SHIFT    16u
#define CB_PART_WR_TOKENS_MASK     0x01FF0000u
#define CB_PART_TOKENS_MAX         256u

#endif
