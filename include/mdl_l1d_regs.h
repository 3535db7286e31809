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

/* PF_CTRL */
#define MDL_L1D_PF_CTRL_ENABLE        0x1u
#define MDL_L1D_PF_CTRL_RESET         0x1u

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
#define MDL_L1D_INJ_BANK_SHIFT        3u
#define MDL_L1D_INJ_BANK_MASK         (0x7u << MDL_L1D_INJ_BANK_SHIFT)
#define MDL_L1D_INJ_BANK(bank)        (((bank) & 0x7u) << MDL_L1D_INJ_BANK_SHIFT)
#define MDL_L1D_INJ_DOUBLE            0x40u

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
#define MDL_L1D_NUM_COUNTERS          13u

#endif
