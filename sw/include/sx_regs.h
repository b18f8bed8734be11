/* Shaoxing-GNSS client port: register map, fields and record layouts */

#ifndef SX_REGS_H
#define SX_REGS_H

#include <stdint.h>

/* Address map of one client port */
#define SX_CLIENT_REGS 0x00000u
#define SX_CHAN_PAGES 0x10000u
#define SX_CHAN_PAGE_SIZE 0x100u
#define SX_CHAN_PAGE(c) (SX_CHAN_PAGES + SX_CHAN_PAGE_SIZE * (uint32_t)(c))
#define SX_CODE_MEM 0x20000u
#define SX_CODE_WORD(w) (SX_CODE_MEM + 4u * (uint32_t)(w))

/* Client registers */
#define SX_ID 0x000u
#define SX_CLIENT 0x004u
#define SX_PART_CHAN 0x010u
#define SX_PART_QUOTA0 0x014u
#define SX_PART_QUOTA1 0x018u
#define SX_PART_CODE 0x01Cu
#define SX_PART_SEARCH_W 0x020u
#define SX_PART_BUS_W 0x024u
#define SX_LOCK 0x02Cu
#define SX_ALLOC_CHAN 0x030u
#define SX_ALLOC_QUOTA 0x034u
#define SX_ALLOC_CODE 0x038u
#define SX_CH_ENABLE 0x040u
#define SX_CH_DISABLE 0x044u
#define SX_ADMIT_STATUS 0x048u
#define SX_COST 0x04Cu
#define SX_ENABLED0 0x050u
#define SX_ENABLED1 0x054u
#define SX_ENABLED2 0x058u
#define SX_ENABLED3 0x05Cu
#define SX_ENABLED(k) (SX_ENABLED0 + 4u * (uint32_t)(k))
#define SX_RING_BASE 0x060u
#define SX_RING_SIZE 0x064u
#define SX_RING_RDPTR 0x068u
#define SX_RING_WRPTR 0x06Cu
#define SX_RING_CTRL 0x070u
#define SX_RING_DROPS 0x074u
#define SX_LOST_INTERVALS 0x078u
#define SX_IRQ_STATUS 0x080u
#define SX_IRQ_ENABLE 0x084u
#define SX_IRQ_THRESHOLD 0x088u
#define SX_TIME_LO 0x090u
#define SX_TIME_HI 0x094u
#define SX_BLOCK 0x098u
#define SX_PART_MEM0_BASE 0x0A0u
#define SX_PART_MEM0_LIMIT 0x0A4u
#define SX_PART_MEM1_BASE 0x0A8u
#define SX_PART_MEM1_LIMIT 0x0ACu
#define SX_PART_MEM_BASE(c) (SX_PART_MEM0_BASE + 8u * (uint32_t)(c))
#define SX_PART_MEM_LIMIT(c) (SX_PART_MEM0_LIMIT + 8u * (uint32_t)(c))
#define SX_ALLOC_MEM_BASE 0x0B0u
#define SX_ALLOC_MEM_LIMIT 0x0B4u
#define SX_TICK_START_LO 0x0C0u
#define SX_TICK_START_HI 0x0C4u
#define SX_TICK_PERIOD 0x0C8u
#define SX_TICK_CTRL 0x0CCu
#define SX_JOB_CODE 0x100u
#define SX_JOB_CODE_RATE 0x104u
#define SX_JOB_PHASE 0x108u
#define SX_JOB_GRID 0x10Cu
#define SX_JOB_FREQ 0x110u
#define SX_JOB_SPACING 0x114u
#define SX_JOB_THRESHOLD 0x118u
#define SX_JOB_FLAGS 0x11Cu
#define SX_JOB_SUBMIT 0x120u
#define SX_JOB_CANCEL 0x124u
#define SX_SEARCH_STATUS 0x128u

/* Client register fields */
#define SX_ID_VALUE 0x53584731u
#define SX_CLIENT_MASK 0x1u
#define SX_PART_CHAN_MASK 0xFFu
#define SX_PART_QUOTA_MASK 0x1FFu
#define SX_PART_CODE_MASK 0xFFFFu
#define SX_PART_W_CLIENT0_SHIFT 0u
#define SX_PART_W_CLIENT1_SHIFT 8u
#define SX_PART_W_MASK 0xFFu
#define SX_LOCK_LOCKED 0x1u
#define SX_ALLOC_CHAN_MASK 0xFFu
#define SX_ALLOC_QUOTA_MASK 0x1FFu
#define SX_ALLOC_CODE_MASK 0xFFFFu
#define SX_CH_NUM_MASK 0x7Fu
#define SX_ADMIT_STATUS_MASK 0x7u
#define SX_COST_MASK 0x1FFu
#define SX_RING_BASE_MASK 0xFFFFFFC0u
#define SX_MEM_ADDR_MASK 0xFFFFFFC0u
#define SX_RING_SIZE_MASK 0x1Fu
#define SX_RING_SIZE_MAX 20u
#define SX_RING_CREDITS 40u
#define SX_RING_CTRL_ENABLE 0x1u
#define SX_RING_CTRL_HALTED 0x2u
#define SX_RING_CTRL_IDLE 0x4u
#define SX_IRQ_THRESHOLD_MASK 0xFFFFu
#define SX_TIME_HI_MASK 0xFFu
#define SX_TICK_START_HI_MASK 0xFFu
#define SX_TICK_ALIGN 4u
#define SX_TICK_PERIOD_MIN 40920u
#define SX_TICK_CTRL_ENABLE 0x1u

/* Partition limits */
#define SX_NUM_CHANNELS 128u
#define SX_CODE_WORDS 32768u
#define SX_TOTAL_QUARTERS 376u

/* Admission outcomes in ADMIT_STATUS */
#define SX_ADMIT_ACCEPTED 0u
#define SX_ADMIT_OVER_QUOTA 1u
#define SX_ADMIT_OVER_TOTAL 2u
#define SX_ADMIT_BUSY 3u
#define SX_ADMIT_NOT_LOCKED 4u
#define SX_ADMIT_REFUSED 5u

/* Interrupt causes in IRQ_STATUS and IRQ_ENABLE */
#define SX_IRQ_RECORD (1u << 0)
#define SX_IRQ_HALT (1u << 1)
#define SX_IRQ_DROP (1u << 2)
#define SX_IRQ_GAP (1u << 3)
#define SX_IRQ_RESTART (1u << 4)
#define SX_IRQ_ADMIT (1u << 5)
#define SX_IRQ_SEARCH_DONE (1u << 6)
#define SX_IRQ_SEARCH_CANCELLED (1u << 7)
#define SX_IRQ_LOSS_OF_LOCK (1u << 8)
#define SX_IRQ_TICK (1u << 9)
#define SX_IRQ_LOST (1u << 10)
#define SX_IRQ_ALL 0x7FFu

/* Search job registers */
#define SX_JOB_CODE_BASE_MASK 0x7FFFu
#define SX_JOB_CODE_LEN_M1_SHIFT 16u
#define SX_JOB_CODE_LEN_M1_MASK 0x3FFF0000u
#define SX_JOB_CODE_BOC (1u << 31)
#define SX_JOB_CODE_RATE_MASK 0x07FFFFFFu
#define SX_JOB_PHASE_MASK 0xFFFFu
#define SX_JOB_GRID_PHASES_M1_SHIFT 0u
#define SX_JOB_GRID_PHASES_M1_MASK 0x7FFu
#define SX_JOB_GRID_STEP_SHIFT 11u
#define SX_JOB_GRID_STEP_MASK 0x7F800u
#define SX_JOB_GRID_BINS_M1_SHIFT 19u
#define SX_JOB_GRID_BINS_M1_MASK 0x1F80000u
#define SX_JOB_GRID_SUMS_M1_SHIFT 25u
#define SX_JOB_GRID_SUMS_M1_MASK 0x0E000000u
#define SX_JOB_BINS_MAX 41u
#define SX_JOB_SPACING_MASK 0xFFFFu
#define SX_JOB_THRESHOLD_MASK 0xFFFFu
#define SX_JOB_FINE (1u << 0)
#define SX_JOB_REUSE (1u << 1)
#define SX_JOB_HANDOVER (1u << 2)
#define SX_JOB_CHAN_SHIFT 4u
#define SX_JOB_CHAN_MASK 0x7F0u
#define SX_JOB_CANCEL_SLOT_MASK 0x7u
#define SX_SEARCH_OUTCOME_MASK 0x3u
#define SX_SEARCH_SLOT_SHIFT 4u
#define SX_SEARCH_SLOT_MASK 0x70u
#define SX_SEARCH_QUEUED_SHIFT 8u
#define SX_SEARCH_QUEUED_MASK 0xFF00u

/* Outcomes in SEARCH_STATUS */
#define SX_SEARCH_ACCEPTED 0u
#define SX_SEARCH_QUEUE_FULL 1u
#define SX_SEARCH_NO_SUCH_JOB 2u
#define SX_SEARCH_REFUSED 3u

/* Channel page offsets */
#define SX_CH_MODE 0x00u
#define SX_CH_PRIM 0x04u
#define SX_CH_DATA 0x08u
#define SX_CH_SEC 0x0Cu
#define SX_CH_DUMP 0x10u
#define SX_CH_INIT_CODE 0x14u
#define SX_CH_INIT_FRAC 0x18u
#define SX_CH_INIT_CARR 0x1Cu
#define SX_CH_START 0x20u
#define SX_CH_TRACK 0x40u
#define SX_CH_LOOP 0x44u
#define SX_CH_LOOP_BW 0x48u
#define SX_CH_FREQ_LO 0x80u
#define SX_CH_FREQ_HI 0x84u
#define SX_CH_RATE 0x88u
#define SX_CH_CODE_RATE 0x8Cu
#define SX_CH_SLEW 0x90u
#define SX_CH_STATE 0xC0u

/* Channel page fields */
#define SX_MODE_BOC (1u << 0)
#define SX_MODE_PILOT (1u << 1)
#define SX_MODE_DECIMATED (1u << 2)
#define SX_CODE_BASE_MASK 0x7FFFu
#define SX_PRIM_LEN_M1_SHIFT 16u
#define SX_PRIM_LEN_M1_MASK 0x3FFF0000u
#define SX_SEC_LEN_M1_SHIFT 16u
#define SX_SEC_LEN_M1_MASK 0x0FFF0000u
#define SX_DUMP_LEN_M1_MASK 0x3FFFu
#define SX_INIT_CODE_CHIP_MASK 0x3FFFu
#define SX_INIT_CODE_SEC_SHIFT 16u
#define SX_INIT_CODE_SEC_MASK 0x0FFF0000u
#define SX_TRACK_N_SHIFT 0u
#define SX_TRACK_N_MASK 0x7u
#define SX_TRACK_K_SHIFT 3u
#define SX_TRACK_K_MASK 0xF8u
#define SX_TRACK_RAW (1u << 8)
#define SX_TRACK_OFFSET_SHIFT 9u
#define SX_TRACK_OFFSET_MASK 0x3E00u
#define SX_LOOP_CLOSED (1u << 0)
#define SX_LOOP_THIRD (1u << 1)
#define SX_LOOP_FLL (1u << 2)
#define SX_LOOP_TRK_REC (1u << 3)
#define SX_LOOP_REC_EVERY_SHIFT 4u
#define SX_LOOP_REC_EVERY_MASK 0xF0u
#define SX_LOOP_EPS_SHIFT 8u
#define SX_LOOP_EPS_MASK 0x3F00u
#define SX_LOOP_CN0_LEN_SHIFT 14u
#define SX_LOOP_CN0_LEN_MASK 0xFC000u
#define SX_LOOP_LOL_SHIFT 20u
#define SX_LOOP_LOL_MASK 0xFF00000u
#define SX_LOOP_BW_PLL_SHIFT 0u
#define SX_LOOP_BW_PLL_MASK 0x3FFu
#define SX_LOOP_BW_FLL_SHIFT 10u
#define SX_LOOP_BW_FLL_MASK 0xFFC00u
#define SX_LOOP_BW_DLL_SHIFT 20u
#define SX_LOOP_BW_DLL_MASK 0x3FF00000u
#define SX_FREQ_HI_MASK 0xFFFFu
#define SX_CODE_RATE_MASK 0x07FFFFFFu
#define SX_STATE_ENABLED (1u << 0)
#define SX_STATE_DRAINING (1u << 1)
#define SX_STATE_GEN_SHIFT 2u
#define SX_STATE_GEN_MASK 0x3Cu
#define SX_STATE_PHASE_SHIFT 6u
#define SX_STATE_PHASE_MASK 0xC0u

/* Records: 64 bytes, beat k holds bits 64k + 63 .. 64k */
#define SX_RECORD_BYTES 64u
#define SX_RECORD_BEATS 8u

typedef struct {
  uint64_t beat[SX_RECORD_BEATS];
} sx_record_t;

#define SX_REC_TYPE_MASK 0xFu
#define SX_REC_GAP (1u << 4)
#define SX_REC_TICK 1u
#define SX_REC_TRACKING 2u
#define SX_REC_RAW_DUMP 3u
#define SX_REC_SEARCH 4u
#define SX_REC_EVENT 5u

/* Raw dump header: bits 31:0 of beat 0, epoch in 63:32, skipped count in beat 1 */
#define SX_RAW_INVALID (1u << 5)
#define SX_RAW_SATURATED (1u << 6)
#define SX_RAW_SPAN (1u << 7)
#define SX_RAW_PART (1u << 8)
#define SX_RAW_N_SHIFT 9u
#define SX_RAW_N_MASK 0xE00u
#define SX_RAW_CHAN_SHIFT 12u
#define SX_RAW_CHAN_MASK 0x7F000u
#define SX_RAW_GEN_SHIFT 19u
#define SX_RAW_GEN_MASK 0x780000u
#define SX_RAW_PILOT (1u << 23)
#define SX_RAW_EPOCH_LSB 32u
#define SX_RAW_SKIPPED_LSB 64u
#define SX_RAW_SKIPPED_BITS 16u

/* Raw dump slot k: I at bit 80 + 48 k, Q 24 bits above, both signed */
#define SX_RAW_SLOT_LSB 80u
#define SX_RAW_SLOT_STRIDE 48u
#define SX_RAW_SLOT_COUNT 9u
#define SX_RAW_CORR_BITS 24u

/* Tick record: number in beat 0 bits 63:32, sample index in beat 1, NCO state above */
#define SX_TICK_INVALID (1u << 5)
#define SX_TICK_CHAN_SHIFT 12u
#define SX_TICK_CHAN_MASK 0x7F000u
#define SX_TICK_GEN_SHIFT 19u
#define SX_TICK_GEN_MASK 0x780000u
#define SX_TICK_NUMBER_LSB 32u
#define SX_TICK_INDEX_LSB 64u
#define SX_TICK_INDEX_MASK 0xFFFFFFFFFFull
#define SX_TICK_CHIP_LSB 128u
#define SX_TICK_CHIP_MASK 0x3FFFu
#define SX_TICK_FRAC_LSB 160u
#define SX_TICK_SEC_LSB 192u
#define SX_TICK_SEC_MASK 0xFFFu
#define SX_TICK_EPOCH_LSB 224u
#define SX_TICK_CARR_PHASE_LSB 256u
#define SX_TICK_CARR_FREQ_LSB 288u
#define SX_TICK_CARR_FREQ_BITS 48u

/* Tracking record: an interval was lost since the channel's previous record */
#define SX_TRK_LOST (1u << 30)

/* Search result flags in beat 0 */
#define SX_SRCH_DETECTED (1u << 5)
#define SX_SRCH_CANCELLED (1u << 6)
#define SX_SRCH_INVALID (1u << 7)

/* Event: kind in beat 0, missing samples in beat 0 bits 63:32, index in beat 1 */
#define SX_EVT_KIND_SHIFT 8u
#define SX_EVT_KIND_MASK 0xF00u
#define SX_EVT_COUNT_SHIFT 32u
#define SX_EVT_INDEX_MASK 0xFFFFFFFFFFull
#define SX_EVT_GAP 1u
#define SX_EVT_RESTART 2u
#define SX_EVT_BREAK 3u
#define SX_EVT_OVERRUN 4u
#define SX_EVT_LOSS_OF_LOCK 5u
#define SX_EVT_CHAN_SHIFT 12u
#define SX_EVT_CHAN_MASK 0x7F000u
#define SX_EVT_GEN_SHIFT 19u
#define SX_EVT_GEN_MASK 0x780000u

#endif
