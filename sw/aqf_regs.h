/* Aqueduct-FTL register offsets and fields, APB4, 32-bit registers */

#ifndef AQF_REGS_H
#define AQF_REGS_H

#define AQF_ID                    0x000u
#define AQF_ID_VALUE              0x41514601u

#define AQF_GEOMETRY0             0x004u
#define AQF_GEOMETRY0_CHANNELS(v)         ((v) & 0xFFu)
#define AQF_GEOMETRY0_DIES_PER_CHANNEL(v) (((v) >> 8) & 0xFFu)
#define AQF_GEOMETRY0_PLANES(v)           (((v) >> 16) & 0xFFu)
#define AQF_GEOMETRY0_VARIANT_C           (1u << 24)

#define AQF_GEOMETRY1             0x008u
#define AQF_GEOMETRY1_PAGES_PER_BLOCK(v)  ((v) & 0xFFFFu)
#define AQF_GEOMETRY1_SUPERBLOCKS(v)      (((v) >> 16) & 0xFFFFu)

#define AQF_GEOMETRY2             0x00Cu
#define AQF_GEOMETRY2_PUA_WIDTH(v)        ((v) & 0xFFu)

#define AQF_CTRL                  0x010u
#define AQF_CTRL_ENABLE                   (1u << 0)

#define AQF_CMD                   0x014u
#define AQF_CMD_FORMAT                    (1u << 0)
#define AQF_CMD_ERASE                     (1u << 1)
#define AQF_CMD_QUIESCE                   (1u << 2)

#define AQF_STATUS                0x018u
#define AQF_STATUS_READY                  (1u << 0)
#define AQF_STATUS_FORMAT_BUSY            (1u << 1)
#define AQF_STATUS_QUIESCED               (1u << 2)
#define AQF_STATUS_HOST_OPEN              (1u << 3)

#define AQF_GC_START              0x020u
#define AQF_GC_STOP               0x024u
#define AQF_RESERVE               0x028u
#define AQF_PAD_TIMEOUT           0x02Cu
#define AQF_COLD_LENGTH           0x030u
#define AQF_SUSPEND_HOLD          0x034u
#define AQF_SUSPEND_HOLD_LAST     0x038u
#define AQF_ERASE_AGE_LIMIT       0x03Cu
#define AQF_WEAR_THRESHOLD        0x040u
#define AQF_MIN_GOOD_BLOCKS       0x044u
#define AQF_MAP_FOOTPRINT         0x048u
#define AQF_PAD_HANDLE            0x04Cu
#define AQF_MAP_BASE_LO           0x050u
#define AQF_MAP_BASE_HI           0x054u
#define AQF_SEQ_NEXT_LO           0x060u
#define AQF_SEQ_NEXT_HI           0x064u

#define AQF_FREE_COUNT            0x070u
#define AQF_ERASE_SPREAD          0x074u
#define AQF_ERASE_SPREAD_MIN(v)           ((v) & 0xFFFFu)
#define AQF_ERASE_SPREAD_MAX(v)           (((v) >> 16) & 0xFFFFu)
#define AQF_ERASE_REFUSED         0x078u
#define AQF_MAP_SET_FULL_WAITS    0x07Cu

#define AQF_HOST_UNITS_LO         0x080u
#define AQF_HOST_UNITS_HI         0x084u
#define AQF_NAND_UNITS_LO         0x088u
#define AQF_NAND_UNITS_HI         0x08Cu
#define AQF_STREAM_UNITS(s)       (0x090u + 4u * (s))
#define AQF_GC_STATUS             0x0A0u
#define AQF_GC_STATUS_ACTIVE              (1u << 0)
#define AQF_GC_VICTIM_VALID       0x0A4u
#define AQF_GC_VICTIM_UNITS       0x0A8u
#define AQF_GC_CREDIT_LO          0x0ACu
#define AQF_GC_LOST_UNITS         0x0B0u
#define AQF_GC_CREDIT_HI          0x0B4u
#define AQF_STREAM_HOT            0u
#define AQF_STREAM_COLD           1u
#define AQF_STREAM_GC             2u
#define AQF_STREAM_MAP            3u

#define AQF_TBL_CTRL              0x0C0u
#define AQF_TBL_CTRL_TABLE(t)             ((t) & 0x3u)
#define AQF_TBL_CTRL_WORD(w)              (((w) & 0x7u) << 2)
#define AQF_TBL_CTRL_WRITE                (1u << 8)
#define AQF_TBL_CTRL_GO                   (1u << 31)
#define AQF_TBL_VALID_COUNT       0u
#define AQF_TBL_ERASE_COUNT       1u
#define AQF_TBL_RETIRED           2u
#define AQF_TBL_STATE             3u
#define AQF_TBL_INDEX             0x0C4u
#define AQF_TBL_DATA              0x0C8u

#define AQF_MAP_CTRL              0x0D0u
#define AQF_MAP_CTRL_WRITE                (1u << 0)
#define AQF_MAP_CTRL_CAS                  (1u << 1)
#define AQF_MAP_CTRL_APPLIED              (1u << 30)
#define AQF_MAP_CTRL_GO                   (1u << 31)
#define AQF_MAP_LPN               0x0D4u
#define AQF_MAP_DATA              0x0D8u
#define AQF_MAP_EXPECTED          0x0DCu

#define AQF_ERRLOG_COUNT          0x100u
#define AQF_ERRLOG_OVERFLOW       0x104u
#define AQF_ERRLOG_KIND           0x108u
#define AQF_ERRLOG_KIND_TYPE(v)           ((v) & 0x7u)
#define AQF_ERRLOG_KIND_DIE(v)            (((v) >> 8) & 0xFFu)
#define AQF_ERRLOG_KIND_PLANES(v)         (((v) >> 16) & 0xFFu)
#define AQF_ERR_PROGRAM_FAIL      1u
#define AQF_ERR_ERASE_FAIL        2u
#define AQF_ERR_GC_LOST           3u
#define AQF_ERR_SUMMARY_LOST      4u
#define AQF_ERR_HOST_UNCORRECTABLE 5u
#define AQF_ERRLOG_BLOCK          0x10Cu
#define AQF_ERRLOG_BLOCK_SUPERBLOCK(v)    ((v) & 0xFFFFu)
#define AQF_ERRLOG_BLOCK_PAGE(v)          (((v) >> 16) & 0xFFFFu)
#define AQF_ERRLOG_LPN            0x110u
#define AQF_ERRLOG_POP            0x114u
#define AQF_IRQ_STATUS            0x140u
#define AQF_IRQ_MASK              0x144u
#define AQF_IRQ_FORMAT_DONE               (1u << 0)
#define AQF_IRQ_QUIESCE_DONE              (1u << 1)
#define AQF_IRQ_ERASE_REFUSED             (1u << 2)
#define AQF_IRQ_ERROR_LOGGED              (1u << 3)

#define AQF_MAP_UNMAPPED          0xFFFFFFFFu
#define AQF_MAP_LOST              0xFFFFFFFEu

#endif
