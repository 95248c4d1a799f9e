#ifndef NPA_TFM_REGS_H
#define NPA_TFM_REGS_H

#include <stdint.h>

/* CONTROL AND STATUS */
#define NPA_TFM_ID              0x000u
#define NPA_TFM_PARAM0          0x004u
#define NPA_TFM_PARAM1          0x008u
#define NPA_TFM_PARAM2          0x00Cu
#define NPA_TFM_CTRL            0x010u
#define NPA_TFM_CMD             0x014u
#define NPA_TFM_STATUS          0x018u
#define NPA_TFM_ERR             0x01Cu
#define NPA_TFM_IRQ_STATUS      0x020u
#define NPA_TFM_IRQ_ENABLE      0x024u
#define NPA_TFM_OVR_CH(w)       (0x030u + 4u * (uint32_t)(w))  /* channels 32w to 32w + 31 */
#define NPA_TFM_CNT_FRAMES      0x040u
#define NPA_TFM_CNT_SHOTS       0x044u
#define NPA_TFM_CNT_OVERRUN     0x048u
#define NPA_TFM_CNT_DROPPED     0x04Cu
#define NPA_TFM_WDOG            0x064u

#define NPA_TFM_ID_VALUE        0x4E505401u

/* SHADOWED SETTINGS */
#define NPA_TFM_TX_LIST         0x100u
#define NPA_TFM_START           0x104u
#define NPA_TFM_LENGTH          0x108u
#define NPA_TFM_T0              0x10Cu
#define NPA_TFM_GRID_NX         0x110u
#define NPA_TFM_GRID_NZ         0x114u
#define NPA_TFM_PITCH_M         0x118u
#define NPA_TFM_X_OFF           0x11Cu
#define NPA_TFM_Z0              0x120u
#define NPA_TFM_DX              0x124u
#define NPA_TFM_DZ              0x128u
#define NPA_TFM_APERTURE        0x12Cu
#define NPA_TFM_OUT_SHIFT       0x130u
#define NPA_TFM_FIRE_WIDTH      0x134u
#define NPA_TFM_SHOT_PERIOD     0x138u
#define NPA_TFM_DC_SHIFT        0x13Cu

/* TABLES */
/* Entries at or above NCH, and Hilbert entries from 16, answer SLVERR. */
#define NPA_TFM_RX_WEIGHT(r)    (0x400u + 4u * (uint32_t)(r))
#define NPA_TFM_TX_WEIGHT(e)    (0x600u + 4u * (uint32_t)(e))
#define NPA_TFM_GAIN_TRIM(c)    (0x800u + 4u * (uint32_t)(c))
#define NPA_TFM_HILBERT(k)      (0xA00u + 4u * (uint32_t)(k))

/* FIELDS */
#define NPA_TFM_PARAM0_NCH(v)       ((v) & 0xFFu)
#define NPA_TFM_PARAM0_CPS(v)       (((v) >> 8) & 0xFu)
#define NPA_TFM_PARAM0_ADC_W(v)     (((v) >> 12) & 0x1Fu)
#define NPA_TFM_PARAM1_LOG2_DEPTH(v) ((v) & 0x1Fu)
#define NPA_TFM_PARAM1_LOG2_NPIX(v) (((v) >> 8) & 0x1Fu)
#define NPA_TFM_PARAM2_H(v)         ((v) & 0xFFu)
#define NPA_TFM_PARAM2_T_SETUP(v)   (((v) >> 8) & 0xFFu)

#define NPA_TFM_CTRL_TRIG_EXT       (1u << 0)
#define NPA_TFM_CTRL_CONTINUOUS     (1u << 1)
#define NPA_TFM_CTRL_TRIG_OUT_EN    (1u << 2)

#define NPA_TFM_CMD_ARM             (1u << 0)
#define NPA_TFM_CMD_DISARM          (1u << 1)
#define NPA_TFM_CMD_ABORT           (1u << 2)
#define NPA_TFM_CMD_COMMIT          (1u << 3)

#define NPA_TFM_STATUS_ARMED          (1u << 0)
#define NPA_TFM_STATUS_PHASE_SHIFT    1
#define NPA_TFM_STATUS_PHASE_MASK     (3u << 1)
#define NPA_TFM_STATUS_IN_FRAME       (1u << 3)
#define NPA_TFM_STATUS_COMMIT_PENDING (1u << 4)
#define NPA_TFM_STATUS_OUT_EMPTY      (1u << 5)
#define NPA_TFM_STATUS_TX_INDEX_SHIFT 16
#define NPA_TFM_STATUS_TX_INDEX_MASK  (0xFFu << 16)

#define NPA_TFM_PHASE_IDLE          0u
#define NPA_TFM_PHASE_SETUP         1u  /* setup and the wait for the fire strobe */
#define NPA_TFM_PHASE_CAPTURE       2u
#define NPA_TFM_PHASE_PROCESS       3u

#define NPA_TFM_ERR_STROBE          (1u << 0)
#define NPA_TFM_ERR_OVERRANGE       (1u << 1)
#define NPA_TFM_ERR_WDOG            (1u << 2)
#define NPA_TFM_ERR_COMMIT_REFUSED  (1u << 3)
#define NPA_TFM_ERR_ARM_REFUSED     (1u << 4)

#define NPA_TFM_IRQ_FRAME_END       (1u << 0)
#define NPA_TFM_IRQ_ERROR           (1u << 1)
#define NPA_TFM_IRQ_OVERRUN         (1u << 2)
#define NPA_TFM_IRQ_DROP            (1u << 3)
#define NPA_TFM_IRQ_COMMIT          (1u << 4)
#define NPA_TFM_IRQ_ABORT_END       (1u << 5)

#define NPA_TFM_TX_LIST_VALUE(first, count, stride) \
  (((uint32_t)(first) & 0xFFu) | (((uint32_t)(count) & 0xFFu) << 8) | \
   (((uint32_t)(stride) & 0xFFu) << 16))

/* Field masks of the shadowed settings; higher bits read 0 */
#define NPA_TFM_START_MASK          0xFFFFu
#define NPA_TFM_LENGTH_MASK         0x1FFFu
#define NPA_TFM_T0_MASK             0xFFFFFFu    /* signed Q.10 */
#define NPA_TFM_GRID_NX_MASK        0x1FFu
#define NPA_TFM_GRID_NZ_MASK        0x1FFFu
#define NPA_TFM_PITCH_M_MASK        0x7u
#define NPA_TFM_X_OFF_MASK          0xFFFFFFu    /* signed Q.10 */
#define NPA_TFM_Z0_MASK             0x7FFFFFu    /* Q.10 */
#define NPA_TFM_DX_MASK             0xFFFFu      /* Q.10 */
#define NPA_TFM_DZ_MASK             0xFFFFu      /* Q.10 */
#define NPA_TFM_APERTURE_MASK       0xFFFu       /* ten fraction bits */
#define NPA_TFM_OUT_SHIFT_MASK      0x1Fu
#define NPA_TFM_FIRE_WIDTH_MASK     0xFFu        /* 0 is stored as 1 */
#define NPA_TFM_DC_SHIFT_MASK       0xFu
#define NPA_TFM_RX_WEIGHT_MASK      0x3FFu
#define NPA_TFM_TX_WEIGHT_MASK      0x3FFu
#define NPA_TFM_GAIN_TRIM_MASK      0xFFFFu      /* 14 fraction bits */
#define NPA_TFM_HILBERT_MASK        0xFFFFu      /* signed, 15 fraction bits */

/* RESET VALUES */
#define NPA_TFM_CTRL_RESET          0u
#define NPA_TFM_IRQ_ENABLE_RESET    0u
#define NPA_TFM_WDOG_RESET          4096u
#define NPA_TFM_TX_LIST_RESET(nch)  NPA_TFM_TX_LIST_VALUE(0u, (nch), 1u)
#define NPA_TFM_START_RESET         0u
#define NPA_TFM_LENGTH_RESET(depth) ((uint32_t)(depth))
#define NPA_TFM_T0_RESET            0u
#define NPA_TFM_GRID_NX_RESET       16u
#define NPA_TFM_GRID_NZ_RESET       16u
#define NPA_TFM_PITCH_M_RESET       1u
#define NPA_TFM_X_OFF_RESET         0u
#define NPA_TFM_Z0_RESET            0u
#define NPA_TFM_DX_RESET            1024u
#define NPA_TFM_DZ_RESET            1024u
#define NPA_TFM_APERTURE_RESET      4095u
#define NPA_TFM_OUT_SHIFT_RESET     0u
#define NPA_TFM_FIRE_WIDTH_RESET    8u
#define NPA_TFM_SHOT_PERIOD_RESET   0u
#define NPA_TFM_DC_SHIFT_RESET      0u
#define NPA_TFM_RX_WEIGHT_RESET     1023u
#define NPA_TFM_TX_WEIGHT_RESET     1023u
#define NPA_TFM_GAIN_TRIM_RESET     0x4000u

/* Default Hilbert table, q_1 first */
#define NPA_TFM_HILBERT_RESET_LIST \
  20805, 6788, 3902, 2612, 1861, 1362, 1006, 741, 540, 386, 269, 182, 118, 72, 40, 25

/* FIXED NUMBERS */
#define NPA_TFM_H               31u
#define NPA_TFM_N_H             16u
#define NPA_TFM_T_SETUP         64u
#define NPA_TFM_T_TX            2u
#define NPA_TFM_TRIG_OUT_CYCLES 16u
#define NPA_TFM_OUT_FIFO        512u

/* STREAM USER FIELD */
#define NPA_TFM_TUSER_FRAME_START (1u << 0)
#define NPA_TFM_TUSER_ROW_START   (1u << 1)
#define NPA_TFM_TUSER_OVERRANGE   (1u << 2)
#define NPA_TFM_TUSER_TRUNCATED   (1u << 3)

#endif
