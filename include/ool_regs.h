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
#define OOL_COUNT(i)          (0x0C0u + 4u * (i))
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

/* Table sizes */
#define OOL_CP_2K_SIZE        64u
#define OOL_CP_8K_SIZE        192u
#define OOL_TPS_2K_SIZE       32u
#define OOL_TPS_8K_SIZE       96u
#define OOL_FIR_SETS          4u
#define OOL_FIR_TAPS          49u

/* Identification */
#define OOL_ID_VALUE          0x4F4F0100u

/* CTRL */
#define OOL_CTRL_GO           (1u << 0)
#define OOL_CTRL_ABORT        (1u << 1)
#define OOL_CTRL_COMMIT       (1u << 2)
#define OOL_CTRL_SLAVE        (1u << 8)
#define OOL_CTRL_CASC_EN      (1u << 9)

/* STATUS */
#define OOL_STATUS_STATE(v)          ((v) & 0x7u)
#define OOL_STATUS_CFG_ERR           (1u << 3)
#define OOL_STATUS_COMMIT_PENDING    (1u << 4)
#define OOL_STATUS_MODE_8K           (1u << 5)
#define OOL_STATUS_GUARD(v)          (((v) >> 6) & 0x3u)
#define OOL_STATUS_INTERP_CUBIC      (1u << 8)
#define OOL_STATUS_STEPS_READY       (1u << 9)
#define OOL_STATUS_MAP_READY         (1u << 10)
#define OOL_STATUS_BRANCH(v, b)      (((v) >> (16u + 2u * (b))) & 0x3u)

/* Receiver and branch states */
#define OOL_STATE_IDLE        0u
#define OOL_STATE_ACQUIRE     1u
#define OOL_STATE_TRACK       2u
#define OOL_STATE_LOCKED      3u
#define OOL_STATE_DRAIN       4u
#define OOL_BRANCH_OFF        0u
#define OOL_BRANCH_LOST       1u
#define OOL_BRANCH_RECOVERING 2u
#define OOL_BRANCH_VALID      3u

/* Guard codes */
#define OOL_GUARD_1_32        0u
#define OOL_GUARD_1_16        1u
#define OOL_GUARD_1_8         2u
#define OOL_GUARD_1_4         3u

/* FORCE */
#define OOL_FORCE_MODE_EN     (1u << 0)
#define OOL_FORCE_MODE_8K     (1u << 1)
#define OOL_FORCE_GUARD_EN    (1u << 2)
#define OOL_FORCE_GUARD(g)    (((g) & 0x3u) << 3)
#define OOL_FORCE_INTERP_EN   (1u << 5)
#define OOL_FORCE_INTERP_CUBIC (1u << 6)
#define OOL_FORCE_FIR_EN      (1u << 7)
#define OOL_FORCE_FIR(s)      (((s) & 0x3u) << 8)

/* Field builders */
#define OOL_SP_CFG_VALUE(spacing, offset) (((spacing) & 0xFFu) | (((offset) & 0xFFu) << 8))
#define OOL_LFSR_VALUE(poly, seed)        (((poly) & 0x7FFu) | (((seed) & 0x7FFu) << 16))
#define OOL_TABLE_COUNT_VALUE(cp2k, cp8k, tps2k, tps8k) \
  (((cp2k) & 0xFFu) | (((cp8k) & 0xFFu) << 8) | (((tps2k) & 0xFFu) << 16) | (((tps8k) & 0xFFu) << 24))

/* Interrupts */
#define OOL_IRQ_LOCK          (1u << 0)
#define OOL_IRQ_LOSS          (1u << 1)
#define OOL_IRQ_EXCLUDED      (1u << 2)
#define OOL_IRQ_READMITTED    (1u << 3)
#define OOL_IRQ_CASC_DROP     (1u << 4)
#define OOL_IRQ_OUT_OVERFLOW  (1u << 5)
#define OOL_IRQ_SECDED        (1u << 6)
#define OOL_IRQ_IMPULSE       (1u << 7)
#define OOL_IRQ_TPS_OVERFLOW  (1u << 8)

/* Counters */
#define OOL_COUNT_LOCK                0u
#define OOL_COUNT_LOSS                1u
#define OOL_COUNT_EXCLUDED            2u
#define OOL_COUNT_READMITTED          3u
#define OOL_COUNT_CASC_CRC            4u
#define OOL_COUNT_CASC_LATE           5u
#define OOL_COUNT_CASC_INDEX          6u
#define OOL_COUNT_CASC_INCOMPLETE     7u
#define OOL_COUNT_OUT_DROPPED         8u
#define OOL_COUNT_SECDED_CORRECTED    9u
#define OOL_COUNT_SECDED_UNCORRECTABLE 10u
#define OOL_COUNT_SAMPLE_OVERFLOW     11u
#define OOL_COUNT_SAMPLE_BREAK        12u
#define OOL_COUNT_TPS_OVERFLOW        13u
#define OOL_COUNT_OUT_OVERFLOW        14u
#define OOL_COUNT_CASC_DUPLICATE      15u

/* Lock history entry */
#define OOL_HISTORY_VALID(v)   (((v) >> 31) & 0x1u)
#define OOL_HISTORY_SYMBOL(v)  ((v) & 0xFFFFu)
#define OOL_HISTORY_EVENT(v)   (((v) >> 16) & 0xFu)
#define OOL_HISTORY_BRANCH(v)  (((v) >> 20) & 0x3u)
#define OOL_EVENT_LOCK         1u
#define OOL_EVENT_LOSS         2u
#define OOL_EVENT_EXCLUDED     3u
#define OOL_EVENT_RECOVERING   4u
#define OOL_EVENT_READMITTED   5u
#define OOL_EVENT_MODE_CHANGE  6u
#define OOL_EVENT_SAMPLE_BREAK 7u
#define OOL_EVENT_DRAIN_DONE   8u
#define OOL_EVENT_ACQ_FAIL     9u

/* TPS entry */
#define OOL_TPS_VALID(v)       (((v) >> 31) & 0x1u)
#define OOL_TPS_SYMBOL(v)      ((v) & 0xFFFFu)
#define OOL_TPS_BIT(v)         (((v) >> 16) & 0x1u)
#define OOL_TPS_MAGNITUDE(v)   (((v) >> 17) & 0x3FFFu)

#endif
