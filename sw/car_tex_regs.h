#ifndef CAR_TEX_REGS_H
#define CAR_TEX_REGS_H

#include <stdint.h>

/* Register offsets from the texture unit's APB base */
#define CAR_TEX_REG_ID              0x000u
#define CAR_TEX_REG_STATUS          0x004u
#define CAR_TEX_REG_CTRL            0x008u
#define CAR_TEX_REG_SLOT_OK         0x00Cu
#define CAR_TEX_REG_DESC_ERR        0x010u
#define CAR_TEX_REG_ERR             0x014u
#define CAR_TEX_REG_IRQ_EN          0x018u
#define CAR_TEX_REG_CNT_REQUESTS    0x040u
#define CAR_TEX_REG_CNT_PROBES      0x044u
#define CAR_TEX_REG_CNT_LOOKUPS     0x048u
#define CAR_TEX_REG_CNT_MISSES      0x04Cu
#define CAR_TEX_REG_CNT_FILL_BEATS  0x050u
#define CAR_TEX_REG_CNT_STALL_SET   0x054u
#define CAR_TEX_REG_CNT_MALFORMED   0x058u
#define CAR_TEX_REG_CNT_INVALID     0x05Cu
#define CAR_TEX_REG_CNT_MEM_ERRORS  0x060u

/* Staged descriptor of slot s (0 to 7), word k (0 to 7; word 7 reads zero) */
#define CAR_TEX_SLOTS               8u
#define CAR_TEX_REG_DESC(s, k)      (0x100u + 0x20u * (uint32_t)(s) + 0x4u * (uint32_t)(k))

#define CAR_TEX_ID_VALUE            0x43415401u

/* STATUS */
#define CAR_TEX_STATUS_BUSY         (1u << 0)
#define CAR_TEX_STATUS_PENDING      (1u << 1)
#define CAR_TEX_STATUS_HELD         (1u << 2)

/* CTRL: a commit copies the staged descriptors; both invalidate every cache line */
#define CAR_TEX_CTRL_COMMIT         (1u << 0)
#define CAR_TEX_CTRL_INVALIDATE     (1u << 1)

/* ERR (write one to clear) and IRQ_EN */
#define CAR_TEX_ERR_MALFORMED       (1u << 0)
#define CAR_TEX_ERR_INVALID         (1u << 1)
#define CAR_TEX_ERR_DESC            (1u << 2)
#define CAR_TEX_ERR_MEMORY          (1u << 3)
#define CAR_TEX_ERR_ALL             0xFu

/* Descriptor words 0 and 1: base address of level 0, 64-byte aligned */
#define CAR_TEX_DESC_BASE_LO(base)  ((uint32_t)((uint64_t)(base) & 0xFFFFFFFFu))
#define CAR_TEX_DESC_BASE_HI(base)  ((uint32_t)(((uint64_t)(base) >> 32) & 0xFFu))

/* Descriptor word 2: width and height of level 0, 1 to 16384 */
#define CAR_TEX_DESC_SIZE(w, h)     (((uint32_t)(w) & 0x7FFFu) | (((uint32_t)(h) & 0x7FFFu) << 16))
#define CAR_TEX_SIZE_MAX            16384u

/* Descriptor word 3 */
#define CAR_TEX_DESC_ENABLE         (1u << 0)
#define CAR_TEX_DESC_FORMAT(f)      (((uint32_t)(f) & 0x7u) << 1)
#define CAR_TEX_DESC_SRGB           (1u << 4)
#define CAR_TEX_DESC_WRAP_U(m)      (((uint32_t)(m) & 0x3u) << 5)
#define CAR_TEX_DESC_WRAP_V(m)      (((uint32_t)(m) & 0x3u) << 7)
#define CAR_TEX_DESC_MAG_LINEAR     (1u << 9)
#define CAR_TEX_DESC_MIN_LINEAR     (1u << 10)
#define CAR_TEX_DESC_MIP(m)         (((uint32_t)(m) & 0x3u) << 11)
#define CAR_TEX_DESC_LEVELS(l)      (((uint32_t)(l) & 0xFu) << 13)
#define CAR_TEX_DESC_ANISO(a)       (((uint32_t)(a) & 0x1Fu) << 17)

#define CAR_TEX_FORMAT_RGBA8        0u
#define CAR_TEX_FORMAT_RGB565       1u
#define CAR_TEX_FORMAT_RGBA4444     2u
#define CAR_TEX_FORMAT_RGBA5551     3u
#define CAR_TEX_FORMAT_RG8          4u
#define CAR_TEX_FORMAT_R8           5u

#define CAR_TEX_WRAP_REPEAT         0u
#define CAR_TEX_WRAP_MIRROR         1u
#define CAR_TEX_WRAP_EDGE           2u
#define CAR_TEX_WRAP_BORDER         3u

#define CAR_TEX_MIP_NONE            0u
#define CAR_TEX_MIP_NEAREST         1u
#define CAR_TEX_MIP_LINEAR          2u

/* Descriptor words 4 and 5: LOD bias, minimum and maximum LOD, signed with 8 fractional bits */
#define CAR_TEX_DESC_BIAS(b)        ((uint32_t)(b) & 0xFFFFu)
#define CAR_TEX_DESC_LOD_RANGE(lo, hi) (((uint32_t)(lo) & 0xFFFFu) | (((uint32_t)(hi) & 0xFFFFu) << 16))

/* Descriptor word 6: border color, 8-bit UNORM */
#define CAR_TEX_DESC_BORDER(r, g, b, a) \
  (((uint32_t)(r) & 0xFFu) | (((uint32_t)(g) & 0xFFu) << 8) | \
   (((uint32_t)(b) & 0xFFu) << 16) | (((uint32_t)(a) & 0xFFu) << 24))

/* Response tuser fields */
#define CAR_TEX_RSP_TAG(user)       ((uint32_t)(user) & 0xFFFFu)
#define CAR_TEX_RSP_MASK(user)      (((uint32_t)(user) >> 16) & 0xFu)
#define CAR_TEX_RSP_MEM_ERR(user)   (((uint32_t)(user) >> 20) & 0xFu)
#define CAR_TEX_RSP_MALFORMED       (1u << 24)
#define CAR_TEX_RSP_INVALID         (1u << 25)

#endif
