/* Scorpius-CABAC register and memory layout */

#ifndef SCP_REGS_H
#define SCP_REGS_H

#include <stdint.h>

/* Register offsets */
#define SCP_REG_ID           0x000u
#define SCP_REG_CONFIG       0x004u
#define SCP_REG_STATUS       0x008u
#define SCP_REG_RING_PROD    0x010u
#define SCP_REG_RING_CONS    0x014u
#define SCP_REG_DOORBELL     0x018u
#define SCP_REG_COMPLETE     0x01Cu
#define SCP_REG_IRQ_STATUS   0x020u
#define SCP_REG_IRQ_ENABLE   0x024u
#define SCP_REG_LAST_STATUS  0x028u
#define SCP_REG_LAST_BYTES   0x02Cu
#define SCP_REG_TABLE_ID0    0x030u
#define SCP_REG_TABLE_ID1    0x034u
#define SCP_REG_TABLE_ID(b)  (SCP_REG_TABLE_ID0 + 4u * (b))
#define SCP_REG_RING(s, w)   (0x100u + 64u * (s) + 4u * (w))
#define SCP_REG_TABLE0(i)    (0x1000u + 4u * (i))
#define SCP_REG_TABLE1(i)    (0x1800u + 4u * (i))
#define SCP_REG_TABLE(b, i)  (0x1000u + 0x800u * (b) + 4u * (i))

#define SCP_ID_VALUE         0x53430100u

/* CONFIG */
#define SCP_CONFIG_LANES(v)        ((v) & 0xFFu)
#define SCP_CONFIG_BEAT_BYTES(v)   (((v) >> 8) & 0xFFu)

/* STATUS */
#define SCP_STATUS_BUSY            (1u << 0)
#define SCP_STATUS_DECODE          (1u << 1)
#define SCP_STATUS_CHECK_CODE(v)   (((v) >> 2) & 0xFu)
#define SCP_STATUS_RING_FILL(v)    (((v) >> 6) & 0x7u)

/* Ring */
#define SCP_RING_SLOTS             4u
#define SCP_RING_INDEX_MASK        0x7u
#define SCP_RING_SLOT(index)       ((index) & 0x3u)

/* IRQ_STATUS and IRQ_ENABLE */
#define SCP_IRQ_FRAME_DONE         (1u << 0)
#define SCP_IRQ_FRAME_ERR          (1u << 1)
#define SCP_IRQ_DESC_ERR           (1u << 2)

/* Table banks */
#define SCP_TABLE_BANKS            2u
#define SCP_TABLE_ENTRIES          512u
#define SCP_TABLE_PROB(p)          ((p) & 0x7FFFu)
#define SCP_TABLE_SHIFT0(s)        (((s) & 0xFu) << 16)
#define SCP_TABLE_SHIFT1(s)        (((s) & 0xFu) << 20)
#define SCP_TABLE_ENTRY(p, s0, s1) (SCP_TABLE_PROB(p) | SCP_TABLE_SHIFT0(s0) | SCP_TABLE_SHIFT1(s1))
/* Content version of a table identifier; 0 has no transform-skip contexts */
#define SCP_TABLE_ID_VERSION(id)   (((id) >> 8) & 0xFu)
#define SCP_TABLE_ID_TS_MIN        1u

/* Descriptor words */
#define SCP_DESC_WORDS             16u
#define SCP_DESC_CTRL              0u
#define SCP_DESC_SIZE              1u
#define SCP_DESC_TILES             2u
#define SCP_DESC_BUDGET            3u
#define SCP_DESC_COEF_BASE_LO      4u
#define SCP_DESC_COEF_BASE_HI      5u
#define SCP_DESC_STREAM_BASE_LO    6u
#define SCP_DESC_STREAM_BASE_HI    7u
#define SCP_DESC_SCALING_BASE_LO   8u
#define SCP_DESC_SCALING_BASE_HI   9u
#define SCP_DESC_RECORD_BASE_LO    10u
#define SCP_DESC_RECORD_BASE_HI    11u
#define SCP_DESC_STREAM_SIZE       12u
#define SCP_DESC_COEF_SIZE         13u
#define SCP_DESC_CAP_TABLE_LO      14u
#define SCP_DESC_CAP_TABLE_HI      15u

/* CTRL fields */
#define SCP_CTRL_DECODE            (1u << 0)
#define SCP_CTRL_BANK(b)           (((b) & 0x1u) << 1)
#define SCP_CTRL_CHROMA(c)         (((c) & 0x3u) << 2)
#define SCP_CTRL_QUANT(q)          (((q) & 0x3u) << 4)
#define SCP_CTRL_SCALING_EN        (1u << 6)
#define SCP_CTRL_TS_EN             (1u << 7)
#define SCP_CTRL_BIT_DEPTH(d)      (((d) & 0x1Fu) << 8)
#define SCP_CTRL_INIT_QP(q)        (((q) & 0x3Fu) << 16)
#define SCP_CTRL_RICE(k)           (((k) & 0xFu) << 24)

#define SCP_CHROMA_400             0u
#define SCP_CHROMA_420             1u
#define SCP_CHROMA_422             2u
#define SCP_CHROMA_444             3u

#define SCP_QUANT_UNIFORM          0u
#define SCP_QUANT_SDH              1u
#define SCP_QUANT_TCQ              2u
#define SCP_QUANT_LOSSLESS         3u

/* Lossless frames */
#define SCP_LOSSLESS_QP            4u
#define SCP_RICE_MIN               1u
#define SCP_RICE_MAX               8u

/* SIZE and TILES fields */
#define SCP_SIZE(width, height)    (((width) & 0xFFFFu) | (((height) & 0xFFFFu) << 16))
#define SCP_TILES(cols, rows)      (((cols) & 0xFFu) | (((rows) & 0xFFu) << 8))
#define SCP_ADDR_LO(a)             ((uint32_t)(a))
#define SCP_ADDR_HI(a)             ((uint32_t)((a) >> 32) & 0xFFu)
#define SCP_ADDR_ALIGN             32u
#define SCP_MAX_TILES              64u

/* Tile status bits */
#define SCP_TS_READ_ERR            (1u << 0)
#define SCP_TS_BAD_HEADER          (1u << 1)
#define SCP_TS_DIR_ERR             (1u << 2)
#define SCP_TS_DECODE_ERR          (1u << 3)
#define SCP_TS_CAP_OVERFLOW        (1u << 4)
#define SCP_TS_ESCAPED             (1u << 5)
#define SCP_TS_WRITE_ERR           (1u << 6)
#define SCP_TS_LOSSY               (1u << 7)

/* Frame status bits, the high byte is the OR of every tile status */
#define SCP_FS_DESC_ERR            (1u << 0)
#define SCP_FS_BUDGET_ERR          (1u << 1)
#define SCP_FS_SETUP_READ_ERR      (1u << 2)
#define SCP_FS_SETUP_CHECK_ERR     (1u << 3)
#define SCP_FS_WRITE_ERR           (1u << 4)
#define SCP_FS_TILE_ERR            (1u << 5)
#define SCP_FS_TILE_STATUS(v)      (((v) >> 8) & 0xFFu)

/* Decode setup check codes */
#define SCP_CHK_NONE               0u
#define SCP_CHK_MAGIC              1u
#define SCP_CHK_FIELD_RANGE        2u
#define SCP_CHK_TABLE_ID           3u
#define SCP_CHK_SLOT_RANGE         4u
#define SCP_CHK_COEF_SIZE          5u
#define SCP_CHK_WEIGHT             6u

/* Coefficient buffer tile directory entry */
#define SCP_DIR_ENTRY_BYTES        16u
#define SCP_DIR_DATA_OFFSET        0u
#define SCP_DIR_DATA_BYTES         4u
#define SCP_DIR_BLOCKS             8u
#define SCP_DIR_COEFS              12u

/* Block header */
#define SCP_BLK_HDR_BYTES          8u
#define SCP_BLK_LOG2_WIDTH         0u
#define SCP_BLK_LOG2_HEIGHT        1u
#define SCP_BLK_COMPONENT          2u
#define SCP_BLK_FLAGS              3u
#define SCP_BLK_STORED             4u
#define SCP_BLK_FLAG_ROW_START     (1u << 0)
#define SCP_BLK_FLAG_TS            (1u << 1)
#define SCP_BLK_TS_MAX_LOG2        5u

/* Scaling matrices */
#define SCP_SCALING_BYTES          192u
#define SCP_SCALING_DEFAULT        16u

/* Stream frame header */
#define SCP_HDR_BYTES              2304u
#define SCP_HDR_MAGIC_VALUE        0x43504353u
#define SCP_HDR_VERSION_VALUE      1u
#define SCP_HDR_VERSION_TS_VALUE   2u
#define SCP_HDR_VERSION_LOSSLESS_VALUE 3u
#define SCP_HDR_MAGIC              0u
#define SCP_HDR_VERSION            4u
#define SCP_HDR_HEADER_BYTES       6u
#define SCP_HDR_WIDTH              8u
#define SCP_HDR_HEIGHT             10u
#define SCP_HDR_CHROMA             12u
#define SCP_HDR_BIT_DEPTH          13u
#define SCP_HDR_QUANT              14u
#define SCP_HDR_SCALING_EN         15u
#define SCP_HDR_INIT_QP            16u
#define SCP_HDR_TILE_COLS          17u
#define SCP_HDR_TILE_ROWS          18u
#define SCP_HDR_TILE_COUNT         19u
#define SCP_HDR_TABLE_ID           20u
#define SCP_HDR_BUDGET             24u
#define SCP_HDR_CAP                28u
#define SCP_HDR_BYTES_WRITTEN      32u
#define SCP_HDR_TS_EN              36u
#define SCP_HDR_RICE               37u
#define SCP_HDR_SCALING            64u
#define SCP_HDR_INDEX              256u

/* Stream tile index entry */
#define SCP_IDX_ENTRY_BYTES        32u
#define SCP_IDX_SLOT_OFFSET        0u
#define SCP_IDX_TILE_BYTES         4u
#define SCP_IDX_BLOCKS             8u
#define SCP_IDX_DECODED_BYTES      12u
#define SCP_IDX_FIRST_QP           16u
#define SCP_IDX_FINAL_QP           17u
#define SCP_IDX_STATUS             18u
#define SCP_IDX_ESCAPED            20u

/* Tile slots */
#define SCP_SLOT_PREFIX_BYTES      4u
#define SCP_CAP_ALIGN              32u
#define SCP_CAP_MIN                64u
#define SCP_CAP_TABLE_ENTRY_BYTES  4u

/* Completion record */
#define SCP_REC_BYTES              544u
#define SCP_REC_STATUS             0u
#define SCP_REC_BYTES_WRITTEN      4u
#define SCP_REC_ESCAPED            8u
#define SCP_REC_TILE_COUNT         12u
#define SCP_REC_RING_INDEX         13u
#define SCP_REC_DIRECTION          14u
#define SCP_REC_TILES              32u
#define SCP_REC_TILE_ENTRY_BYTES   8u
#define SCP_REC_TILE_BYTES         0u
#define SCP_REC_TILE_FINAL_QP      4u
#define SCP_REC_TILE_STATUS        5u

#endif
