/* ============================================================================
 * rbd_regs.h : Roanne-BDM register map for software
 * ============================================================================ */

#ifndef RBD_REGS_H
#define RBD_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register addresses (byte offsets)
 * ============================================================================ */

#define RBD_REG_ID                 0x0000u
#define RBD_REG_CTRL               0x0004u
#define RBD_REG_CARRIER_EN         0x0008u
#define RBD_REG_DETECT             0x000Cu
#define RBD_REG_WATCHDOG           0x0010u
#define RBD_REG_STALL              0x0014u
#define RBD_REG_DEADLINE           0x0018u
#define RBD_REG_ITER_MAX           0x001Cu
#define RBD_REG_ITER_BUDGET        0x0020u
#define RBD_REG_ITER_SHARE         0x0024u
#define RBD_REG_NORM               0x0028u
#define RBD_REG_LOOP               0x002Cu
#define RBD_REG_NOISE              0x0030u
#define RBD_REG_PLAN_CTRL          0x0040u
#define RBD_REG_PLAN_COUNT         0x0044u
#define RBD_REG_PLAN_ACTIVE_COUNT  0x0048u
#define RBD_REG_IRQ_STATUS         0x0050u
#define RBD_REG_IRQ_ENABLE         0x0054u
#define RBD_REG_STATUS_THRESH      0x0058u
#define RBD_REG_STATUS_LEVEL       0x005Cu
#define RBD_REG_STATUS_DATA0       0x0060u
#define RBD_REG_STATUS_DATA1       0x0064u
#define RBD_REG_STATUS_DATA2       0x0068u
#define RBD_REG_STATUS_DATA3       0x006Cu
#define RBD_REG_STREAM_LOST        0x0070u
#define RBD_REG_STATUS_LOST        0x0074u
#define RBD_REG_SAMPLES_DROPPED    0x0078u
#define RBD_REG_CORRECTED          0x007Cu
#define RBD_REG_ERRLOG_COUNT       0x0080u
#define RBD_REG_UNCORRECTED        0x0084u
#define RBD_REG_ERRLOG_CLEAR       0x0088u
#define RBD_REG_MEM_LOST           0x0090u
#define RBD_REG_ERRLOG_BASE        0x0100u
#define RBD_REG_STATS_BASE         0x0400u
#define RBD_PLAN_SHADOW_BASE       0x4000u
#define RBD_PLAN_ACTIVE_BASE       0x6000u

#define RBD_ID_VALUE               0x52424401u

/* Error log entry n (0 to 15), two words each */
#define RBD_REG_ERRLOG_WORD0(n)    (RBD_REG_ERRLOG_BASE + 8u * (n))
#define RBD_REG_ERRLOG_WORD1(n)    (RBD_REG_ERRLOG_BASE + 8u * (n) + 4u)
#define RBD_ERRLOG_ENTRIES         16u

/* Outcome counter of a carrier, outcome codes 0 to 5 */
#define RBD_REG_STATS(carrier, outcome) \
  (RBD_REG_STATS_BASE + 32u * (carrier) + 4u * (outcome))

/* Plan entry word, entry 0 to 511 and word 0 to 3 */
#define RBD_PLAN_SHADOW(entry, word) (RBD_PLAN_SHADOW_BASE + 16u * (entry) + 4u * (word))
#define RBD_PLAN_ACTIVE(entry, word) (RBD_PLAN_ACTIVE_BASE + 16u * (entry) + 4u * (word))
#define RBD_PLAN_ENTRIES           512u

/* ============================================================================
 * Plan entry words
 * ============================================================================ */

#define RBD_PE0_SLOT_SHIFT         0u
#define RBD_PE0_SLOT_MASK          0x0000FFFFu
#define RBD_PE0_OFFSET_SHIFT       16u
#define RBD_PE0_OFFSET_MASK        0x0FFF0000u
#define RBD_PE0_CARRIER_SHIFT      28u
#define RBD_PE0_CARRIER_MASK       0xF0000000u
#define RBD_PE1_DLEN_SHIFT         0u
#define RBD_PE1_DLEN_MASK          0x00000FFFu
#define RBD_PE1_MOD_SHIFT          12u
#define RBD_PE1_MOD_MASK           0x00003000u
#define RBD_PE1_RATE_SHIFT         14u
#define RBD_PE1_RATE_MASK          0x0003C000u
#define RBD_PE1_BYTES_SHIFT        18u
#define RBD_PE1_BYTES_MASK         0x03FC0000u
#define RBD_PE2_TERMINAL_SHIFT     0u
#define RBD_PE2_TERMINAL_MASK      0x0000FFFFu
#define RBD_PE2_AMP_SHIFT          16u
#define RBD_PE2_AMP_MASK           0xFFFF0000u  /* UQ12.4 */

#define RBD_MOD_QPSK               0u
#define RBD_MOD_8PSK               1u
#define RBD_MOD_16APSK             2u

/* ============================================================================
 * Control fields
 * ============================================================================ */

#define RBD_CTRL_ENABLE            (1u << 0)
#define RBD_CTRL_SCRUB             (1u << 1)

#define RBD_CARRIER_EN_MASK        0x0000FFFFu
#define RBD_DETECT_MASK            0x000000FFu  /* UQ4.4 */
#define RBD_WATCHDOG_MASK          0x00007FFFu
#define RBD_WATCHDOG_MAX           19500u
#define RBD_STALL_MASK             0x0000FFFFu
#define RBD_STALL_FLOOR            32u  /* 1 to 31 act as this */
#define RBD_DEADLINE_MASK          0x0000FFFFu
#define RBD_ITER_MAX_MASK          0x0000003Fu
#define RBD_ITER_BUDGET_MASK       0x000FFFFFu
#define RBD_ITER_SHARE_MASK        0x0000FFFFu
#define RBD_NORM_MASK              0x00000007u  /* eighths */
#define RBD_NOISE_MASK             0x000000FFu

#define RBD_LOOP_KP_SHIFT          0u
#define RBD_LOOP_KP_MASK           0x0000000Fu
#define RBD_LOOP_KI_SHIFT          4u
#define RBD_LOOP_KI_MASK           0x000000F0u

/* ============================================================================
 * Plan control
 * ============================================================================ */

#define RBD_PLAN_SWAP              (1u << 0)  /* write 1 to request, reads as pending */
#define RBD_PLAN_PENDING           (1u << 1)
#define RBD_PLAN_FLUSHING          (1u << 2)
#define RBD_PLAN_BANK              (1u << 3)
#define RBD_PLAN_COUNT_MASK        0x000003FFu

/* ============================================================================
 * Interrupts
 * ============================================================================ */

#define RBD_IRQ_STATUS_THRESH      (1u << 0)
#define RBD_IRQ_STATUS_OVERFLOW    (1u << 1)
#define RBD_IRQ_ERRLOG             (1u << 2)
#define RBD_IRQ_UNCORRECTABLE      (1u << 3)
#define RBD_IRQ_SWAP_DONE          (1u << 4)
#define RBD_IRQ_INPUT_ERROR        (1u << 5)
#define RBD_IRQ_ALL                0x0000003Fu

#define RBD_STATUS_THRESH_MASK     0x0000007Fu
#define RBD_STATUS_THRESH_MAX      64u
#define RBD_STATUS_LEVEL_MASK      0x0000007Fu

/* ============================================================================
 * Error log
 * ============================================================================ */

#define RBD_ERRLOG_HELD_SHIFT      0u
#define RBD_ERRLOG_HELD_MASK       0x0000001Fu
#define RBD_ERRLOG_MISSED_SHIFT    16u
#define RBD_ERRLOG_MISSED_MASK     0xFFFF0000u
#define RBD_ERRLOG_CLEAR           (1u << 0)  /* write 1 to empty the log, reads as zero */

#define RBD_ELW0_ADDRESS_SHIFT     0u
#define RBD_ELW0_ADDRESS_MASK      0x0000FFFFu
#define RBD_ELW0_SYNDROME_SHIFT    16u
#define RBD_ELW0_SYNDROME_MASK     0x00FF0000u
#define RBD_ELW0_MEM_SHIFT         24u
#define RBD_ELW0_MEM_MASK          0x07000000u
#define RBD_ELW0_UNCORRECTABLE     (1u << 27)
#define RBD_ELW1_CTX_SHIFT         0u
#define RBD_ELW1_CTX_MASK          0x0000003Fu
#define RBD_ELW1_GEN_SHIFT         8u
#define RBD_ELW1_GEN_MASK          0x00000F00u

#define RBD_MEM_PLAN               0u
#define RBD_MEM_RING               1u
#define RBD_MEM_SYMBUF             2u
#define RBD_MEM_LLR                3u
#define RBD_MEM_DECODER            4u
#define RBD_MEM_DETECT             5u
#define RBD_MEM_STATE              6u

/* State RAM events: unit in address bits 15:13, context in bits 5:0 */
#define RBD_STATE_UNIT_SHIFT       13u
#define RBD_STATE_UNIT_MASK        0x0000E000u
#define RBD_STATE_TIMING           0u
#define RBD_STATE_TRACK_MEASURE    1u
#define RBD_STATE_TRACK_EMIT       2u
#define RBD_STATE_DEMAPPER         3u
#define RBD_STATE_JOB_QUEUE        4u
#define RBD_STATE_REPORT           5u
#define RBD_STATE_CONTEXT          6u

/* ============================================================================
 * Status FIFO report, words 0 to 3 (reading word 3 pops the entry)
 * ============================================================================ */

#define RBD_RW0_SLOT_SHIFT         0u
#define RBD_RW0_SLOT_MASK          0x0000FFFFu
#define RBD_RW0_TERMINAL_SHIFT     16u
#define RBD_RW0_TERMINAL_MASK      0xFFFF0000u

#define RBD_RW1_CARRIER_SHIFT      0u
#define RBD_RW1_CARRIER_MASK       0x0000000Fu
#define RBD_RW1_ENTRY_SHIFT        4u
#define RBD_RW1_ENTRY_MASK         0x00001FF0u
#define RBD_RW1_OUTCOME_SHIFT      13u
#define RBD_RW1_OUTCOME_MASK       0x0000E000u
#define RBD_RW1_REASON_SHIFT       16u
#define RBD_RW1_REASON_MASK        0x001F0000u
#define RBD_RW1_ITER_SHIFT         21u
#define RBD_RW1_ITER_MASK          0x07E00000u
#define RBD_RW1_SLIPS_SHIFT        27u
#define RBD_RW1_SLIPS_MASK         0xF8000000u

/* Signed 16-bit fields: Es/N0 and power in dB Q8.8, frequency in turns per
 * symbol Q0.16, timing in samples from the nominal start Q8.8 */
#define RBD_RW2_ESN0_SHIFT         0u
#define RBD_RW2_FREQ_SHIFT         16u
#define RBD_RW3_TIMING_SHIFT       0u
#define RBD_RW3_POWER_SHIFT        16u
#define RBD_RW_HALF_MASK           0x0000FFFFu

/* Word 2 of a report with reason plan ECC, which has no measurements: bit w
 * of the unknown field is set when plan word w was uncorrectable */
#define RBD_RW2_UNKNOWN_SHIFT      0u
#define RBD_RW2_UNKNOWN_MASK       0x0000000Fu
#define RBD_RW2_BANK               (1u << 4)

/* ============================================================================
 * Output stream status word (64 bits, tuser set)
 * ============================================================================ */

#define RBD_SW_SLOT_SHIFT          0u
#define RBD_SW_SLOT_MASK           0x000000000000FFFFull
#define RBD_SW_TERMINAL_SHIFT      16u
#define RBD_SW_TERMINAL_MASK       0x00000000FFFF0000ull
#define RBD_SW_CARRIER_SHIFT       32u
#define RBD_SW_CARRIER_MASK        0x0000000F00000000ull
#define RBD_SW_OUTCOME_SHIFT       36u
#define RBD_SW_OUTCOME_MASK        0x0000007000000000ull
#define RBD_SW_REASON_SHIFT        39u
#define RBD_SW_REASON_MASK         0x00000F8000000000ull
#define RBD_SW_ITER_SHIFT          44u
#define RBD_SW_ITER_MASK           0x0003F00000000000ull
#define RBD_SW_BYTES_SHIFT         50u
#define RBD_SW_BYTES_MASK          0x03FC000000000000ull
#define RBD_SW_UNKNOWN_SHIFT       58u
#define RBD_SW_UNKNOWN_MASK        0x3C00000000000000ull

/* ============================================================================
 * Outcome and reason codes
 * ============================================================================ */

enum rbd_outcome {
  RBD_OUT_DECODED       = 0,
  RBD_OUT_CRC_FAIL      = 1,
  RBD_OUT_NOT_CONVERGED = 2,
  RBD_OUT_NO_BURST      = 3,
  RBD_OUT_LATE          = 4,
  RBD_OUT_MEM_ERROR     = 5
};

enum rbd_reason {
  RBD_RSN_NONE           = 0,
  RBD_RSN_ITER_MAX       = 1,
  RBD_RSN_ITER_BUDGET    = 2,
  RBD_RSN_ITER_DEADLINE  = 3,
  RBD_RSN_DETECT         = 4,
  RBD_RSN_NO_CONTEXT     = 5,
  RBD_RSN_RING_OVERRUN   = 6,
  RBD_RSN_INPUT_STALL    = 7,
  RBD_RSN_QUEUE_DEADLINE = 8,
  RBD_RSN_WATCHDOG       = 9,
  RBD_RSN_SLOT_MISSED    = 10,
  RBD_RSN_SF_ENDED       = 11,
  RBD_RSN_PLAN_ECC       = 12,
  RBD_RSN_PLAN_RANGE     = 13,
  RBD_RSN_PLAN_CARRIER   = 14,
  RBD_RSN_PLAN_LENGTH    = 15,
  RBD_RSN_PLAN_RATE      = 16,
  RBD_RSN_PLAN_OVERLAP   = 17,
  RBD_RSN_RING_ECC       = 18,
  RBD_RSN_SYMBUF_ECC     = 19,
  RBD_RSN_LLR_ECC        = 20,
  RBD_RSN_DECODER_ECC    = 21,
  RBD_RSN_STATE_ECC      = 22
};

static inline uint32_t rbd_field(uint32_t value, uint32_t mask, uint32_t shift)
{
  return (value & mask) >> shift;
}

#endif /* RBD_REGS_H */
