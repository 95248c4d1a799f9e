#ifndef NPA_TXC_REGS_H
#define NPA_TXC_REGS_H

#include <stdint.h>

/* CONTROL AND STATUS */
#define NPA_TXC_ID              0x000u
#define NPA_TXC_PARAM0          0x004u
#define NPA_TXC_PARAM1          0x008u
#define NPA_TXC_PARAM2          0x00Cu
#define NPA_TXC_CTRL            0x010u
#define NPA_TXC_CMD             0x014u
#define NPA_TXC_STATUS          0x018u
#define NPA_TXC_ERR             0x01Cu
#define NPA_TXC_IRQ_STATUS      0x020u
#define NPA_TXC_IRQ_ENABLE      0x024u
#define NPA_TXC_CNT_SHOTS       0x040u
#define NPA_TXC_CNT_OVERRUN     0x044u
#define NPA_TXC_CNT_SWEEPS      0x048u
#define NPA_TXC_CNT_SKIPPED     0x04Cu
#define NPA_TXC_CNT_CLIPPED     0x050u

#define NPA_TXC_ID_VALUE        0x4E505458u

/* SWEEP CONFIGURATION */
#define NPA_TXC_SWEEP_NEXT      0x080u
#define NPA_TXC_SWEEP_ACTIVE    0x084u

#define NPA_TXC_SWEEP_VALUE(table, banks, len) \
  (((uint32_t)(table) & 0x1u) | (((uint32_t)(banks) & 0x3u) << 1) | \
   (((uint32_t)(len) & 0x3FFu) << 16))
#define NPA_TXC_SWEEP_TABLE(v)  ((v) & 0x1u)
#define NPA_TXC_SWEEP_BANKS(v)  (((v) >> 1) & 0x3u)
#define NPA_TXC_SWEEP_LEN(v)    (((v) >> 16) & 0x3FFu)
#define NPA_TXC_BANK_A          0x1u
#define NPA_TXC_BANK_B          0x2u
#define NPA_TXC_BANK_BOTH       0x3u

/* SHADOWED SETTINGS */
#define NPA_TXC_PRF_PERIOD      0x100u
#define NPA_TXC_ALIGN           0x104u
#define NPA_TXC_EN_LEAD         0x108u
#define NPA_TXC_EN_TAIL         0x10Cu
#define NPA_TXC_WDOG            0x110u
/* Descriptors at or above NWAVE answer SLVERR. */
#define NPA_TXC_DESC(w)         (0x140u + 4u * (uint32_t)(w))

#define NPA_TXC_DESC_VALUE(start_row, length) \
  (((uint32_t)(length) & 0x1FFFu) | (((uint32_t)(start_row) & 0x3FFu) << 16))

/* MEMORY PORTS */
#define NPA_TXC_LAW_ADDR        0x200u
#define NPA_TXC_LAW_DATA        0x204u
#define NPA_TXC_SEQ_ADDR        0x208u
#define NPA_TXC_SEQ_DATA        0x20Cu
#define NPA_TXC_WAVE_ADDR       0x210u
#define NPA_TXC_WAVE_DATA       0x214u

#define NPA_TXC_LAW_ADDR_VALUE(law, element) \
  (((uint32_t)(element) & 0x7Fu) | (((uint32_t)(law) & 0xFFu) << 8))
#define NPA_TXC_LAW_ENTRY(wave, weight, delay) \
  ((((uint32_t)(wave) & 0xFu) << 27) | (((uint32_t)(weight) & 0x7FFu) << 16) | \
   ((uint32_t)(delay) & 0xFFFFu))
#define NPA_TXC_SEQ_ADDR_VALUE(table, entry) \
  (((uint32_t)(entry) & 0x1FFu) | (((uint32_t)(table) & 0x1u) << 16))
#define NPA_TXC_SEQ_ENTRY(law, select) \
  (((uint32_t)(law) & 0xFFu) | (((uint32_t)(select) & 0xFu) << 8))
#define NPA_TXC_WAVE_ADDR_VALUE(element, word) \
  (((uint32_t)(word) & 0x7FFu) | (((uint32_t)(element) & 0x7Fu) << 16))
#define NPA_TXC_WAVE_BROADCAST  (1u << 31)
#define NPA_TXC_WAVE_PAIR(even, odd) \
  (((uint32_t)(even) & 0xFFFFu) | (((uint32_t)(odd) & 0xFFFFu) << 16))

/* FIELDS */
#define NPA_TXC_PARAM0_NCH(v)        ((v) & 0xFFu)
#define NPA_TXC_PARAM0_CPS(v)        (((v) >> 8) & 0xFu)
#define NPA_TXC_PARAM0_DAC_W(v)      (((v) >> 12) & 0xFu)
#define NPA_TXC_PARAM1_LOG2_DEPTH(v) ((v) & 0xFu)
#define NPA_TXC_PARAM1_LOG2_NWAVE(v) (((v) >> 4) & 0xFu)
#define NPA_TXC_PARAM1_LOG2_NLAW(v)  (((v) >> 8) & 0xFu)
#define NPA_TXC_PARAM2_T_SETUP(v)    ((v) & 0xFFu)
#define NPA_TXC_PARAM2_T_TX(v)       (((v) >> 8) & 0xFFu)
#define NPA_TXC_PARAM2_T_FETCH(v)    (((v) >> 16) & 0xFFu)

#define NPA_TXC_CTRL_TRIG_EXT        (1u << 0)
#define NPA_TXC_CTRL_CONTINUOUS      (1u << 1)

#define NPA_TXC_CMD_ARM              (1u << 0)
#define NPA_TXC_CMD_DISARM           (1u << 1)
#define NPA_TXC_CMD_ABORT            (1u << 2)
#define NPA_TXC_CMD_COMMIT           (1u << 3)
#define NPA_TXC_CMD_SWAP             (1u << 4)

#define NPA_TXC_STATUS_ARMED          (1u << 0)
#define NPA_TXC_STATUS_BUSY           (1u << 1)
#define NPA_TXC_STATUS_NEXT_READY     (1u << 2)
#define NPA_TXC_STATUS_HELD           (1u << 3)
#define NPA_TXC_STATUS_COMMIT_PENDING (1u << 4)
#define NPA_TXC_STATUS_SWAP_PENDING   (1u << 5)
#define NPA_TXC_STATUS_PHASE_SHIFT    8
#define NPA_TXC_STATUS_PHASE_MASK     (3u << 8)
#define NPA_TXC_STATUS_POS_SHIFT      16
#define NPA_TXC_STATUS_POS_MASK       (0x1FFu << 16)

#define NPA_TXC_PHASE_IDLE          0u
#define NPA_TXC_PHASE_SETUP         1u
#define NPA_TXC_PHASE_WAIT          2u  /* waiting for the fire strobe */
#define NPA_TXC_PHASE_PLAY          3u

#define NPA_TXC_ERR_STROBE          (1u << 0)
#define NPA_TXC_ERR_WDOG            (1u << 1)
#define NPA_TXC_ERR_WAVE            (1u << 2)
#define NPA_TXC_ERR_COMMIT_REFUSED  (1u << 3)
#define NPA_TXC_ERR_SWAP_REFUSED    (1u << 4)
#define NPA_TXC_ERR_BANK            (1u << 5)
#define NPA_TXC_ERR_CLIP            (1u << 6)
#define NPA_TXC_ERR_ARM_REFUSED     (1u << 7)

#define NPA_TXC_IRQ_SWEEP_END       (1u << 0)
#define NPA_TXC_IRQ_ERROR           (1u << 1)
#define NPA_TXC_IRQ_OVERRUN         (1u << 2)
#define NPA_TXC_IRQ_COMMIT          (1u << 3)
#define NPA_TXC_IRQ_SWAP            (1u << 4)
#define NPA_TXC_IRQ_ABORT_END       (1u << 5)

/* Field masks; higher bits read 0 */
#define NPA_TXC_ALIGN_MASK          0x1u
#define NPA_TXC_EN_LEAD_MASK        0x3Fu
#define NPA_TXC_EN_TAIL_MASK        0x3Fu
#define NPA_TXC_DESC_MASK           0x03FF1FFFu
#define NPA_TXC_LAW_DATA_MASK       0x7FFFFFFFu

/* RESET VALUES */
#define NPA_TXC_CTRL_RESET          0u
#define NPA_TXC_IRQ_ENABLE_RESET    0u
#define NPA_TXC_SWEEP_RESET         NPA_TXC_SWEEP_VALUE(0u, NPA_TXC_BANK_BOTH, 1u)
#define NPA_TXC_PRF_PERIOD_RESET    0u
#define NPA_TXC_ALIGN_RESET         1u
#define NPA_TXC_EN_LEAD_RESET       0u
#define NPA_TXC_EN_TAIL_RESET       0u
#define NPA_TXC_WDOG_RESET          4096u
#define NPA_TXC_DESC_RESET(depth)   NPA_TXC_DESC_VALUE(0u, (depth))

/* FIXED NUMBERS */
#define NPA_TXC_T_SETUP             4u
#define NPA_TXC_T_TX                12u
#define NPA_TXC_T_FETCH(nch)        ((uint32_t)(nch) / 4u + 11u)
#define NPA_TXC_T_END               1u
#define NPA_TXC_WEIGHT_MAX          1023
#define NPA_TXC_EN_MAX              63u

#endif
