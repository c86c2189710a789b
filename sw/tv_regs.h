/* Tarvisio-KWS register map, error codes and descriptor builders */
#ifndef TV_REGS_H
#define TV_REGS_H

#include <stdint.h>

/* Register offsets (bytes from the APB base) */
#define TV_REG_ID              0x000u
#define TV_REG_CTRL            0x004u
#define TV_REG_PREEMPH         0x008u
#define TV_REG_STATUS          0x00Cu
#define TV_REG_IRQ_STATUS      0x010u
#define TV_REG_IRQ_ENABLE      0x014u
#define TV_REG_ERR_STATUS      0x018u
#define TV_REG_ERR_FIRST       0x01Cu
#define TV_REG_DESC0           0x020u
#define TV_REG_DESC1           0x024u
#define TV_REG_DESC2           0x028u
#define TV_REG_DESC3           0x02Cu
#define TV_REG_DESC_PUSH       0x030u
#define TV_REG_DESC_DONE       0x034u
#define TV_REG_EVENT_COUNT     0x040u
#define TV_REG_EVENT_HOP       0x044u
#define TV_REG_EVENT_INFO      0x048u
#define TV_REG_EVENT_POP       0x04Cu
#define TV_REG_HOP             0x050u
#define TV_REG_PERF_HOP_CYCLES 0x054u
#define TV_REG_PERF_COL_BUSY   0x058u
#define TV_REG_PERF_OVERRUNS   0x05Cu
#define TV_REG_MEL_FLOOR       0x060u
#define TV_REG_MEL_CTRL        0x064u
#define TV_REG_MEL_SCALE       0x068u
#define TV_REG_MEL_TAB_ADDR    0x070u
#define TV_REG_MEL_TAB_DATA    0x074u
#define TV_REG_DET_CFG         0x080u
#define TV_REG_PERF_DROPPED    0x084u

#define TV_ID_VALUE 0x54564B31u

/* CTRL bit positions and masks */
#define TV_CTRL_RUN             0
#define TV_CTRL_PREEMPH_EN      1
#define TV_CTRL_ZERO_SKIP       2
#define TV_CTRL_RUN_MASK        (1u << TV_CTRL_RUN)
#define TV_CTRL_PREEMPH_EN_MASK (1u << TV_CTRL_PREEMPH_EN)
#define TV_CTRL_ZERO_SKIP_MASK  (1u << TV_CTRL_ZERO_SKIP)
#define TV_CTRL_RESET           TV_CTRL_ZERO_SKIP_MASK

/* PREEMPH */
#define TV_PREEMPH_COEF_POS  0
#define TV_PREEMPH_COEF_MASK 0x0000FFFFu

/* STATUS */
#define TV_STATUS_SLOT_VALID_POS   0
#define TV_STATUS_SLOT_VALID_MASK  0x00000007u
#define TV_STATUS_ENGINE_BUSY_POS  3
#define TV_STATUS_ENGINE_BUSY      (1u << TV_STATUS_ENGINE_BUSY_POS)
#define TV_STATUS_QUEUE_LEVEL_POS  4
#define TV_STATUS_QUEUE_LEVEL_MASK 0x000000F0u
#define TV_STATUS_DESC_BUSY_POS    8
#define TV_STATUS_DESC_BUSY        (1u << TV_STATUS_DESC_BUSY_POS)
#define TV_STATUS_BOUND_POS        9
#define TV_STATUS_BOUND_MASK       0x00000600u
#define TV_STATUS_PENDING_POS      11
#define TV_STATUS_PENDING_MASK     0x00001800u
#define TV_STATUS_MODEL0_SLOT_POS  13
#define TV_STATUS_MODEL0_SLOT_MASK 0x00006000u
#define TV_STATUS_MODEL1_SLOT_POS  15
#define TV_STATUS_MODEL1_SLOT_MASK 0x00018000u

/* IRQ_STATUS and IRQ_ENABLE bit positions and masks */
#define TV_IRQ_EVENT      0
#define TV_IRQ_DONE       1
#define TV_IRQ_ERROR      2
#define TV_IRQ_W          3
#define TV_IRQ_EVENT_MASK (1u << TV_IRQ_EVENT)
#define TV_IRQ_DONE_MASK  (1u << TV_IRQ_DONE)
#define TV_IRQ_ERROR_MASK (1u << TV_IRQ_ERROR)
#define TV_IRQ_ALL_MASK   0x00000007u

/* Error codes, ERR_STATUS bit n is code n */
#define TV_ERR_NONE         0u
#define TV_ERR_DESC_BAD     1u
#define TV_ERR_LOAD_BUSY    2u
#define TV_ERR_LOAD_AXI     3u
#define TV_ERR_LOAD_CRC     4u
#define TV_ERR_BIND_INVALID 5u
#define TV_ERR_BIND_PENDING 6u
#define TV_ERR_OVERRUN      7u
#define TV_ERR_MODEL_BAD    8u
#define TV_ERR_EVENT_OVF    9u
#define TV_ERR_STREAM_BAD   10u
#define TV_ERR_COUNT        11u
#define TV_ERR_W            4u
#define TV_ERR_BIT(code)    (1u << (code))
#define TV_ERR_STATUS_MASK  0x000007FEu

/* ERR_FIRST */
#define TV_ERR_FIRST_CODE_POS  0
#define TV_ERR_FIRST_CODE_MASK 0x0000000Fu
#define TV_ERR_FIRST_VALID_POS 31
#define TV_ERR_FIRST_VALID     (1u << TV_ERR_FIRST_VALID_POS)

/* DESC_DONE */
#define TV_DESC_DONE_COUNT_POS   0
#define TV_DESC_DONE_COUNT_MASK  0x0000FFFFu
#define TV_DESC_DONE_STATUS_POS  16
#define TV_DESC_DONE_STATUS_MASK 0x000F0000u

/* EVENT_COUNT and EVENT_INFO */
#define TV_EVENT_COUNT_MASK      0x0000001Fu
#define TV_EVENT_INFO_SCORE_POS  0
#define TV_EVENT_INFO_SCORE_MASK 0x000000FFu
#define TV_EVENT_INFO_CLASS_POS  8
#define TV_EVENT_INFO_CLASS_MASK 0x00000F00u
#define TV_EVENT_INFO_MODEL_POS  12
#define TV_EVENT_INFO_MODEL      (1u << TV_EVENT_INFO_MODEL_POS)
#define TV_EVENT_INFO_VALID_POS  31
#define TV_EVENT_INFO_VALID      (1u << TV_EVENT_INFO_VALID_POS)

/* MEL_TAB_ADDR */
#define TV_MEL_TAB_ADDR_MASK 0x000001FFu
#define TV_MEL_TAB_DEPTH     512u

/* DET_CFG */
#define TV_DET_CFG_SMOOTH0_POS  0
#define TV_DET_CFG_SMOOTH0_MASK 0x0000000Fu
#define TV_DET_CFG_SMOOTH1_POS  4
#define TV_DET_CFG_SMOOTH1_MASK 0x000000F0u

/* Descriptor queue */
#define TV_DESC_DEPTH 8u

/* Opcodes */
#define TV_OP_LOAD   1u
#define TV_OP_BIND   2u
#define TV_OP_THRESH 3u

/* Descriptor fields, bit positions in the 128-bit descriptor */
#define TV_DF_OP_LSB         0
#define TV_DF_IRQ            4
#define TV_DF_LOAD_SLOT_LSB  8
#define TV_DF_LOAD_SRC_LSB   32
#define TV_DF_LOAD_BYTES_LSB 64
#define TV_DF_BIND_MODEL     8
#define TV_DF_BIND_SLOT_LSB  9
#define TV_DF_BIND_CHAN      11
#define TV_DF_BIND_REPLACE   12
#define TV_DF_BIND_HOP_LSB   32
#define TV_DF_THR_MODEL      8
#define TV_DF_THR_CLASS_LSB  12
#define TV_DF_THR_ON_LSB     32
#define TV_DF_THR_OFF_LSB    40
#define TV_DF_THR_REFR_LSB   48

/* Slots and image limits */
#define TV_SLOTS           3u
#define TV_SLOT_NONE       3u
#define TV_IMAGE_MIN_BYTES 72u
#define TV_IMAGE_MAX_BYTES 32768u

/* Descriptor as the four words written to DESC0..DESC3 */
typedef struct {
  uint32_t word[4];
} tv_desc_t;

static inline tv_desc_t tv_desc_load(unsigned slot, uint32_t src, uint32_t bytes, int irq)
{
  tv_desc_t d;
  d.word[0] = TV_OP_LOAD | ((irq ? 1u : 0u) << TV_DF_IRQ) | ((slot & 3u) << TV_DF_LOAD_SLOT_LSB);
  d.word[1] = src;
  d.word[2] = bytes & 0xFFFFu;
  d.word[3] = 0;
  return d;
}

/* slot TV_SLOT_NONE unbinds the model */
static inline tv_desc_t tv_desc_bind(unsigned model, unsigned slot, unsigned chan, int replace,
                                     uint32_t at_hop, int irq)
{
  tv_desc_t d;
  d.word[0] = TV_OP_BIND | ((irq ? 1u : 0u) << TV_DF_IRQ) | ((model & 1u) << TV_DF_BIND_MODEL) |
              ((slot & 3u) << TV_DF_BIND_SLOT_LSB) | ((chan & 1u) << TV_DF_BIND_CHAN) |
              ((replace ? 1u : 0u) << TV_DF_BIND_REPLACE);
  d.word[1] = at_hop;
  d.word[2] = 0;
  d.word[3] = 0;
  return d;
}

static inline tv_desc_t tv_desc_thresh(unsigned model, unsigned class_index, unsigned on,
                                       unsigned off, unsigned refractory, int irq)
{
  tv_desc_t d;
  d.word[0] = TV_OP_THRESH | ((irq ? 1u : 0u) << TV_DF_IRQ) | ((model & 1u) << TV_DF_THR_MODEL) |
              ((class_index & 15u) << TV_DF_THR_CLASS_LSB);
  d.word[1] = (on & 0xFFu) | ((off & 0xFFu) << (TV_DF_THR_OFF_LSB - 32)) |
              ((refractory & 0xFFu) << (TV_DF_THR_REFR_LSB - 32));
  d.word[2] = 0;
  d.word[3] = 0;
  return d;
}

#endif
