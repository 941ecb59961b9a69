/* Polokwane-RX register map */

#ifndef PLK_REGS_H
#define PLK_REGS_H

#include <stdint.h>

#define PLK_ID_VALUE 0x504C4B52u

/* Global registers */
#define PLK_REG_ID 0x0000u
#define PLK_REG_BUILD 0x0004u
#define PLK_REG_CTRL 0x0008u
#define PLK_REG_STATUS 0x000Cu
#define PLK_REG_IRQ_STATUS 0x0010u
#define PLK_REG_IRQ_ENABLE 0x0014u
#define PLK_REG_FRAME 0x0018u
#define PLK_REG_SWAP 0x001Cu
#define PLK_REG_CH_ENABLE 0x0020u
#define PLK_REG_COMMIT 0x0024u
#define PLK_REG_COMMIT_READY 0x0028u
#define PLK_REG_ACTIVE 0x002Cu
#define PLK_REG_ACQ_PRE_THRESH 0x0030u
#define PLK_REG_ACQ_DET_THRESH 0x0034u
#define PLK_REG_ACQ_CONF_THRESH 0x0038u
#define PLK_ACQ_PRE_THRESH_RESET 0x0100u
#define PLK_ACQ_DET_THRESH_RESET 0x00C0u
#define PLK_ACQ_CONF_THRESH_RESET 0x00C0u

/* Event counters */
#define PLK_REG_CNT_CONFIRM 0x0040u
#define PLK_REG_CNT_DROP 0x0044u
#define PLK_REG_CNT_DUPLICATE 0x0048u
#define PLK_REG_CNT_RING_TRUNC 0x004Cu
#define PLK_REG_CNT_RECORD 0x0050u
#define PLK_REG_CNT_OVERRUN 0x0054u
#define PLK_REG_CNT_COMMIT 0x0058u
#define PLK_REG_CNT_ABORT 0x005Cu

/* Per-channel block */
#define PLK_REG_CH_BASE 0x0400u
#define PLK_REG_CH_STRIDE 0x0020u
#define PLK_REG_CH_SHADOW_CFG 0x0000u
#define PLK_REG_CH_SHADOW_SYNC 0x0004u
#define PLK_REG_CH_CUR_CFG 0x0008u
#define PLK_REG_CH_CUR_SYNC 0x000Cu
#define PLK_REG_CH_CUR_STATE 0x0010u
#define PLK_REG_CH_CUR_FRAME 0x0014u
#define PLK_REG_CH_PREV_CFG 0x0018u
#define PLK_REG_CH_PREV_SYNC 0x001Cu
#define PLK_REG_CH(channel, offset) \
  (PLK_REG_CH_BASE + (uint32_t)(channel) * PLK_REG_CH_STRIDE + (offset))

/* Coefficient window into the inactive bank */
#define PLK_REG_COEF_BASE 0x1000u
#define PLK_REG_COEF(index) (PLK_REG_COEF_BASE + 4u * (uint32_t)(index))
#define PLK_COEF_TAPS 12u

/* BUILD fields */
#define PLK_BUILD_NUM_CH(value) ((value) & 0xFFu)
#define PLK_BUILD_NUM_CTX(value) (((value) >> 8) & 0xFFu)
#define PLK_BUILD_LOG_ACQ_N(value) (((value) >> 16) & 0xFu)
#define PLK_BUILD_LOG_MAX_PILOT_SPACING(value) (((value) >> 20) & 0xFu)
#define PLK_BUILD_LOG_MAX_PAYLOAD(value) (((value) >> 24) & 0xFu)

/* CTRL fields */
#define PLK_CTRL_ENABLE (1u << 0)
#define PLK_CTRL_DC_BYPASS (1u << 1)
#define PLK_CTRL_DC_SHIFT_LSB 4
#define PLK_CTRL_DC_SHIFT_MASK (0xFu << PLK_CTRL_DC_SHIFT_LSB)
#define PLK_CTRL_DC_SHIFT(shift) (((uint32_t)(shift) & 0xFu) << PLK_CTRL_DC_SHIFT_LSB)
#define PLK_DC_SHIFT_MIN 4u
#define PLK_DC_SHIFT_MAX 15u
#define PLK_CTRL_RESET 0x000000A0u

/* STATUS fields */
#define PLK_STATUS_IRQ (1u << 0)
#define PLK_STATUS_SWAP_PENDING (1u << 1)

/* SWAP fields */
#define PLK_SWAP_REQUEST (1u << 0)
#define PLK_SWAP_PENDING (1u << 0)
#define PLK_SWAP_COUNT(value) (((value) >> 8) & 0xFFu)

/* IRQ_STATUS and IRQ_ENABLE bits */
#define PLK_IRQ_RECORD (1u << 0)
#define PLK_IRQ_DROP (1u << 1)
#define PLK_IRQ_OVERRUN (1u << 2)
#define PLK_IRQ_RING_TRUNC (1u << 3)
#define PLK_IRQ_SWAP_DONE (1u << 4)
#define PLK_IRQ_DUPLICATE (1u << 5)
#define PLK_IRQ_CONFIRM (1u << 6)
#define PLK_IRQ_ABORT (1u << 7)
#define PLK_IRQ_ALL 0xFFu

/* Channel configuration (SHADOW_CFG, CUR_CFG, PREV_CFG) */
#define PLK_CFG_RATE_LSB 0
#define PLK_CFG_RATE_MASK (0x3u << PLK_CFG_RATE_LSB)
#define PLK_CFG_RATE_160K 0u
#define PLK_CFG_RATE_80K 1u
#define PLK_CFG_RATE_40K 2u
#define PLK_CFG_RATE_20K 3u
#define PLK_CFG_ROLLOFF_035 (1u << 2)
#define PLK_CFG_PILOT_16 (1u << 3)
#define PLK_CFG_INTERP_QUADRATIC (1u << 4)
#define PLK_CFG_PS_LSB 8
#define PLK_CFG_PS_MASK (0x3FFu << PLK_CFG_PS_LSB)
#define PLK_CFG_PS_MIN 32u
#define PLK_CFG_PAYLOAD_LSB 20
#define PLK_CFG_PAYLOAD_MASK (0xFFFu << PLK_CFG_PAYLOAD_LSB)
#define PLK_CFG_RESERVED_MASK 0x000C00E0u

#define PLK_CFG(rate, rolloff_035, pilot_16, quadratic, spacing, payload)        \
  ((((uint32_t)(rate) & 0x3u) << PLK_CFG_RATE_LSB) |                            \
   ((rolloff_035) ? PLK_CFG_ROLLOFF_035 : 0u) | ((pilot_16) ? PLK_CFG_PILOT_16 : 0u) | \
   ((quadratic) ? PLK_CFG_INTERP_QUADRATIC : 0u) |                              \
   (((uint32_t)(spacing) & 0x3FFu) << PLK_CFG_PS_LSB) |                         \
   (((uint32_t)(payload) & 0xFFFu) << PLK_CFG_PAYLOAD_LSB))

#define PLK_CFG_RESET 0x1000800Cu
#define PLK_SYNC_RESET 0x1ACFFC1Du

/* CUR_STATE fields */
#define PLK_STATE_EPOCH(value) ((value) & 0xFFu)
#define PLK_STATE_HELD (1u << 8)
#define PLK_STATE_ENABLED (1u << 9)
#define PLK_STATE_PREV_EPOCH(value) (((value) >> 16) & 0xFFu)

/* Frames a commit stays held, HOLD_FRAMES = 11 x CHIRP_N + 2 x ACQ_N with CHIRP_N = 512 */
#define PLK_HOLD_FRAMES(acq_n) (11u * 512u + 2u * (uint32_t)(acq_n))

#endif
