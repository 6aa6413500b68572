/* ============================================================================
 * pk_cfar_regs.h : Papakura-CFAR register map for software
 * ============================================================================ */

#ifndef PK_CFAR_REGS_H
#define PK_CFAR_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Sizes of the default build
 * ---------------------------------------------------------------------------- */
#define PK_WIN_MAX              48u
#define PK_K_MAX                24u
#define PK_L_MIN                64u
#define PK_L_MAX                4096u
#define PK_M_MAX                16u
#define PK_G_MAX                4u
#define PK_HIST_BINS            (PK_WIN_MAX + 1u)
#define PK_ID_VALUE             0x504B4346u

/* ----------------------------------------------------------------------------
 * Register offsets
 * ---------------------------------------------------------------------------- */
#define PK_REG_ID               0x000u
#define PK_REG_CTRL             0x004u
#define PK_REG_STATUS           0x008u
#define PK_REG_DET_CFG          0x00Cu
#define PK_REG_INTEG            0x010u
#define PK_REG_SWEEP_LEN        0x014u
#define PK_REG_ACT_CFG          0x018u
#define PK_REG_ACT_INTEG        0x01Cu

#define PK_REG_OFF_CA_FULL      0x020u
#define PK_REG_OFF_GO_FULL      0x024u
#define PK_REG_OFF_SO_FULL      0x028u
#define PK_REG_OFF_OS_FULL      0x02Cu
#define PK_REG_EXC_C0_FULL      0x030u
#define PK_REG_EXC_GAM_FULL     0x034u
#define PK_REG_OFF_CA_EDGE      0x040u
#define PK_REG_OFF_GO_EDGE      0x044u
#define PK_REG_OFF_SO_EDGE      0x048u
#define PK_REG_OFF_OS_EDGE      0x04Cu
#define PK_REG_EXC_C0_EDGE      0x050u
#define PK_REG_EXC_GAM_EDGE     0x054u

#define PK_REG_IRQ_STATUS       0x060u
#define PK_REG_IRQ_ENABLE       0x064u

#define PK_REG_CNT_GROUPS       0x080u
#define PK_REG_CNT_OVERRUN      0x084u
#define PK_REG_CNT_PROTO        0x088u
#define PK_REG_CNT_LENGTH       0x08Cu
#define PK_REG_CNT_RPT_DROP     0x090u
#define PK_REG_CNT_SUM_LOST     0x094u
#define PK_REG_CNT_SWEEPS       0x098u

#define PK_REG_SUM_SEQ          0x0A0u
#define PK_REG_SUM_TIME_LO      0x0A4u
#define PK_REG_SUM_TIME_HI      0x0A8u
#define PK_REG_SUM_AZIM         0x0ACu
#define PK_REG_SUM_CELLS        0x0B0u
#define PK_REG_SUM_DETS         0x0B4u
#define PK_REG_SUM_DROPS        0x0B8u
#define PK_REG_SUM_FLAGS        0x0BCu

/* Table windows, entry i at base + 4 * i */
#define PK_REG_CEN_FULL_BASE    0x100u  /* k = 1 .. PK_WIN_MAX - 1 */
#define PK_REG_THR_FULL_BASE    0x200u  /* d = 1 .. PK_WIN_MAX */
#define PK_REG_CEN_EDGE_BASE    0x300u  /* k = 1 .. PK_K_MAX - 1 */
#define PK_REG_THR_EDGE_BASE    0x380u  /* d = 1 .. PK_K_MAX */
#define PK_REG_HIST_BASE        0x400u  /* b = 0 .. PK_WIN_MAX */

#define PK_REG_CEN_FULL(k)      (PK_REG_CEN_FULL_BASE + 4u * (uint32_t)(k))
#define PK_REG_THR_FULL(d)      (PK_REG_THR_FULL_BASE + 4u * (uint32_t)(d))
#define PK_REG_CEN_EDGE(k)      (PK_REG_CEN_EDGE_BASE + 4u * (uint32_t)(k))
#define PK_REG_THR_EDGE(d)      (PK_REG_THR_EDGE_BASE + 4u * (uint32_t)(d))
#define PK_REG_HIST(b)          (PK_REG_HIST_BASE + 4u * (uint32_t)(b))

/* ----------------------------------------------------------------------------
 * CTRL
 * ---------------------------------------------------------------------------- */
#define PK_CTRL_ENABLE          (1u << 0)
#define PK_CTRL_COMMIT          (1u << 1)
#define PK_CTRL_HOLD            (1u << 2)

/* ----------------------------------------------------------------------------
 * STATUS
 * ---------------------------------------------------------------------------- */
#define PK_STATUS_BANK0_SHIFT   0u
#define PK_STATUS_BANK0_MASK    0x00000003u
#define PK_STATUS_BANK1_SHIFT   2u
#define PK_STATUS_BANK1_MASK    0x0000000Cu
#define PK_STATUS_DET_BUSY      (1u << 4)
#define PK_STATUS_PENDING       (1u << 5)
#define PK_STATUS_TAGGED        (1u << 6)
#define PK_STATUS_HELD          (1u << 7)

#define PK_BANK_FREE            0u
#define PK_BANK_INTEGRATING     1u
#define PK_BANK_READY           2u
#define PK_BANK_DETECTING       3u

/* ----------------------------------------------------------------------------
 * DET_CFG and ACT_CFG
 * ---------------------------------------------------------------------------- */
#define PK_CFG_MODE_SHIFT       0u
#define PK_CFG_MODE_MASK        0x00000007u
#define PK_CFG_DIR_SHIFT        3u
#define PK_CFG_DIR_MASK         0x00000008u
#define PK_CFG_G_SHIFT          4u
#define PK_CFG_G_MASK           0x00000070u
#define PK_CFG_N_SHIFT          8u
#define PK_CFG_N_MASK           0x00003F00u
#define PK_CFG_P_SHIFT          16u
#define PK_CFG_P_MASK           0x003F0000u
#define PK_CFG_KOS_SHIFT        24u
#define PK_CFG_KOS_MASK         0x3F000000u
#define PK_CFG_CMAP_SHIFT       30u
#define PK_CFG_CMAP_MASK        0xC0000000u

#define PK_CFG(mode, dir, g, n, p, kos)                                  \
    ((((uint32_t)(mode) << PK_CFG_MODE_SHIFT) & PK_CFG_MODE_MASK) |      \
     (((uint32_t)(dir) << PK_CFG_DIR_SHIFT) & PK_CFG_DIR_MASK) |         \
     (((uint32_t)(g) << PK_CFG_G_SHIFT) & PK_CFG_G_MASK) |               \
     (((uint32_t)(n) << PK_CFG_N_SHIFT) & PK_CFG_N_MASK) |               \
     (((uint32_t)(p) << PK_CFG_P_SHIFT) & PK_CFG_P_MASK) |               \
     (((uint32_t)(kos) << PK_CFG_KOS_SHIFT) & PK_CFG_KOS_MASK))

#define PK_MODE_CA              0u
#define PK_MODE_GO              1u
#define PK_MODE_SO              2u
#define PK_MODE_OS              3u
#define PK_MODE_ACOSD           4u
#define PK_MODE_ACCAD           5u
#define PK_MODE_EXC             6u

#define PK_DIR_FORWARD          0u
#define PK_DIR_BACKWARD         1u

/* CMAP_MODE, ORed into a PK_CFG word */
#define PK_CFG_CMAP(cmap)       (((uint32_t)(cmap) << PK_CFG_CMAP_SHIFT) & PK_CFG_CMAP_MASK)

#define PK_CMAP_CFAR            0u
#define PK_CMAP_MAX             1u
#define PK_CMAP_MAP             2u

/* ----------------------------------------------------------------------------
 * Field widths of the other registers
 * ---------------------------------------------------------------------------- */
#define PK_INTEG_M_MASK         0x0000001Fu
#define PK_SWEEP_LEN_MASK       0x00001FFFu
#define PK_SCALAR_MASK          0x0000FFFFu
#define PK_TABLE_MASK           0x000FFFFFu
#define PK_SUM_SEQ_MASK         0x0000FFFFu
#define PK_SUM_AZIM_MASK        0x0000FFFFu
#define PK_SUM_CELLS_MASK       0x00001FFFu
#define PK_SUM_DETS_MASK        0x00001FFFu
#define PK_SUM_DROPS_MASK       0x0000FFFFu
#define PK_SUM_FLAGS_MASK       0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Sweep flags (SUM_FLAGS and summary records)
 * ---------------------------------------------------------------------------- */
#define PK_FLAG_OVERFLOW        (1u << 0)
#define PK_FLAG_SHORT           (1u << 1)
#define PK_FLAG_LONG            (1u << 2)
#define PK_FLAG_NO_TRIG         (1u << 3)
#define PK_FLAG_OVERRUN         (1u << 4)
#define PK_FLAG_SATURATED       (1u << 5)
#define PK_FLAG_MERGED          (1u << 6)
#define PK_FLAG_COMMIT          (1u << 7)

/* ----------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE
 * ---------------------------------------------------------------------------- */
#define PK_IRQ_SWEEP_DONE       (1u << 0)
#define PK_IRQ_OVERFLOW         (1u << 1)
#define PK_IRQ_OVERRUN          (1u << 2)
#define PK_IRQ_PROTO            (1u << 3)
#define PK_IRQ_LENGTH           (1u << 4)
#define PK_IRQ_SUM_LOST         (1u << 5)
#define PK_IRQ_COMMIT_DONE      (1u << 6)
#define PK_IRQ_ALL              0x0000007Fu

/* ----------------------------------------------------------------------------
 * Reset values
 * ---------------------------------------------------------------------------- */
#define PK_RST_CTRL             0x00000000u
#define PK_RST_STATUS           0x00000000u
#define PK_RST_DET_CFG          PK_CFG(PK_MODE_CA, PK_DIR_FORWARD, 2u, 48u, 24u, 36u)
#define PK_RST_INTEG            0x00000001u
#define PK_RST_SWEEP_LEN        PK_L_MAX
#define PK_RST_ACT_CFG          PK_RST_DET_CFG
#define PK_RST_ACT_INTEG        0x00000001u

/* ----------------------------------------------------------------------------
 * Report records, three 64-bit beats each
 * ---------------------------------------------------------------------------- */
#define PK_REC_TYPE_SHIFT       60u
#define PK_REC_TYPE_DET         0x1u
#define PK_REC_TYPE_SUM         0x2u

#define PK_DET_MODE_SHIFT       56u
#define PK_DET_MODE_MASK        0xFull
#define PK_DET_RANGE_SHIFT      44u
#define PK_DET_RANGE_MASK       0xFFFull
#define PK_DET_DEPTH_SHIFT      38u
#define PK_DET_DEPTH_MASK       0x3Full
#define PK_DET_MAP_SHIFT        32u
#define PK_DET_MAP_MASK         0x1ull
#define PK_DET_LEVEL_SHIFT      16u
#define PK_DET_LEVEL_MASK       0xFFFFull
#define PK_DET_THR_SHIFT        0u
#define PK_DET_THR_MASK         0xFFFFull

#define PK_SUM_LOST_SHIFT       48u
#define PK_SUM_LOST_MASK        0xFFull
#define PK_SUM_FLAGS_SHIFT      32u
#define PK_SUM_FLAGS_FMASK      0xFFFFull
#define PK_SUM_DROPS_SHIFT      16u
#define PK_SUM_DROPS_FMASK      0xFFFFull

#define PK_REC_SEQ_SHIFT        48u
#define PK_REC_SEQ_MASK         0xFFFFull
#define PK_REC_AZIM_SHIFT       32u
#define PK_REC_AZIM_MASK        0xFFFFull
#define PK_SUM_DETS_SHIFT       16u
#define PK_SUM_DETS_FMASK       0x1FFFull
#define PK_SUM_CELLS_SHIFT      0u
#define PK_SUM_CELLS_FMASK      0x1FFFull

#endif /* PK_CFAR_REGS_H */
