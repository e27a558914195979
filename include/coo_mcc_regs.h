#ifndef COO_MCC_REGS_H
#define COO_MCC_REGS_H

/* Register offsets */
#define COO_MCC_ID                   0x000u
#define COO_MCC_VERSION              0x004u
#define COO_MCC_CTRL                 0x008u
#define COO_MCC_CMD                  0x00Cu
#define COO_MCC_STATUS               0x010u
#define COO_MCC_MD_BASE_LO           0x014u
#define COO_MCC_MD_BASE_HI           0x018u
#define COO_MCC_PAGE_COUNT           0x01Cu
#define COO_MCC_IRQ_STATUS           0x020u
#define COO_MCC_IRQ_ENABLE           0x024u
#define COO_MCC_ERR_INFO             0x028u
#define COO_MCC_ERR_ADDR_LO          0x02Cu
#define COO_MCC_ERR_ADDR_HI          0x030u
#define COO_MCC_CNT_INFLATIONS       0x210u
#define COO_MCC_CNT_REPACKS          0x214u
#define COO_MCC_CNT_MD_HITS          0x218u
#define COO_MCC_CNT_MD_MISSES        0x21Cu
#define COO_MCC_CNT_POOL_EMPTY       0x220u

/* Registers per block class c (0 to 3) */
#define COO_MCC_FL_BASE_LO(c)        (0x100u + 0x20u * (c))
#define COO_MCC_FL_BASE_HI(c)        (0x104u + 0x20u * (c))
#define COO_MCC_FL_CAP(c)            (0x108u + 0x20u * (c))
#define COO_MCC_FL_COUNT(c)          (0x10Cu + 0x20u * (c))
#define COO_MCC_FL_CACHED(c)         (0x110u + 0x20u * (c))
#define COO_MCC_FL_PUSH(c)           (0x114u + 0x20u * (c))
#define COO_MCC_FL_LOW_WATER(c)      (0x118u + 0x20u * (c))
#define COO_MCC_CNT_MAPPED(c)        (0x200u + 0x4u * (c))

/* ID and VERSION */
#define COO_MCC_ID_VALUE             0x434F4D43u /* "COMC" */
#define COO_MCC_VERSION_RESET        0x00010000u
#define COO_MCC_VERSION_MINOR_SHIFT  0u
#define COO_MCC_VERSION_MINOR_MASK   0x0000FFFFu
#define COO_MCC_VERSION_MAJOR_SHIFT  16u
#define COO_MCC_VERSION_MAJOR_MASK   0xFFFF0000u

/* CTRL, CMD and STATUS */
#define COO_MCC_CTRL_ENABLE_SHIFT    0u
#define COO_MCC_CTRL_ENABLE_MASK     0x00000001u
#define COO_MCC_CTRL_COMP_EN_SHIFT   1u
#define COO_MCC_CTRL_COMP_EN_MASK    0x00000002u
#define COO_MCC_CMD_FORMAT_SHIFT     0u
#define COO_MCC_CMD_FORMAT_MASK      0x00000001u
#define COO_MCC_CMD_FLUSH_SHIFT      1u
#define COO_MCC_CMD_FLUSH_MASK       0x00000002u
#define COO_MCC_STATUS_BUSY_SHIFT    0u
#define COO_MCC_STATUS_BUSY_MASK     0x00000001u
#define COO_MCC_STATUS_REPACK_SHIFT  1u
#define COO_MCC_STATUS_REPACK_MASK   0x00000002u
#define COO_MCC_STATUS_FL_BUSY_SHIFT 2u
#define COO_MCC_STATUS_FL_BUSY_MASK  0x00000004u

/* Metadata table */
#define COO_MCC_MD_BASE_LO_SHIFT     6u
#define COO_MCC_MD_BASE_LO_MASK      0xFFFFFFC0u
#define COO_MCC_MD_BASE_HI_SHIFT     0u
#define COO_MCC_MD_BASE_HI_MASK      0x000000FFu
#define COO_MCC_PAGE_COUNT_SHIFT     0u
#define COO_MCC_PAGE_COUNT_MASK      0x1FFFFFFFu

/* IRQ_STATUS and IRQ_ENABLE, LOW_WATER holds one bit per class */
#define COO_MCC_IRQ_ERROR_SHIFT      0u
#define COO_MCC_IRQ_ERROR_MASK       0x00000001u
#define COO_MCC_IRQ_POOL_EMPTY_SHIFT 1u
#define COO_MCC_IRQ_POOL_EMPTY_MASK  0x00000002u
#define COO_MCC_IRQ_LOW_WATER_SHIFT  2u
#define COO_MCC_IRQ_LOW_WATER_MASK   0x0000003Cu

/* ERR_INFO, ERR_ADDR_LO and ERR_ADDR_HI */
#define COO_MCC_ERR_INFO_CODE_SHIFT         0u
#define COO_MCC_ERR_INFO_CODE_MASK          0x0000000Fu
#define COO_MCC_ERR_INFO_CODE_DATA_READ     1u
#define COO_MCC_ERR_INFO_CODE_DATA_WRITE    2u
#define COO_MCC_ERR_INFO_CODE_MD_FILL       3u
#define COO_MCC_ERR_INFO_CODE_MD_WRITEBACK  4u
#define COO_MCC_ERR_INFO_CODE_REPACK_READ   5u
#define COO_MCC_ERR_INFO_CODE_REPACK_WRITE  6u
#define COO_MCC_ERR_INFO_CODE_POOL_EMPTY    7u
#define COO_MCC_ERR_INFO_CODE_PUSH_REFUSED  8u
#define COO_MCC_ERR_INFO_CODE_FREE_LIST     9u
#define COO_MCC_ERR_INFO_VALID_SHIFT        8u
#define COO_MCC_ERR_INFO_VALID_MASK         0x00000100u
#define COO_MCC_ERR_INFO_OVERFLOW_SHIFT     9u
#define COO_MCC_ERR_INFO_OVERFLOW_MASK      0x00000200u
#define COO_MCC_ERR_ADDR_HI_SHIFT           0u
#define COO_MCC_ERR_ADDR_HI_MASK            0x000000FFu

/* Free lists */
#define COO_MCC_FL_BASE_LO_SHIFT     5u
#define COO_MCC_FL_BASE_LO_MASK      0xFFFFFFE0u
#define COO_MCC_FL_BASE_HI_SHIFT     0u
#define COO_MCC_FL_BASE_HI_MASK      0x000000FFu
#define COO_MCC_FL_CACHED_SHIFT      0u
#define COO_MCC_FL_CACHED_MASK       0x0000001Fu

#endif
