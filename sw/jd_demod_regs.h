/* Jayapura-DEMOD register map */
#ifndef JD_DEMOD_REGS_H
#define JD_DEMOD_REGS_H

/* Global registers */
#define JD_DEMOD_ID                   0x000u
#define JD_DEMOD_CAPABILITY           0x004u
#define JD_DEMOD_IRQ_STATUS           0x010u
#define JD_DEMOD_IRQ_ENABLE           0x014u
#define JD_DEMOD_IRQ_CHANNEL_LO       0x018u
#define JD_DEMOD_IRQ_CHANNEL_HI       0x01Cu
#define JD_DEMOD_DISCARD_COUNT        0x020u
#define JD_DEMOD_INPUT_COUNT          0x024u
#define JD_DEMOD_OUTPUT_COUNT         0x028u
#define JD_DEMOD_CORRECTION_COUNT(channel) (0x100u + 4u * (unsigned)(channel))
#define JD_DEMOD_IQ_COEFF(channel)    (0x2000u + 4u * (unsigned)(channel))

/* ID: 0x4A44 and register map version 3, which adds the corrector fields of
 * CFG_MODE, IQ_COEFF and EVENT bit 7 */
#define JD_DEMOD_ID_VALUE             0x4A440300u
#define JD_DEMOD_ID_VERSION(v)        (((v) >> 8) & 0xFFu)
#define JD_DEMOD_CAPABILITY_CHANNELS(v)     ((v) & 0xFFu)
#define JD_DEMOD_CAPABILITY_LOOP_DELAY(v)   (((v) >> 8) & 0xFFu)
#define JD_DEMOD_CAPABILITY_HOLD_DEPTH(v)   (((v) >> 16) & 0xFFFFu)
#define JD_DEMOD_IRQ_STATUS_PENDING   (1u << 0)
#define JD_DEMOD_IRQ_ENABLE_ON        (1u << 0)

/* Channel blocks */
#define JD_DEMOD_CHANNELS             64u
#define JD_DEMOD_CHANNEL_BASE         0x1000u
#define JD_DEMOD_CHANNEL_STRIDE       0x40u
#define JD_DEMOD_CHANNEL(channel, offset) \
  (JD_DEMOD_CHANNEL_BASE + JD_DEMOD_CHANNEL_STRIDE * (unsigned)(channel) + (offset))

#define JD_DEMOD_CTRL                 0x00u
#define JD_DEMOD_CFG_MODE             0x04u
#define JD_DEMOD_CFG_PHASE_LOOP       0x08u
#define JD_DEMOD_CFG_TIMING_LOOP      0x0Cu
#define JD_DEMOD_CFG_GAIN             0x10u
#define JD_DEMOD_SCURVE_SUM           0x14u
#define JD_DEMOD_SCURVE_COUNT         0x18u
#define JD_DEMOD_CLASS_COUNT          0x1Cu
#define JD_DEMOD_STATUS               0x20u
#define JD_DEMOD_SNR                  0x24u
#define JD_DEMOD_FREQ                 0x28u
#define JD_DEMOD_GAIN                 0x2Cu
#define JD_DEMOD_SYMBOL_COUNT         0x30u
#define JD_DEMOD_LOCK_COUNT           0x34u
#define JD_DEMOD_EVENT                0x38u
#define JD_DEMOD_EVENT_MASK           0x3Cu

/* CTRL */
#define JD_DEMOD_CTRL_ENABLE          (1u << 0)
#define JD_DEMOD_CTRL_LOOP_HOLD       (1u << 1)
#define JD_DEMOD_CTRL_COMMIT          (1u << 8)
#define JD_DEMOD_CTRL_RESTART         (1u << 9)
#define JD_DEMOD_CTRL_DRAIN           (1u << 10)

/* CFG_MODE */
#define JD_DEMOD_MODE_CONSTELLATION_SHIFT   0u
#define JD_DEMOD_MODE_CONSTELLATION_MASK    (0x7u << 0)
/* e2, e4 and e5 report 1/8 of their output, and a blind channel tracks with
 * e3 instead of them */
#define JD_DEMOD_MODE_DETECTOR_SHIFT        4u
#define JD_DEMOD_MODE_DETECTOR_MASK         (0x7u << 4)
#define JD_DEMOD_MODE_HIERARCHICAL          (1u << 8)
#define JD_DEMOD_MODE_MISS_LIMIT_SHIFT      9u
#define JD_DEMOD_MODE_MISS_LIMIT_MASK       (0x7u << 9)
#define JD_DEMOD_MODE_FREQ_BLOCKS_SHIFT     12u
#define JD_DEMOD_MODE_FREQ_BLOCKS_MASK      (0x3u << 12)
#define JD_DEMOD_MODE_GAIN_FREEZE           (1u << 16)
/* I/Q corrector, adaptation gain 2^-(2 + rate) */
#define JD_DEMOD_MODE_IQ_ENABLE             (1u << 20)
#define JD_DEMOD_MODE_IQ_HOLD               (1u << 21)
#define JD_DEMOD_MODE_IQ_RATE_SHIFT         22u
#define JD_DEMOD_MODE_IQ_RATE_MASK          (0x3u << 22)

#define JD_DEMOD_CONSTELLATION_BLIND  0u
#define JD_DEMOD_CONSTELLATION_QPSK   1u
#define JD_DEMOD_CONSTELLATION_8PSK   2u
#define JD_DEMOD_CONSTELLATION_16QAM  3u
#define JD_DEMOD_CONSTELLATION_64QAM  4u

/* Loop gain byte: mantissa times 2^-exponent */
#define JD_DEMOD_LOOP_ALPHA_SHIFT     0u
#define JD_DEMOD_LOOP_BETA_SHIFT      8u
#define JD_DEMOD_LOOP_GAIN(mantissa, exponent) \
  ((((unsigned)(mantissa) & 0x7u) << 5) | ((unsigned)(exponent) & 0x1Fu))

/* CFG_GAIN */
#define JD_DEMOD_GAIN_INITIAL_MASK    0x0000FFFFu
#define JD_DEMOD_GAIN_TARGET_SHIFT    16u
#define JD_DEMOD_GAIN_TARGET_MASK     (0xFFu << 16)
#define JD_DEMOD_GAIN_BLOCK_SHIFT     24u
#define JD_DEMOD_GAIN_BLOCK_MASK      (0x7u << 24)

/* STATUS */
#define JD_DEMOD_STATUS_ENABLED       (1u << 0)
#define JD_DEMOD_STATUS_FRAME_LOCK    (1u << 1)
#define JD_DEMOD_STATUS_PHASE_LOCK    (1u << 2)
#define JD_DEMOD_STATUS_CONSTELLATION_SHIFT 3u
#define JD_DEMOD_STATUS_CONSTELLATION_MASK  (0x3u << 3)
#define JD_DEMOD_STATUS_ROTATION_SHIFT      5u
#define JD_DEMOD_STATUS_ROTATION_MASK       (0x7u << 5)
#define JD_DEMOD_STATUS_COMMIT_PENDING      (1u << 8)
#define JD_DEMOD_STATUS_RESTART_BUSY        (1u << 9)
#define JD_DEMOD_STATUS_DRAIN_BUSY          (1u << 10)
#define JD_DEMOD_STATUS_HOLD_FILLED         (1u << 11)
#define JD_DEMOD_STATUS_CLASSIFIED_SHIFT    12u
#define JD_DEMOD_STATUS_CLASSIFIED_MASK     (0x3u << 12)
#define JD_DEMOD_STATUS_WINNER_FOUND        (1u << 14)

/* SNR, CLASS_COUNT, LOCK_COUNT and CORRECTION_COUNT */
#define JD_DEMOD_SNR_NOISE_MASK       0x0000FFFFu
#define JD_DEMOD_SNR_LLR_SCALE_SHIFT  16u
#define JD_DEMOD_LOCK_SLIPS_MASK      0x0000FFFFu
#define JD_DEMOD_LOCK_LOSSES_SHIFT    16u
#define JD_DEMOD_CLASS_CHANGES_MASK   0x0000FFFFu
#define JD_DEMOD_CLASS_AMBIGUOUS_SHIFT 16u
#define JD_DEMOD_CORRECTIONS_MASK     0x0000FFFFu

/* IQ_COEFF: real part in [15:0], imaginary part in [31:16], each a signed
 * 16-bit value in units of 2^-14 */
#define JD_DEMOD_IQ_COEFF_FRAC_BITS   14u
#define JD_DEMOD_IQ_COEFF_HALF(h) \
  ((int)((unsigned)(h) & 0xFFFFu) - (int)(((unsigned)(h) & 0x8000u) << 1))
#define JD_DEMOD_IQ_COEFF_REAL(v)     JD_DEMOD_IQ_COEFF_HALF(v)
#define JD_DEMOD_IQ_COEFF_IMAG(v)     JD_DEMOD_IQ_COEFF_HALF((unsigned)(v) >> 16)

/* EVENT and EVENT_MASK */
#define JD_DEMOD_EVENT_FRAME_LOCK_ACQUIRED  (1u << 0)
#define JD_DEMOD_EVENT_FRAME_LOCK_LOST      (1u << 1)
#define JD_DEMOD_EVENT_PHASE_LOCK_LOST      (1u << 2)
#define JD_DEMOD_EVENT_SLIP                 (1u << 3)
#define JD_DEMOD_EVENT_CONSTELLATION_CHANGE (1u << 4)
#define JD_DEMOD_EVENT_AMBIGUITY            (1u << 5)
#define JD_DEMOD_EVENT_FALSE_LOCK_CORRECTION (1u << 6)
#define JD_DEMOD_EVENT_IQ_CLAMP             (1u << 7)
#define JD_DEMOD_EVENT_ALL                  0xFFu

/* Reset values */
#define JD_DEMOD_CAPABILITY_RESET     0x008F0340u
#define JD_DEMOD_CFG_MODE_RESET       0x00000621u
#define JD_DEMOD_CFG_PHASE_LOOP_RESET 0x00002E26u
#define JD_DEMOD_CFG_TIMING_LOOP_RESET 0x00003027u
#define JD_DEMOD_CFG_GAIN_RESET       0x02001000u

#endif
