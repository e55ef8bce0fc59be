#ifndef CAR_REGS_H
#define CAR_REGS_H

#include <stdint.h>

/* Register offsets from the block's APB base */
#define CAR_REG_ID             0x000u
#define CAR_REG_STATUS         0x004u
#define CAR_REG_COMMIT         0x008u
#define CAR_REG_VP_ORIGIN      0x010u
#define CAR_REG_VP_SIZE        0x014u
#define CAR_REG_SC_CTRL        0x018u
#define CAR_REG_SC_MIN         0x01Cu
#define CAR_REG_SC_MAX         0x020u
#define CAR_REG_SAMPLE01       0x024u
#define CAR_REG_SAMPLE23       0x028u
#define CAR_REG_BIN_CTRL       0x02Cu
#define CAR_REG_ERR            0x030u
#define CAR_REG_IRQ_EN         0x034u
#define CAR_REG_CNT_TRI_IN     0x040u
#define CAR_REG_CNT_CULLED     0x044u
#define CAR_REG_CNT_REJECTED   0x048u
#define CAR_REG_CNT_MALFORMED  0x04Cu
#define CAR_REG_CNT_QUADS      0x050u
#define CAR_REG_CNT_TOKENS     0x054u

#define CAR_ID_VALUE           0x43415201u

/* STATUS */
#define CAR_STATUS_BUSY        (1u << 0)

/* COMMIT: copies the whole staging set into the committed set */
#define CAR_COMMIT_GO          (1u << 0)

/* VP_ORIGIN, VP_SIZE, SC_MIN, SC_MAX: x in the low half, y in the high half */
#define CAR_VP_ORIGIN(x, y)    (((uint32_t)(x) & 0x3FFFu) | (((uint32_t)(y) & 0x3FFFu) << 16))
#define CAR_VP_SIZE(w, h)      (((uint32_t)(w) & 0x7FFFu) | (((uint32_t)(h) & 0x7FFFu) << 16))
#define CAR_SC_POINT(x, y)     (((uint32_t)(x) & 0x7FFFu) | (((uint32_t)(y) & 0x7FFFu) << 16))
#define CAR_VP_SIZE_MAX        16384u

/* SC_CTRL */
#define CAR_SC_CTRL_EN         (1u << 0)

/* SAMPLE01, SAMPLE23: offsets in 1/256 pixel from the pixel corner */
#define CAR_SAMPLE_PAIR(x0, y0, x1, y1) \
  (((uint32_t)(x0) & 0xFFu) | (((uint32_t)(y0) & 0xFFu) << 8) | \
   (((uint32_t)(x1) & 0xFFu) << 16) | (((uint32_t)(y1) & 0xFFu) << 24))
#define CAR_SAMPLE01_RESET     0x60E02060u
#define CAR_SAMPLE23_RESET     0xE0A0A020u

/* BIN_CTRL: tokens with bit 7 set are bin tokens */
#define CAR_BIN_CTRL_EN        (1u << 0)

/* ERR (write one to clear) and IRQ_EN */
#define CAR_ERR_MALFORMED      (1u << 0)
#define CAR_ERR_INVALID        (1u << 1)
#define CAR_ERR_GUARD          (1u << 2)
#define CAR_ERR_ALL            0x7u

/* Token payload, low word and primitive ID base */
#define CAR_TOKEN_MSAA4X       (1u << 0)
#define CAR_TOKEN_CULL_NONE    (0u << 1)
#define CAR_TOKEN_CULL_FRONT   (1u << 1)
#define CAR_TOKEN_CULL_BACK    (2u << 1)
#define CAR_TOKEN_FRONT_CCW    (1u << 3)
#define CAR_TOKEN_DERIV_QUAD   (1u << 4)
#define CAR_TOKEN_UV_SETS(n)   (((uint32_t)(n) & 0x3u) << 5)
#define CAR_TOKEN_TEX0(lw, lh) ((((uint32_t)(lw) & 0xFu) << 8) | (((uint32_t)(lh) & 0xFu) << 12))
#define CAR_TOKEN_TEX1(lw, lh) ((((uint32_t)(lw) & 0xFu) << 16) | (((uint32_t)(lh) & 0xFu) << 20))
#define CAR_TOKEN_WORD_MODES   0u
#define CAR_TOKEN_WORD_PRIM_BASE 1u

/* Bin token: flags and index, bin corners in pixels (max exclusive), frame and pass */
#define CAR_TOKEN_BIN          (1u << 7)
#define CAR_BIN_FIRST_PASS     (1u << 8)
#define CAR_BIN_LAST_PASS      (1u << 9)
#define CAR_BIN_EMPTY          (1u << 10)
#define CAR_BIN_FRAME_END      (1u << 11)
#define CAR_BIN_INDEX(n)       (((uint32_t)(n) & 0xFFFu) << 16)
#define CAR_BIN_POINT(x, y)    (((uint32_t)(x) & 0x7FFFu) | (((uint32_t)(y) & 0x7FFFu) << 16))
#define CAR_BIN_FRAME_PASS(frame, pass) \
  (((uint32_t)(frame) & 0xFFFFu) | (((uint32_t)(pass) & 0xFFu) << 16))
#define CAR_BIN_WORD_FLAGS     0u
#define CAR_BIN_WORD_MIN       1u
#define CAR_BIN_WORD_MAX       2u
#define CAR_BIN_WORD_FRAME     3u

/* Output tuser fields */
#define CAR_BEAT_QUAD          0u
#define CAR_BEAT_UV            1u
#define CAR_BEAT_TOKEN         2u

#endif
