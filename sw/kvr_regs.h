// -----------------------------------------------------------------------------
// kvr_regs.h : Kinvara-LDPC register map for software
// -----------------------------------------------------------------------------

#ifndef KVR_REGS_H
#define KVR_REGS_H

#include <stdint.h>

// =============================================================================
// Limits
// =============================================================================

#define KVR_ADDR_WIDTH          17u
#define KVR_PROFILES            8u
#define KVR_EDGES               512u
#define KVR_MAX_ITER            32u
#define KVR_MAX_LAYERS          12u
#define KVR_MAX_COLS            48u
#define KVR_QUEUE_DEPTH         8u

#define KVR_RESP_OKAY           0u
#define KVR_RESP_SLVERR         2u

// =============================================================================
// Register offsets
// =============================================================================

#define KVR_REG_ID              0x00000u
#define KVR_REG_CAP             0x00004u
#define KVR_REG_CTRL            0x00008u
#define KVR_REG_STATUS          0x0000Cu
#define KVR_REG_JOB_SUBMIT      0x00010u
#define KVR_REG_QUEUE_STATUS    0x00014u
#define KVR_REG_IRQ_STATUS      0x00018u
#define KVR_REG_IRQ_ENABLE      0x0001Cu
#define KVR_REG_JOBS_DONE       0x00020u
#define KVR_REG_JOBS_CONVERGED  0x00024u
#define KVR_REG_WRITES_REFUSED  0x00028u
#define KVR_REG_SUBMITS_REFUSED 0x0002Cu
#define KVR_REG_LENGTH_ERRORS   0x00030u
#define KVR_REG_PROFILE_ERRORS  0x00034u

// Profile descriptors
#define KVR_PROF_BASE           0x00100u
#define KVR_PROF_STRIDE         0x00020u
#define KVR_PROF_Z              0x00u
#define KVR_PROF_LAYERS         0x04u
#define KVR_PROF_COLS           0x08u
#define KVR_PROF_INFO_COLS      0x0Cu
#define KVR_PROF_EDGE_BASE      0x10u
#define KVR_PROF_EDGE_COUNT     0x14u
#define KVR_PROF_VALID          0x18u

// Edge table and weight memory windows
#define KVR_EDGE_WINDOW         0x01000u
#define KVR_WEIGHT_WINDOW       0x10000u

#define KVR_PROF_ADDR(p, reg) \
  (KVR_PROF_BASE + KVR_PROF_STRIDE * (uint32_t)(p) + (uint32_t)(reg))
#define KVR_EDGE_ADDR(e) (KVR_EDGE_WINDOW + 4u * (uint32_t)(e))
#define KVR_WEIGHT_ADDR(t, e) \
  (KVR_WEIGHT_WINDOW + 4u * (KVR_EDGES * (uint32_t)(t) + (uint32_t)(e)))

// =============================================================================
// Register fields
// =============================================================================

// Masks are in place. KVR_FIELD_GET(reg, KVR_JOB_CAP) extracts a field and
// KVR_FIELD_SET(KVR_JOB_CAP, 10) places a value.
#define KVR_FIELD_GET(value, field) \
  (((value) & field##_MASK) >> field##_SHIFT)
#define KVR_FIELD_SET(field, x) \
  (((uint32_t)(x) << field##_SHIFT) & field##_MASK)

#define KVR_ID_VALUE            0x4B565231u

// CAP
#define KVR_CAP_ZMAX_SHIFT          0
#define KVR_CAP_ZMAX_MASK           0x0000FFFFu
#define KVR_CAP_APP_WIDTH_SHIFT     16
#define KVR_CAP_APP_WIDTH_MASK      0x000F0000u
#define KVR_CAP_WEIGHT_WIDTH_SHIFT  20
#define KVR_CAP_WEIGHT_WIDTH_MASK   0x00F00000u
#define KVR_CAP_QUEUE_DEPTH_SHIFT   24
#define KVR_CAP_QUEUE_DEPTH_MASK    0xFF000000u

// CTRL
#define KVR_CTRL_CNT_CLEAR          0x00000001u

// STATUS
#define KVR_STATUS_BUSY             0x00000001u
#define KVR_STATUS_INGEST           0x00000002u
#define KVR_STATUS_DECODE           0x00000004u
#define KVR_STATUS_OUTPUT           0x00000008u

// JOB_SUBMIT
#define KVR_JOB_TAG_SHIFT           0
#define KVR_JOB_TAG_MASK            0x0000FFFFu
#define KVR_JOB_PROFILE_SHIFT       16
#define KVR_JOB_PROFILE_MASK        0x00070000u
#define KVR_JOB_ET_EN_SHIFT         19
#define KVR_JOB_ET_EN_MASK          0x00080000u
#define KVR_JOB_CAP_SHIFT           20
#define KVR_JOB_CAP_MASK            0x03F00000u

#define KVR_JOB(tag, profile, et_en, cap)     \
  (KVR_FIELD_SET(KVR_JOB_TAG, tag) |          \
   KVR_FIELD_SET(KVR_JOB_PROFILE, profile) |  \
   KVR_FIELD_SET(KVR_JOB_ET_EN, et_en) |      \
   KVR_FIELD_SET(KVR_JOB_CAP, cap))

// QUEUE_STATUS
#define KVR_QUEUE_COUNT_SHIFT       0
#define KVR_QUEUE_COUNT_MASK        0x0000000Fu
#define KVR_QUEUE_FULL              0x00000100u
#define KVR_QUEUE_EMPTY             0x00000200u

// IRQ_STATUS and IRQ_ENABLE
#define KVR_IRQ_JOB_DONE_BIT        0
#define KVR_IRQ_SUBMIT_REFUSED_BIT  1
#define KVR_IRQ_WRITE_REFUSED_BIT   2
#define KVR_IRQ_LENGTH_ERR_BIT      3
#define KVR_IRQ_PROFILE_ERR_BIT     4
#define KVR_IRQ_BITS                5

#define KVR_IRQ_JOB_DONE            (1u << KVR_IRQ_JOB_DONE_BIT)
#define KVR_IRQ_SUBMIT_REFUSED      (1u << KVR_IRQ_SUBMIT_REFUSED_BIT)
#define KVR_IRQ_WRITE_REFUSED       (1u << KVR_IRQ_WRITE_REFUSED_BIT)
#define KVR_IRQ_LENGTH_ERR          (1u << KVR_IRQ_LENGTH_ERR_BIT)
#define KVR_IRQ_PROFILE_ERR         (1u << KVR_IRQ_PROFILE_ERR_BIT)
#define KVR_IRQ_ALL                 0x0000001Fu

// Profile descriptor fields, each in the low bits of its own register
#define KVR_PROF_Z_MASK             0x000001FFu
#define KVR_PROF_LAYERS_MASK        0x0000000Fu
#define KVR_PROF_COLS_MASK          0x0000003Fu
#define KVR_PROF_INFO_COLS_MASK     0x0000003Fu
#define KVR_PROF_EDGE_BASE_MASK     0x000001FFu
#define KVR_PROF_EDGE_COUNT_MASK    0x000003FFu
#define KVR_PROF_VALID_MASK         0x00000001u

// Edge entry
#define KVR_EDGE_COL_SHIFT          0
#define KVR_EDGE_COL_MASK           0x0000003Fu
#define KVR_EDGE_SHIFT_SHIFT        8
#define KVR_EDGE_SHIFT_MASK         0x0000FF00u
#define KVR_EDGE_WORDER_SHIFT       16
#define KVR_EDGE_WORDER_MASK        0x001F0000u
#define KVR_EDGE_LAST_SHIFT         24
#define KVR_EDGE_LAST_MASK          0x01000000u

#define KVR_EDGE(col, shift, worder, last)      \
  (KVR_FIELD_SET(KVR_EDGE_COL, col) |           \
   KVR_FIELD_SET(KVR_EDGE_SHIFT, shift) |       \
   KVR_FIELD_SET(KVR_EDGE_WORDER, worder) |     \
   KVR_FIELD_SET(KVR_EDGE_LAST, last))

// Weight entry
#define KVR_WEIGHT_WEIGHT_SHIFT     0
#define KVR_WEIGHT_WEIGHT_MASK      0x000000FFu
#define KVR_WEIGHT_OFFSET_SHIFT     8
#define KVR_WEIGHT_OFFSET_MASK      0x00000700u

#define KVR_WEIGHT(weight, offset)              \
  (KVR_FIELD_SET(KVR_WEIGHT_WEIGHT, weight) |   \
   KVR_FIELD_SET(KVR_WEIGHT_OFFSET, offset))

// =============================================================================
// Output status beat (64 bits)
// =============================================================================

#define KVR_RESULT_TAG_SHIFT            0
#define KVR_RESULT_TAG_MASK             0x000000000000FFFFull
#define KVR_RESULT_ITERATIONS_SHIFT     16
#define KVR_RESULT_ITERATIONS_MASK      0x00000000003F0000ull
#define KVR_RESULT_CONVERGED_SHIFT      24
#define KVR_RESULT_CONVERGED_MASK       0x0000000001000000ull
#define KVR_RESULT_LENGTH_ERR_SHIFT     25
#define KVR_RESULT_LENGTH_ERR_MASK      0x0000000002000000ull
#define KVR_RESULT_PROFILE_ERR_SHIFT    26
#define KVR_RESULT_PROFILE_ERR_MASK     0x0000000004000000ull
#define KVR_RESULT_BITS_CHANGED_SHIFT   32
#define KVR_RESULT_BITS_CHANGED_MASK    0x0000FFFF00000000ull

#endif
