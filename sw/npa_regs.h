#ifndef NPA_REGS_H
#define NPA_REGS_H

#include <stdint.h>

/* CONTROL AND STATUS */
#define NPA_ID               0x000u
#define NPA_PARAM0           0x004u
#define NPA_PARAM1           0x008u
#define NPA_PARAM2           0x00Cu
#define NPA_CTRL             0x010u
#define NPA_CMD              0x014u
#define NPA_STATUS           0x018u
#define NPA_ERR              0x01Cu
#define NPA_IRQ_STATUS       0x020u
#define NPA_IRQ_ENABLE       0x024u
#define NPA_OVR_CH(w)        (0x030u + 4u * (uint32_t)(w))
#define NPA_CNT_OVERRUN      0x040u
#define NPA_CNT_TRUNC        0x044u
#define NPA_CNT_LOST         0x048u
#define NPA_CNT_GATE_DROP    0x04Cu
#define NPA_CNT_SHOTS        0x050u
#define NPA_CNT_SWEEPS       0x054u
#define NPA_CNT_SKIPPED      0x058u
#define NPA_PRF_PERIOD       0x060u
#define NPA_WDOG             0x064u
#define NPA_SWEEP_NEXT       0x080u
#define NPA_SWEEP_ACTIVE     0x084u

#define NPA_ID_VALUE         0x4E504101u

/* SHADOWED SETTINGS */
#define NPA_START_DELAY      0x100u
#define NPA_REC_LEN          0x104u
#define NPA_DECIM            0x108u
#define NPA_MODE             0x10Cu
#define NPA_DC_SHIFT         0x110u
#define NPA_NORM_SHIFT       0x114u
#define NPA_PULSE_WIDTH      0x118u
#define NPA_FIT_SPAN         0x11Cu
#define NPA_FIR_A(j)         (0x1000u + 4u * (uint32_t)(j))
#define NPA_FIR_B(j)         (0x1080u + 4u * (uint32_t)(j))
#define NPA_HILBERT(k)       (0x1100u + 4u * (uint32_t)(k))  /* k below NPA_N_H(cps) */
#define NPA_TCG_POS(j)       (0x1200u + 8u * (uint32_t)(j))
#define NPA_TCG_SLOPE(j)     (0x1204u + 8u * (uint32_t)(j))
#define NPA_GAIN_TRIM(i)     (0x1400u + 4u * (uint32_t)(i))

/* SEQUENCE TABLES AND LAW MEMORY */
#define NPA_SEQ(t, e)        (0x2000u + 0x400u * (uint32_t)(t) + 4u * (uint32_t)(e))
#define NPA_LAW_BASE(l)      (0x400000u + 0x4000u * (uint32_t)(l))
#define NPA_LAW_KNOT(l, k, i) (NPA_LAW_BASE(l) + 8u * (128u * (uint32_t)(k) + (uint32_t)(i)))
#define NPA_LAW_TXAP(l, i)   (NPA_LAW_BASE(l) + 0x2000u + 4u * (uint32_t)(i))
#define NPA_LAW_HDR(l, w)    (NPA_LAW_BASE(l) + 0x2200u + 4u * (uint32_t)(w))

/* LAW HEADER WORDS */
#define NPA_HDR_KNOT_POS(j)  (j)  /* P_2j at 15:0, P_2j+1 at 31:16 */
#define NPA_HDR_APERTURE     4
#define NPA_HDR_GROWTH       5
#define NPA_HDR_HALF_MAX     6
#define NPA_HDR_GROWTH_START 7
#define NPA_HDR_GATE_POS(g)  (8 + 2 * (g))
#define NPA_HDR_GATE_CFG(g)  (9 + 2 * (g))

/* FIELDS */
#define NPA_CTRL_TRIG_EXT    (1u << 0)
#define NPA_CTRL_SINGLE      (1u << 1)
#define NPA_CTRL_TRIG_OUT_EN (1u << 2)

#define NPA_CMD_ARM          (1u << 0)
#define NPA_CMD_DISARM       (1u << 1)
#define NPA_CMD_ABORT        (1u << 2)
#define NPA_CMD_SWAP         (1u << 3)
#define NPA_CMD_COMMIT       (1u << 4)

#define NPA_STATUS_ARMED          (1u << 0)
#define NPA_STATUS_STATE_SHIFT    1
#define NPA_STATUS_STATE_MASK     (7u << 1)
#define NPA_STATUS_SWAP_PENDING   (1u << 4)
#define NPA_STATUS_COMMIT_PENDING (1u << 5)
#define NPA_STATUS_PIPE_IDLE      (1u << 6)
#define NPA_STATUS_POS_SHIFT      16

#define NPA_ERR_STROBE       (1u << 0)
#define NPA_ERR_CLAMP        (1u << 1)
#define NPA_ERR_TX_CUT       (1u << 2)
#define NPA_ERR_SKIP_BANK    (1u << 3)
#define NPA_ERR_SKIP_SPLIT   (1u << 4)
#define NPA_ERR_ARM_REFUSED  (1u << 5)
#define NPA_ERR_WDOG         (1u << 6)
#define NPA_ERR_START_CLAMP  (1u << 7)
#define NPA_ERR_OVERRANGE    (1u << 8)

#define NPA_IRQ_SWEEP_END    (1u << 0)
#define NPA_IRQ_ERROR        (1u << 1)
#define NPA_IRQ_OVERRUN      (1u << 2)
#define NPA_IRQ_TRUNC        (1u << 3)
#define NPA_IRQ_GATE_DROP    (1u << 4)
#define NPA_IRQ_SWAP         (1u << 5)
#define NPA_IRQ_COMMIT       (1u << 6)
#define NPA_IRQ_ABORT_END    (1u << 7)

#define NPA_SWEEP(table, bank_a, bank_b, len) \
  (((uint32_t)(table) & 1u) | (((uint32_t)(bank_a) & 1u) << 1) | \
   (((uint32_t)(bank_b) & 1u) << 2) | (((uint32_t)(len) & 0x1FFu) << 16))

#define NPA_SEQ_ENTRY(tx, rx) (((uint32_t)(tx) & 0xFFu) | (((uint32_t)(rx) & 0xFFu) << 8))

#define NPA_PARAM2_R(v)      ((v) & 0xFFu)
#define NPA_PARAM2_N_H(v)    (((v) >> 8) & 0x3Fu)

#define NPA_FIT_SPAN_MASK    0x3u  /* fit through c-k, c, c+k with k = 1 << FIT_SPAN */

#define NPA_HDR_GROWTH_START_MASK 0x1FFFFu  /* signed n_g, record samples */
#define NPA_HDR_NORM              (1u << 31)

#define NPA_GROWTH_START(ng, norm) \
  (((uint32_t)(ng) & NPA_HDR_GROWTH_START_MASK) | (((uint32_t)(norm) & 1u) << 31))

#define NPA_TXAP(delay, en, apod) \
  (((uint32_t)(delay) & 0xFFFu) | (((uint32_t)(en) & 1u) << 12) | \
   (((uint32_t)(apod) & 0x3FFu) << 16))

/* FIXED NUMBERS */
/* The Hilbert length, the roll and START_MIN follow the build's CLK_PER_SAMPLE (2 to 8). */
#define NPA_N_H(cps)         ((cps) <= 3 ? 32u : (cps) <= 7 ? 16u : 8u)
#define NPA_HIL_DELAY(cps)   (2u * NPA_N_H(cps) - 1u)
#define NPA_R(cps)           (32u + NPA_HIL_DELAY(cps))
#define NPA_START_MIN(cps)   NPA_R(cps)
#define NPA_D_MIN         8
#define NPA_G             32
#define NPA_T_SETUP       64
#define NPA_T_TX          2
#define NPA_TX_WINDOW     4096
#define NPA_T_DRAIN       512
#define NPA_OUT_FIFO      2048
#define NPA_GATE_FIFO     256
#define NPA_GATE_BEATS    8

/* STREAM USER FIELD */
#define NPA_TUSER_LAW(u)   ((u) & 0xFFu)
#define NPA_TUSER_START(u) (((u) >> 8) & 1u)
#define NPA_TUSER_TRUNC(u) (((u) >> 9) & 1u)
#define NPA_TUSER_BEAM(u)  (((u) >> 10) & 7u)

#endif
