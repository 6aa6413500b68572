/* ============================================================================
 * pk_plx_regs.h : Papakura plot extractor register map for software
 * ============================================================================ */

#ifndef PK_PLX_REGS_H
#define PK_PLX_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Sizes of the default build
 * ---------------------------------------------------------------------------- */
#define PLX_PLOT_MAX            256u
#define PLX_ID_VALUE            0x504B5058u

/* ----------------------------------------------------------------------------
 * Register offsets
 * ---------------------------------------------------------------------------- */
#define PLX_REG_ID              0x000u
#define PLX_REG_CTRL            0x004u
#define PLX_REG_STATUS          0x008u
#define PLX_REG_PARAM           0x00Cu
#define PLX_REG_GAP_R           0x010u
#define PLX_REG_GAP_AZ          0x014u
#define PLX_REG_SPLIT_DROP      0x018u
#define PLX_REG_EXT_R           0x01Cu
#define PLX_REG_EXT_AZ          0x020u
#define PLX_REG_MIN_CELLS       0x024u
#define PLX_REG_MIN_SWEEPS      0x028u

#define PLX_REG_IRQ_STATUS      0x060u
#define PLX_REG_IRQ_ENABLE      0x064u

#define PLX_REG_CNT_RECORDS     0x080u
#define PLX_REG_CNT_SWEEPS      0x084u
#define PLX_REG_CNT_REPORTED    0x088u
#define PLX_REG_CNT_REJECTED    0x08Cu
#define PLX_REG_CNT_DROPPED     0x090u
#define PLX_REG_CNT_PLOT_FULL   0x094u
#define PLX_REG_CNT_INPUT_ERR   0x098u

/* ----------------------------------------------------------------------------
 * CTRL and STATUS
 * ---------------------------------------------------------------------------- */
#define PLX_CTRL_ENABLE         (1u << 0)
#define PLX_CTRL_FLUSH          (1u << 1)

#define PLX_STATUS_ENABLED      (1u << 0)
#define PLX_STATUS_FLUSHING     (1u << 1)
#define PLX_STATUS_SWEEP        (1u << 2)
#define PLX_STATUS_DISCARD      (1u << 3)
#define PLX_STATUS_OPEN_SHIFT   16u
#define PLX_STATUS_OPEN_MASK    0x1FFF0000u

#define PLX_PARAM_PLOT_MAX_MASK 0x00001FFFu

/* ----------------------------------------------------------------------------
 * Configuration fields, legal ranges and reset values
 * ---------------------------------------------------------------------------- */
#define PLX_GAP_R_MASK          0x00000003u
#define PLX_GAP_AZ_MASK         0x0000000Fu
#define PLX_SPLIT_DROP_MASK     0x0000FFFFu
#define PLX_EXT_R_MASK          0x000000FFu
#define PLX_EXT_AZ_MASK         0x000000FFu
#define PLX_MIN_CELLS_MASK      0x000000FFu
#define PLX_MIN_SWEEPS_MASK     0x0000001Fu

#define PLX_GAP_R_MAX           3u
#define PLX_GAP_AZ_MAX          15u
#define PLX_EXT_R_MIN           1u
#define PLX_EXT_R_MAX           255u
#define PLX_EXT_AZ_MIN          1u
#define PLX_EXT_AZ_MAX          255u
#define PLX_MIN_CELLS_MIN       1u
#define PLX_MIN_CELLS_MAX       255u
#define PLX_MIN_SWEEPS_MIN      1u
#define PLX_MIN_SWEEPS_MAX      16u

#define PLX_RST_CTRL            0x00000000u
#define PLX_RST_GAP_R           1u
#define PLX_RST_GAP_AZ          2u
#define PLX_RST_SPLIT_DROP      0x0800u
#define PLX_RST_EXT_R           64u
#define PLX_RST_EXT_AZ          64u
#define PLX_RST_MIN_CELLS       1u
#define PLX_RST_MIN_SWEEPS      1u

/* ----------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE
 * ---------------------------------------------------------------------------- */
#define PLX_IRQ_PLOT            (1u << 0)
#define PLX_IRQ_PLOT_FULL       (1u << 1)
#define PLX_IRQ_DROPPED         (1u << 2)
#define PLX_IRQ_INPUT_ERR       (1u << 3)
#define PLX_IRQ_FLUSH_DONE      (1u << 4)
#define PLX_IRQ_ALL             0x0000001Fu

/* ----------------------------------------------------------------------------
 * Plot record, five 64-bit beats
 * ---------------------------------------------------------------------------- */
#define PLX_REC_TYPE_PLOT       0x3u
#define PLX_REC_BEATS           5u

/* beat 0 */
#define PLX_P0_TYPE_SHIFT       60u
#define PLX_P0_TYPE_MASK        0xFull
#define PLX_P0_FLAGS_SHIFT      52u
#define PLX_P0_FLAGS_MASK       0xFFull
#define PLX_P0_PSEQ_SHIFT       36u
#define PLX_P0_PSEQ_MASK        0xFFFFull
#define PLX_P0_LOST_SHIFT       20u
#define PLX_P0_LOST_MASK        0xFFFFull
#define PLX_P0_CELLS_SHIFT      0u
#define PLX_P0_CELLS_MASK       0xFFFFFull

/* beat 1 */
#define PLX_P1_RC_SHIFT         48u
#define PLX_P1_RC_MASK          0xFFFFull
#define PLX_P1_AC_SHIFT         28u
#define PLX_P1_AC_MASK          0xFFFFFull
#define PLX_P1_RMIN_SHIFT       16u
#define PLX_P1_RMIN_MASK        0xFFFull
#define PLX_P1_RMAX_SHIFT       0u
#define PLX_P1_RMAX_MASK        0xFFFull

/* beat 2 */
#define PLX_P2_AZ_FIRST_SHIFT   48u
#define PLX_P2_AZ_FIRST_MASK    0xFFFFull
#define PLX_P2_AZ_LAST_SHIFT    32u
#define PLX_P2_AZ_LAST_MASK     0xFFFFull
#define PLX_P2_PEAK_SHIFT       16u
#define PLX_P2_PEAK_MASK        0xFFFFull
#define PLX_P2_PEAK_R_SHIFT     0u
#define PLX_P2_PEAK_R_MASK      0xFFFull

/* beat 3 */
#define PLX_P3_PEAK_AZ_SHIFT    48u
#define PLX_P3_PEAK_AZ_MASK     0xFFFFull
#define PLX_P3_SWEEPS_SHIFT     40u
#define PLX_P3_SWEEPS_MASK      0xFFull
#define PLX_P3_SW_SHIFT         0u
#define PLX_P3_SW_MASK          0xFFFFFFFFFull

/* beat 4 holds the trigger time of the peak sweep */

#define PLX_PF_MERGED           (1u << 0)
#define PLX_PF_SPLIT            (1u << 1)
#define PLX_PF_TRUNCATED        (1u << 2)
#define PLX_PF_INCOMPLETE       (1u << 3)
#define PLX_PF_FLUSHED          (1u << 4)

#endif /* PK_PLX_REGS_H */
