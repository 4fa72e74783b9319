/* Dursey-L2 slice register map: byte offsets from the slice APB base */
#ifndef DSY_L2_REGS_H
#define DSY_L2_REGS_H

#include <stdint.h>

/* Identification and status */
#define DSY_ID                 0x000u
#define DSY_VERSION            0x004u
#define DSY_BUILD0             0x008u
#define DSY_BUILD1             0x00Cu
#define DSY_BUILD2             0x010u
#define DSY_STATUS             0x014u
#define DSY_MNT_INTERVAL       0x018u

#define DSY_ID_VALUE           0x44534C32u
#define DSY_VERSION_VALUE      0x00010000u

#define DSY_VERSION_MAJOR(v)        (((uint32_t)(v) >> 16) & 0xFFFFu)
#define DSY_VERSION_MINOR(v)        ((uint32_t)(v) & 0xFFFFu)

#define DSY_BUILD0_CAPACITY_KIB(v)  ((uint32_t)(v) & 0xFFFFu)
#define DSY_BUILD0_NUM_WAYS(v)      (((uint32_t)(v) >> 16) & 0xFFu)
#define DSY_BUILD0_NUM_PORTS(v)     (((uint32_t)(v) >> 24) & 0xFFu)
#define DSY_BUILD1_NUM_MSHRS(v)     ((uint32_t)(v) & 0xFFFFu)
#define DSY_BUILD1_NUM_PARTS(v)     (((uint32_t)(v) >> 16) & 0xFFu)
#define DSY_BUILD1_WBB_ENTRIES(v)   (((uint32_t)(v) >> 24) & 0xFFu)
#define DSY_BUILD2_HNQ_ENTRIES(v)   ((uint32_t)(v) & 0xFFFFu)
#define DSY_STATUS_INIT_DONE        0x1u
#define DSY_MNT_INTERVAL_MASK       0xFFFFu

/* Interrupt */
#define DSY_IRQ_STATUS         0x020u
#define DSY_IRQ_ENABLE         0x024u
#define DSY_IRQ_UNCORR         0x1u
#define DSY_IRQ_CORR           0x2u
#define DSY_IRQ_MNT            0x4u
#define DSY_IRQ_MNTERR         0x8u

/* Error log */
#define DSY_ERR_CTRL           0x030u
#define DSY_ERR_CORR           0x034u
#define DSY_ERR_UNCORR         0x038u
#define DSY_ERR_REQ            0x03Cu
#define DSY_ERR_ADDR_LO        0x040u
#define DSY_ERR_ADDR_HI        0x044u
#define DSY_ERR_INFO           0x048u

#define DSY_ERR_CTRL_CLEAR          0x1u
#define DSY_ERR_ADDR_HI_MASK        0xFFFFu
#define DSY_ERR_INFO_SYNDROME(v)    ((uint32_t)(v) & 0xFFu)
#define DSY_ERR_INFO_SOURCE(v)      (((uint32_t)(v) >> 8) & 0x7u)
#define DSY_ERR_INFO_UNCORR         (1u << 16)
#define DSY_ERR_INFO_VALID          (1u << 31)

#define DSY_ERRSRC_REQ         0u
#define DSY_ERRSRC_DATA        1u
#define DSY_ERRSRC_TAG         2u
#define DSY_ERRSRC_DIR         3u
#define DSY_ERRSRC_MEMRD       4u
#define DSY_ERRSRC_MEMWR       5u

/* Statistics control */
#define DSY_STAT_CTRL          0x050u
#define DSY_STAT_CTRL_CLEAR    0x1u

/* Maintenance */
#define DSY_MNT_CMD            0x060u
#define DSY_MNT_BASE_LO        0x064u
#define DSY_MNT_BASE_HI        0x068u
#define DSY_MNT_LINES          0x06Cu
#define DSY_MNT_STATUS         0x070u
#define DSY_MNT_PROGRESS       0x074u
#define DSY_MNT_WB             0x078u
#define DSY_MNT_DROP           0x07Cu

#define DSY_MNT_CMD_CLEAN            0x0u
#define DSY_MNT_CMD_INVALIDATE       0x1u
#define DSY_MNT_CMD_CLEAN_INVALIDATE 0x2u
#define DSY_MNT_SCOPE_RANGE          (0x0u << 2)
#define DSY_MNT_SCOPE_PARTITION      (0x1u << 2)
#define DSY_MNT_SCOPE_ALL            (0x2u << 2)
#define DSY_MNT_PART(p)              (((uint32_t)(p) & 0x7u) << 4)
#define DSY_MNT_WAYS(m)              (((uint32_t)(m) & 0xFFFFu) << 16)
#define DSY_MNT_BASE_LO_MASK         0xFFFFFF80u
#define DSY_MNT_BASE_HI_MASK         0xFFFFu

#define DSY_MNT_STATUS_BUSY          0x01u
#define DSY_MNT_STATUS_DONE          0x02u
#define DSY_MNT_STATUS_ERROR         0x04u
#define DSY_MNT_STATUS_REJECT        0x08u
#define DSY_MNT_STATUS_SHRINK        0x10u
#define DSY_MNT_STATUS_SETWALK       0x20u
/* Directory counters */
#define DSY_DIR_GRANTS         0x080u
#define DSY_DIR_RECALLS        0x084u
#define DSY_DIR_EVICTS         0x088u

/* Partition configuration, p from 0 to NUM_PARTS-1 */
#define DSY_PART_CTRL(p)       (0x100u + 0x10u * (uint32_t)(p))
#define DSY_PART_WAYS(p)       (0x104u + 0x10u * (uint32_t)(p))
#define DSY_PART_QUOTA(p)      (0x108u + 0x10u * (uint32_t)(p))
#define DSY_PART_WEIGHT(p)     (0x10Cu + 0x10u * (uint32_t)(p))

#define DSY_PART_CTRL_ENABLE   0x1u
#define DSY_QUOTA(hnq, mshr, wbb) \
  (((uint32_t)(hnq) & 0xFFu) | (((uint32_t)(mshr) & 0xFFu) << 8) | (((uint32_t)(wbb) & 0xFFu) << 16))
#define DSY_QUOTA_HNQ(v)       ((uint32_t)(v) & 0xFFu)
#define DSY_QUOTA_MSHR(v)      (((uint32_t)(v) >> 8) & 0xFFu)
#define DSY_QUOTA_WBB(v)       (((uint32_t)(v) >> 16) & 0xFFu)
#define DSY_WEIGHT(ing, mem)   (((uint32_t)(ing) & 0xFFu) | (((uint32_t)(mem) & 0xFFu) << 8))
#define DSY_WEIGHT_ING(v)      ((uint32_t)(v) & 0xFFu)
#define DSY_WEIGHT_MEM(v)      (((uint32_t)(v) >> 8) & 0xFFu)

/* Partition statistics */
#define DSY_STAT_SLOTS(p)      (0x200u + 0x20u * (uint32_t)(p))
#define DSY_STAT_HITS(p)       (0x204u + 0x20u * (uint32_t)(p))
#define DSY_STAT_MISSES(p)     (0x208u + 0x20u * (uint32_t)(p))
#define DSY_STAT_RBEATS(p)     (0x20Cu + 0x20u * (uint32_t)(p))
#define DSY_STAT_WBEATS(p)     (0x210u + 0x20u * (uint32_t)(p))

#endif /* DSY_L2_REGS_H */
