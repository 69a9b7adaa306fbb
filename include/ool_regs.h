/* Oolite-DEMOD register map */

#ifndef OOL_REGS_H
#define OOL_REGS_H

#include <stdint.h>

/* Register offsets in bytes */
#define OOL_ID                0x000u
#define OOL_CTRL              0x004u
#define OOL_STATUS            0x008u
#define OOL_BRANCH_EN         0x00Cu
#define OOL_FORCE             0x010u
#define OOL_SP_CFG            0x014u
#define OOL_LFSR              0x018u
#define OOL_TABLE_COUNT       0x01Cu
#define OOL_ADC_RATE          0x020u
#define OOL_EL_RATE           0x024u
#define OOL_IF_FREQ           0x028u
#define OOL_AGC               0x02Cu
#define OOL_IMPULSE           0x030u
#define OOL_LOCK_CFG          0x034u
#define OOL_QUALITY           0x038u
#define OOL_ACQ_CFG           0x03Cu
#define OOL_WINDOW            0x040u
#define OOL_CASC_DEADLINE     0x044u
#define OOL_LOOP_CARRIER      0x048u
#define OOL_LOOP_CLOCK        0x04Cu
#define OOL_DOPPLER           0x050u
#define OOL_OUT_HWM           0x054u
#define OOL_BREAK_TIMEOUT     0x058u
#define OOL_IRQ_STATUS        0x060u
#define OOL_IRQ_ENABLE        0x064u
#define OOL_SYMBOL            0x068u
#define OOL_DETECT            0x06Cu
#define OOL_CLOCK_OFFSET      0x070u
#define OOL_DOPPLER_EST       0x078u
#define OOL_BRANCH_MER(b)     (0x080u + 0x10u * (b))
#define OOL_BRANCH_CFO(b)     (0x084u + 0x10u * (b))
#define OOL_BRANCH_AGC(b)     (0x088u + 0x10u * (b))
#define OOL_BRANCH_CLIPS(b)   (0x08Cu + 0x10u * (b))
#define OOL_HISTORY           0x100u
#define OOL_HISTORY_LEVEL     0x104u
#define OOL_TPS               0x108u
#define OOL_TPS_LEVEL         0x10Cu
#define OOL_COUNT16           0x110u
#define OOL_CP_2K(i)          (0x400u + 4u * (i))
#define OOL_CP_8K(i)          (0x500u + 4u * (i))
#define OOL_TPS_2K(i)         (0x800u + 4u * (i))
#define OOL_TPS_8K(i)         (0x880u + 4u * (i))
#define OOL_FIR(set, tap)     (0xA00u + 0x100u * (set) + 4u * (tap))

/* Counter i for i = 0 to 16. COUNT16 sits after the FIFOs, not at 0x100,
   because 0x100 is HISTORY and a read there pops an entry. */
#define OOL_COUNT_NUM         17u
#define OOL_COUNT(i)          ((i) < 16u ? 0x0C0u + 4u * (i) : OOL_COUNT16)

/* Table sizes */
#define OOL_CP_2K_SIZE        64u
#define OOL_CP_8K_SIZE        192u
#define OOL_TPS_2K_SIZE       32u
#define OOL_TPS_8K_SIZE       96u
#define OOL_FIR_SETS          4u
#define OOL_FIR_TAPS          49u

/* Field access by name, for fields narrower than 32 bits */
#define OOL_FIELD_MASK(f)     ((1u << f##_WIDTH) - 1u)
#define OOL_GET(v, f)         (((uint32_t)(v) >> f##_LSB) & OOL_FIELD_MASK(f))
#define OOL_PUT(f, x)         (((uint32_t)(x) & OOL_FIELD_MASK(f)) << f##_LSB)

/* Sign extension of a field of w bits, 1 <= w <= 32 */
#define OOL_SIGNED(x, w)      ((int32_t)((uint32_t)(x) << (32u - (w))) >> (32u - (w)))

/* ID */
#define OOL_ID_VALUE          0x4F4F0100u

/* CTRL */
#define OOL_CTRL_GO_LSB               0u
#define OOL_CTRL_GO_WIDTH             1u
#define OOL_CTRL_ABORT_LSB            1u
#define OOL_CTRL_ABORT_WIDTH          1u
#define OOL_CTRL_COMMIT_LSB           2u
#define OOL_CTRL_COMMIT_WIDTH         1u
#define OOL_CTRL_SLAVE_LSB            8u
#define OOL_CTRL_SLAVE_WIDTH          1u
#define OOL_CTRL_CASC_EN_LSB          9u
#define OOL_CTRL_CASC_EN_WIDTH        1u
#define OOL_CTRL_GO                   (1u << OOL_CTRL_GO_LSB)
#define OOL_CTRL_ABORT                (1u << OOL_CTRL_ABORT_LSB)
#define OOL_CTRL_COMMIT               (1u << OOL_CTRL_COMMIT_LSB)
#define OOL_CTRL_SLAVE                (1u << OOL_CTRL_SLAVE_LSB)
#define OOL_CTRL_CASC_EN              (1u << OOL_CTRL_CASC_EN_LSB)

/* STATUS */
#define OOL_STATUS_STATE_LSB          0u
#define OOL_STATUS_STATE_WIDTH        3u
#define OOL_STATUS_CFG_ERR_LSB        3u
#define OOL_STATUS_CFG_ERR_WIDTH      1u
#define OOL_STATUS_COMMIT_PENDING_LSB 4u
#define OOL_STATUS_COMMIT_PENDING_WIDTH 1u
#define OOL_STATUS_MODE_LSB           5u
#define OOL_STATUS_MODE_WIDTH         1u
#define OOL_STATUS_GUARD_LSB          6u
#define OOL_STATUS_GUARD_WIDTH        2u
#define OOL_STATUS_INTERP_LSB         8u
#define OOL_STATUS_INTERP_WIDTH       1u
#define OOL_STATUS_STEPS_READY_LSB    9u
#define OOL_STATUS_STEPS_READY_WIDTH  1u
#define OOL_STATUS_MAP_READY_LSB      10u
#define OOL_STATUS_MAP_READY_WIDTH    1u
#define OOL_STATUS_BRANCH_LSB(b)      (16u + 2u * (b))
#define OOL_STATUS_BRANCH_WIDTH       2u
#define OOL_STATUS_CFG_ERR            (1u << OOL_STATUS_CFG_ERR_LSB)
#define OOL_STATUS_COMMIT_PENDING     (1u << OOL_STATUS_COMMIT_PENDING_LSB)
#define OOL_STATUS_MODE               (1u << OOL_STATUS_MODE_LSB)
#define OOL_STATUS_INTERP             (1u << OOL_STATUS_INTERP_LSB)
#define OOL_STATUS_STEPS_READY        (1u << OOL_STATUS_STEPS_READY_LSB)
#define OOL_STATUS_MAP_READY          (1u << OOL_STATUS_MAP_READY_LSB)
#define OOL_STATUS_STATE(v)           OOL_GET(v, OOL_STATUS_STATE)
#define OOL_STATUS_GUARD(v)           OOL_GET(v, OOL_STATUS_GUARD)
#define OOL_STATUS_BRANCH(v, b)       (((uint32_t)(v) >> OOL_STATUS_BRANCH_LSB(b)) & 0x3u)

/* STATE values */
#define OOL_STATE_IDLE        0u
#define OOL_STATE_ACQUIRE     1u
#define OOL_STATE_TRACK       2u
#define OOL_STATE_LOCKED      3u
#define OOL_STATE_DRAIN       4u

/* Branch state values */
#define OOL_BRANCH_OFF        0u
#define OOL_BRANCH_LOST       1u
#define OOL_BRANCH_RECOVERING 2u
#define OOL_BRANCH_VALID      3u

/* MODE, GUARD and INTERP values */
#define OOL_MODE_2K           0u
#define OOL_MODE_8K           1u
#define OOL_GUARD_1_32        0u
#define OOL_GUARD_1_16        1u
#define OOL_GUARD_1_8         2u
#define OOL_GUARD_1_4         3u
#define OOL_INTERP_LINEAR     0u
#define OOL_INTERP_FOUR_PILOT 1u

/* BRANCH_EN */
#define OOL_BRANCH_EN_BIT(b)  (1u << (b))

/* FORCE */
#define OOL_FORCE_MODE_EN_LSB         0u
#define OOL_FORCE_MODE_EN_WIDTH       1u
#define OOL_FORCE_MODE_LSB            1u
#define OOL_FORCE_MODE_WIDTH          1u
#define OOL_FORCE_GUARD_EN_LSB        2u
#define OOL_FORCE_GUARD_EN_WIDTH      1u
#define OOL_FORCE_GUARD_LSB           3u
#define OOL_FORCE_GUARD_WIDTH         2u
#define OOL_FORCE_INTERP_EN_LSB       5u
#define OOL_FORCE_INTERP_EN_WIDTH     1u
#define OOL_FORCE_INTERP_LSB          6u
#define OOL_FORCE_INTERP_WIDTH        1u
#define OOL_FORCE_FIR_EN_LSB          7u
#define OOL_FORCE_FIR_EN_WIDTH        1u
#define OOL_FORCE_FIR_LSB             8u
#define OOL_FORCE_FIR_WIDTH           2u
#define OOL_FORCE_MODE_EN             (1u << OOL_FORCE_MODE_EN_LSB)
#define OOL_FORCE_GUARD_EN            (1u << OOL_FORCE_GUARD_EN_LSB)
#define OOL_FORCE_INTERP_EN           (1u << OOL_FORCE_INTERP_EN_LSB)
#define OOL_FORCE_FIR_EN              (1u << OOL_FORCE_FIR_EN_LSB)

/* SP_CFG */
#define OOL_SP_CFG_SPACING_LSB        0u
#define OOL_SP_CFG_SPACING_WIDTH      8u
#define OOL_SP_CFG_OFFSET_LSB         8u
#define OOL_SP_CFG_OFFSET_WIDTH       8u

/* LFSR */
#define OOL_LFSR_POLY_LSB             0u
#define OOL_LFSR_POLY_WIDTH           11u
#define OOL_LFSR_SEED_LSB             16u
#define OOL_LFSR_SEED_WIDTH           11u

/* TABLE_COUNT */
#define OOL_TABLE_COUNT_CP_2K_LSB     0u
#define OOL_TABLE_COUNT_CP_2K_WIDTH   8u
#define OOL_TABLE_COUNT_CP_8K_LSB     8u
#define OOL_TABLE_COUNT_CP_8K_WIDTH   8u
#define OOL_TABLE_COUNT_TPS_2K_LSB    16u
#define OOL_TABLE_COUNT_TPS_2K_WIDTH  8u
#define OOL_TABLE_COUNT_TPS_8K_LSB    24u
#define OOL_TABLE_COUNT_TPS_8K_WIDTH  8u

/* AGC */
#define OOL_AGC_TARGET_LSB            0u
#define OOL_AGC_TARGET_WIDTH          12u
#define OOL_AGC_LOSS_LSB              12u
#define OOL_AGC_LOSS_WIDTH            12u
#define OOL_AGC_DEADBAND_LSB          24u
#define OOL_AGC_DEADBAND_WIDTH        4u

/* IMPULSE */
#define OOL_IMPULSE_MULT_LSB          0u
#define OOL_IMPULSE_MULT_WIDTH        4u
#define OOL_IMPULSE_BLANK_EN_LSB      4u
#define OOL_IMPULSE_BLANK_EN_WIDTH    1u
#define OOL_IMPULSE_LEARN_LSB         8u
#define OOL_IMPULSE_LEARN_WIDTH       4u

/* LOCK_CFG */
#define OOL_LOCK_CFG_R_LSB            0u
#define OOL_LOCK_CFG_R_WIDTH          4u
#define OOL_LOCK_CFG_L_LSB            4u
#define OOL_LOCK_CFG_L_WIDTH          4u
#define OOL_LOCK_CFG_BLANK_LIMIT_LSB  8u
#define OOL_LOCK_CFG_BLANK_LIMIT_WIDTH 14u

/* QUALITY */
#define OOL_QUALITY_THR_LSB           0u
#define OOL_QUALITY_THR_WIDTH         8u
#define OOL_QUALITY_ENERGY_FLOOR_LSB  16u
#define OOL_QUALITY_ENERGY_FLOOR_WIDTH 16u

/* ACQ_CFG */
#define OOL_ACQ_CFG_INT_MARGIN_LSB    0u
#define OOL_ACQ_CFG_INT_MARGIN_WIDTH  8u

/* WINDOW */
#define OOL_WINDOW_BACKOFF_LSB        0u
#define OOL_WINDOW_BACKOFF_WIDTH      8u
#define OOL_WINDOW_PATH_FRACTION_LSB  8u
#define OOL_WINDOW_PATH_FRACTION_WIDTH 8u

/* CASC_DEADLINE */
#define OOL_CASC_DEADLINE_CYCLES_LSB  0u
#define OOL_CASC_DEADLINE_CYCLES_WIDTH 24u

/* LOOP_CARRIER and LOOP_CLOCK */
#define OOL_LOOP_CARRIER_KP_LSB       0u
#define OOL_LOOP_CARRIER_KP_WIDTH     8u
#define OOL_LOOP_CARRIER_KI_LSB       8u
#define OOL_LOOP_CARRIER_KI_WIDTH     8u
#define OOL_LOOP_CLOCK_KP_LSB         0u
#define OOL_LOOP_CLOCK_KP_WIDTH       8u
#define OOL_LOOP_CLOCK_KI_LSB         8u
#define OOL_LOOP_CLOCK_KI_WIDTH       8u

/* DOPPLER */
#define OOL_DOPPLER_TO_FOUR_PILOT_LSB 0u
#define OOL_DOPPLER_TO_FOUR_PILOT_WIDTH 8u
#define OOL_DOPPLER_TO_LINEAR_LSB     8u
#define OOL_DOPPLER_TO_LINEAR_WIDTH   8u

/* OUT_HWM and BREAK_TIMEOUT */
#define OOL_OUT_HWM_BEATS_LSB         0u
#define OOL_OUT_HWM_BEATS_WIDTH       10u
#define OOL_BREAK_TIMEOUT_CYCLES_LSB  0u
#define OOL_BREAK_TIMEOUT_CYCLES_WIDTH 24u

/* Interrupts, in IRQ_STATUS and IRQ_ENABLE */
#define OOL_IRQ_WIDTH         9u
#define OOL_IRQ_LOCK          (1u << 0)
#define OOL_IRQ_LOSS          (1u << 1)
#define OOL_IRQ_EXCLUDED      (1u << 2)
#define OOL_IRQ_READMITTED    (1u << 3)
#define OOL_IRQ_CASC_DROP     (1u << 4)
#define OOL_IRQ_OUT_OVERFLOW  (1u << 5)
#define OOL_IRQ_SECDED        (1u << 6)
#define OOL_IRQ_IMPULSE       (1u << 7)
#define OOL_IRQ_TPS_OVERFLOW  (1u << 8)

/* SYMBOL */
#define OOL_SYMBOL_INDEX_LSB          0u
#define OOL_SYMBOL_INDEX_WIDTH        16u

/* DETECT */
#define OOL_DETECT_OFFSET_LSB         0u
#define OOL_DETECT_OFFSET_WIDTH       11u
#define OOL_DETECT_PHASE_LSB          16u
#define OOL_DETECT_PHASE_WIDTH        2u
#define OOL_DETECT_OFFSET(v)          OOL_SIGNED(OOL_GET(v, OOL_DETECT_OFFSET), 11u)
#define OOL_DETECT_PHASE(v)           OOL_GET(v, OOL_DETECT_PHASE)

/* CLOCK_OFFSET and BRANCHn_CFO are signed 32-bit words */
#define OOL_CLOCK_OFFSET_VALUE(v)     ((int32_t)(uint32_t)(v))
#define OOL_BRANCH_CFO_VALUE(v)       ((int32_t)(uint32_t)(v))

/* DOPPLER_EST */
#define OOL_DOPPLER_EST_D_LSB         0u
#define OOL_DOPPLER_EST_D_WIDTH       16u

/* BRANCHn_MER, BRANCHn_AGC and BRANCHn_CLIPS */
#define OOL_BRANCH_MER_VALUE_LSB      0u
#define OOL_BRANCH_MER_VALUE_WIDTH    16u
#define OOL_BRANCH_AGC_GAIN_LSB       0u
#define OOL_BRANCH_AGC_GAIN_WIDTH     8u
#define OOL_BRANCH_AGC_POWER_LSB      16u
#define OOL_BRANCH_AGC_POWER_WIDTH    16u
#define OOL_BRANCH_CLIPS_CLIPS_LSB    0u
#define OOL_BRANCH_CLIPS_CLIPS_WIDTH  16u
#define OOL_BRANCH_CLIPS_IMPULSES_LSB 16u
#define OOL_BRANCH_CLIPS_IMPULSES_WIDTH 16u

/* Counter indices */
#define OOL_COUNT_LOCK                0u
#define OOL_COUNT_LOSS                1u
#define OOL_COUNT_EXCLUDED            2u
#define OOL_COUNT_READMITTED          3u
#define OOL_COUNT_CASC_CRC            4u
#define OOL_COUNT_CASC_LATE           5u
#define OOL_COUNT_CASC_MISINDEXED     6u
#define OOL_COUNT_CASC_INCOMPLETE     7u
#define OOL_COUNT_OUT_DROPPED         8u
#define OOL_COUNT_SECDED_CORRECTED    9u
#define OOL_COUNT_SECDED_UNCORRECTABLE 10u
#define OOL_COUNT_SAMPLE_OVERFLOW     11u
#define OOL_COUNT_SAMPLE_BREAK        12u
#define OOL_COUNT_TPS_OVERFLOW        13u
#define OOL_COUNT_OUT_OVERFLOW        14u
#define OOL_COUNT_CASC_DUPLICATE      15u
#define OOL_COUNT_CASC_TX_OVERFLOW    16u
#define OOL_COUNT_VALUE_LSB           0u
#define OOL_COUNT_VALUE_WIDTH         16u

/* HISTORY entry and level */
#define OOL_HISTORY_SYMBOL_LSB        0u
#define OOL_HISTORY_SYMBOL_WIDTH      16u
#define OOL_HISTORY_EVENT_LSB         16u
#define OOL_HISTORY_EVENT_WIDTH       4u
#define OOL_HISTORY_BRANCH_LSB        20u
#define OOL_HISTORY_BRANCH_WIDTH      2u
#define OOL_HISTORY_VALID_LSB         31u
#define OOL_HISTORY_VALID_WIDTH       1u
#define OOL_HISTORY_SYMBOL(v)         OOL_GET(v, OOL_HISTORY_SYMBOL)
#define OOL_HISTORY_EVENT(v)          OOL_GET(v, OOL_HISTORY_EVENT)
#define OOL_HISTORY_BRANCH(v)         OOL_GET(v, OOL_HISTORY_BRANCH)
#define OOL_HISTORY_VALID(v)          OOL_GET(v, OOL_HISTORY_VALID)
#define OOL_HISTORY_LEVEL_ENTRIES_LSB 0u
#define OOL_HISTORY_LEVEL_ENTRIES_WIDTH 6u

/* Lock history events */
#define OOL_EVENT_LOCK             1u
#define OOL_EVENT_LOSS             2u
#define OOL_EVENT_EXCLUDED         3u
#define OOL_EVENT_RECOVERING       4u
#define OOL_EVENT_READMITTED       5u
#define OOL_EVENT_MODE_CHANGE      6u
#define OOL_EVENT_SAMPLE_BREAK     7u
#define OOL_EVENT_DRAIN_DONE       8u
#define OOL_EVENT_ACQUISITION_FAIL 9u

/* TPS entry and level */
#define OOL_TPS_SYMBOL_LSB            0u
#define OOL_TPS_SYMBOL_WIDTH          16u
#define OOL_TPS_BIT_LSB               16u
#define OOL_TPS_BIT_WIDTH             1u
#define OOL_TPS_MAGNITUDE_LSB         17u
#define OOL_TPS_MAGNITUDE_WIDTH       14u
#define OOL_TPS_VALID_LSB             31u
#define OOL_TPS_VALID_WIDTH           1u
#define OOL_TPS_SYMBOL(v)             OOL_GET(v, OOL_TPS_SYMBOL)
#define OOL_TPS_BIT(v)                OOL_GET(v, OOL_TPS_BIT)
#define OOL_TPS_MAGNITUDE(v)          OOL_GET(v, OOL_TPS_MAGNITUDE)
#define OOL_TPS_VALID(v)              OOL_GET(v, OOL_TPS_VALID)
#define OOL_TPS_LEVEL_ENTRIES_LSB     0u
#define OOL_TPS_LEVEL_ENTRIES_WIDTH   7u

/* Table entries */
#define OOL_LIST_CARRIER_LSB          0u
#define OOL_LIST_CARRIER_WIDTH        13u
#define OOL_FIR_COEF_LSB              0u
#define OOL_FIR_COEF_WIDTH            16u
#define OOL_FIR_ONE                   16384

/* Whole-register builders */
#define OOL_SP_CFG_VALUE(spacing, offset) \
  (OOL_PUT(OOL_SP_CFG_SPACING, spacing) | OOL_PUT(OOL_SP_CFG_OFFSET, offset))
#define OOL_LFSR_VALUE(poly, seed) \
  (OOL_PUT(OOL_LFSR_POLY, poly) | OOL_PUT(OOL_LFSR_SEED, seed))
#define OOL_TABLE_COUNT_VALUE(cp2k, cp8k, tps2k, tps8k) \
  (OOL_PUT(OOL_TABLE_COUNT_CP_2K, cp2k) | OOL_PUT(OOL_TABLE_COUNT_CP_8K, cp8k) | \
   OOL_PUT(OOL_TABLE_COUNT_TPS_2K, tps2k) | OOL_PUT(OOL_TABLE_COUNT_TPS_8K, tps8k))

#endif
