/* ============================================================================
 * tdpd_regs.h : Tamarisk-DPD register offsets and fields
 * ============================================================================
 */

#ifndef TDPD_REGS_H
#define TDPD_REGS_H

/* ----------------------------------------------------------------------------
 * Window bases (byte offsets from the block base)
 * ----------------------------------------------------------------------------
 */
#define TDPD_WIN_GLOBAL           0x00000u
#define TDPD_WIN_ACT              0x10000u
#define TDPD_WIN_CFR              0x20000u
#define TDPD_WIN_COEF             0x30000u
#define TDPD_WIN_PACHAR           0x40000u
#define TDPD_WIN_LEARN            0x50000u
#define TDPD_WIN_ALIGN            0x60000u
#define TDPD_WIN_SUP              0x70000u
#define TDPD_WIN_STAT             0x80000u
#define TDPD_WIN_CAP_U            0x90000u
#define TDPD_WIN_CAP_Y            0xA0000u
#define TDPD_WIN_CAP_OBS          0xB0000u
#define TDPD_WIN_CAP              0xC0000u

/* window index w = offset >> 16, used by the interrupt registers */
#define TDPD_WIN_INDEX(base)      ((base) >> 16)

/* ----------------------------------------------------------------------------
 * Global registers
 * ----------------------------------------------------------------------------
 */
#define TDPD_ID                   0x000u
#define TDPD_VERSION              0x004u
#define TDPD_LATENCY              0x008u
#define TDPD_COMMAND              0x00Cu
#define TDPD_STATUS               0x010u
#define TDPD_IRQ_STATUS(n)        (0x020u + 4u * (n))
#define TDPD_IRQ_ENABLE(n)        (0x030u + 4u * (n))
#define TDPD_IRQ_PENDING          0x040u

#define TDPD_ID_VALUE             0x54445044u
#define TDPD_VERSION_VALUE        0x00010000u
#define TDPD_LATENCY_VALUE        94u

/* COMMAND, write one */
#define TDPD_COMMAND_START        (1u << 0)
#define TDPD_COMMAND_STOP         (1u << 1)
#define TDPD_COMMAND_COLD_START   (1u << 2)
#define TDPD_COMMAND_SWAP         (1u << 3)
#define TDPD_COMMAND_CLEAR_TRIP   (1u << 4)
#define TDPD_COMMAND_APPLY        (1u << 5)

/* STATUS */
#define TDPD_STATUS_APPLY_PENDING   (1u << 0)
#define TDPD_STATUS_DRAINING        (1u << 1)
#define TDPD_STATUS_SAFE            (1u << 2)
#define TDPD_STATUS_RUNNING         (1u << 3)
#define TDPD_STATUS_ACTIVE_BANK     (1u << 8)
#define TDPD_STATUS_LAST_GOOD_BANK  (1u << 9)
#define TDPD_STATUS_VERIFIED        (1u << 10)
#define TDPD_STATUS_LEARNED_ACTIVE  (1u << 11)
#define TDPD_STATUS_BANK_BUSY       (1u << 12)
#define TDPD_STATUS_NMSE_KNOWN      (1u << 13)

/* IRQ_STATUS and IRQ_ENABLE: event e of window w */
#define TDPD_IRQ_WORD(w)          ((w) >> 2)
#define TDPD_IRQ_BIT(w, e)        (1u << ((((w) & 3u) << 3) + (e)))

/* events of the global window */
#define TDPD_EVENT_APPLY_DONE     0u
#define TDPD_EVENT_ACCESS_ERROR   1u

/* IRQ_PENDING */
#define TDPD_IRQ_PENDING_WIN(w)   (1u << (w))
#define TDPD_IRQ_PENDING_IRQ      (1u << 31)

/* ----------------------------------------------------------------------------
 * Configuration, shadow registers (active copy at TDPD_ACTIVE(offset))
 * ----------------------------------------------------------------------------
 */
#define TDPD_ACTIVE(offset)       ((offset) + 0x200u)

#define TDPD_ACT_ORDER              0x100u
#define TDPD_ACT_MEMORY             0x104u
#define TDPD_ACT_LAG                0x108u
#define TDPD_ACT_LEAD               0x10Cu
#define TDPD_ACT_CROSS_ORDER        0x110u
#define TDPD_ACT_GAIN_FLOOR         0x114u
#define TDPD_ACT_GAIN_STEP          0x118u
#define TDPD_CFR_A_ENABLE           0x120u
#define TDPD_CFR_A_THRESHOLD        0x124u
#define TDPD_CFR_A_GENERATORS       0x128u
#define TDPD_CFR_B_ENABLE           0x12Cu
#define TDPD_CFR_B_THRESHOLD        0x130u
#define TDPD_CFR_B_GENERATORS       0x134u
#define TDPD_CLIP_ENABLE            0x138u
#define TDPD_CLIP_LEVEL             0x13Cu
#define TDPD_CAP_LENGTH_K           0x140u
#define TDPD_CAP_POWER_WINDOW_LOG2  0x144u
#define TDPD_CAP_POWER_LOW          0x148u
#define TDPD_CAP_POWER_HIGH         0x14Cu
#define TDPD_CAP_LOOP_DELAY         0x150u
#define TDPD_CAP_OVERRANGE          0x154u
#define TDPD_CAP_TIMEOUT            0x158u
#define TDPD_ALIGN_WINDOW           0x160u
#define TDPD_ALIGN_QUALITY          0x164u
#define TDPD_ALIGN_UNIQUE_RATIO     0x168u
#define TDPD_ALIGN_MIN_CURVATURE    0x16Cu
#define TDPD_ALIGN_NORM_RE          0x170u
#define TDPD_ALIGN_NORM_IM          0x174u
#define TDPD_ENG_PA_ORDER           0x180u
#define TDPD_ENG_PA_MEMORY          0x184u
#define TDPD_SUP_MODE               0x1A0u
#define TDPD_SUP_PA_NMSE_LIMIT      0x1A4u
#define TDPD_SUP_DIVERGENCE_MARGIN  0x1A8u
#define TDPD_SUP_OBS_POWER_FLOOR    0x1ACu
#define TDPD_SUP_RETRY_INTERVAL     0x1B0u
#define TDPD_SUP_ROLLBACK_LIMIT     0x1B4u
#define TDPD_STAT_POWER_WINDOW_LOG2 0x1C0u
#define TDPD_STAT_TRIP_LEVEL        0x1C4u
#define TDPD_STAT_FFT_TAP           0x1C8u
#define TDPD_STAT_HIST_TAP          0x1CCu
#define TDPD_STAT_CARRIERS          0x1D0u
#define TDPD_STAT_CARRIER_BIN(n)    (0x1D4u + 4u * (n))

/* field masks, each field starts at bit 0 */
#define TDPD_ACT_ORDER_MASK              0xFu
#define TDPD_ACT_MEMORY_MASK             0x7u
#define TDPD_ACT_LAG_MASK                0x7u
#define TDPD_ACT_LEAD_MASK               0x7u
#define TDPD_ACT_CROSS_ORDER_MASK        0x7u
#define TDPD_ACT_GAIN_FLOOR_MASK         0x1FFFFu
#define TDPD_ACT_GAIN_STEP_MASK          0xFFFFu
#define TDPD_CFR_ENABLE_MASK             0x1u
#define TDPD_CFR_THRESHOLD_MASK          0xFFFFu
#define TDPD_CFR_GENERATORS_MASK         0xFu
#define TDPD_CLIP_ENABLE_MASK            0x1u
#define TDPD_CLIP_LEVEL_MASK             0xFFFFu
#define TDPD_CAP_LENGTH_K_MASK           0x1Fu
#define TDPD_CAP_POWER_WINDOW_LOG2_MASK  0xFu
#define TDPD_CAP_LOOP_DELAY_MASK         0x3FFFu
#define TDPD_CAP_OVERRANGE_MASK          0xFFFFu
#define TDPD_ALIGN_WINDOW_MASK           0x1FFFu
#define TDPD_ALIGN_QUALITY_MASK          0xFFFFu
#define TDPD_ALIGN_UNIQUE_RATIO_MASK     0xFFu
#define TDPD_ALIGN_MIN_CURVATURE_MASK    0xFFFFu
#define TDPD_ALIGN_NORM_MASK             0x3FFFFu
#define TDPD_ENG_PA_ORDER_MASK           0xFu
#define TDPD_ENG_PA_MEMORY_MASK          0x7u
#define TDPD_SUP_MODE_MASK               0x3u
#define TDPD_SUP_NMSE_MASK               0xFFFFu
#define TDPD_SUP_ROLLBACK_LIMIT_MASK     0xFFu
#define TDPD_STAT_POWER_WINDOW_LOG2_MASK 0xFu
#define TDPD_STAT_TAP_MASK               0x3u
#define TDPD_STAT_CARRIERS_MASK          0x7u
#define TDPD_STAT_CARRIER_BIN_MASK       0xFFFFu

/* SUP_MODE values */
#define TDPD_MODE_FROZEN          0u
#define TDPD_MODE_CHAR            1u
#define TDPD_MODE_LEARN           2u

/* ----------------------------------------------------------------------------
 * Coefficient bank window (offsets from TDPD_WIN_COEF)
 * ----------------------------------------------------------------------------
 */
#define TDPD_BANK_SLOTS           160u
#define TDPD_BANK_RE(bank, slot)  (0x1000u * (bank) + 8u * (slot))
#define TDPD_BANK_IM(bank, slot)  (0x1000u * (bank) + 8u * (slot) + 4u)
#define TDPD_BANK_CONTROL         0x8000u
#define TDPD_BANK_STATUS          0x8004u
#define TDPD_BANK_FLAGS           0x8008u

#define TDPD_COEF_MASK            0x3FFFFu

/* slot of a_kq, b_km (lagging) and c_km (leading) */
#define TDPD_SLOT_MAIN(k, q)      (13u * (q) + (k))
#define TDPD_SLOT_LAG(k, m)       (104u + 7u * ((m) - 1u) + ((k) - 1u))
#define TDPD_SLOT_LEAD(k, m)      (132u + 7u * ((m) - 1u) + ((k) - 1u))

/* BANK_CONTROL */
#define TDPD_BANK_CONTROL_COPY    (1u << 0)

/* BANK_STATUS */
#define TDPD_BANK_STATUS_ACTIVE          (1u << 0)
#define TDPD_BANK_STATUS_LAST_GOOD       (1u << 1)
#define TDPD_BANK_STATUS_VERIFIED        (1u << 2)
#define TDPD_BANK_STATUS_LEARNED_ACTIVE  (1u << 3)
#define TDPD_BANK_STATUS_BUSY            (1u << 4)
#define TDPD_BANK_STATUS_NMSE_KNOWN      (1u << 5)
#define TDPD_BANK_STATUS_LEARNED_SHADOW  (1u << 6)
#define TDPD_BANK_STATUS_NMSE_SHIFT      16u
#define TDPD_BANK_STATUS_NMSE_MASK       0xFFFF0000u
#define TDPD_BANK_NMSE_UNKNOWN           0x7FFFu

/* BANK_FLAGS, write one to clear */
#define TDPD_BANK_FLAG_ACTIVE     (1u << 0)
#define TDPD_BANK_FLAG_PROTECTED  (1u << 1)
#define TDPD_BANK_FLAG_RUNNING    (1u << 2)
#define TDPD_BANK_FLAG_WRITEBACK  (1u << 3)

/* events of the bank window */
#define TDPD_EVENT_BANK_REFUSED      0u
#define TDPD_EVENT_BANK_CHANGED      1u
#define TDPD_EVENT_BANK_ROLLED_BACK  2u
#define TDPD_EVENT_BANK_CONFIRMED    3u

/* ----------------------------------------------------------------------------
 * Supervisor window (offsets from TDPD_WIN_SUP)
 * ----------------------------------------------------------------------------
 */
#define TDPD_SUP_STATUS                0x0000u
#define TDPD_SUP_STATUS_START_REFUSED  (1u << 0)
#define TDPD_EVENT_SUP_START_REFUSED   0u

#endif /* TDPD_REGS_H */
