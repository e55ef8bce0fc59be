#ifndef CAR_BIN_REGS_H
#define CAR_BIN_REGS_H

#include <stdint.h>

/* Register offsets from the binner's APB base */
#define CAR_BIN_REG_ID              0x000u
#define CAR_BIN_REG_STATUS          0x004u
#define CAR_BIN_REG_COMMIT          0x008u
#define CAR_BIN_REG_GRID_ORIGIN     0x010u
#define CAR_BIN_REG_GRID_SIZE       0x014u
#define CAR_BIN_REG_BIN_SIZE        0x018u
#define CAR_BIN_REG_ERR             0x030u
#define CAR_BIN_REG_IRQ_EN          0x034u

/* Bank k (0 for A, 1 for B) */
#define CAR_BIN_REG_BANK(k)         (0x040u + 0x040u * (uint32_t)(k))
#define CAR_BIN_REG_REC_BASE_LO(k)  (CAR_BIN_REG_BANK(k) + 0x00u)
#define CAR_BIN_REG_REC_BASE_HI(k)  (CAR_BIN_REG_BANK(k) + 0x04u)
#define CAR_BIN_REG_REC_CAP(k)      (CAR_BIN_REG_BANK(k) + 0x08u)
#define CAR_BIN_REG_TOK_BASE_LO(k)  (CAR_BIN_REG_BANK(k) + 0x0Cu)
#define CAR_BIN_REG_TOK_BASE_HI(k)  (CAR_BIN_REG_BANK(k) + 0x10u)
#define CAR_BIN_REG_TOK_CAP(k)      (CAR_BIN_REG_BANK(k) + 0x14u)
#define CAR_BIN_REG_POOL_BASE_LO(k) (CAR_BIN_REG_BANK(k) + 0x18u)
#define CAR_BIN_REG_POOL_BASE_HI(k) (CAR_BIN_REG_BANK(k) + 0x1Cu)
#define CAR_BIN_REG_POOL_CAP(k)     (CAR_BIN_REG_BANK(k) + 0x20u)

#define CAR_BIN_REG_CNT_TRI_IN      0x100u
#define CAR_BIN_REG_CNT_LISTED      0x104u
#define CAR_BIN_REG_CNT_CULLED      0x108u
#define CAR_BIN_REG_CNT_REJECTED    0x10Cu
#define CAR_BIN_REG_CNT_MALFORMED   0x110u
#define CAR_BIN_REG_CNT_ENTRIES     0x114u
#define CAR_BIN_REG_CNT_CHUNKS      0x118u
#define CAR_BIN_REG_CNT_PASSES      0x11Cu
#define CAR_BIN_REG_CNT_OVERFLOW    0x120u
#define CAR_BIN_REG_CNT_FRAMES      0x124u
#define CAR_BIN_REG_CNT_WR_ERR      0x128u
#define CAR_BIN_REG_CNT_RD_ERR      0x12Cu
#define CAR_BIN_REG_CNT_LIST_ERR    0x130u
#define CAR_BIN_REG_CNT_TOKENS      0x134u

#define CAR_BIN_ID_VALUE            0x43414201u

/* STATUS */
#define CAR_BIN_STATUS_BUSY         (1u << 0)
#define CAR_BIN_STATUS_CFG_HOLD     (1u << 1)
#define CAR_BIN_STATUS_BANK(s, k)   (((uint32_t)(s) >> (4u + 4u * (uint32_t)(k))) & 0x7u)

/* Bank states in STATUS */
#define CAR_BIN_BANK_FREE           0u
#define CAR_BIN_BANK_BINNING        1u
#define CAR_BIN_BANK_FLUSHING       2u
#define CAR_BIN_BANK_DRAINING       3u
#define CAR_BIN_BANK_READY          4u
#define CAR_BIN_BANK_REPLAYING      5u

/* COMMIT: copies the whole staging set into the committed set */
#define CAR_BIN_COMMIT_GO           (1u << 0)

/* GRID_ORIGIN, GRID_SIZE: x in the low half, y in the high half */
#define CAR_BIN_GRID_ORIGIN(x, y)   (((uint32_t)(x) & 0x3FFFu) | (((uint32_t)(y) & 0x3FFFu) << 16))
#define CAR_BIN_GRID_SIZE(w, h)     (((uint32_t)(w) & 0x7FFFu) | (((uint32_t)(h) & 0x7FFFu) << 16))
#define CAR_BIN_GRID_SIZE_MAX       16384u
#define CAR_BIN_MAX_BINS            4096u

/* BIN_SIZE: log2 of the bin width and height in pixels, 4 to 8 */
#define CAR_BIN_BIN_SIZE(log2_w, log2_h) \
  ((((uint32_t)(log2_w) - 4u) & 0x7u) | ((((uint32_t)(log2_h) - 4u) & 0x7u) << 8))

/* Region strides and alignment, in bytes */
#define CAR_BIN_RECORD_BYTES        128u
#define CAR_BIN_TOKEN_BYTES         32u
#define CAR_BIN_CHUNK_BYTES         512u

/* ERR (write one to clear) and IRQ_EN */
#define CAR_BIN_ERR_MALFORMED       (1u << 0)
#define CAR_BIN_ERR_INVALID         (1u << 1)
#define CAR_BIN_ERR_GUARD           (1u << 2)
#define CAR_BIN_ERR_WRITE           (1u << 3)
#define CAR_BIN_ERR_READ            (1u << 4)
#define CAR_BIN_ERR_LIST            (1u << 5)
#define CAR_BIN_ERR_CONFIG          (1u << 6)
#define CAR_BIN_ERR_ALL             0x7Fu

/* Input stream tuser */
#define CAR_BIN_TUSER_TOKEN         (1u << 0)
#define CAR_BIN_TUSER_FRAME_END     (1u << 1)

/* List entries in memory: kind in bits 63:60 */
#define CAR_BIN_ENTRY_KIND(e)       ((uint32_t)((uint64_t)(e) >> 60) & 0xFu)
#define CAR_BIN_ENTRY_TRIANGLE      1u
#define CAR_BIN_ENTRY_STATE         2u
#define CAR_BIN_ENTRY_LINK          3u
#define CAR_BIN_ENTRY_END           4u
#define CAR_BIN_ENTRY_RECORD(e)     ((uint32_t)((uint64_t)(e) >> 32) & 0xFFFFFFu)
#define CAR_BIN_ENTRY_VALUE(e)      ((uint32_t)(uint64_t)(e))

/* Bin token word 0 (bits 31:0) */
#define CAR_BIN_TOKEN_IS_BIN        (1u << 7)
#define CAR_BIN_TOKEN_FIRST_PASS    (1u << 8)
#define CAR_BIN_TOKEN_LAST_PASS     (1u << 9)
#define CAR_BIN_TOKEN_EMPTY         (1u << 10)
#define CAR_BIN_TOKEN_FRAME_END     (1u << 11)
#define CAR_BIN_TOKEN_INDEX(w0)     (((uint32_t)(w0) >> 16) & 0xFFFu)

#endif
