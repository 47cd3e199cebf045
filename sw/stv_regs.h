/* ==========================================================================
 * stv_regs.h
 * Silverton-HTM APB register map
 * ========================================================================== */

#ifndef STV_REGS_H
#define STV_REGS_H

#include <stdint.h>

/* ==========================================================================
 * Offsets
 * ========================================================================== */

#define STV_REG_WINDOW_BYTES        UINT32_C(0x1000)

#define STV_REG_ID                  UINT32_C(0x000)
#define STV_REG_CONFIG              UINT32_C(0x004)
#define STV_REG_CTRL                UINT32_C(0x008)
#define STV_REG_SCRUB_INTERVAL      UINT32_C(0x00C)
#define STV_REG_FAB_TIMEOUT         UINT32_C(0x010)
#define STV_REG_ERR_STATUS          UINT32_C(0x020)
#define STV_REG_ERR_ADDR_LO         UINT32_C(0x024)
#define STV_REG_ERR_ADDR_HI         UINT32_C(0x028)
#define STV_REG_ERR_OVERFLOW        UINT32_C(0x02C)
#define STV_REG_IRQ_STATUS          UINT32_C(0x030)
#define STV_REG_IRQ_ENABLE          UINT32_C(0x034)
#define STV_REG_INJ_CTRL            UINT32_C(0x040)
#define STV_REG_INJ_POS             UINT32_C(0x044)
#define STV_REG_CNT_COMMIT0         UINT32_C(0x280)
#define STV_REG_CNT_COMMIT1         UINT32_C(0x284)
#define STV_REG_CNT_SIG_HIT0        UINT32_C(0x288)
#define STV_REG_CNT_SIG_HIT1        UINT32_C(0x28C)
#define STV_REG_CNT_RETRY_SENT      UINT32_C(0x290)
#define STV_REG_CNT_TOKEN_ACQ       UINT32_C(0x294)

/* Counter arrays, indexed by error class (1 to 11) or abort cause (1 to 9) */
#define STV_REG_CNT_ERR_BASE        UINT32_C(0x100)
#define STV_REG_CNT_ABORT0_BASE     UINT32_C(0x200)
#define STV_REG_CNT_ABORT1_BASE     UINT32_C(0x240)

#define STV_REG_CNT_ERR(cls)        (STV_REG_CNT_ERR_BASE + UINT32_C(4) * (uint32_t)(cls))
#define STV_REG_CNT_ABORT0(cause)   (STV_REG_CNT_ABORT0_BASE + UINT32_C(4) * (uint32_t)(cause))
#define STV_REG_CNT_ABORT1(cause)   (STV_REG_CNT_ABORT1_BASE + UINT32_C(4) * (uint32_t)(cause))
#define STV_REG_CNT_ABORT(thread, cause) \
  ((thread) ? STV_REG_CNT_ABORT1(cause) : STV_REG_CNT_ABORT0(cause))

/* ==========================================================================
 * Reset values
 * ========================================================================== */

#define STV_RESET_ID                UINT32_C(0x53540100)
#define STV_RESET_CONFIG            UINT32_C(0x10201037)
#define STV_RESET_CTRL              UINT32_C(0x00000001)
#define STV_RESET_SCRUB_INTERVAL    UINT32_C(0x00000400)
#define STV_RESET_FAB_TIMEOUT       UINT32_C(0x00001000)
#define STV_RESET_INJ_CTRL          UINT32_C(0x0000F000)

/* Registers not listed here reset to zero */

/* ==========================================================================
 * Fields
 * ========================================================================== */

/* ID */
#define STV_ID_MINOR_SHIFT          0u
#define STV_ID_MINOR_MASK           UINT32_C(0x000000FF)
#define STV_ID_MAJOR_SHIFT          8u
#define STV_ID_MAJOR_MASK           UINT32_C(0x0000FF00)
#define STV_ID_PART_SHIFT           16u
#define STV_ID_PART_MASK            UINT32_C(0xFFFF0000)
#define STV_ID_PART                 UINT32_C(0x5354)

/* CONFIG */
#define STV_CONFIG_SET_BITS_SHIFT   0u
#define STV_CONFIG_SET_BITS_MASK    UINT32_C(0x0000000F)
#define STV_CONFIG_WAY_BITS_SHIFT   4u
#define STV_CONFIG_WAY_BITS_MASK    UINT32_C(0x000000F0)
#define STV_CONFIG_MSHRS_SHIFT      8u
#define STV_CONFIG_MSHRS_MASK       UINT32_C(0x0000FF00)
#define STV_CONFIG_VICTIM_SHIFT     16u
#define STV_CONFIG_VICTIM_MASK      UINT32_C(0x00FF0000)
#define STV_CONFIG_WB_SHIFT         24u
#define STV_CONFIG_WB_MASK          UINT32_C(0xFF000000)

/* CTRL */
#define STV_CTRL_SCRUB_EN_SHIFT     0u
#define STV_CTRL_SCRUB_EN_MASK      UINT32_C(0x00000001)
#define STV_CTRL_CNT_CLEAR_SHIFT    1u
#define STV_CTRL_CNT_CLEAR_MASK     UINT32_C(0x00000002)

/* SCRUB_INTERVAL */
#define STV_SCRUB_INTERVAL_SHIFT    0u
#define STV_SCRUB_INTERVAL_MASK     UINT32_C(0x0000FFFF)

/* FAB_TIMEOUT */
#define STV_FAB_TIMEOUT_SHIFT       0u
#define STV_FAB_TIMEOUT_MASK        UINT32_C(0x0000FFFF)

/* ERR_STATUS */
#define STV_ERR_VALID_SHIFT         0u
#define STV_ERR_VALID_MASK          UINT32_C(0x00000001)
#define STV_ERR_FATAL_SHIFT         1u
#define STV_ERR_FATAL_MASK          UINT32_C(0x00000002)
#define STV_ERR_ADDR_VALID_SHIFT    2u
#define STV_ERR_ADDR_VALID_MASK     UINT32_C(0x00000004)
#define STV_ERR_CLASS_SHIFT         4u
#define STV_ERR_CLASS_MASK          UINT32_C(0x000000F0)
#define STV_ERR_UNIT_SHIFT          8u
#define STV_ERR_UNIT_MASK           UINT32_C(0x00000700)
#define STV_ERR_WAY_SHIFT           12u
#define STV_ERR_WAY_MASK            UINT32_C(0x00007000)
#define STV_ERR_SYNDROME_SHIFT      16u
#define STV_ERR_SYNDROME_MASK       UINT32_C(0x00FF0000)
#define STV_ERR_SET_SHIFT           24u
#define STV_ERR_SET_MASK            UINT32_C(0x7F000000)

/* ERR_ADDR_HI */
#define STV_ERR_ADDR_HI_SHIFT       0u
#define STV_ERR_ADDR_HI_MASK        UINT32_C(0x00000FFF)

/* IRQ_STATUS and IRQ_ENABLE */
#define STV_IRQ_CE                  UINT32_C(0x00000001)
#define STV_IRQ_UE                  UINT32_C(0x00000002)
#define STV_IRQ_PARITY              UINT32_C(0x00000004)
#define STV_IRQ_FATAL               UINT32_C(0x00000008)
#define STV_IRQ_TIMEOUT             UINT32_C(0x00000010)
#define STV_IRQ_POISON_IN           UINT32_C(0x00000020)
#define STV_IRQ_LOG_OVERFLOW        UINT32_C(0x00000040)
#define STV_IRQ_INJ_DONE            UINT32_C(0x00000080)
#define STV_IRQ_ALL                 UINT32_C(0x000000FF)

/* INJ_CTRL */
#define STV_INJ_ARM_SHIFT           0u
#define STV_INJ_ARM_MASK            UINT32_C(0x00000001)
#define STV_INJ_TARGET_SHIFT        4u
#define STV_INJ_TARGET_MASK         UINT32_C(0x00000070)
#define STV_INJ_FLIP_SHIFT          8u
#define STV_INJ_FLIP_MASK           UINT32_C(0x00000300)
#define STV_INJ_COPIES_SHIFT        12u
#define STV_INJ_COPIES_MASK         UINT32_C(0x0000F000)

/* INJ_POS */
#define STV_INJ_POS0_SHIFT          0u
#define STV_INJ_POS0_MASK           UINT32_C(0x0000007F)
#define STV_INJ_POS1_SHIFT          16u
#define STV_INJ_POS1_MASK           UINT32_C(0x007F0000)

/* ==========================================================================
 * Field values
 * ========================================================================== */

/* Injection targets */
#define STV_INJ_TARGET_NONE         0u
#define STV_INJ_TARGET_DATA         1u
#define STV_INJ_TARGET_TAG          2u
#define STV_INJ_TARGET_STATE        3u
#define STV_INJ_TARGET_SIG          4u
#define STV_INJ_TARGET_VB           5u

/* Tag entry bit positions */
#define STV_TAG_BIT_PARITY          31u

/* Tag copies */
#define STV_INJ_COPY_LOAD0          UINT32_C(0x1)
#define STV_INJ_COPY_LOAD1          UINT32_C(0x2)
#define STV_INJ_COPY_STORE          UINT32_C(0x4)
#define STV_INJ_COPY_SNOOP          UINT32_C(0x8)

/* State word bit positions */
#define STV_STATE_BIT_W0            0u
#define STV_STATE_BIT_W1            1u
#define STV_STATE_BIT_R0            2u
#define STV_STATE_BIT_R1            3u
#define STV_STATE_BIT_ERROR         4u
#define STV_STATE_BIT_EXCL          5u
#define STV_STATE_BIT_DIRTY         6u
#define STV_STATE_BIT_VALID         7u
#define STV_STATE_BIT_PARITY        8u

/* Error classes */
#define STV_ERR_DATA_CE             1u
#define STV_ERR_DATA_UE             2u
#define STV_ERR_DATA_POISON         3u
#define STV_ERR_TAG_PARITY          4u
#define STV_ERR_TAG_FATAL           5u
#define STV_ERR_STATE_PARITY        6u
#define STV_ERR_SIG_PARITY          7u
#define STV_ERR_FAB_TIMEOUT         8u
#define STV_ERR_FAB_FATAL           9u
#define STV_ERR_VB_UE               10u
#define STV_ERR_WB_UE               11u
#define STV_ERR_CLASSES             11u

/* Error units */
#define STV_UNIT_REQ                0u
#define STV_UNIT_TAG                1u
#define STV_UNIT_DATA               2u
#define STV_UNIT_TXS                3u
#define STV_UNIT_SIG                4u
#define STV_UNIT_MSHR               5u
#define STV_UNIT_WB                 6u
#define STV_UNIT_FAB                7u

/* Abort causes */
#define STV_CAUSE_NONE              0u
#define STV_CAUSE_TXS_PARITY        1u
#define STV_CAUSE_ECC               2u
#define STV_CAUSE_FABRIC            3u
#define STV_CAUSE_CONFLICT_EXT      4u
#define STV_CAUSE_CONFLICT_SIB      5u
#define STV_CAUSE_CONFLICT_SELF     6u
#define STV_CAUSE_CAPACITY          7u
#define STV_CAUSE_NEST_OVERFLOW     8u
#define STV_CAUSE_EXPLICIT          9u
#define STV_CAUSES                  9u

/* ==========================================================================
 * Field access
 * ========================================================================== */

static inline uint32_t stv_field_get(uint32_t value, uint32_t mask, uint32_t shift)
{
  return (value & mask) >> shift;
}

static inline uint32_t stv_field_set(uint32_t value, uint32_t mask, uint32_t shift,
                                     uint32_t field)
{
  return (value & ~mask) | ((field << shift) & mask);
}

#endif /* STV_REGS_H */
