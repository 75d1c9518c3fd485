/* =============================================================================
 * aq_regs.h  Anticosti-ACQ registers, descriptors and records
 * ============================================================================= */

#ifndef AQ_REGS_H
#define AQ_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------- */
#define AQ_REG_ID            0x000u
#define AQ_REG_BUILD         0x004u
#define AQ_REG_CTRL          0x008u
#define AQ_REG_STATUS        0x00Cu
#define AQ_REG_IRQ_STATUS    0x010u
#define AQ_REG_IRQ_ENABLE    0x014u
#define AQ_REG_DESC_BASE     0x020u
#define AQ_REG_DESC_SIZE     0x024u
#define AQ_REG_DESC_PROD     0x028u
#define AQ_REG_DESC_CONS     0x02Cu
#define AQ_REG_RES_BASE      0x030u
#define AQ_REG_RES_SIZE      0x034u
#define AQ_REG_RES_CONS      0x038u
#define AQ_REG_RES_PROD      0x03Cu
#define AQ_REG_CAP_CTRL      0x040u
#define AQ_REG_CAP_BLOCKS    0x044u
#define AQ_REG_NEWEST_EPOCH  0x048u
#define AQ_REG_OLDEST_EPOCH  0x04Cu
#define AQ_REG_ABORT         0x050u
#define AQ_REG_ABORT_SEQ     0x054u
#define AQ_REG_JOB_SEQ       0x058u

#define AQ_ID_VALUE          0x41510100u

/* -----------------------------------------------------------------------------
 * Register fields
 * ----------------------------------------------------------------------------- */
#define AQ_BUILD_WIDEBAND        (1u << 0)
#define AQ_BUILD_MAX_T(v)        (((v) >> 8) & 0xFFu)
#define AQ_BUILD_SLOTS(v)        (((v) >> 16) & 0xFFu)
#define AQ_BUILD_CELLS_PER_SET(v) (((v) >> 24) & 0xFFu)

#define AQ_CTRL_ENABLE           (1u << 0)
#define AQ_CTRL_RESUME           (1u << 1)

#define AQ_STATUS_BUSY           (1u << 0)
#define AQ_STATUS_HALTED         (1u << 1)
#define AQ_STATUS_CAPTURE_RUNNING (1u << 2)
#define AQ_STATUS_EPOCH_VALID    (1u << 3)

#define AQ_IRQ_RECORD            (1u << 0)
#define AQ_IRQ_ERROR             (1u << 1)
#define AQ_IRQ_CAPTURE_DONE      (1u << 2)
#define AQ_IRQ_CAPTURE_OVERFLOW  (1u << 3)
#define AQ_IRQ_ABORT_DROPPED     (1u << 4)
#define AQ_IRQ_CAPTURE_GAP       (1u << 5)
#define AQ_IRQ_OVERRUN           (1u << 6)
#define AQ_IRQ_ZERO_POWER        (1u << 7)

#define AQ_CAP_MODE_STOP         0u
#define AQ_CAP_MODE_CONTINUOUS   1u
#define AQ_CAP_MODE_ONE_SHOT     2u
#define AQ_CAP_START             (1u << 4)
#define AQ_CAP_BLOCKS_MASK       0xFFu

/* -----------------------------------------------------------------------------
 * Descriptor, 32 bytes
 * ----------------------------------------------------------------------------- */
typedef struct {
  uint64_t word[4];
} aq_descriptor_t;

static inline aq_descriptor_t aq_descriptor(uint32_t start_epoch, uint32_t blocks,
                                            uint16_t tag, uint32_t centre_freq,
                                            uint16_t ratio_8_8, uint32_t chip_addr)
{
  aq_descriptor_t d;
  d.word[0] = (uint64_t)start_epoch | ((uint64_t)(blocks & 0x7Fu) << 32) |
              ((uint64_t)tag << 48);
  d.word[1] = (uint64_t)centre_freq | ((uint64_t)ratio_8_8 << 32);
  d.word[2] = (uint64_t)chip_addr;
  d.word[3] = 0;
  return d;
}

/* -----------------------------------------------------------------------------
 * Result record, 32 bytes
 * ----------------------------------------------------------------------------- */
typedef struct {
  uint64_t word[4];
} aq_record_t;

#define AQ_STATUS_OK                 0u
#define AQ_STATUS_DESC_ERROR         1u
#define AQ_STATUS_CODE_ERROR         2u
#define AQ_STATUS_BAD_DESCRIPTOR     3u
#define AQ_STATUS_DATA_UNAVAILABLE   4u
#define AQ_STATUS_ABORTED            5u

#define AQ_FLAG_DETECT               (1u << 0)
#define AQ_FLAG_SATURATED            (1u << 1)
#define AQ_FLAG_ZERO_POWER           (1u << 2)

#define AQ_RECORD_STATUS(r)       ((uint32_t)((r)->word[0] & 0xFFu))
#define AQ_RECORD_FLAGS(r)        ((uint32_t)(((r)->word[0] >> 8) & 0xFFu))
#define AQ_RECORD_TAG(r)          ((uint32_t)(((r)->word[0] >> 16) & 0xFFFFu))
#define AQ_RECORD_SEQ(r)          ((uint32_t)((r)->word[0] >> 32))
#define AQ_RECORD_PEAK(r)         ((uint32_t)((r)->word[1] & 0xFFFFFFFFu))
#define AQ_RECORD_PEAK_INDEX(r)   ((uint32_t)(((r)->word[1] >> 32) & 0xFFFFu))
#define AQ_RECORD_PEAK_CELL(r)    ((uint32_t)(((r)->word[1] >> 48) & 0x3Fu))
#define AQ_RECORD_EXP(r)          ((int8_t)((r)->word[1] >> 56))
#define AQ_RECORD_SECOND(r)       ((uint32_t)((r)->word[2] & 0xFFFFFFFFu))
#define AQ_RECORD_SECOND_INDEX(r) ((uint32_t)(((r)->word[2] >> 32) & 0xFFFFu))
#define AQ_RECORD_DESC_INDEX(r)   ((uint32_t)((r)->word[2] >> 48))
#define AQ_RECORD_FLOOR(r)        ((uint32_t)((r)->word[3] & 0xFFFFFFFFu))
#define AQ_RECORD_START_EPOCH(r)  ((uint32_t)((r)->word[3] >> 32))

/* Doppler of cell c from the search centre, in Hz */
#define AQ_CELL_DOPPLER_HZ(c)     (-10250 + 500 * (int32_t)(c))

#endif
