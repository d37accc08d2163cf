/* Aqueduct-FTL register map, APB4 offsets in bytes */

#ifndef AQF_REGS_H
#define AQF_REGS_H

#include <stdint.h>

#define AQF_ID_VALUE 0x41514601u

/* Identification and geometry */
#define AQF_REG_ID                  0x000u
#define AQF_REG_GEOMETRY0           0x004u
#define AQF_REG_GEOMETRY1           0x008u
#define AQF_REG_GEOMETRY2           0x00Cu

#define AQF_GEOMETRY0_CHANNELS_MASK  0x000000FFu
#define AQF_GEOMETRY0_CHANNELS_SHIFT 0
#define AQF_GEOMETRY0_DIES_MASK      0x0000FF00u
#define AQF_GEOMETRY0_DIES_SHIFT     8
#define AQF_GEOMETRY0_PLANES_MASK    0x00FF0000u
#define AQF_GEOMETRY0_PLANES_SHIFT   16
#define AQF_GEOMETRY0_VARIANT_C      0x01000000u
#define AQF_GEOMETRY1_PAGES_MASK     0x0000FFFFu
#define AQF_GEOMETRY1_PAGES_SHIFT    0
#define AQF_GEOMETRY1_SUPERBLOCKS_MASK  0xFFFF0000u
#define AQF_GEOMETRY1_SUPERBLOCKS_SHIFT 16
#define AQF_GEOMETRY2_PUA_WIDTH_MASK 0x000000FFu

/* Control */
#define AQF_REG_CTRL                0x010u
#define AQF_REG_CMD                 0x014u
#define AQF_REG_STATUS              0x018u

#define AQF_CTRL_ENABLE             0x00000001u
#define AQF_CMD_FORMAT              0x00000001u
#define AQF_CMD_ERASE               0x00000002u
#define AQF_CMD_QUIESCE             0x00000004u
#define AQF_STATUS_READY            0x00000001u
#define AQF_STATUS_FORMAT_BUSY      0x00000002u
#define AQF_STATUS_QUIESCED         0x00000004u
#define AQF_STATUS_HOST_OPEN        0x00000008u
#define AQF_STATUS_FATAL            0x00000010u

/* Policy */
#define AQF_REG_GC_START            0x020u
#define AQF_REG_GC_STOP             0x024u
#define AQF_REG_RESERVE             0x028u
#define AQF_REG_PAD_TIMEOUT         0x02Cu
#define AQF_REG_COLD_LENGTH         0x030u
#define AQF_REG_SUSPEND_HOLD        0x034u
#define AQF_REG_SUSPEND_HOLD_LAST   0x038u
#define AQF_REG_ERASE_AGE_LIMIT     0x03Cu
#define AQF_REG_WEAR_THRESHOLD      0x040u
#define AQF_REG_MIN_GOOD_BLOCKS     0x044u
#define AQF_REG_MAP_FOOTPRINT       0x048u
#define AQF_REG_PAD_HANDLE          0x04Cu
#define AQF_REG_MAP_BASE_LO         0x050u
#define AQF_REG_MAP_BASE_HI         0x054u
#define AQF_REG_SEQ_NEXT_LO         0x060u
#define AQF_REG_SEQ_NEXT_HI         0x064u

/* Superblock counts clamp to the superblock count on a write */
#define AQF_GC_START_MASK           0x0000FFFFu
#define AQF_GC_STOP_MASK            0x0000FFFFu
#define AQF_RESERVE_MASK            0x0000FFFFu
#define AQF_PAD_TIMEOUT_MASK        0xFFFFFFFFu
#define AQF_COLD_LENGTH_MASK        0x0000003Fu
#define AQF_SUSPEND_HOLD_MASK       0x0000FFFFu
#define AQF_SUSPEND_HOLD_LAST_MASK  0x0000FFFFu
#define AQF_ERASE_AGE_LIMIT_MASK    0xFFFFFFFFu
#define AQF_WEAR_THRESHOLD_MASK     0x0000FFFFu
#define AQF_MIN_GOOD_BLOCKS_MASK    0x0000FFFFu
#define AQF_MAP_FOOTPRINT_MASK      0x0000FFFFu
#define AQF_PAD_HANDLE_MASK         0x0000FFFFu
#define AQF_MAP_BASE_LO_MASK        0xFFFFFFE0u
#define AQF_MAP_BASE_HI_MASK        0x000000FFu
#define AQF_SEQ_NEXT_LO_MASK        0xFFFFFFFFu
#define AQF_SEQ_NEXT_HI_MASK        0x0000FFFFu

/* Block manager and map status */
#define AQF_REG_FREE_COUNT          0x070u
#define AQF_REG_ERASE_SPREAD        0x074u
#define AQF_REG_ERASE_REFUSED       0x078u
#define AQF_REG_MAP_SET_FULL_WAITS  0x07Cu

#define AQF_ERASE_SPREAD_MIN_MASK   0x0000FFFFu
#define AQF_ERASE_SPREAD_MAX_MASK   0xFFFF0000u
#define AQF_ERASE_SPREAD_MAX_SHIFT  16

/* Unit counters */
#define AQF_REG_HOST_UNITS_LO       0x080u
#define AQF_REG_HOST_UNITS_HI       0x084u
#define AQF_REG_NAND_UNITS_LO       0x088u
#define AQF_REG_NAND_UNITS_HI       0x08Cu
#define AQF_REG_STREAM_UNITS(s)     (0x090u + 4u * (uint32_t)(s))
#define AQF_STREAM_HOT              0
#define AQF_STREAM_COLD             1
#define AQF_STREAM_GC               2
#define AQF_STREAM_MAP              3

/* GC */
#define AQF_REG_GC_STATUS           0x0A0u
#define AQF_REG_GC_VICTIM_VALID     0x0A4u
#define AQF_REG_GC_VICTIM_UNITS     0x0A8u
/* Read GC_CREDIT_LO first: it captures the upper half that GC_CREDIT_HI returns */
#define AQF_REG_GC_CREDIT_LO        0x0ACu
#define AQF_REG_GC_LOST_UNITS       0x0B0u
#define AQF_REG_GC_CREDIT_HI        0x0B4u
#define AQF_GC_STATUS_ACTIVE        0x00000001u

/* Write amplification, 16.16 fixed point */
#define AQF_REG_WA_CTRL             0x0B8u
#define AQF_REG_WRITE_AMP           0x0BCu
#define AQF_WA_CTRL_START           0x00000001u
#define AQF_WA_CTRL_BUSY            0x00000001u
#define AQF_WA_CTRL_VALID           0x00000002u
#define AQF_WA_CTRL_SATURATED       0x00000004u
#define AQF_WRITE_AMP_FRACTION_BITS 16

/* Block manager table window */
#define AQF_REG_TBL_CTRL            0x0C0u
#define AQF_REG_TBL_INDEX           0x0C4u
#define AQF_REG_TBL_DATA            0x0C8u
#define AQF_TBL_CTRL_TABLE_MASK     0x00000003u
#define AQF_TBL_CTRL_TABLE_SHIFT    0
#define AQF_TBL_CTRL_WORD_MASK      0x0000001Cu
#define AQF_TBL_CTRL_WORD_SHIFT     2
#define AQF_TBL_CTRL_WRITE          0x00000100u
#define AQF_TBL_CTRL_GO             0x80000000u
#define AQF_TBL_VALID_COUNT         0
#define AQF_TBL_ERASE_COUNT         1
#define AQF_TBL_RETIRED             2
#define AQF_TBL_STATE               3
#define AQF_SB_FREE                 0
#define AQF_SB_OPEN                 1
#define AQF_SB_CLOSED               2
#define AQF_SB_VICTIM               3
#define AQF_SB_ERASING              4
#define AQF_SB_RETIRED              5

/* Map window */
#define AQF_REG_MAP_CTRL            0x0D0u
#define AQF_REG_MAP_LPN             0x0D4u
#define AQF_REG_MAP_DATA            0x0D8u
#define AQF_REG_MAP_EXPECTED        0x0DCu
#define AQF_MAP_CTRL_WRITE          0x00000001u
#define AQF_MAP_CTRL_CAS            0x00000002u
#define AQF_MAP_CTRL_APPLIED        0x40000000u
#define AQF_MAP_CTRL_GO             0x80000000u
#define AQF_MAP_UNMAPPED            0xFFFFFFFFu
#define AQF_MAP_LOST                0xFFFFFFFEu

/* Translation directory window, /C only */
#define AQF_REG_DIR_CTRL            0x0E0u
#define AQF_REG_DIR_INDEX           0x0E4u
#define AQF_REG_DIR_DATA            0x0E8u
#define AQF_DIR_CTRL_WRITE          0x00000001u
#define AQF_DIR_CTRL_GO             0x80000000u
#define AQF_DIR_ENTRIES_PER_PAGE    4096u

/* Error log */
#define AQF_REG_ERRLOG_COUNT        0x100u
#define AQF_REG_ERRLOG_OVERFLOW     0x104u
#define AQF_REG_ERRLOG_KIND         0x108u
#define AQF_REG_ERRLOG_BLOCK        0x10Cu
#define AQF_REG_ERRLOG_LPN          0x110u
#define AQF_REG_ERRLOG_POP          0x114u
#define AQF_ERRLOG_KIND_MASK        0x0000000Fu
#define AQF_ERRLOG_DIE_MASK         0x0000FF00u
#define AQF_ERRLOG_DIE_SHIFT        8
#define AQF_ERRLOG_PLANES_MASK      0x00FF0000u
#define AQF_ERRLOG_PLANES_SHIFT     16
#define AQF_ERRLOG_SUPERBLOCK_MASK  0x0000FFFFu
#define AQF_ERRLOG_PAGE_MASK        0xFFFF0000u
#define AQF_ERRLOG_PAGE_SHIFT       16
#define AQF_ERR_PROGRAM_FAIL        1
#define AQF_ERR_ERASE_FAIL          2
#define AQF_ERR_GC_LOST             3
#define AQF_ERR_HOST_UNCORRECTABLE  5
#define AQF_ERR_MAP_READ            6
#define AQF_ERR_MAP_WRITE           7
#define AQF_ERR_MAP_FATAL           8
#define AQF_ERRLOG_COUNT_MASK       0x0000001Fu
#define AQF_ERRLOG_POP_BIT          0x00000001u
#define AQF_ERRLOG_DEPTH            16

/* Interrupts */
#define AQF_REG_IRQ_STATUS          0x140u
#define AQF_REG_IRQ_MASK            0x144u
#define AQF_REG_IRQ_TEST            0x148u
#define AQF_IRQ_FORMAT_DONE         0x00000001u
#define AQF_IRQ_QUIESCE_DONE        0x00000002u
#define AQF_IRQ_ERASE_REFUSED       0x00000004u
#define AQF_IRQ_ERROR_LOGGED        0x00000008u
#define AQF_IRQ_FATAL               0x00000010u
#define AQF_IRQ_ALL                 0x0000001Fu

/* AXI error handling, /D */
#define AQF_REG_AXI_RETRY_LIMIT     0x14Cu
#define AQF_AXI_RETRY_LIMIT_MASK    0x000000FFu
#define AQF_AXI_RETRY_LIMIT_RESET   8u

#endif
