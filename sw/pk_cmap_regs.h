/* ============================================================================
 * pk_cmap_regs.h : Papakura clutter map register map for software
 * ============================================================================ */

#ifndef PK_CMAP_REGS_H
#define PK_CMAP_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Identity and limits
 * ---------------------------------------------------------------------------- */
#define CMAP_ID_VALUE           0x504B434Du
#define CMAP_CELLS_MAX          1024u
#define CMAP_VISIT_MAX          255u
#define CMAP_ROW_BYTES          2048u

/* ----------------------------------------------------------------------------
 * Register offsets
 * ---------------------------------------------------------------------------- */
#define CMAP_REG_ID             0x000u
#define CMAP_REG_CTRL           0x004u
#define CMAP_REG_STATUS         0x008u
#define CMAP_REG_BASE           0x00Cu
#define CMAP_REG_GEOM           0x010u
#define CMAP_REG_UPDATE         0x014u
#define CMAP_REG_OFFSET         0x018u
#define CMAP_REG_AXI_ATTR       0x01Cu

#define CMAP_REG_IRQ_STATUS     0x060u
#define CMAP_REG_IRQ_ENABLE     0x064u

#define CMAP_REG_CNT_GROUPS     0x080u
#define CMAP_REG_CNT_MAPPED     0x084u
#define CMAP_REG_CNT_UNMAPPED   0x088u
#define CMAP_REG_CNT_NOT_ACC    0x08Cu
#define CMAP_REG_CNT_VISITS     0x090u
#define CMAP_REG_CNT_ROWS_WR    0x094u
#define CMAP_REG_CNT_READ_ERR   0x098u
#define CMAP_REG_CNT_WRITE_ERR  0x09Cu
#define CMAP_REG_CNT_OVERSIZE   0x0A0u
#define CMAP_REG_CNT_FLAGGED    0x0A4u
#define CMAP_REG_CNT_ACC_HELD   0x0A8u

/* ----------------------------------------------------------------------------
 * CTRL and STATUS
 * ---------------------------------------------------------------------------- */
#define CMAP_CTRL_ENABLE        (1u << 0)
#define CMAP_CTRL_CLEAR         (1u << 1)

#define CMAP_STATUS_ENABLED     (1u << 0)
#define CMAP_STATUS_VISIT       (1u << 1)
#define CMAP_STATUS_UPD_BUSY    (1u << 2)
#define CMAP_STATUS_AXI_BUSY    (1u << 3)
#define CMAP_STATUS_CLEARING    (1u << 4)

/* ----------------------------------------------------------------------------
 * Configuration fields, legal ranges and reset values
 * ---------------------------------------------------------------------------- */
#define CMAP_BASE_MASK          0xFFFFF000u

#define CMAP_GEOM_RS_SHIFT      0u
#define CMAP_GEOM_RS_MASK       0x00000007u
#define CMAP_GEOM_AB_SHIFT      8u
#define CMAP_GEOM_AB_MASK       0x00000F00u

#define CMAP_UPDATE_K_SHIFT     0u
#define CMAP_UPDATE_K_MASK      0x00000007u
#define CMAP_UPDATE_LEARN_SHIFT 8u
#define CMAP_UPDATE_LEARN_MASK  0x0000FF00u

#define CMAP_OFFSET_MASK        0x0000FFFFu

#define CMAP_ATTR_CACHE_SHIFT   0u
#define CMAP_ATTR_CACHE_MASK    0x0000000Fu
#define CMAP_ATTR_PROT_SHIFT    4u
#define CMAP_ATTR_PROT_MASK     0x00000070u

#define CMAP_RS_MAX             4u
#define CMAP_AB_MIN             4u
#define CMAP_AB_MAX             10u
#define CMAP_K_MAX              7u
#define CMAP_LEARN_MIN          1u
#define CMAP_LEARN_MAX          255u

#define CMAP_RST_CTRL           0x00000000u
#define CMAP_RST_BASE           0x00000000u
#define CMAP_RST_GEOM           0x00000802u
#define CMAP_RST_UPDATE         0x00000403u
#define CMAP_RST_OFFSET         0x00000C00u
#define CMAP_RST_AXI_ATTR       0x00000003u

/* ----------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE
 * ---------------------------------------------------------------------------- */
#define CMAP_IRQ_READ_ERR       (1u << 0)
#define CMAP_IRQ_WRITE_ERR      (1u << 1)
#define CMAP_IRQ_OVERSIZE       (1u << 2)
#define CMAP_IRQ_NOT_ACC        (1u << 3)
#define CMAP_IRQ_ALL            0x0000000Fu

/* ----------------------------------------------------------------------------
 * Map layout in memory
 * ---------------------------------------------------------------------------- */
/* Entry j of row b, a 16-bit Q6.10 level, little-endian */
#define CMAP_ENTRY_ADDR(base, b, j) \
    ((uint32_t)(base) + CMAP_ROW_BYTES * (uint32_t)(b) + 2u * (uint32_t)(j))

#endif /* PK_CMAP_REGS_H */
