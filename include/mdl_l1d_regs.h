/* Meadowlands-L1D register map (APB4, 32-bit registers, byte offsets) */
#ifndef MDL_L1D_REGS_H
#define MDL_L1D_REGS_H

/* Offsets */
#define MDL_L1D_ID_OFFSET             0x000u
#define MDL_L1D_MODE_OFFSET           0x004u
#define MDL_L1D_WATERMARK_OFFSET      0x008u
#define MDL_L1D_PF_CTRL_OFFSET        0x00Cu
#define MDL_L1D_LR_HOLDOFF_OFFSET     0x010u
#define MDL_L1D_WD_LIMIT_OFFSET       0x014u
#define MDL_L1D_IRQ_STATUS_OFFSET     0x018u
#define MDL_L1D_IRQ_ENABLE_OFFSET     0x01Cu
#define MDL_L1D_INJ_CTRL_OFFSET       0x020u
#define MDL_L1D_CNT_CLEAR_OFFSET      0x024u
#define MDL_L1D_CNT_BASE_OFFSET       0x100u
#define MDL_L1D_CNT_OFFSET(index)     (MDL_L1D_CNT_BASE_OFFSET + 4u * (index))

/* ID */
#define MDL_L1D_ID_VALUE              0x4D4C3144u

/* MODE */
#define MDL_L1D_MODE_MASK             0x3u
#define MDL_L1D_MODE_STANDARD         0x0u
#define MDL_L1D_MODE_HOMELESS         0x1u
#define MDL_L1D_MODE_HOMELESS_D2P     0x2u
#define MDL_L1D_MODE_RECLAIM          0x3u
#define MDL_L1D_MODE_RESET            MDL_L1D_MODE_RECLAIM

/* WATERMARK: writes above the number of MSHR entries store that number */
#define MDL_L1D_WATERMARK_MASK        0x1Fu
#define MDL_L1D_WATERMARK_RESET(entries) (((entries) * 7u) / 10u)
#define MDL_L1D_WATERMARK_RESET_16    11u

/* PF_CTRL: DISTANCE is in strides, and 0 sends no prefetch */
#define MDL_L1D_PF_CTRL_ENABLE        0x1u
#define MDL_L1D_PF_CTRL_DISTANCE_SHIFT 8u
#define MDL_L1D_PF_CTRL_DISTANCE_MASK (0x3Fu << MDL_L1D_PF_CTRL_DISTANCE_SHIFT)
#define MDL_L1D_PF_CTRL_DISTANCE(strides) \
  (((strides) & 0x3Fu) << MDL_L1D_PF_CTRL_DISTANCE_SHIFT)
#define MDL_L1D_PF_CTRL_DISTANCE_RESET 32u
/* PF_CTRL: ENGINE picks the stride engine, the delta engine or both, and 3 reads back as both */
#define MDL_L1D_PF_CTRL_ENGINE_SHIFT  16u
#define MDL_L1D_PF_CTRL_ENGINE_MASK   (0x3u << MDL_L1D_PF_CTRL_ENGINE_SHIFT)
#define MDL_L1D_PF_CTRL_ENGINE(engine) \
  (((engine) & 0x3u) << MDL_L1D_PF_CTRL_ENGINE_SHIFT)
#define MDL_L1D_PF_ENGINE_STRIDE      0u
#define MDL_L1D_PF_ENGINE_DELTA       1u
#define MDL_L1D_PF_ENGINE_BOTH        2u
#define MDL_L1D_PF_CTRL_RESET         0x2001u

/* Prefetcher: training-queue entries, and the forced-slot wait, period and
   stale bound in cycles */
#define MDL_L1D_PF_TRAIN_QUEUE        8u
#define MDL_L1D_PF_FORCE_WAIT         3u
#define MDL_L1D_PF_FORCE_PERIOD       2u
#define MDL_L1D_PF_STALE_WAIT         64u

/* LR_HOLDOFF, in cycles */
#define MDL_L1D_LR_HOLDOFF_MASK       0xFFFFu
#define MDL_L1D_LR_HOLDOFF_RESET      64u

/* WD_LIMIT, in cycles */
#define MDL_L1D_WD_LIMIT_MASK         0xFFFFu
#define MDL_L1D_WD_LIMIT_RESET        1024u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define MDL_L1D_IRQ_MASK              0x7Fu
#define MDL_L1D_IRQ_RESET             0x0u
#define MDL_L1D_IRQ_INJ_DONE          0x01u
#define MDL_L1D_IRQ_CORRECTABLE       0x02u
#define MDL_L1D_IRQ_UNCORRECTABLE     0x04u
#define MDL_L1D_IRQ_PARITY            0x08u
#define MDL_L1D_IRQ_FATAL             0x10u
#define MDL_L1D_IRQ_WATCHDOG          0x20u
#define MDL_L1D_IRQ_ERROR_RESPONSE    0x40u

/* INJ_CTRL: ARM clears itself once the flip has been applied */
#define MDL_L1D_INJ_ARM               0x01u
#define MDL_L1D_INJ_TARGET_SHIFT      1u
#define MDL_L1D_INJ_TARGET_MASK       (0x3u << MDL_L1D_INJ_TARGET_SHIFT)
#define MDL_L1D_INJ_TARGET_DATA       (0x0u << MDL_L1D_INJ_TARGET_SHIFT)
#define MDL_L1D_INJ_TARGET_TAG        (0x1u << MDL_L1D_INJ_TARGET_SHIFT)
#define MDL_L1D_INJ_TARGET_STATE      (0x2u << MDL_L1D_INJ_TARGET_SHIFT)
#define MDL_L1D_INJ_TARGET_QUEUE      (0x3u << MDL_L1D_INJ_TARGET_SHIFT)
/* BANK is also the word of the line for the fill and write-back buffers */
#define MDL_L1D_INJ_BANK_SHIFT        3u
#define MDL_L1D_INJ_BANK_MASK         (0x7u << MDL_L1D_INJ_BANK_SHIFT)
#define MDL_L1D_INJ_BANK(bank)        (((bank) & 0x7u) << MDL_L1D_INJ_BANK_SHIFT)
#define MDL_L1D_INJ_DOUBLE            0x40u
/* QUEUE, for TARGET_QUEUE, in byte 1 */
#define MDL_L1D_INJ_QUEUE_SHIFT       8u
#define MDL_L1D_INJ_QUEUE_MASK        (0x3u << MDL_L1D_INJ_QUEUE_SHIFT)
#define MDL_L1D_INJ_QUEUE_MSHR        (0x0u << MDL_L1D_INJ_QUEUE_SHIFT)
#define MDL_L1D_INJ_QUEUE_RQ          (0x1u << MDL_L1D_INJ_QUEUE_SHIFT)
#define MDL_L1D_INJ_QUEUE_FILL_BUFFER (0x2u << MDL_L1D_INJ_QUEUE_SHIFT)
#define MDL_L1D_INJ_QUEUE_WB_BUFFER   (0x3u << MDL_L1D_INJ_QUEUE_SHIFT)

/* CNT_CLEAR */
#define MDL_L1D_CNT_CLEAR_ALL         0x1u

/* Counter indices */
#define MDL_L1D_CNT_MSHR_FULL         0u
#define MDL_L1D_CNT_UNTRACKED         1u
#define MDL_L1D_CNT_L2_ONLY           2u
#define MDL_L1D_CNT_RECLAIM           3u
#define MDL_L1D_CNT_D2P               4u
#define MDL_L1D_CNT_PF_USEFUL         5u
#define MDL_L1D_CNT_PF_LATE           6u
#define MDL_L1D_CNT_RQ_RETRY          7u
#define MDL_L1D_CNT_PF_DROP           8u
#define MDL_L1D_CNT_LD_HIT            9u
#define MDL_L1D_CNT_LD_MISS           10u
#define MDL_L1D_CNT_ST_HIT            11u
#define MDL_L1D_CNT_ST_MISS           12u
#define MDL_L1D_CNT_PF_TRAIN_DROP     13u
#define MDL_L1D_CNT_PF_STALE          14u
#define MDL_L1D_CNT_PF_ISSUE          15u
#define MDL_L1D_CNT_PF_FORCED         16u
#define MDL_L1D_CNT_PF_STRIDE_LINES   17u
#define MDL_L1D_CNT_PF_DELTA_LINES    18u
#define MDL_L1D_NUM_COUNTERS          19u

/* Error unit */
#define MDL_L1D_ERR_INFO_OFFSET         0x200u
#define MDL_L1D_ERR_ADDR_LO_OFFSET      0x204u
#define MDL_L1D_ERR_ADDR_HI_OFFSET      0x208u
#define MDL_L1D_ERR_LEVEL_OFFSET        0x20Cu
#define MDL_L1D_WD_RELEASE_OFFSET       0x210u
#define MDL_L1D_LOST_RELEASE_OFFSET     0x214u
#define MDL_L1D_WD_QUARANTINE_LO_OFFSET 0x218u
#define MDL_L1D_WD_QUARANTINE_HI_OFFSET 0x21Cu
#define MDL_L1D_LOST_COUNT_OFFSET       0x220u
#define MDL_L1D_ERR_CNT_BASE_OFFSET     0x240u
#define MDL_L1D_ERR_CNT_OFFSET(cls)     (MDL_L1D_ERR_CNT_BASE_OFFSET + 4u * (cls))

/* ERR_INFO */
#define MDL_L1D_ERR_INFO_VALID          0x1u
#define MDL_L1D_ERR_INFO_OVERFLOW       0x2u
#define MDL_L1D_ERR_INFO_CLASS_SHIFT    2u
#define MDL_L1D_ERR_INFO_CLASS_MASK     (0xFu << MDL_L1D_ERR_INFO_CLASS_SHIFT)
#define MDL_L1D_ERR_INFO_UNIT_SHIFT     6u
#define MDL_L1D_ERR_INFO_UNIT_MASK      (0xFu << MDL_L1D_ERR_INFO_UNIT_SHIFT)
#define MDL_L1D_ERR_INFO_WAY_SHIFT      10u
#define MDL_L1D_ERR_INFO_WAY_MASK       (0xFu << MDL_L1D_ERR_INFO_WAY_SHIFT)
#define MDL_L1D_ERR_INFO_SET_SHIFT      14u
#define MDL_L1D_ERR_INFO_SET_MASK       (0x3Fu << MDL_L1D_ERR_INFO_SET_SHIFT)
#define MDL_L1D_ERR_INFO_SYNDROME_SHIFT 20u
#define MDL_L1D_ERR_INFO_SYNDROME_MASK  (0xFFu << MDL_L1D_ERR_INFO_SYNDROME_SHIFT)
#define MDL_L1D_ERR_INFO_DIRTY          (0x1u << 28)

/* ERR_ADDR_HI: reading it removes the record from the queue */
#define MDL_L1D_ERR_ADDR_HI_MASK        0xFFFFu
#define MDL_L1D_ERR_ADDR_HI_INFO_SHIFT  16u
#define MDL_L1D_ERR_ADDR_HI_INFO_MASK   (0x3Fu << MDL_L1D_ERR_ADDR_HI_INFO_SHIFT)

#define MDL_L1D_ERR_RECORDS             8u

/* Error classes */
#define MDL_L1D_ERR_CORRECTABLE         0u
#define MDL_L1D_ERR_UNCORRECTABLE       1u
#define MDL_L1D_ERR_UE_CLEAN            2u
#define MDL_L1D_ERR_TAG_PARITY          3u
#define MDL_L1D_ERR_STATE_PARITY        4u
#define MDL_L1D_ERR_MSHR_PARITY         5u
#define MDL_L1D_ERR_RQ_PARITY           6u
#define MDL_L1D_ERR_LOST_WAY            7u
#define MDL_L1D_ERR_RESPONSE            8u
#define MDL_L1D_ERR_WATCHDOG            9u
#define MDL_L1D_ERR_POISON_OUT          10u
#define MDL_L1D_NUM_ERR_CLASSES         11u

/* Units that report errors */
#define MDL_L1D_UNIT_LOAD(lane)         (lane)
#define MDL_L1D_UNIT_STORE(lane)        (3u + (lane))
#define MDL_L1D_UNIT_MLANE              5u
#define MDL_L1D_UNIT_MSHR               6u
#define MDL_L1D_UNIT_RQ                 7u
#define MDL_L1D_UNIT_LINK               8u
#define MDL_L1D_UNIT_WB                 9u
#define MDL_L1D_UNIT_SNOOP              10u
#define MDL_L1D_UNIT_WATCHDOG           11u
#define MDL_L1D_UNIT_FILL               12u

/* WD_RELEASE */
#define MDL_L1D_WD_RELEASE_ID_MASK      0x3Fu

/* LOST_RELEASE: set in byte 0, way in byte 1, BUSY reads 1 while the release runs */
#define MDL_L1D_LOST_RELEASE_SET_MASK   0x3Fu
#define MDL_L1D_LOST_RELEASE_WAY_SHIFT  8u
#define MDL_L1D_LOST_RELEASE_WAY_MASK   (0xFu << MDL_L1D_LOST_RELEASE_WAY_SHIFT)
#define MDL_L1D_LOST_RELEASE(set, way) \
  (((set) & MDL_L1D_LOST_RELEASE_SET_MASK) | (((way) & 0xFu) << MDL_L1D_LOST_RELEASE_WAY_SHIFT))
#define MDL_L1D_LOST_RELEASE_BUSY       0x80000000u

#endif
