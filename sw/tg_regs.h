/* Tegmine-GCH APB register map */
#ifndef TG_REGS_H
#define TG_REGS_H

#include <stdint.h>

/* Register access */
#define TG_REG_WIDTH_BYTES 4u
#define TG_NUM_CTX 16u

/* Global registers */
#define TG_ID_OFFSET             0x0000u
#define TG_EXCL_RETRY_OFFSET     0x0004u
#define TG_IRQ_ENABLE_OFFSET     0x0008u
#define TG_IRQ_STATUS_OFFSET     0x000Cu
#define TG_ERR_ADDR_LO_OFFSET    0x0010u
#define TG_ERR_ADDR_HI_OFFSET    0x0014u
#define TG_ERR_INFO_OFFSET       0x0018u
#define TG_ERR_COUNT_OFFSET      0x001Cu
#define TG_RANGE_BASE_LO_OFFSET  0x0020u
#define TG_RANGE_BASE_HI_OFFSET  0x0024u
#define TG_RANGE_LIMIT_LO_OFFSET 0x0028u
#define TG_RANGE_LIMIT_HI_OFFSET 0x002Cu
#define TG_RANGE_CTRL_OFFSET     0x0030u
#define TG_RANGE_STATUS_OFFSET   0x0034u

/* Per-context blocks */
#define TG_CTX_BASE   0x1000u
#define TG_CTX_STRIDE 0x0100u
#define TG_CTX_REG(ctx, offset) \
  (TG_CTX_BASE + (uint32_t)(ctx) * TG_CTX_STRIDE + (uint32_t)(offset))

#define TG_CTX_MODE_OFFSET             0x00u
#define TG_CTX_WAY_MASK_OFFSET         0x04u
#define TG_CTX_QUOTA_OFFSET            0x08u
#define TG_CTX_WEIGHT_OFFSET           0x0Cu
#define TG_CTX_RATE_OFFSET             0x10u
#define TG_CTX_DEPTH_OFFSET            0x14u
#define TG_CTX_STATUS_OFFSET           0x18u
#define TG_CTX_CNT_CLEAR_OFFSET        0x1Cu
#define TG_CTX_RD_BYTES_LO_OFFSET      0x20u
#define TG_CTX_RD_BYTES_HI_OFFSET      0x24u
#define TG_CTX_WR_BYTES_LO_OFFSET      0x28u
#define TG_CTX_WR_BYTES_HI_OFFSET      0x2Cu
#define TG_CTX_RELEASES_LO_OFFSET      0x30u
#define TG_CTX_RELEASES_HI_OFFSET      0x34u
#define TG_CTX_REL_LAT_TOTAL_LO_OFFSET 0x38u
#define TG_CTX_REL_LAT_TOTAL_HI_OFFSET 0x3Cu
#define TG_CTX_REL_LAT_MAX_LO_OFFSET   0x40u
#define TG_CTX_REL_LAT_MAX_HI_OFFSET   0x44u
#define TG_CTX_STALL_LO_OFFSET         0x48u
#define TG_CTX_STALL_HI_OFFSET         0x4Cu
#define TG_CTX_MISS_CAP_OFFSET         0x50u

/* ID */
#define TG_ID_NUM_CU_SHIFT    0u
#define TG_ID_NUM_CU_MASK     0x000000FFu
#define TG_ID_NUM_SLICE_SHIFT 8u
#define TG_ID_NUM_SLICE_MASK  0x0000FF00u
#define TG_ID_NUM_CTX_SHIFT   16u
#define TG_ID_NUM_CTX_MASK    0x00FF0000u
#define TG_ID_VERSION_SHIFT   24u
#define TG_ID_VERSION_MASK    0xFF000000u
#define TG_ID_VERSION         1u
#define TG_ID_RESET           0x01100810u

/* EXCL_RETRY */
#define TG_EXCL_RETRY_LIMIT_SHIFT 0u
#define TG_EXCL_RETRY_LIMIT_MASK  0x000000FFu
#define TG_EXCL_RETRY_RESET       0x00000003u

/* IRQ_ENABLE and IRQ_STATUS */
#define TG_IRQ_ERROR      (1u << 0)
#define TG_IRQ_RANGE_DONE (1u << 1)
#define TG_IRQ_ENABLE_RESET 0x00000000u
#define TG_IRQ_STATUS_RESET 0x00000000u

/* Error log */
#define TG_ERR_ADDR_HI_MASK    0x0000FFFFu
#define TG_ERR_INFO_CTX_SHIFT  0u
#define TG_ERR_INFO_CTX_MASK   0x0000000Fu
#define TG_ERR_INFO_KIND_SHIFT 8u
#define TG_ERR_INFO_KIND_MASK  0x00000F00u
#define TG_ERR_INFO_VALID      (1u << 31)
#define TG_ERR_COUNT_MASK      0x0000FFFFu

#define TG_ERR_KIND_NONE       0u
#define TG_ERR_KIND_REQ_ALIGN  1u
#define TG_ERR_KIND_REQ_FIELD  2u
#define TG_ERR_KIND_AXI_READ   3u
#define TG_ERR_KIND_AXI_WRITE  4u
#define TG_ERR_KIND_EXCL_NOMON 5u
#define TG_ERR_KIND_EXCL_FAIL  6u

/* Range operation */
#define TG_RANGE_ADDR_LO_MASK  0xFFFFFF80u
#define TG_RANGE_ADDR_HI_MASK  0x0000FFFFu
#define TG_RANGE_CTRL_CTX_SHIFT 0u
#define TG_RANGE_CTRL_CTX_MASK  0x0000000Fu
#define TG_RANGE_CTRL_OP_SHIFT  8u
#define TG_RANGE_CTRL_OP_MASK   0x00000300u
#define TG_RANGE_CTRL_START     (1u << 16)
#define TG_RANGE_OP_FLUSH       1u
#define TG_RANGE_OP_INVALIDATE  2u
#define TG_RANGE_OP_BOTH        3u
#define TG_RANGE_STATUS_BUSY    (1u << 0)
#define TG_RANGE_STATUS_ERROR   (1u << 1)

/* MODE */
#define TG_MODE_SHIFT 0u
#define TG_MODE_MASK  0x00000003u
#define TG_MODE_RELEASE_TRACKED 0u
#define TG_MODE_WRITE_THROUGH   1u
#define TG_MODE_STREAMING       2u
#define TG_MODE_RESET           0x00000000u

/* WAY_MASK */
#define TG_WAY_MASK_MASK  0x0000FFFFu
#define TG_WAY_MASK_RESET 0x0000FFFFu

/* QUOTA */
#define TG_QUOTA_TXN_SHIFT 0u
#define TG_QUOTA_TXN_MASK  0x0000003Fu
#define TG_QUOTA_TXN_MAX   32u
#define TG_QUOTA_WB_SHIFT  16u
#define TG_QUOTA_WB_MASK   0x000F0000u
#define TG_QUOTA_WB_MAX    12u
#define TG_QUOTA_RESET     0x000C0020u

/* WEIGHT */
#define TG_WEIGHT_MASK  0x0000000Fu
#define TG_WEIGHT_RESET 0x00000001u

/* RATE and DEPTH */
#define TG_RATE_RATE_SHIFT 0u
#define TG_RATE_RATE_MASK  0x00000FFFu
#define TG_RATE_EN         (1u << 31)
#define TG_RATE_UNITS_PER_BYTE 64u
#define TG_RATE_RESET      0x00000800u
#define TG_DEPTH_MASK      0x0000FFFFu
#define TG_DEPTH_RESET     0x00001000u

/* STATUS and CNT_CLEAR */
#define TG_STATUS_DRAINED (1u << 0)
#define TG_STATUS_RESET   0x00000001u
#define TG_CNT_CLEAR      (1u << 0)

/* MISS_CAP */
#define TG_MISS_CAP_MASK  0x0000003Fu
#define TG_MISS_CAP_MIN   4u
#define TG_MISS_CAP_MAX   32u
#define TG_MISS_CAP_RESET 0x00000011u

/* Counters */
#define TG_COUNTER_BITS    48u
#define TG_COUNTER_HI_MASK 0x0000FFFFu

#endif /* TG_REGS_H */
