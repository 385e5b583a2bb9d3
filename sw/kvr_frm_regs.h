// -----------------------------------------------------------------------------
// kvr_frm_regs.h : Kinvara-FRM register map for software
// -----------------------------------------------------------------------------

#ifndef KVR_FRM_REGS_H
#define KVR_FRM_REGS_H

#include <stdint.h>

// =============================================================================
// Limits
// =============================================================================

#define KVR_FRM_ADDR_WIDTH          8u
#define KVR_FRM_MODES               8u
#define KVR_FRM_MAX_LANES           8u

// D = CAP.FRAME_WORDS - KVR_FRM_HEADER_ROWS is the largest MODE_TABLE entry
#define KVR_FRM_HEADER_ROWS         4u

#define KVR_FRM_RESP_OKAY           0u
#define KVR_FRM_RESP_SLVERR         2u

// =============================================================================
// Register offsets
// =============================================================================

#define KVR_FRM_REG_ID              0x00u
#define KVR_FRM_REG_CAP             0x04u
#define KVR_FRM_REG_CTRL            0x08u
#define KVR_FRM_REG_CNT_CLEAR       0x0Cu
#define KVR_FRM_REG_START_MODE      0x10u
#define KVR_FRM_REG_SWITCH_CFG      0x14u
#define KVR_FRM_REG_SWITCH          0x18u
#define KVR_FRM_REG_STATUS          0x1Cu
#define KVR_FRM_REG_IRQ_ENABLE      0x20u
#define KVR_FRM_REG_TX_STATE        0x24u
#define KVR_FRM_REG_RX_STATE        0x28u
#define KVR_FRM_REG_PROTECT         0x2Cu
#define KVR_FRM_REG_MODE_TABLE      0x30u
#define KVR_FRM_REG_LANE_STATUS     0x50u
#define KVR_FRM_REG_BIP_ERRORS      0x70u
#define KVR_FRM_REG_LOCK_LOSSES     0x90u
#define KVR_FRM_REG_CRC_ERRORS      0xB0u
#define KVR_FRM_REG_FC_ERRORS       0xB4u
#define KVR_FRM_REG_SKEW_ERRORS     0xB8u
#define KVR_FRM_REG_ALIGN_LOSSES    0xBCu
#define KVR_FRM_REG_MISMATCHES      0xC0u
#define KVR_FRM_REG_DROPPED_FRAMES  0xC4u
#define KVR_FRM_REG_TX_SWITCHES     0xC8u
#define KVR_FRM_REG_RX_SWITCHES     0xCCu
#define KVR_FRM_REG_FAILED_SWITCH   0xD0u
#define KVR_FRM_REG_UNDERRUN_ROWS   0xD4u
#define KVR_FRM_REG_DROPPED_ROWS    0xD8u
#define KVR_FRM_REG_REFUSED_WRITES  0xDCu

// Arrays of eight registers, one per mode or lane
#define KVR_FRM_ARRAY_STRIDE        4u

#define KVR_FRM_MODE_TABLE_ADDR(m) \
  (KVR_FRM_REG_MODE_TABLE + KVR_FRM_ARRAY_STRIDE * (uint32_t)(m))
#define KVR_FRM_LANE_STATUS_ADDR(k) \
  (KVR_FRM_REG_LANE_STATUS + KVR_FRM_ARRAY_STRIDE * (uint32_t)(k))
#define KVR_FRM_BIP_ERRORS_ADDR(n) \
  (KVR_FRM_REG_BIP_ERRORS + KVR_FRM_ARRAY_STRIDE * (uint32_t)(n))
#define KVR_FRM_LOCK_LOSSES_ADDR(k) \
  (KVR_FRM_REG_LOCK_LOSSES + KVR_FRM_ARRAY_STRIDE * (uint32_t)(k))

// =============================================================================
// Reset values
// =============================================================================

#define KVR_FRM_ID_VALUE            0x4B46524Du
#define KVR_FRM_SWITCH_CFG_RESET    0x00001004u
#define KVR_FRM_TX_STATE_RESET      0x00000000u

// CAP of the default build (M 1,024, L 4, depths 128, 8 and 8)
#define KVR_FRM_CAP_DEFAULT         0x066E8400u

// =============================================================================
// Register fields
// =============================================================================

// Masks are in place. KVR_FRM_FIELD_GET(reg, KVR_FRM_CAP_LANES) extracts a
// field and KVR_FRM_FIELD_SET(KVR_FRM_SWITCH_CFG_TIMEOUT, 16) places a value.
#define KVR_FRM_FIELD_GET(value, field) \
  (((value) & field##_MASK) >> field##_SHIFT)
#define KVR_FRM_FIELD_SET(field, x) \
  (((uint32_t)(x) << field##_SHIFT) & field##_MASK)

// CAP
#define KVR_FRM_CAP_FRAME_WORDS_SHIFT   0
#define KVR_FRM_CAP_FRAME_WORDS_MASK    0x00001FFFu
#define KVR_FRM_CAP_LANES_SHIFT         13
#define KVR_FRM_CAP_LANES_MASK          0x0001E000u
#define KVR_FRM_CAP_DESKEW_LOG_SHIFT    17
#define KVR_FRM_CAP_DESKEW_LOG_MASK     0x001E0000u
#define KVR_FRM_CAP_IN_FIFO_LOG_SHIFT   21
#define KVR_FRM_CAP_IN_FIFO_LOG_MASK    0x01E00000u
#define KVR_FRM_CAP_OUT_FIFO_LOG_SHIFT  25
#define KVR_FRM_CAP_OUT_FIFO_LOG_MASK   0x1E000000u

// CTRL
#define KVR_FRM_CTRL_TX_EN              0x00000001u
#define KVR_FRM_CTRL_RX_EN              0x00000002u
#define KVR_FRM_CTRL_ALL_ROWS           0x00000004u

// CNT_CLEAR
#define KVR_FRM_CNT_CLEAR_CLEAR         0x00000001u

// START_MODE and SWITCH
#define KVR_FRM_START_MODE_MODE_SHIFT   0
#define KVR_FRM_START_MODE_MODE_MASK    0x00000007u
#define KVR_FRM_SWITCH_MODE_SHIFT       0
#define KVR_FRM_SWITCH_MODE_MASK        0x00000007u

// SWITCH_CFG
#define KVR_FRM_SWITCH_CFG_COUNTDOWN_SHIFT  0
#define KVR_FRM_SWITCH_CFG_COUNTDOWN_MASK   0x00000007u
#define KVR_FRM_SWITCH_CFG_TIMEOUT_SHIFT    8
#define KVR_FRM_SWITCH_CFG_TIMEOUT_MASK     0x0000FF00u

#define KVR_FRM_SWITCH_CFG(countdown, timeout)                 \
  (KVR_FRM_FIELD_SET(KVR_FRM_SWITCH_CFG_COUNTDOWN, countdown) | \
   KVR_FRM_FIELD_SET(KVR_FRM_SWITCH_CFG_TIMEOUT, timeout))

// STATUS and IRQ_ENABLE
#define KVR_FRM_STATUS_LOCK_LOST_BIT    0
#define KVR_FRM_STATUS_ALIGN_LOST_BIT   1
#define KVR_FRM_STATUS_MISMATCH_BIT     2
#define KVR_FRM_STATUS_UNDERRUN_BIT     3
#define KVR_FRM_STATUS_OVERFLOW_BIT     4
#define KVR_FRM_STATUS_TX_SWITCH_BIT    5
#define KVR_FRM_STATUS_RX_SWITCH_BIT    6
#define KVR_FRM_STATUS_SWITCH_FAIL_BIT  7
#define KVR_FRM_STATUS_REFUSED_BIT      8
#define KVR_FRM_STATUS_DROP_FRAME_BIT   9
#define KVR_FRM_STATUS_BITS             10

#define KVR_FRM_STATUS_LOCK_LOST        (1u << KVR_FRM_STATUS_LOCK_LOST_BIT)
#define KVR_FRM_STATUS_ALIGN_LOST       (1u << KVR_FRM_STATUS_ALIGN_LOST_BIT)
#define KVR_FRM_STATUS_MISMATCH         (1u << KVR_FRM_STATUS_MISMATCH_BIT)
#define KVR_FRM_STATUS_UNDERRUN         (1u << KVR_FRM_STATUS_UNDERRUN_BIT)
#define KVR_FRM_STATUS_OVERFLOW         (1u << KVR_FRM_STATUS_OVERFLOW_BIT)
#define KVR_FRM_STATUS_TX_SWITCH        (1u << KVR_FRM_STATUS_TX_SWITCH_BIT)
#define KVR_FRM_STATUS_RX_SWITCH        (1u << KVR_FRM_STATUS_RX_SWITCH_BIT)
#define KVR_FRM_STATUS_SWITCH_FAIL      (1u << KVR_FRM_STATUS_SWITCH_FAIL_BIT)
#define KVR_FRM_STATUS_REFUSED          (1u << KVR_FRM_STATUS_REFUSED_BIT)
#define KVR_FRM_STATUS_DROP_FRAME       (1u << KVR_FRM_STATUS_DROP_FRAME_BIT)
#define KVR_FRM_STATUS_ALL              0x000003FFu

// TX_STATE
#define KVR_FRM_TX_STATE_TX_MODE_SHIFT  0
#define KVR_FRM_TX_STATE_TX_MODE_MASK   0x00000007u
#define KVR_FRM_TX_STATE_STATE_SHIFT    4
#define KVR_FRM_TX_STATE_STATE_MASK     0x00000030u
#define KVR_FRM_TX_STATE_REQ_MODE_SHIFT 8
#define KVR_FRM_TX_STATE_REQ_MODE_MASK  0x00000700u
#define KVR_FRM_TX_STATE_REQ_ID_SHIFT   11
#define KVR_FRM_TX_STATE_REQ_ID_MASK    0x00000800u
#define KVR_FRM_TX_STATE_CD_SHIFT       12
#define KVR_FRM_TX_STATE_CD_MASK        0x00007000u
#define KVR_FRM_TX_STATE_ANSWERED_SHIFT 15
#define KVR_FRM_TX_STATE_ANSWERED_MASK  0x00008000u

#define KVR_FRM_SWITCH_IDLE             0u
#define KVR_FRM_SWITCH_REQUEST          1u
#define KVR_FRM_SWITCH_COUNTDOWN        2u

// RX_STATE
#define KVR_FRM_RX_STATE_RX_MODE_SHIFT      0
#define KVR_FRM_RX_STATE_RX_MODE_MASK       0x00000007u
#define KVR_FRM_RX_STATE_MODE_VALID_SHIFT   3
#define KVR_FRM_RX_STATE_MODE_VALID_MASK    0x00000008u
#define KVR_FRM_RX_STATE_ALIGNED_SHIFT      4
#define KVR_FRM_RX_STATE_ALIGNED_MASK       0x00000010u
#define KVR_FRM_RX_STATE_SCHED_MODE_SHIFT   8
#define KVR_FRM_RX_STATE_SCHED_MODE_MASK    0x00000700u
#define KVR_FRM_RX_STATE_SCHED_VALID_SHIFT  11
#define KVR_FRM_RX_STATE_SCHED_VALID_MASK   0x00000800u
#define KVR_FRM_RX_STATE_ACCEPT_MODE_SHIFT  12
#define KVR_FRM_RX_STATE_ACCEPT_MODE_MASK   0x00007000u
#define KVR_FRM_RX_STATE_ACCEPT_VALID_SHIFT 15
#define KVR_FRM_RX_STATE_ACCEPT_VALID_MASK  0x00008000u
#define KVR_FRM_RX_STATE_ANSWER_SHIFT       16
#define KVR_FRM_RX_STATE_ANSWER_MASK        0x00030000u

#define KVR_FRM_ACK_NONE                0u
#define KVR_FRM_ACK_ACCEPT              1u
#define KVR_FRM_ACK_REFUSE              2u

// PROTECT
#define KVR_FRM_PROTECT_ENTRIES_SHIFT   0
#define KVR_FRM_PROTECT_ENTRIES_MASK    0x000000FFu

// MODE_TABLE[m]
#define KVR_FRM_MODE_TABLE_ROWS_SHIFT   0
#define KVR_FRM_MODE_TABLE_ROWS_MASK    0x00000FFFu

// LANE_STATUS[k]
#define KVR_FRM_LANE_STATE_SHIFT        0
#define KVR_FRM_LANE_STATE_MASK         0x00000003u
#define KVR_FRM_LANE_NUMBER_VALID_SHIFT 2
#define KVR_FRM_LANE_NUMBER_VALID_MASK  0x00000004u
#define KVR_FRM_LANE_NUMBER_SHIFT       8
#define KVR_FRM_LANE_NUMBER_MASK        0x0000FF00u
#define KVR_FRM_LANE_OFFSET_SHIFT       16
#define KVR_FRM_LANE_OFFSET_MASK        0x001F0000u
#define KVR_FRM_LANE_SKEW_SHIFT         24
#define KVR_FRM_LANE_SKEW_MASK          0xFF000000u

#define KVR_FRM_LANE_HUNT               0u
#define KVR_FRM_LANE_VERIFY             1u
#define KVR_FRM_LANE_LOCKED             2u

// Counters saturate at their mask
#define KVR_FRM_COUNTER_SHIFT           0
#define KVR_FRM_COUNTER_MASK            0x0000FFFFu

#endif
