#ifndef CPH_AJ_REGS_H
#define CPH_AJ_REGS_H

#include <stdint.h>

/* global registers */
#define CPH_AJ_ID                   0x000u
#define CPH_AJ_STATUS               0x004u
#define CPH_AJ_IRQ_ENABLE           0x008u
#define CPH_AJ_COMMIT               0x00Cu
#define CPH_AJ_STATS_WINDOW         0x010u
#define CPH_AJ_BLANK_FRAC_THRESHOLD 0x014u
#define CPH_AJ_OUT_INDEX_LO         0x018u
#define CPH_AJ_OUT_INDEX_HI         0x01Cu
#define CPH_AJ_STATS_SEQ            0x020u
#define CPH_AJ_STATS_INDEX_LO       0x024u
#define CPH_AJ_STATS_INDEX_HI       0x028u

#define CPH_AJ_NUM_BANDS            3u
#define CPH_AJ_NUM_SECTIONS         3u
#define CPH_AJ_NUM_NOTCHES          9u
#define CPH_AJ_BAND_L1              0u
#define CPH_AJ_BAND_L2              1u
#define CPH_AJ_BAND_L5              2u
#define CPH_AJ_LATENCY              15u

/* band configuration, staged */
#define CPH_AJ_BAND_BASE            0x100u
#define CPH_AJ_BAND_STRIDE          0x040u
#define CPH_AJ_BAND_REG(band, off)  (CPH_AJ_BAND_BASE + CPH_AJ_BAND_STRIDE * (band) + (off))
#define CPH_AJ_CTRL                 0x00u
#define CPH_AJ_DC                   0x04u
#define CPH_AJ_BLANK_THRESHOLD      0x08u
#define CPH_AJ_BLANK_EXTEND         0x0Cu
#define CPH_AJ_NOTCH                0x10u
#define CPH_AJ_NOTCH_DWELL          0x14u
#define CPH_AJ_GAIN                 0x18u
#define CPH_AJ_GAIN_LOOP            0x1Cu
#define CPH_AJ_STATE                0x20u

/* latched statistics of a band */
#define CPH_AJ_STATS_BASE           0x200u
#define CPH_AJ_STATS_REG(band, off) (CPH_AJ_STATS_BASE + CPH_AJ_BAND_STRIDE * (band) + (off))
#define CPH_AJ_IN_POWER             0x00u
#define CPH_AJ_CLIPPED              0x04u
#define CPH_AJ_BLANKED              0x08u
#define CPH_AJ_PULSES               0x0Cu
#define CPH_AJ_NOTCH_POWER          0x10u
#define CPH_AJ_OUT_POWER            0x14u
#define CPH_AJ_GAIN_STATE           0x18u
#define CPH_AJ_Z0_I(k)              (0x1Cu + 8u * (k))
#define CPH_AJ_Z0_Q(k)              (0x20u + 8u * (k))

/* section events, section = 3 * band + k */
#define CPH_AJ_EVENT_BASE           0x300u
#define CPH_AJ_EVENT_STRIDE         0x020u
#define CPH_AJ_EVENT_REG(sec, off)  (CPH_AJ_EVENT_BASE + CPH_AJ_EVENT_STRIDE * (sec) + (off))
#define CPH_AJ_SECTION(band, k)     (CPH_AJ_NUM_SECTIONS * (band) + (k))
#define CPH_AJ_EVENT                0x00u
#define CPH_AJ_EVENT_Z0_I           0x04u
#define CPH_AJ_EVENT_Z0_Q           0x08u
#define CPH_AJ_EVENT_INDEX_LO       0x0Cu
#define CPH_AJ_EVENT_INDEX_HI       0x10u

/* ID */
#define CPH_AJ_ID_MAGIC             0xC9A7u
#define CPH_AJ_ID_VERSION           0x01u
#define CPH_AJ_ID_RESET             0xC9A7010Fu
#define CPH_AJ_ID_MAGIC_OF(v)       (((v) >> 16) & 0xFFFFu)
#define CPH_AJ_ID_VERSION_OF(v)     (((v) >> 8) & 0xFFu)
#define CPH_AJ_ID_LATENCY_OF(v)     ((v) & 0xFFu)

/* STATUS and IRQ_ENABLE, sticky, write one to clear */
#define CPH_AJ_ST_STATS_READY       (1u << 0)
#define CPH_AJ_ST_ENGAGE            (1u << 1)
#define CPH_AJ_ST_RELEASE           (1u << 2)
#define CPH_AJ_ST_BLANK_FRAC        (1u << 3)
#define CPH_AJ_ST_OVERRUN           (1u << 4)
#define CPH_AJ_ST_CONTINUOUS        (1u << 5)
#define CPH_AJ_ST_ALL               0x3Fu
#define CPH_AJ_STATUS_RESET         0x00000000u
#define CPH_AJ_IRQ_ENABLE_RESET     0x00000000u

/* COMMIT, write only */
#define CPH_AJ_COMMIT_BAND(band)    (1u << (band))
#define CPH_AJ_COMMIT_ALL           0x7u
#define CPH_AJ_COMMIT_LOAD_GAIN     (1u << 4)

/* STATS_WINDOW: 2^w frames, used clamped to 8..24 */
#define CPH_AJ_STATS_WINDOW_RESET   16u
#define CPH_AJ_STATS_WINDOW_MIN     8u
#define CPH_AJ_STATS_WINDOW_MAX     24u
#define CPH_AJ_BLANK_FRAC_THRESHOLD_RESET 0xFFFFFFFFu

/* CTRL */
#define CPH_AJ_CTRL_DC              (1u << 0)
#define CPH_AJ_CTRL_BLANK           (1u << 1)
#define CPH_AJ_CTRL_FIXED           (1u << 2)
#define CPH_AJ_CTRL_CLIP_BLANK      (1u << 3)
#define CPH_AJ_CTRL_NOTCH(k)        (1u << (4 + (k)))
#define CPH_AJ_CTRL_NOTCH_ALL       (0x7u << 4)
#define CPH_AJ_CTRL_GAIN_LOOP       (1u << 7)
#define CPH_AJ_CTRL_RESET           0xFBu

/* DC: dc_shift, used clamped to 8..24 */
#define CPH_AJ_DC_SHIFT_OF(v)       ((v) & 0x1Fu)
#define CPH_AJ_DC_RESET             16u

/* BLANK_THRESHOLD */
#define CPH_AJ_FACTOR_OF(v)         ((v) & 0xFFu)
#define CPH_AJ_FIXED_THRESHOLD_OF(v) (((v) >> 8) & 0xFFFu)
#define CPH_AJ_FLOOR_SHIFT_OF(v)    (((v) >> 24) & 0xFu)
#define CPH_AJ_BLANK_THRESHOLD_VALUE(factor, fixed, floor_shift) \
  (((factor) & 0xFFu) | (((fixed) & 0xFFFu) << 8) | (((floor_shift) & 0xFu) << 24))
#define CPH_AJ_BLANK_THRESHOLD_RESET CPH_AJ_BLANK_THRESHOLD_VALUE(0x38u, 2000u, 8u)

/* BLANK_EXTEND: pre used clamped to 0..8, max_run to 2..65535 */
#define CPH_AJ_PRE_OF(v)            ((v) & 0xFu)
#define CPH_AJ_POST_OF(v)           (((v) >> 8) & 0xFFu)
#define CPH_AJ_MAX_RUN_OF(v)        (((v) >> 16) & 0xFFFFu)
#define CPH_AJ_BLANK_EXTEND_VALUE(pre, post, max_run) \
  (((pre) & 0xFu) | (((post) & 0xFFu) << 8) | (((max_run) & 0xFFFFu) << 16))
#define CPH_AJ_BLANK_EXTEND_RESET   CPH_AJ_BLANK_EXTEND_VALUE(8u, 40u, 1024u)

/* NOTCH: m used clamped to 1..12, mu_shift to 1..15 */
#define CPH_AJ_POLE_SHIFT_OF(v)     ((v) & 0xFu)
#define CPH_AJ_MU_SHIFT_OF(v)       (((v) >> 8) & 0xFu)
#define CPH_AJ_POW_SHIFT_OF(v)      (((v) >> 12) & 0xFu)
#define CPH_AJ_ENGAGE_RATIO_OF(v)   (((v) >> 16) & 0xFFu)
#define CPH_AJ_RELEASE_RATIO_OF(v)  (((v) >> 24) & 0xFFu)
#define CPH_AJ_NOTCH_VALUE(m, mu_shift, pow_shift, engage, release)                  \
  (((m) & 0xFu) | (((mu_shift) & 0xFu) << 8) | (((pow_shift) & 0xFu) << 12) |       \
   (((engage) & 0xFFu) << 16) | (((release) & 0xFFu) << 24))
#define CPH_AJ_NOTCH_RESET          CPH_AJ_NOTCH_VALUE(6u, 10u, 10u, 0x30u, 0x20u)

/* NOTCH_DWELL */
#define CPH_AJ_MIN_DWELL_OF(v)      ((v) & 0xFFFFu)
#define CPH_AJ_NOTCH_DWELL_RESET    4096u

/* GAIN */
#define CPH_AJ_GAIN_CODE_OF(v)      ((v) & 0xFFu)
#define CPH_AJ_GAIN_RESET           160u

/* GAIN_LOOP: gw used clamped to 7..15 */
#define CPH_AJ_GAIN_WINDOW_OF(v)    ((v) & 0xFu)
#define CPH_AJ_MAG_THRESHOLD_OF(v)  (((v) >> 4) & 0x7u)
#define CPH_AJ_TARGET_OF(v)         (((v) >> 8) & 0xFFu)
#define CPH_AJ_GAIN_LOOP_VALUE(gw, mag_threshold, target) \
  (((gw) & 0xFu) | (((mag_threshold) & 0x7u) << 4) | (((target) & 0xFFu) << 8))
#define CPH_AJ_GAIN_LOOP_RESET      CPH_AJ_GAIN_LOOP_VALUE(10u, 4u, 41u)

/* STATE, live */
#define CPH_AJ_STATE_ENGAGED_OF(v)  ((v) & 0x7u)
#define CPH_AJ_STATE_GAIN_OF(v)     (((v) >> 8) & 0xFFu)

/* GAIN_STATE, at the end of the window */
#define CPH_AJ_GAIN_STATE_GAIN_OF(v)    ((v) & 0xFFu)
#define CPH_AJ_GAIN_STATE_ENGAGED_OF(v) (((v) >> 8) & 0x7u)

/* EVENT */
#define CPH_AJ_EVENT_ENGAGED        (1u << 0)
#define CPH_AJ_EVENT_LAST_ENGAGE    (1u << 1)
#define CPH_AJ_EVENT_COUNT_OF(v)    (((v) >> 8) & 0xFFu)

/* z0 words are 26-bit two's complement with 24 fractional bits, sign-extended */
#define CPH_AJ_Z0_FRAC_BITS         24u

#endif
