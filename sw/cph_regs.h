#ifndef CPH_REGS_H
#define CPH_REGS_H

#include <stdint.h>

/* global registers */
#define CPH_ID               0x0000u
#define CPH_CTRL             0x0004u
#define CPH_STATUS           0x0008u
#define CPH_IRQ_ENABLE       0x000Cu
#define CPH_CMD              0x0010u
#define CPH_CMD_ERR          0x0014u
#define CPH_RX_TIME_LO       0x0018u
#define CPH_RX_TIME_HI       0x001Cu
#define CPH_RING_BASE_LO     0x0020u
#define CPH_RING_BASE_HI     0x0024u
#define CPH_RING_SIZE        0x0028u
#define CPH_RING_WR          0x002Cu
#define CPH_RING_RD          0x0030u
#define CPH_COAL_THRESHOLD   0x0034u
#define CPH_COAL_TIMEOUT     0x0038u
#define CPH_DROP_DUMP        0x0040u
#define CPH_DROP_MEAS        0x0044u
#define CPH_DROP_ACQ         0x0048u
#define CPH_DROP_MARK        0x004Cu
#define CPH_OVERRUNS         0x0050u

/* TIC and PPS */
#define CPH_TIC_PERIOD       0x0080u
#define CPH_TIC_START_LO     0x0084u
#define CPH_TIC_START_HI     0x0088u
#define CPH_PPS_OFFSET       0x008Cu
#define CPH_PPS_OFFSET_FRAC  0x0090u
#define CPH_PPS_WIDTH        0x0094u
#define CPH_PPS_TICS         0x0098u
#define CPH_TIC_COUNT        0x009Cu
#define CPH_TIC_SKIPPED      0x00A0u
#define CPH_MARK_COUNT       0x00A4u
#define CPH_MARK_OVERRUN     0x00A8u

/* acquisition */
#define CPH_ACQ_CFG          0x00C0u
#define CPH_ACQ_G2           0x00C4u
#define CPH_ACQ_DOPP_START   0x00C8u
#define CPH_ACQ_DOPP_STEP    0x00CCu
#define CPH_ACQ_DOPP_COUNT   0x00D0u
#define CPH_ACQ_STATUS       0x00D4u
#define CPH_ACQ_CAP_LO       0x00D8u
#define CPH_ACQ_CAP_HI       0x00DCu
#define CPH_ACQ_CYCLES       0x00E0u

/* channel staging */
#define CPH_CH_SIG           0x0100u
#define CPH_CH_CODE0         0x0104u
#define CPH_CH_CODE1         0x0108u
#define CPH_CH_CODE2         0x010Cu
#define CPH_CH_CODE_LEN      0x0110u
#define CPH_CH_SHORT_LEN     0x0114u
#define CPH_CH_NH_DATA       0x0118u
#define CPH_CH_NH_PILOT      0x011Cu
#define CPH_CH_HALF_SPACING  0x0120u
#define CPH_CH_CARR_FCW      0x0124u
#define CPH_CH_CODE_FCW      0x0128u
#define CPH_CH_SLEW_CHIPS    0x012Cu
#define CPH_CH_SLEW_FRAC     0x0130u
#define CPH_CH_COH           0x0134u
#define CPH_LOOP_CTRL        0x0140u
#define CPH_LOOP_COEF(k)     (0x0144u + 4u * (k))
#define CPH_LOOP_COEFS       8u

/* AGC */
#define CPH_AGC_WINDOW       0x0200u
#define CPH_AGC_STATUS       0x0204u
#define CPH_AGC_HIST(band, q, bin) \
  (0x0300u + 0x80u * (band) + 0x40u * (q) + 4u * (bin))

/* channel status window */
#define CPH_CHAN_BASE        0x1000u
#define CPH_CHAN_STRIDE      0x0040u
#define CPH_CHAN_REG(ch, off) (CPH_CHAN_BASE + CPH_CHAN_STRIDE * (ch) + (off))
#define CPH_CHAN_STATE         0x00u
#define CPH_CHAN_EPOCH         0x04u
#define CPH_CHAN_APPLIED_EPOCH 0x08u
#define CPH_CHAN_REPLACED      0x0Cu
#define CPH_CHAN_START_LO      0x10u
#define CPH_CHAN_START_HI      0x14u
#define CPH_CHAN_SLEW_LEFT     0x18u
#define CPH_CHAN_LOOP_STATUS   0x1Cu
#define CPH_CHAN_CARR_FCW      0x20u
#define CPH_CHAN_CODE_FCW      0x24u
#define CPH_CHAN_LOST          0x28u

#define CPH_NUM_SLOTS        9u
#define CPH_MAX_CHANNELS     36u

/* ID */
#define CPH_ID_MAGIC         0xC9A5u
#define CPH_ID_VERSION       0x01u
#define CPH_ID_MAGIC_OF(v)   (((v) >> 16) & 0xFFFFu)
#define CPH_ID_ENGINES_OF(v) (((v) >> 12) & 0xFu)
#define CPH_ID_LOOPS         (1u << 11)
#define CPH_ID_ACQ           (1u << 10)
#define CPH_ID_L5            (1u << 9)
#define CPH_ID_L2C           (1u << 8)
#define CPH_ID_VERSION_OF(v) ((v) & 0xFFu)

#define CPH_CTRL_RING_ENABLE (1u << 0)

/* STATUS and IRQ_ENABLE */
#define CPH_ST_RECORD        (1u << 0)
#define CPH_ST_RING_ERROR    (1u << 1)
#define CPH_ST_RING_DROP     (1u << 2)
#define CPH_ST_CMD_ERROR     (1u << 3)
#define CPH_ST_OVERRUN       (1u << 4)
#define CPH_ST_TIC           (1u << 5)
#define CPH_ST_MARK          (1u << 6)
#define CPH_ST_ACQ_DONE      (1u << 7)
#define CPH_ST_AGC           (1u << 8)
#define CPH_ST_TIC_SKIP      (1u << 9)
#define CPH_ST_DUMP_LOST     (1u << 10)
#define CPH_ST_ALL           0x7FFu

/* CMD */
#define CPH_OP_OPEN          1u
#define CPH_OP_CLOSE         2u
#define CPH_OP_STEER         3u
#define CPH_OP_LOOPS         4u
#define CPH_OP_TIC           5u
#define CPH_OP_ACQ           6u
#define CPH_OP_ACQ_ABORT     7u
#define CPH_CMD_ENABLE       (1u << 16)
#define CPH_CMD_VALUE(op, ch) (((op) & 0xFu) | (((ch) & 0x3Fu) << 8))

/* CMD_ERR */
#define CPH_ERR_NONE         0u
#define CPH_ERR_OPCODE       1u
#define CPH_ERR_CHANNEL      2u
#define CPH_ERR_CLOSED       3u
#define CPH_ERR_LOOP_MODE    4u
#define CPH_ERR_BUILD        5u
#define CPH_ERR_BUSY         6u
#define CPH_ERR_ARGUMENT     7u
#define CPH_CMD_ERR_CODE(v)  ((v) & 0xFu)
#define CPH_CMD_ERR_OP(v)    (((v) >> 4) & 0xFu)
#define CPH_CMD_ERR_CHAN(v)  (((v) >> 8) & 0x3Fu)

/* CH_SIG */
#define CPH_SIG_CA           0u
#define CPH_SIG_L2C          1u
#define CPH_SIG_L5           2u
#define CPH_BAND_L1          0u
#define CPH_BAND_L2          1u
#define CPH_BAND_L5          2u
#define CPH_CH_SIG_VALUE(sig, band, rec_en) \
  (((sig) & 3u) | (((band) & 3u) << 2) | ((rec_en) ? (1u << 4) : 0u))

/* CH_COH */
#define CPH_COH_1            0u
#define CPH_COH_2            1u
#define CPH_COH_4            2u
#define CPH_COH_5            3u
#define CPH_COH_10           4u
#define CPH_COH_20           5u
#define CPH_CH_COH_VALID     (1u << 3)
#define CPH_CH_SEC_VALID     (1u << 9)
#define CPH_CH_COH_VALUE(coh, coh_valid, sec, sec_valid)           \
  (((coh) & 7u) | ((coh_valid) ? CPH_CH_COH_VALID : 0u) |         \
   (((sec) & 0x1Fu) << 4) | ((sec_valid) ? CPH_CH_SEC_VALID : 0u))

#define CPH_HALF_SPACING_MIN 0x0CCCCCCDu
#define CPH_HALF_SPACING_MAX 0x80000000u

/* ACQ_CFG and ACQ_STATUS */
#define CPH_ACQ_CFG_VALUE(band, shift, coh, ncoh, capture)                 \
  (((band) & 3u) | (((shift) & 0xFu) << 2) | (((coh) & 3u) << 6) |        \
   (((ncoh) & 7u) << 8) | ((capture) ? (1u << 11) : 0u))
#define CPH_ACQ_BUSY         (1u << 0)
#define CPH_ACQ_CAPTURING    (1u << 1)
#define CPH_ACQ_SNAPSHOT     (1u << 2)

/* channel STATE */
#define CPH_STATE_OPEN       (1u << 0)
#define CPH_STATE_LOOP_MODE  (1u << 1)
#define CPH_STATE_PENDING    (1u << 2)
#define CPH_STATE_SLEWING    (1u << 3)
#define CPH_STATE_RESTART    (1u << 4)
#define CPH_STATE_GEN_OF(v)  (((v) >> 8) & 0xFFu)

/* LOOP_STATUS, also beat 5 of a measurement record */
#define CPH_LOOP_CN0_OF(v)   ((v) & 0xFFFFu)
#define CPH_LOOP_PHASE_LOCK  (1u << 16)
#define CPH_LOOP_CODE_LOCK   (1u << 17)
#define CPH_LOOP_BIT_SYNC    (1u << 18)
#define CPH_LOOP_SEC_SYNC    (1u << 19)
#define CPH_LOOP_FLL_ON      (1u << 20)
#define CPH_LOOP_BIT_PHASE_OF(v) (((v) >> 21) & 0x1Fu)
#define CPH_LOOP_PILOT_INV   (1u << 26)

/* records */
#define CPH_RECORD_BYTES     64u
#define CPH_RECORD_BEATS     8u

#define CPH_REC_DUMP         1u
#define CPH_REC_MEAS         2u
#define CPH_REC_ACQ          3u
#define CPH_REC_MARK         4u

typedef struct {
  uint64_t beat[CPH_RECORD_BEATS];
} cph_record_t;

#define CPH_REC_TYPE(h)      ((unsigned)((h) & 0xFu))
#define CPH_REC_CHAN(h)      ((unsigned)(((h) >> 4) & 0x3Fu))
#define CPH_REC_FLAGS(h)     ((unsigned)(((h) >> 10) & 0x3Fu))
#define CPH_REC_SEQ(h)       ((unsigned)(((h) >> 16) & 0xFFFFu))
#define CPH_REC_WORD(h)      ((uint32_t)((h) >> 32))

/* dump: word = epoch count, beat 1 = rx_time, beats 2..7 = sums {Q, I} */
#define CPH_DUMP_APPLIED     (1u << 0)
#define CPH_DUMP_LOOP        (1u << 1)
#define CPH_DUMP_SLEW        (1u << 2)
#define CPH_DUMP_FIRST       (1u << 3)
#define CPH_DUMP_LOST        (1u << 4)
#define CPH_DUMP_DATA_E      2u
#define CPH_DUMP_DATA_P      3u
#define CPH_DUMP_DATA_L      4u
#define CPH_DUMP_PILOT_E     5u
#define CPH_DUMP_PILOT_P     6u
#define CPH_DUMP_PILOT_L     7u
#define CPH_SUM_I(b)         ((int32_t)(uint32_t)(b))
#define CPH_SUM_Q(b)         ((int32_t)(uint32_t)((b) >> 32))

/* measurement: word = epoch count, beat 1 = rx_time of the TIC sample */
#define CPH_MEAS_SLEWING     (1u << 0)
#define CPH_MEAS_LOOP_MODE   (1u << 1)
#define CPH_MEAS_PHASE_LOCK  (1u << 2)
#define CPH_MEAS_CODE_LOCK   (1u << 3)
#define CPH_MEAS_SYNC        (1u << 4)
#define CPH_MEAS_CHIP(b2)      ((uint32_t)(((b2) >> 32) & 0xFFFFFu))
#define CPH_MEAS_CODE_FRAC(b2) ((uint32_t)(b2))
#define CPH_MEAS_CARR_CYCLES(b3) ((int32_t)(uint32_t)((b3) >> 32))
#define CPH_MEAS_CARR_PHASE(b3)  ((uint32_t)(b3))
#define CPH_MEAS_CODE_FCW(b4)    ((uint32_t)((b4) >> 32))
#define CPH_MEAS_CARR_FCW(b4)    ((int32_t)(uint32_t)(b4))
#define CPH_MEAS_TIC_INDEX(b6)   ((uint32_t)(b6))

/* time mark: word = TIC or mark index, beat 1 = rx_time */
#define CPH_MARK_TIC           (1u << 0)
#define CPH_MARK_PPS           (1u << 1)
#define CPH_MARK_RESIDUAL(b2)  ((int32_t)(uint32_t)(b2))
#define CPH_MARK_SET_COUNT(b2) ((unsigned)(((b2) >> 32) & 0xFFu))
#define CPH_MARK_PPS_PLACED(b2) ((unsigned)(((b2) >> 40) & 1u))
#define CPH_MARK_MASK(b3)      ((b3) & 0xFFFFFFFFFull)
#define CPH_MARK_CYCLE(b2)     ((unsigned)((b2) & 0xFFu))

/* acquisition */
#define CPH_ACQ_LAST           (1u << 0)
#define CPH_ACQ_ABORTED        (1u << 1)
#define CPH_ACQ_BIN_INDEX(w)   ((w) & 0xFFFFu)
#define CPH_ACQ_BIN_TOTAL(w)   (((w) >> 16) & 0xFFFFu)
#define CPH_ACQ_CELL_BIN(b)    ((unsigned)(((b) >> 32) & 0xFFFFu))
#define CPH_ACQ_CELL_VALUE(b)  ((uint32_t)(b))
#define CPH_ACQ_BIN_FCW(b4)    ((int32_t)(uint32_t)((b4) >> 32))
#define CPH_ACQ_MEAN(b4)       ((uint32_t)(b4))
#define CPH_ACQ_G2_OF(b5)      ((unsigned)((b5) & 0x3FFu))

#endif
