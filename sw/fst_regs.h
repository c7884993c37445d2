/* Forestay-FRC register map */
#ifndef FST_REGS_H
#define FST_REGS_H

#include <stdint.h>

/* Block identifier */
#define FST_ID_VALUE 0x46535401u

/* Register offsets */
#define FST_ID                0x000u
#define FST_BUILD             0x004u
#define FST_CTRL              0x008u
#define FST_STATUS            0x00Cu
#define FST_IRQ_STATUS        0x010u
#define FST_IRQ_ENABLE        0x014u
#define FST_ERR_STATUS        0x018u
#define FST_ERR_FIRST         0x01Cu
#define FST_ERR_ADDR          0x020u
#define FST_WS_BASE           0x024u

#define FST_DESC_BASE         0x040u
#define FST_DESC_STRIDE       0x044u
#define FST_DESC_PTS_LO       0x048u
#define FST_DESC_PTS_HI       0x04Cu
#define FST_DESC_POST         0x050u
#define FST_QUEUE_STATUS      0x054u
#define FST_RETIRE_COUNT      0x058u

#define FST_FRAME_SIZE        0x080u
#define FST_IN_PERIOD         0x084u
#define FST_SEARCH_RANGE      0x088u
#define FST_ME_THRESH         0x08Cu
#define FST_STATIC_THRESH     0x090u
#define FST_SCENE_THRESH      0x094u
#define FST_CADENCE_CTRL      0x098u
#define FST_PTS_GAP           0x09Cu

#define FST_OUT_PERIOD        0x0C0u
#define FST_MODE_CTRL         0x0C4u
#define FST_FALLBACK_CTRL     0x0C8u
#define FST_POWER_CTRL        0x0CCu

#define FST_OUT_COUNT         0x100u
#define FST_OUT_SEQ           0x104u
#define FST_OUT_PHASE         0x108u
#define FST_OUT_FLAGS         0x10Cu
#define FST_OUT_SIZE          0x110u

#define FST_CYCLE_COUNT       0x140u
#define FST_SAD_EN_COUNT      0x144u
#define FST_INTERP_EN_COUNT   0x148u
#define FST_RD_BYTES_TILE     0x14Cu
#define FST_RD_BYTES_INGEST   0x150u
#define FST_RD_BYTES_PREV     0x154u
#define FST_RD_BYTES_SWIN     0x158u
#define FST_RD_BYTES_FIELD    0x15Cu
#define FST_WR_BYTES          0x160u
#define FST_RD_BYTES_PLAN     0x164u

#define FST_FRAME_STAT        0x180u
#define FST_FRAME_SAD         0x184u

/* BUILD */
#define FST_BUILD_CADENCE_EN        (1u << 0)
#define FST_BUILD_BIDIR_EN          (1u << 1)
#define FST_BUILD_CMF_EN            (1u << 2)
#define FST_BUILD_MAX_WIDTH16_SHIFT 8
#define FST_BUILD_MAX_WIDTH16_MASK  (0xFFu << 8)
#define FST_BUILD_MAX_HEIGHT_SHIFT  16
#define FST_BUILD_MAX_HEIGHT_MASK   (0xFFFu << 16)

/* CTRL */
#define FST_CTRL_ENABLE    (1u << 0)
#define FST_CTRL_CNT_CLEAR (1u << 1)

/* STATUS */
#define FST_STATUS_LEVEL_SHIFT       0
#define FST_STATUS_LEVEL_MASK        (0x7u << 0)
#define FST_STATUS_STARTED           (1u << 3)
#define FST_STATUS_FREE_SLOTS_SHIFT  4
#define FST_STATUS_FREE_SLOTS_MASK   (0x7u << 4)
#define FST_STATUS_UNRETIRED_SHIFT   8
#define FST_STATUS_UNRETIRED_MASK    (0xFFu << 8)
#define FST_STATUS_INGEST_BUSY       (1u << 16)
#define FST_STATUS_EST_BUSY          (1u << 17)
#define FST_STATUS_INTERP_BUSY       (1u << 18)

/* IRQ_STATUS and IRQ_ENABLE */
#define FST_IRQ_OUT_FRAME (1u << 0)
#define FST_IRQ_RETIRE    (1u << 1)
#define FST_IRQ_ERROR     (1u << 2)
#define FST_IRQ_DISCONT   (1u << 3)
#define FST_IRQ_SCENE_CUT (1u << 4)
#define FST_IRQ_CADENCE   (1u << 5)
#define FST_IRQ_ALL       0x3Fu

/* ERR_STATUS bits; bit numbers are the ERR_FIRST cause codes */
#define FST_ERR_QUEUE_FULL 0
#define FST_ERR_MISALIGNED 1
#define FST_ERR_UNDERSIZED 2
#define FST_ERR_BAD_SIZE   3
#define FST_ERR_PTS        4
#define FST_ERR_TILE_READ  5
#define FST_ERR_INGEST     6
#define FST_ERR_EST        7
#define FST_ERR_ALL        0xFFu

/* ERR_FIRST */
#define FST_ERR_FIRST_CAUSE_SHIFT 0
#define FST_ERR_FIRST_CAUSE_MASK  (0xFu << 0)
#define FST_ERR_FIRST_ID_SHIFT    4
#define FST_ERR_FIRST_ID_MASK     (0x7u << 4)
#define FST_ERR_FIRST_WRITE       (1u << 7)
#define FST_ERR_FIRST_VALID       (1u << 31)

/* WS_BASE */
#define FST_WS_BASE_MASK 0xFFFFF000u

/* Workspace slots */
#define FST_WS_SLOTS     5u
#define FST_WS_SLOT_SIZE 0x280000u

/* DESC_STRIDE and DESC_PTS_HI */
#define FST_DESC_STRIDE_MASK 0x00FFFFFFu
#define FST_DESC_PTS_HI_MASK 0x1u
#define FST_DESC_ALIGN       64u

/* QUEUE_STATUS */
#define FST_QUEUE_STATUS_LEVEL_SHIFT    0
#define FST_QUEUE_STATUS_LEVEL_MASK     (0x7u << 0)
#define FST_QUEUE_STATUS_NEXT_SEQ_SHIFT 16
#define FST_QUEUE_STATUS_NEXT_SEQ_MASK  (0xFFFFu << 16)
#define FST_QUEUE_DEPTH                 4u

/* FRAME_SIZE and OUT_SIZE */
#define FST_SIZE_WIDTH_SHIFT  0
#define FST_SIZE_WIDTH_MASK   (0xFFFu << 0)
#define FST_SIZE_HEIGHT_SHIFT 16
#define FST_SIZE_HEIGHT_MASK  (0xFFFu << 16)

/* IN_PERIOD */
#define FST_IN_PERIOD_MASK 0x000FFFFFu

/* SEARCH_RANGE */
#define FST_SEARCH_RANGE_X_SHIFT 0
#define FST_SEARCH_RANGE_X_MASK  (0x7Fu << 0)
#define FST_SEARCH_RANGE_Y_SHIFT 16
#define FST_SEARCH_RANGE_Y_MASK  (0x3Fu << 16)
#define FST_SEARCH_RANGE_X_MAX   96u
#define FST_SEARCH_RANGE_Y_MAX   48u

/* ME_THRESH, STATIC_THRESH, SCENE_THRESH */
#define FST_ME_THRESH_MASK     0xFFFFu
#define FST_STATIC_THRESH_MASK 0x3FFFu
#define FST_SCENE_THRESH_MASK  0x1FFu

/* CADENCE_CTRL */
#define FST_CADENCE_CTRL_ENABLE           (1u << 0)
#define FST_CADENCE_CTRL_LOCK_RUN_SHIFT   8
#define FST_CADENCE_CTRL_LOCK_RUN_MASK    (0xFFu << 8)
#define FST_CADENCE_CTRL_RPT_THRESH_SHIFT 16
#define FST_CADENCE_CTRL_RPT_THRESH_MASK  (0xFFu << 16)

/* OUT_PERIOD: ticks with a 16-bit fraction */
#define FST_OUT_PERIOD_FRAC_BITS 16

/* MODE_CTRL */
#define FST_MODE_CTRL_POLICY_SHIFT      0
#define FST_MODE_CTRL_POLICY_MASK       (0x7u << 0)
#define FST_MODE_CTRL_CONF_THRESH_SHIFT 8
#define FST_MODE_CTRL_CONF_THRESH_MASK  (0xFFu << 8)

/* Mode policies */
#define FST_MODE_AUTO       0u
#define FST_MODE_MCA        1u
#define FST_MODE_STATIC_MED 2u
#define FST_MODE_DYN_MED    3u
#define FST_MODE_CASC_MED   4u
#define FST_MODE_SOFT       5u
#define FST_MODE_BLEND      6u
#define FST_MODE_REPEAT     7u

/* FALLBACK_CTRL */
#define FST_FALLBACK_CTRL_ENABLE     (1u << 0)
#define FST_FALLBACK_CTRL_STEP_SHIFT 8
#define FST_FALLBACK_CTRL_STEP_MASK  (0xFFu << 8)
#define FST_FALLBACK_CTRL_LOW_SHIFT  16
#define FST_FALLBACK_CTRL_LOW_MASK   (0xFFu << 16)
#define FST_FALLBACK_CTRL_HIGH_SHIFT 24
#define FST_FALLBACK_CTRL_HIGH_MASK  (0xFFu << 24)

/* POWER_CTRL */
#define FST_POWER_CTRL_GATE        (1u << 0)
#define FST_POWER_CTRL_SKIP_STATIC (1u << 1)
#define FST_POWER_CTRL_SKIP_REPEAT (1u << 2)

/* OUT_SEQ */
#define FST_OUT_SEQ_A_SHIFT 0
#define FST_OUT_SEQ_A_MASK  (0xFFFFu << 0)
#define FST_OUT_SEQ_B_SHIFT 16
#define FST_OUT_SEQ_B_MASK  (0xFFFFu << 16)

/* OUT_PHASE */
#define FST_OUT_PHASE_MASK 0xFFFFu

/* OUT_FLAGS */
#define FST_OFLAG_LONE          (1u << 0)
#define FST_OFLAG_HOLD          (1u << 1)
#define FST_OFLAG_NO_FIELD      (1u << 2)
#define FST_OFLAG_BAD           (1u << 3)
#define FST_OFLAG_SIZE_BOUNDARY (1u << 4)
#define FST_OFLAG_ADVANCE       (1u << 5)
#define FST_OFLAG_NEXT_INGESTED (1u << 6)
#define FST_OFLAG_PAIR_READY    (1u << 7)
#define FST_OFLAG_CUT           (1u << 8)
#define FST_OFLAG_FADE_SHIFT    16
#define FST_OFLAG_FADE_MASK     (0x1FFu << 16)

/* FRAME_STAT */
#define FST_FRAME_STAT_BAD        (1u << 0)
#define FST_FRAME_STAT_PREV_VALID (1u << 1)
#define FST_FRAME_STAT_SCENE_CUT  (1u << 2)
#define FST_FRAME_STAT_REPEAT     (1u << 3)
#define FST_FRAME_STAT_SEQ_SHIFT  16
#define FST_FRAME_STAT_SEQ_MASK   (0xFFFFu << 16)

/* Byte counters count 32 bytes per data beat */
#define FST_BEAT_BYTES 32u

/* Reset values */
#define FST_BUILD_RESET_DEFAULT    0x0870F007u
#define FST_CTRL_RESET             0x00000000u
#define FST_STATUS_RESET           0x00000000u
#define FST_IRQ_STATUS_RESET       0x00000000u
#define FST_IRQ_ENABLE_RESET       0x00000000u
#define FST_ERR_STATUS_RESET       0x00000000u
#define FST_ERR_FIRST_RESET        0x00000000u
#define FST_ERR_ADDR_RESET         0x00000000u
#define FST_WS_BASE_RESET          0x00000000u
#define FST_DESC_BASE_RESET        0x00000000u
#define FST_DESC_STRIDE_RESET      0x00000000u
#define FST_DESC_PTS_LO_RESET      0x00000000u
#define FST_DESC_PTS_HI_RESET      0x00000000u
#define FST_QUEUE_STATUS_RESET     0x00000000u
#define FST_RETIRE_COUNT_RESET     0x00000000u
#define FST_FRAME_SIZE_RESET       0x08700F00u
#define FST_IN_PERIOD_RESET        0x000005DCu
#define FST_SEARCH_RANGE_RESET     0x00300060u
#define FST_ME_THRESH_RESET        0x00000200u
#define FST_STATIC_THRESH_RESET    0x00000040u
#define FST_SCENE_THRESH_RESET     0x00000080u
#define FST_CADENCE_CTRL_RESET     0x00100A01u
#define FST_CADENCE_CTRL_RESET_OFF 0x00000000u
#define FST_PTS_GAP_RESET          0x00015F90u
#define FST_OUT_PERIOD_RESET       0x02EE0000u
#define FST_MODE_CTRL_RESET        0x00008000u
#define FST_FALLBACK_CTRL_RESET    0xA0402001u
#define FST_POWER_CTRL_RESET       0x00000003u

/* Register access */
static inline uint32_t fst_read(volatile void *base, uint32_t offset)
{
    return *(volatile uint32_t *)((volatile uint8_t *)base + offset);
}

static inline void fst_write(volatile void *base, uint32_t offset, uint32_t value)
{
    *(volatile uint32_t *)((volatile uint8_t *)base + offset) = value;
}

#endif
