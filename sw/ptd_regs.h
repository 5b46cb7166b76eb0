/* =============================================================================
 * ptd_regs.h : Pinios-TDEC registers, descriptors and records
 * ============================================================================= */

#ifndef PTD_REGS_H
#define PTD_REGS_H

#include <stdint.h>

/* =============================================================================
 * Register offsets
 * ============================================================================= */
#define PTD_REG_ID              0x000u
#define PTD_REG_VERSION         0x004u
#define PTD_REG_CAPABILITY      0x008u
#define PTD_REG_STATUS          0x00Cu
#define PTD_REG_DEC_BASE_LO     0x020u
#define PTD_REG_DEC_BASE_HI     0x024u
#define PTD_REG_DEC_SIZE        0x028u
#define PTD_REG_DEC_CTRL        0x02Cu
#define PTD_REG_DEC_PROD        0x030u
#define PTD_REG_DEC_CONS        0x034u
#define PTD_REG_ENC_BASE_LO     0x040u
#define PTD_REG_ENC_BASE_HI     0x044u
#define PTD_REG_ENC_SIZE        0x048u
#define PTD_REG_ENC_CTRL        0x04Cu
#define PTD_REG_ENC_PROD        0x050u
#define PTD_REG_ENC_CONS        0x054u
#define PTD_REG_CPL_BASE_LO     0x060u
#define PTD_REG_CPL_BASE_HI     0x064u
#define PTD_REG_CPL_SIZE        0x068u
#define PTD_REG_CPL_PROD        0x070u
#define PTD_REG_CPL_CONS        0x074u
#define PTD_REG_IRQ_STATUS      0x080u
#define PTD_REG_IRQ_MASK        0x084u
#define PTD_REG_COAL_COUNT      0x088u
#define PTD_REG_COAL_TIMEOUT    0x08Cu
#define PTD_REG_CPL_ERR         0x090u
#define PTD_REG_CPL_ERR_INDEX   0x094u

#define PTD_ID_VALUE            0x50544443u
#define PTD_VERSION_VALUE       0x00010000u

/* =============================================================================
 * Register fields
 * ============================================================================= */
#define PTD_CAP_ENCODER         (1u << 0)
#define PTD_CAP_HARQ            (1u << 1)
#define PTD_CAP_TABLE           (1u << 2)
#define PTD_CAP_SOFT_OUT        (1u << 3)
#define PTD_CAP_ENGINES_SHIFT   8u
#define PTD_CAP_ADDR_W_SHIFT    16u

#define PTD_STATUS_BUSY         (1u << 0)

#define PTD_RING_CTRL_ENABLE    (1u << 0)
#define PTD_RING_CTRL_BAD_DB    (1u << 8)
#define PTD_RING_CTRL_ACTIVE    (1u << 16)

#define PTD_IRQ_COUNT           (1u << 0)
#define PTD_IRQ_TIMER           (1u << 1)
#define PTD_IRQ_ERROR           (1u << 2)
#define PTD_IRQ_CPL_WRITE       (1u << 3)

#define PTD_CPL_ERR_VALID       (1u << 0)
#define PTD_CPL_ERR_RESP_SHIFT  4u

/* =============================================================================
 * Descriptor (128 bytes)
 * ============================================================================= */
#define PTD_DESC_BYTES          128u

#define PTD_OP_DECODE           1u
#define PTD_OP_ENCODE           2u

#define PTD_C0_OP_SHIFT         0u
#define PTD_C0_K_SHIFT          8u
#define PTD_C0_WIN_SHIFT        24u
#define PTD_C0_MEM_SHIFT        28u
#define PTD_C0_ILV_SHIFT        31u

#define PTD_C1_POLY_FB_SHIFT    0u
#define PTD_C1_POLY_FF_SHIFT    4u
#define PTD_C1_HARQ_SHIFT       8u
#define PTD_C1_SOFT_SHIFT       12u
#define PTD_C1_IN_SHIFT_SHIFT   16u
#define PTD_C1_DEC_SHIFT_SHIFT  20u

#define PTD_QPP_F1_SHIFT        0u
#define PTD_QPP_F2_SHIFT        16u

#define PTD_RATE_E_SHIFT        0u
#define PTD_RATE_K0_SHIFT       16u

#define PTD_ITER_PERIOD_SHIFT   0u
#define PTD_ITER_LIMIT_SHIFT    8u
#define PTD_ITER_MIN_SHIFT      16u
#define PTD_ITER_STAB_SHIFT     23u
#define PTD_ITER_CRC_LEN_SHIFT  24u

#define PTD_HARQ_OFF            0u
#define PTD_HARQ_STORE          1u
#define PTD_HARQ_COMBINE        2u

typedef struct {
  uint32_t tag;
  uint32_t ctrl0;
  uint32_t ctrl1;
  uint32_t qpp;
  uint32_t rate;
  uint32_t punct_mask;
  uint32_t iter;
  uint32_t crc_poly;
  uint64_t in_addr;
  uint64_t harq_addr;
  uint64_t table_addr;
  uint64_t out_addr;
  uint64_t soft_addr;
  uint8_t  reserved[24];
  uint8_t  scale[32];
} ptd_desc_t;

/* =============================================================================
 * Completion record (32 bytes)
 * ============================================================================= */
#define PTD_CPL_BYTES           32u

#define PTD_CPL_STATUS_SHIFT    0u
#define PTD_CPL_DETAIL_SHIFT    8u
#define PTD_CPL_RING_SHIFT      16u
#define PTD_CPL_HARQ_SHIFT      20u
#define PTD_CPL_HALF_SHIFT      0u
#define PTD_CPL_CRC_CHK_SHIFT   8u
#define PTD_CPL_CRC_PASS_SHIFT  9u
#define PTD_CPL_STOP_SHIFT      12u
#define PTD_CPL_FLIPS_SHIFT     16u
#define PTD_CPL_PHASE           (1u << 31)

typedef struct {
  uint32_t tag;
  uint32_t status;
  uint32_t index;
  uint32_t stats;
  uint32_t reserved[3];
  uint32_t phase;
} ptd_cpl_t;

/* Status codes */
#define PTD_ST_OK               0u
#define PTD_ST_BAD_FIELD        1u
#define PTD_ST_UNSUPPORTED      2u
#define PTD_ST_BAD_TABLE        3u
#define PTD_ST_DMA_ERR          4u
#define PTD_ST_FETCH_ERR        5u

/* Failing field codes */
#define PTD_FLD_OP              1u
#define PTD_FLD_K               2u
#define PTD_FLD_WINDOWS         3u
#define PTD_FLD_MEMORY          4u
#define PTD_FLD_POLY_FB         5u
#define PTD_FLD_POLY_FF         6u
#define PTD_FLD_ILV_MODE        7u
#define PTD_FLD_QPP             8u
#define PTD_FLD_E               9u
#define PTD_FLD_K0              10u
#define PTD_FLD_MASK            11u
#define PTD_FLD_HARQ_MODE       12u
#define PTD_FLD_SOFT_OUT        13u
#define PTD_FLD_IN_SHIFT        14u
#define PTD_FLD_HALF_LIMIT      15u
#define PTD_FLD_MIN_HALF        16u
#define PTD_FLD_CRC             17u
#define PTD_FLD_SCALE           18u
#define PTD_FLD_ADDR            19u

/* Transfer codes */
#define PTD_XFER_DESC           0u
#define PTD_XFER_INPUT          1u
#define PTD_XFER_HARQ_RD        2u
#define PTD_XFER_TABLE          3u
#define PTD_XFER_ENC_IN         4u
#define PTD_XFER_HARQ_WR        8u
#define PTD_XFER_HARD           9u
#define PTD_XFER_SOFT           10u
#define PTD_XFER_ENC_OUT        11u

/* HARQ buffer state */
#define PTD_HARQ_UNCHANGED      0u
#define PTD_HARQ_UPDATED        1u
#define PTD_HARQ_UNDEFINED      2u

/* Stop reasons */
#define PTD_STOP_LIMIT          0u
#define PTD_STOP_CRC            1u
#define PTD_STOP_STABLE         2u

#endif
