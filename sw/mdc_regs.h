/* ============================================================================
 * mdc_regs.h : Mamey-DMC register map for software
 * ============================================================================
 */

#ifndef MDC_REGS_H
#define MDC_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Field helpers
 * ----------------------------------------------------------------------------
 */
#define MDC_FIELD_MASK(shift, width) ((uint32_t)(((1ull << (width)) - 1u) << (shift)))
#define MDC_GET(value, field)        (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define MDC_SET(value, field, x)                                   \
    (((uint32_t)(value) & ~field##_MASK) |                         \
     (((uint32_t)(x) << field##_SHIFT) & field##_MASK))

/* ----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------
 */
#define MDC_REG_ID          0x000u
#define MDC_REG_CTRL        0x004u
#define MDC_REG_STATUS      0x008u
#define MDC_REG_FSP_SWITCH  0x00Cu
#define MDC_REG_COMMIT      0x010u
#define MDC_REG_IRQ_STATUS  0x014u
#define MDC_REG_IRQ_ENABLE  0x018u
#define MDC_REG_CNT_CTRL    0x01Cu
#define MDC_REG_AMAP0       0x020u
#define MDC_REG_AMAP1       0x024u
#define MDC_REG_AMAP_XOR01  0x028u
#define MDC_REG_AMAP_XOR23  0x02Cu
#define MDC_REG_TXQ_CFG     0x030u
#define MDC_REG_SCHED0      0x034u
#define MDC_REG_SCHED1      0x038u
#define MDC_REG_PHY_CFG     0x03Cu
#define MDC_REG_REF0        0x040u
#define MDC_REG_REF1        0x044u
#define MDC_REG_REF_RATE    0x048u
#define MDC_REG_PWR0        0x04Cu
#define MDC_REG_PWR1        0x050u
#define MDC_REG_CAL0        0x054u
#define MDC_REG_CAL1        0x058u
#define MDC_REG_MAINT_WIN   0x05Cu
#define MDC_REG_TEMP_STATUS 0x060u
#define MDC_REG_SWITCH_CYC  0x064u
#define MDC_REG_QOS_P0      0x080u
#define MDC_REG_QOS_P1      0x084u
#define MDC_REG_QOS_P2      0x088u
#define MDC_REG_QOS_P3      0x08Cu
#define MDC_REG_QOS(port)   (MDC_REG_QOS_P0 + 4u * (uint32_t)(port))

#define MDC_ID_VALUE        0x4D444301u

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define MDC_RESET_AMAP0     0x00100A02u
#define MDC_RESET_AMAP1     0x09080706u
#define MDC_RESET_TXQ_CFG   0x08002004u
#define MDC_RESET_SCHED0    0x200C1020u
#define MDC_RESET_SCHED1    0x00000202u
#define MDC_RESET_PHY_CFG   0x00000140u
#define MDC_RESET_REF0      0x00002088u
#define MDC_RESET_REF1      0x00060010u
#define MDC_RESET_REF_RATE  0x11124888u
#define MDC_RESET_PWR0      0x10000040u
#define MDC_RESET_PWR1      0xFFFFFFFFu
#define MDC_RESET_CAL0      0x01000400u
#define MDC_RESET_CAL1      0x01000400u
#define MDC_RESET_MAINT_WIN 0x00010101u
#define MDC_RESET_QOS       0x02001040u

/* ----------------------------------------------------------------------------
 * CTRL
 * ----------------------------------------------------------------------------
 */
#define MDC_CTRL_INIT_START_SHIFT 0u
#define MDC_CTRL_INIT_START_MASK  MDC_FIELD_MASK(0u, 1u)
#define MDC_CTRL_SKIP_INIT_SHIFT  1u
#define MDC_CTRL_SKIP_INIT_MASK   MDC_FIELD_MASK(1u, 1u)
#define MDC_CTRL_BOOT_FSP_SHIFT   2u
#define MDC_CTRL_BOOT_FSP_MASK    MDC_FIELD_MASK(2u, 2u)
#define MDC_CTRL_BANK16_SHIFT     4u
#define MDC_CTRL_BANK16_MASK      MDC_FIELD_MASK(4u, 1u)
#define MDC_CTRL_REF_EN_SHIFT     5u
#define MDC_CTRL_REF_EN_MASK      MDC_FIELD_MASK(5u, 1u)
#define MDC_CTRL_REF_PB_SHIFT     6u
#define MDC_CTRL_REF_PB_MASK      MDC_FIELD_MASK(6u, 1u)
#define MDC_CTRL_PD_EN_SHIFT      7u
#define MDC_CTRL_PD_EN_MASK       MDC_FIELD_MASK(7u, 1u)
#define MDC_CTRL_SR_EN_SHIFT      8u
#define MDC_CTRL_SR_EN_MASK       MDC_FIELD_MASK(8u, 1u)
#define MDC_CTRL_ZQ_EN_SHIFT      9u
#define MDC_CTRL_ZQ_EN_MASK       MDC_FIELD_MASK(9u, 1u)
#define MDC_CTRL_TRAIN_EN_SHIFT   10u
#define MDC_CTRL_TRAIN_EN_MASK    MDC_FIELD_MASK(10u, 1u)
#define MDC_CTRL_REFPB_FAW_SHIFT  11u
#define MDC_CTRL_REFPB_FAW_MASK   MDC_FIELD_MASK(11u, 1u)

/* ----------------------------------------------------------------------------
 * STATUS
 * ----------------------------------------------------------------------------
 */
#define MDC_STATUS_INIT_DONE_SHIFT   0u
#define MDC_STATUS_INIT_DONE_MASK    MDC_FIELD_MASK(0u, 1u)
#define MDC_STATUS_ACTIVE_FSP_SHIFT  1u
#define MDC_STATUS_ACTIVE_FSP_MASK   MDC_FIELD_MASK(1u, 2u)
#define MDC_STATUS_SWITCH_BUSY_SHIFT 3u
#define MDC_STATUS_SWITCH_BUSY_MASK  MDC_FIELD_MASK(3u, 1u)
#define MDC_STATUS_COMMIT_HELD_SHIFT 4u
#define MDC_STATUS_COMMIT_HELD_MASK  MDC_FIELD_MASK(4u, 1u)
#define MDC_STATUS_INIT_BUSY_SHIFT   5u
#define MDC_STATUS_INIT_BUSY_MASK    MDC_FIELD_MASK(5u, 1u)
#define MDC_STATUS_PSTATE_SHIFT      8u
#define MDC_STATUS_PSTATE_MASK       MDC_FIELD_MASK(8u, 4u)
#define MDC_STATUS_OOS_SHIFT         12u
#define MDC_STATUS_OOS_MASK          MDC_FIELD_MASK(12u, 2u)
#define MDC_STATUS_TRAIN_BUSY_SHIFT  14u
#define MDC_STATUS_TRAIN_BUSY_MASK   MDC_FIELD_MASK(14u, 2u)
#define MDC_STATUS_REF_UNMET_SHIFT   16u
#define MDC_STATUS_REF_UNMET_MASK    MDC_FIELD_MASK(16u, 2u)
#define MDC_STATUS_PROG_UNMET_SHIFT  18u
#define MDC_STATUS_PROG_UNMET_MASK   MDC_FIELD_MASK(18u, 2u)

/* Power state of channel ch, two bits each */
#define MDC_STATUS_PSTATE_CH(status, ch) \
    (((uint32_t)(status) >> (MDC_STATUS_PSTATE_SHIFT + 2u * (uint32_t)(ch))) & 0x3u)
#define MDC_PSTATE_ACTIVE     0u
#define MDC_PSTATE_POWER_DOWN 1u
#define MDC_PSTATE_SELF_REF   2u

/* ----------------------------------------------------------------------------
 * FSP_SWITCH and COMMIT
 * ----------------------------------------------------------------------------
 */
#define MDC_FSP_SWITCH_TARGET_SHIFT 0u
#define MDC_FSP_SWITCH_TARGET_MASK  MDC_FIELD_MASK(0u, 2u)
#define MDC_FSP_SWITCH_BUSY_SHIFT   8u
#define MDC_FSP_SWITCH_BUSY_MASK    MDC_FIELD_MASK(8u, 1u)
#define MDC_COMMIT_SET_SHIFT        0u
#define MDC_COMMIT_SET_MASK         MDC_FIELD_MASK(0u, 4u)

/* ----------------------------------------------------------------------------
 * Interrupts, same bits in IRQ_STATUS and IRQ_ENABLE
 * ----------------------------------------------------------------------------
 */
#define MDC_IRQ_SWITCH_DONE    (1u << 0)
#define MDC_IRQ_SWITCH_REFUSED (1u << 1)
#define MDC_IRQ_INIT_DONE      (1u << 2)
#define MDC_IRQ_OOS_CH0        (1u << 3)
#define MDC_IRQ_OOS_CH1        (1u << 4)
#define MDC_IRQ_TEMP_CH0       (1u << 5)
#define MDC_IRQ_TEMP_CH1       (1u << 6)
#define MDC_IRQ_DECERR         (1u << 7)
#define MDC_IRQ_SLVERR         (1u << 8)
#define MDC_IRQ_TRAIN_DONE     (1u << 9)
#define MDC_IRQ_REF_UNMET_CH0  (1u << 10)
#define MDC_IRQ_REF_UNMET_CH1  (1u << 11)
#define MDC_IRQ_PROG_UNMET_CH0 (1u << 12)
#define MDC_IRQ_PROG_UNMET_CH1 (1u << 13)
#define MDC_IRQ_ALL            0x3FFFu

/* ----------------------------------------------------------------------------
 * CNT_CTRL
 * ----------------------------------------------------------------------------
 */
#define MDC_CNT_CTRL_CLEAR_SHIFT 0u
#define MDC_CNT_CTRL_CLEAR_MASK  MDC_FIELD_MASK(0u, 1u)

/* ----------------------------------------------------------------------------
 * Address map
 * ----------------------------------------------------------------------------
 */
#define MDC_AMAP0_CH_BIT_SHIFT     0u
#define MDC_AMAP0_CH_BIT_MASK      MDC_FIELD_MASK(0u, 5u)
#define MDC_AMAP0_ROW_BASE_SHIFT   8u
#define MDC_AMAP0_ROW_BASE_MASK    MDC_FIELD_MASK(8u, 5u)
#define MDC_AMAP0_ROW_BITS_SHIFT   16u
#define MDC_AMAP0_ROW_BITS_MASK    MDC_FIELD_MASK(16u, 5u)
#define MDC_AMAP1_BANK0_BIT_SHIFT  0u
#define MDC_AMAP1_BANK0_BIT_MASK   MDC_FIELD_MASK(0u, 5u)
#define MDC_AMAP1_BANK1_BIT_SHIFT  8u
#define MDC_AMAP1_BANK1_BIT_MASK   MDC_FIELD_MASK(8u, 5u)
#define MDC_AMAP1_BANK2_BIT_SHIFT  16u
#define MDC_AMAP1_BANK2_BIT_MASK   MDC_FIELD_MASK(16u, 5u)
#define MDC_AMAP1_BANK3_BIT_SHIFT  24u
#define MDC_AMAP1_BANK3_BIT_MASK   MDC_FIELD_MASK(24u, 5u)
#define MDC_AMAP_XOR_LO_SHIFT      0u
#define MDC_AMAP_XOR_LO_MASK       MDC_FIELD_MASK(0u, 16u)
#define MDC_AMAP_XOR_HI_SHIFT      16u
#define MDC_AMAP_XOR_HI_MASK       MDC_FIELD_MASK(16u, 16u)

/* ----------------------------------------------------------------------------
 * Queue and scheduler
 * ----------------------------------------------------------------------------
 */
#define MDC_TXQ_CFG_URG_RSV_SHIFT   0u
#define MDC_TXQ_CFG_URG_RSV_MASK    MDC_FIELD_MASK(0u, 6u)
#define MDC_TXQ_CFG_WR_CAP_SHIFT    8u
#define MDC_TXQ_CFG_WR_CAP_MASK     MDC_FIELD_MASK(8u, 6u)
#define MDC_TXQ_CFG_STARVE_SHIFT    16u
#define MDC_TXQ_CFG_STARVE_MASK     MDC_FIELD_MASK(16u, 16u)
#define MDC_SCHED0_WR_HI_SHIFT      0u
#define MDC_SCHED0_WR_HI_MASK       MDC_FIELD_MASK(0u, 6u)
#define MDC_SCHED0_WR_LO_SHIFT      8u
#define MDC_SCHED0_WR_LO_MASK       MDC_FIELD_MASK(8u, 6u)
#define MDC_SCHED0_BATCH_MIN_SHIFT  16u
#define MDC_SCHED0_BATCH_MIN_MASK   MDC_FIELD_MASK(16u, 6u)
#define MDC_SCHED0_BATCH_MAX_SHIFT  24u
#define MDC_SCHED0_BATCH_MAX_MASK   MDC_FIELD_MASK(24u, 6u)
#define MDC_SCHED1_PAGE_SHIFT       0u
#define MDC_SCHED1_PAGE_MASK        MDC_FIELD_MASK(0u, 2u)
#define MDC_SCHED1_URG_LEVEL_SHIFT  8u
#define MDC_SCHED1_URG_LEVEL_MASK   MDC_FIELD_MASK(8u, 2u)

#define MDC_PAGE_OPEN     0u
#define MDC_PAGE_CLOSED   1u
#define MDC_PAGE_ADAPTIVE 2u

/* ----------------------------------------------------------------------------
 * PHY, refresh, power and calibration
 * ----------------------------------------------------------------------------
 */
#define MDC_PHY_CFG_MAX_PHY_LAT_SHIFT  0u
#define MDC_PHY_CFG_MAX_PHY_LAT_MASK   MDC_FIELD_MASK(0u, 8u)
#define MDC_PHY_CFG_AUTO_RETRAIN_SHIFT 8u
#define MDC_PHY_CFG_AUTO_RETRAIN_MASK  MDC_FIELD_MASK(8u, 1u)
#define MDC_REF0_POSTPONE_SHIFT        0u
#define MDC_REF0_POSTPONE_MASK         MDC_FIELD_MASK(0u, 4u)
#define MDC_REF0_PULLIN_SHIFT          4u
#define MDC_REF0_PULLIN_MASK           MDC_FIELD_MASK(4u, 4u)
#define MDC_REF0_IDLE_SHIFT            8u
#define MDC_REF0_IDLE_MASK             MDC_FIELD_MASK(8u, 8u)
#define MDC_REF1_MR4_PERIOD_SHIFT      0u
#define MDC_REF1_MR4_PERIOD_MASK       MDC_FIELD_MASK(0u, 16u)
#define MDC_REF1_TEMP_CODE_SHIFT       16u
#define MDC_REF1_TEMP_CODE_MASK        MDC_FIELD_MASK(16u, 3u)
#define MDC_REF1_MR4_EN_SHIFT          19u
#define MDC_REF1_MR4_EN_MASK           MDC_FIELD_MASK(19u, 1u)

/* Refresh-rate multiplier of code c, in quarters of the interval */
#define MDC_REF_RATE_SHIFT(c)          (4u * (uint32_t)(c))
#define MDC_REF_RATE_ENTRY_MASK(c)     MDC_FIELD_MASK(MDC_REF_RATE_SHIFT(c), 4u)

#define MDC_PWR0_PD_IDLE_SHIFT         0u
#define MDC_PWR0_PD_IDLE_MASK          MDC_FIELD_MASK(0u, 16u)
#define MDC_PWR0_SR_IDLE_SHIFT         16u
#define MDC_PWR0_SR_IDLE_MASK          MDC_FIELD_MASK(16u, 16u)

/* Allowed wake latency at urgency level u, in units of 16 cycles */
#define MDC_PWR1_LAT_SHIFT(u)          (8u * (uint32_t)(u))
#define MDC_PWR1_LAT_MASK(u)           MDC_FIELD_MASK(MDC_PWR1_LAT_SHIFT(u), 8u)
#define MDC_PWR1_LAT_UNIT              16u
#define MDC_PWR1_LAT_NONE              0xFFu

#define MDC_CAL_PERIOD_SHIFT           0u
#define MDC_CAL_PERIOD_MASK            MDC_FIELD_MASK(0u, 16u)
#define MDC_CAL_LIMIT_SHIFT            16u
#define MDC_CAL_LIMIT_MASK             MDC_FIELD_MASK(16u, 16u)
#define MDC_MAINT_WIN_SWITCH_SHIFT     0u
#define MDC_MAINT_WIN_SWITCH_MASK      MDC_FIELD_MASK(0u, 8u)
#define MDC_MAINT_WIN_TRAIN_SHIFT      8u
#define MDC_MAINT_WIN_TRAIN_MASK       MDC_FIELD_MASK(8u, 8u)
#define MDC_MAINT_WIN_UPD_SHIFT        16u
#define MDC_MAINT_WIN_UPD_MASK         MDC_FIELD_MASK(16u, 8u)

/* Refresh-rate code of channel ch */
#define MDC_TEMP_STATUS_CODE(status, ch) \
    (((uint32_t)(status) >> (3u * (uint32_t)(ch))) & 0x7u)

/* Cycles from the accepted FSP_SWITCH write to the first command under the
 * new set, waits included; saturates at 0xFFFF */
#define MDC_SWITCH_CYC_SHIFT           0u
#define MDC_SWITCH_CYC_MASK            MDC_FIELD_MASK(0u, 16u)

/* ----------------------------------------------------------------------------
 * QoS per port
 * ----------------------------------------------------------------------------
 */
#define MDC_QOS_RATE_SHIFT      0u
#define MDC_QOS_RATE_MASK       MDC_FIELD_MASK(0u, 8u)
#define MDC_QOS_DEPTH_SHIFT     8u
#define MDC_QOS_DEPTH_MASK      MDC_FIELD_MASK(8u, 8u)
#define MDC_QOS_AGE_LIMIT_SHIFT 16u
#define MDC_QOS_AGE_LIMIT_MASK  MDC_FIELD_MASK(16u, 16u)

/* ----------------------------------------------------------------------------
 * Event counters
 * ----------------------------------------------------------------------------
 */
#define MDC_CNT_BASE   0x100u
#define MDC_CNT_STRIDE 0x040u
#define MDC_CNT_RD     0x000u
#define MDC_CNT_WR     0x004u
#define MDC_CNT_ACT    0x008u
#define MDC_CNT_PRE    0x00Cu
#define MDC_CNT_REF    0x010u
#define MDC_CNT_TURN   0x014u
#define MDC_CNT_OOS    0x018u
#define MDC_CNT_MWR    0x01Cu
#define MDC_CNT_NUM    8u
#define MDC_REG_CNT(ch, counter) \
    (MDC_CNT_BASE + MDC_CNT_STRIDE * (uint32_t)(ch) + (uint32_t)(counter))

/* ----------------------------------------------------------------------------
 * Timing-set windows
 * ----------------------------------------------------------------------------
 */
#define MDC_NUM_FSP             4u
#define MDC_TSET_SHADOW_BASE    0x400u
#define MDC_TSET_COMMIT_BASE    0x600u
#define MDC_TSET_STRIDE         0x080u
#define MDC_TSET_WORDS          32u
#define MDC_TSET_TIMING_WORDS   16u
#define MDC_TSET_MR_ENTRIES     16u
#define MDC_TSET_SHADOW(set, word) \
    (MDC_TSET_SHADOW_BASE + MDC_TSET_STRIDE * (uint32_t)(set) + 4u * (uint32_t)(word))
#define MDC_TSET_COMMIT(set, word) \
    (MDC_TSET_COMMIT_BASE + MDC_TSET_STRIDE * (uint32_t)(set) + 4u * (uint32_t)(word))

/* Word indices */
#define MDC_TS_ROW0_WORD   0u
#define MDC_TS_ROW1_WORD   1u
#define MDC_TS_COL0_WORD   2u
#define MDC_TS_COL1_WORD   3u
#define MDC_TS_AP_WORD     4u
#define MDC_TS_REF0_WORD   5u
#define MDC_TS_REF1_WORD   6u
#define MDC_TS_PWR0_WORD   7u
#define MDC_TS_PWR1_WORD   8u
#define MDC_TS_ZQ_WORD     9u
#define MDC_TS_DATA_WORD   10u
#define MDC_TS_CA_WORD     11u
#define MDC_TS_REFI0_WORD  12u
#define MDC_TS_REFI1_WORD  13u
#define MDC_TS_RSVD_WORD   14u
#define MDC_TS_MRCNT_WORD  15u
#define MDC_TS_MR_WORD(i)  (16u + (uint32_t)(i))

/* Fields within their word */
#define MDC_TS_TRCD_SHIFT      0u
#define MDC_TS_TRCD_MASK       MDC_FIELD_MASK(0u, 8u)
#define MDC_TS_TRAS_SHIFT      8u
#define MDC_TS_TRAS_MASK       MDC_FIELD_MASK(8u, 8u)
#define MDC_TS_TRC_SHIFT       16u
#define MDC_TS_TRC_MASK        MDC_FIELD_MASK(16u, 8u)
#define MDC_TS_TRPPB_SHIFT     24u
#define MDC_TS_TRPPB_MASK      MDC_FIELD_MASK(24u, 8u)

#define MDC_TS_TRPAB_SHIFT     0u
#define MDC_TS_TRPAB_MASK      MDC_FIELD_MASK(0u, 8u)
#define MDC_TS_TRRD_SHIFT      8u
#define MDC_TS_TRRD_MASK       MDC_FIELD_MASK(8u, 8u)
#define MDC_TS_TFAW_SHIFT      16u
#define MDC_TS_TFAW_MASK       MDC_FIELD_MASK(16u, 8u)
#define MDC_TS_TPPD_SHIFT      24u
#define MDC_TS_TPPD_MASK       MDC_FIELD_MASK(24u, 8u)

#define MDC_TS_TCCDL_SHIFT     0u
#define MDC_TS_TCCDL_MASK      MDC_FIELD_MASK(0u, 8u)
#define MDC_TS_TCCDS_SHIFT     8u
#define MDC_TS_TCCDS_MASK      MDC_FIELD_MASK(8u, 8u)
#define MDC_TS_TCCDMW_SHIFT    16u
#define MDC_TS_TCCDMW_MASK     MDC_FIELD_MASK(16u, 8u)
#define MDC_TS_TRTW_SHIFT      24u
#define MDC_TS_TRTW_MASK       MDC_FIELD_MASK(24u, 8u)

#define MDC_TS_TWTRL_SHIFT     0u
#define MDC_TS_TWTRL_MASK      MDC_FIELD_MASK(0u, 8u)
#define MDC_TS_TWTRS_SHIFT     8u
#define MDC_TS_TWTRS_MASK      MDC_FIELD_MASK(8u, 8u)
#define MDC_TS_TRTP_SHIFT      16u
#define MDC_TS_TRTP_MASK       MDC_FIELD_MASK(16u, 8u)
#define MDC_TS_TWTP_SHIFT      24u
#define MDC_TS_TWTP_MASK       MDC_FIELD_MASK(24u, 8u)

#define MDC_TS_TRDAACT_SHIFT   0u
#define MDC_TS_TRDAACT_MASK    MDC_FIELD_MASK(0u, 8u)
#define MDC_TS_TWRAACT_SHIFT   8u
#define MDC_TS_TWRAACT_MASK    MDC_FIELD_MASK(8u, 8u)
#define MDC_TS_TMRW_SHIFT      16u
#define MDC_TS_TMRW_MASK       MDC_FIELD_MASK(16u, 8u)
#define MDC_TS_TMRD_SHIFT      24u
#define MDC_TS_TMRD_MASK       MDC_FIELD_MASK(24u, 8u)

#define MDC_TS_TRFCAB_SHIFT    0u
#define MDC_TS_TRFCAB_MASK     MDC_FIELD_MASK(0u, 12u)
#define MDC_TS_TRFCPB_SHIFT    16u
#define MDC_TS_TRFCPB_MASK     MDC_FIELD_MASK(16u, 12u)

#define MDC_TS_TPBR2PBR_SHIFT  0u
#define MDC_TS_TPBR2PBR_MASK   MDC_FIELD_MASK(0u, 8u)
#define MDC_TS_TPBR2ACT_SHIFT  8u
#define MDC_TS_TPBR2ACT_MASK   MDC_FIELD_MASK(8u, 8u)

#define MDC_TS_TXP_SHIFT       0u
#define MDC_TS_TXP_MASK        MDC_FIELD_MASK(0u, 8u)
#define MDC_TS_TCKE_SHIFT      8u
#define MDC_TS_TCKE_MASK       MDC_FIELD_MASK(8u, 8u)
#define MDC_TS_TSR_SHIFT       16u
#define MDC_TS_TSR_MASK        MDC_FIELD_MASK(16u, 8u)

#define MDC_TS_TXSR_SHIFT      0u
#define MDC_TS_TXSR_MASK       MDC_FIELD_MASK(0u, 12u)
#define MDC_TS_TZQLAT_SHIFT    16u
#define MDC_TS_TZQLAT_MASK     MDC_FIELD_MASK(16u, 8u)

#define MDC_TS_TZQCAL_SHIFT    0u
#define MDC_TS_TZQCAL_MASK     MDC_FIELD_MASK(0u, 12u)
#define MDC_TS_TFC_SHIFT       16u
#define MDC_TS_TFC_MASK        MDC_FIELD_MASK(16u, 12u)

#define MDC_TS_WDLY_SHIFT      0u
#define MDC_TS_WDLY_MASK       MDC_FIELD_MASK(0u, 6u)
#define MDC_TS_RDLY_SHIFT      8u
#define MDC_TS_RDLY_MASK       MDC_FIELD_MASK(8u, 6u)
#define MDC_TS_RWIN_SHIFT      16u
#define MDC_TS_RWIN_MASK       MDC_FIELD_MASK(16u, 4u)
#define MDC_TS_WDLY_MIN        4u

#define MDC_TS_CAACT_SHIFT     0u
#define MDC_TS_CAACT_MASK      MDC_FIELD_MASK(0u, 2u)
#define MDC_TS_CACOL_SHIFT     2u
#define MDC_TS_CACOL_MASK      MDC_FIELD_MASK(2u, 2u)
#define MDC_TS_CAPRE_SHIFT     4u
#define MDC_TS_CAPRE_MASK      MDC_FIELD_MASK(4u, 2u)
#define MDC_TS_CAREF_SHIFT     6u
#define MDC_TS_CAREF_MASK      MDC_FIELD_MASK(6u, 2u)
#define MDC_TS_CAMR_SHIFT      8u
#define MDC_TS_CAMR_MASK       MDC_FIELD_MASK(8u, 2u)
#define MDC_TS_CAOTH_SHIFT     10u
#define MDC_TS_CAOTH_MASK      MDC_FIELD_MASK(10u, 2u)

#define MDC_TS_TICK_SHIFT      0u
#define MDC_TS_TICK_MASK       MDC_FIELD_MASK(0u, 12u)
#define MDC_TS_REFIAB_SHIFT    16u
#define MDC_TS_REFIAB_MASK     MDC_FIELD_MASK(16u, 12u)
#define MDC_TS_REFIPB_SHIFT    0u
#define MDC_TS_REFIPB_MASK     MDC_FIELD_MASK(0u, 12u)

#define MDC_TS_MRCNT_SHIFT     0u
#define MDC_TS_MRCNT_MASK      MDC_FIELD_MASK(0u, 5u)
#define MDC_TS_MR_OP_SHIFT     0u
#define MDC_TS_MR_OP_MASK      MDC_FIELD_MASK(0u, 8u)
#define MDC_TS_MR_ADDR_SHIFT   8u
#define MDC_TS_MR_ADDR_MASK    MDC_FIELD_MASK(8u, 8u)

#endif /* MDC_REGS_H */
