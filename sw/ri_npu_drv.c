/*
 * ri_npu_drv.c - Rialto-NPU driver: ring set-up, descriptor submission, FP8 layer
 * set-up, completion polling, completion-record reads, error capture, injection and
 * performance counters over caller-supplied register accessors.
 */
#include "ri_npu_drv.h"

#include <stddef.h>

static void put_le32(volatile uint8_t *p, uint32_t v)
{
  p[0] = (uint8_t)(v & 0xFFu);
  p[1] = (uint8_t)((v >> 8) & 0xFFu);
  p[2] = (uint8_t)((v >> 16) & 0xFFu);
  p[3] = (uint8_t)((v >> 24) & 0xFFu);
}

static uint32_t get_le32(const volatile uint8_t *p)
{
  return (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) |
         ((uint32_t)p[3] << 24);
}

static uint16_t ring_cons(const ri_npu_t *dev)
{
  return (uint16_t)(dev->reg_read(dev->ctx, RI_REG_RING_CONS) & RI_RING_INDEX_MASK);
}

int ri_npu_init(ri_npu_t *dev, const ri_npu_cfg_t *cfg)
{
  uint32_t ctrl;

  if (dev == NULL || cfg == NULL || cfg->reg_read == NULL || cfg->reg_write == NULL ||
      cfg->ring_cpu == NULL || cfg->cpl_cpu == NULL) {
    return RI_E_ARG;
  }
  if (cfg->ring_log2 < 1u || cfg->ring_log2 > 15u ||
      (cfg->ring_bus_addr % RI_RING_BASE_ALIGN) != 0u ||
      (cfg->cpl_bus_addr % RI_CPL_BASE_ALIGN) != 0u ||
      (cfg->ring_bus_addr >> 40) != 0u || (cfg->cpl_bus_addr >> 40) != 0u) {
    return RI_E_ARG;
  }
  if (cfg->reg_read(cfg->ctx, RI_REG_ID) != RI_ID_VALUE) {
    return RI_E_ID;
  }

  dev->reg_read  = cfg->reg_read;
  dev->reg_write = cfg->reg_write;
  dev->ctx       = cfg->ctx;
  dev->ring_cpu  = cfg->ring_cpu;
  dev->cpl_cpu   = cfg->cpl_cpu;
  dev->ring_log2 = cfg->ring_log2;

  /* Program the rings with the block disabled, then continue from the hardware's
   * consumer index so producer and consumer agree. */
  dev->reg_write(dev->ctx, RI_REG_CTRL, 0u);
  dev->reg_write(dev->ctx, RI_REG_RING_BASE_LO, (uint32_t)(cfg->ring_bus_addr & 0xFFFFFFFFu));
  dev->reg_write(dev->ctx, RI_REG_RING_BASE_HI, (uint32_t)(cfg->ring_bus_addr >> 32));
  dev->reg_write(dev->ctx, RI_REG_RING_SIZE, cfg->ring_log2);
  dev->reg_write(dev->ctx, RI_REG_CPL_BASE_LO, (uint32_t)(cfg->cpl_bus_addr & 0xFFFFFFFFu));
  dev->reg_write(dev->ctx, RI_REG_CPL_BASE_HI, (uint32_t)(cfg->cpl_bus_addr >> 32));
  dev->prod = ring_cons(dev);
  dev->reg_write(dev->ctx, RI_REG_RING_PROD, dev->prod);
  dev->reg_write(dev->ctx, RI_REG_IRQ_STATUS, RI_IRQ_ALL);
  dev->reg_write(dev->ctx, RI_REG_IRQ_ENABLE, cfg->irq_enable & RI_IRQ_ALL);

  ctrl = RI_CTRL_ENABLE;
  if (cfg->stop_on_error) {
    ctrl |= RI_CTRL_STOP_ON_ERR;
  }
  dev->reg_write(dev->ctx, RI_REG_CTRL, ctrl);
  return RI_OK;
}

int ri_npu_submit(ri_npu_t *dev, const ri_desc_t *desc, uint16_t *index)
{
  uint32_t          entries;
  uint16_t          outstanding;
  uint32_t          slot;
  volatile uint8_t *dst;
  uint32_t          i;

  if (dev == NULL || desc == NULL) {
    return RI_E_ARG;
  }
  entries     = 1u << dev->ring_log2;
  outstanding = (uint16_t)(dev->prod - ring_cons(dev));
  if (outstanding >= entries) {
    return RI_E_FULL;
  }

  slot = (uint32_t)dev->prod & (entries - 1u);
  dst  = dev->ring_cpu + (size_t)slot * RI_DESC_BYTES;
  for (i = 0; i < RI_DESC_WORDS; i++) {
    put_le32(dst + 4u * i, desc->w[i]);
  }

  if (index != NULL) {
    *index = dev->prod;
  }
  dev->prod = (uint16_t)(dev->prod + 1u);
  dev->reg_write(dev->ctx, RI_REG_RING_PROD, dev->prod);
  return RI_OK;
}

int ri_npu_wait(const ri_npu_t *dev, uint16_t index, uint32_t max_polls)
{
  uint32_t n;

  if (dev == NULL) {
    return RI_E_ARG;
  }
  for (n = 0; n < max_polls; n++) {
    /* Completed when the consumer index has passed index (modulo 2^16). */
    uint16_t done = (uint16_t)(ring_cons(dev) - index);
    if (done >= 1u && done <= 0x8000u) {
      return RI_OK;
    }
    if ((dev->reg_read(dev->ctx, RI_REG_STATUS) & RI_STATUS_FATAL) != 0u) {
      return RI_E_FATAL;
    }
  }
  return RI_E_TIMEOUT;
}

int ri_npu_read_cpl(const ri_npu_t *dev, uint16_t index, ri_cpl_t *cpl)
{
  uint32_t                slot;
  const volatile uint8_t *src;

  if (dev == NULL || cpl == NULL) {
    return RI_E_ARG;
  }
  slot = (uint32_t)index & ((1u << dev->ring_log2) - 1u);
  src  = dev->cpl_cpu + (size_t)slot * RI_CPL_BYTES;
  cpl->w0           = get_le32(src + 0u);
  cpl->err_info     = get_le32(src + 4u);
  cpl->err_addr_lo  = get_le32(src + 8u);
  cpl->w3           = get_le32(src + 12u);
  cpl->poison_count = get_le32(src + 16u);
  cpl->cycles       = get_le32(src + 20u);
  cpl->nz_macs_lo   = get_le32(src + 24u);
  cpl->nz_macs_hi   = get_le32(src + 28u);
  return RI_OK;
}

int ri_npu_set_fp8(ri_cmp_desc_t *desc, const ri_fp8_layer_t *fp8)
{
  uint32_t w0;

  if (desc == NULL || fp8 == NULL || RI_DESC_W0_OPCODE(desc->w0) != RI_OP_COMPUTE ||
      fp8->act_fmt > RI_FP8_E5M2 || fp8->wt_fmt > RI_FP8_E5M2 ||
      fp8->out_fmt > RI_FP8_E5M2) {
    return RI_E_ARG;
  }
  if (!fp8->fp8 && (fp8->act_fmt != RI_FP8_E4M3 || fp8->wt_fmt != RI_FP8_E4M3)) {
    return RI_E_ARG;
  }
  if (!fp8->out_fp8 && fp8->out_fmt != RI_FP8_E4M3) {
    return RI_E_ARG;
  }
  if (fp8->e5m2_inf && !(fp8->out_fp8 && fp8->out_fmt == RI_FP8_E5M2)) {
    return RI_E_ARG;
  }
  if (fp8->fp8 && ((desc->layer & (RI_LAYER_DTYPE(1u) | RI_LAYER_WT_INT4)) != 0u)) {
    return RI_E_ARG;
  }
  if (fp8->out_fp8 && ((desc->layer & RI_LAYER_OUT_FMT(1u)) != 0u)) {
    return RI_E_ARG;
  }

  w0 = desc->w0 & ~RI_DESC_W0_FP8_MASK;
  if (fp8->fp8) {
    w0 |= RI_DESC_W0_FP8;
    w0 |= (fp8->act_fmt == RI_FP8_E5M2) ? RI_DESC_W0_ACT_E5M2 : 0u;
    w0 |= (fp8->wt_fmt == RI_FP8_E5M2) ? RI_DESC_W0_WT_E5M2 : 0u;
  }
  if (fp8->out_fp8) {
    w0 |= RI_DESC_W0_OUT_FP8;
    w0 |= (fp8->out_fmt == RI_FP8_E5M2) ? RI_DESC_W0_OUT_E5M2 : 0u;
    w0 |= fp8->e5m2_inf ? RI_DESC_W0_E5M2_INF : 0u;
  }
  desc->w0 = w0;
  return RI_OK;
}

int ri_npu_read_first_err(const ri_npu_t *dev, ri_first_err_t *err, int clear)
{
  if (dev == NULL || err == NULL) {
    return RI_E_ARG;
  }
  err->first0 = dev->reg_read(dev->ctx, RI_REG_ERR_FIRST0);
  err->addr   = (uint64_t)dev->reg_read(dev->ctx, RI_REG_ERR_FIRST1);
  err->first2 = dev->reg_read(dev->ctx, RI_REG_ERR_FIRST2);
  err->addr  |= (uint64_t)RI_EF2_ADDR_HI(err->first2) << 32;
  err->info   = dev->reg_read(dev->ctx, RI_REG_ERR_FIRST3);
  if (clear) {
    dev->reg_write(dev->ctx, RI_REG_ERR_CLEAR, RI_ERR_CLEAR_CAPTURE);
  }
  return RI_OK;
}

int ri_npu_inject_fifo(const ri_npu_t *dev, uint32_t fifo_id, int ctrl_field, int every)
{
  uint32_t ctrl;

  if (dev == NULL || fifo_id >= RI_FIFO_IDS) {
    return RI_E_ARG;
  }
  /* Disarm first: the block refuses mask writes while ARM is set, and a previous single
   * shot's arm state must be seen low before the next one. */
  dev->reg_write(dev->ctx, RI_REG_INJ_CTRL, 0u);
  dev->reg_write(dev->ctx, RI_REG_INJ_MASK_LO, RI_INJ_FIFO_MASK(fifo_id, ctrl_field));
  dev->reg_write(dev->ctx, RI_REG_INJ_MASK_HI, 0u);
  dev->reg_write(dev->ctx, RI_REG_INJ_MASK_X, 0u);
  ctrl = RI_INJ_TARGET(RI_INJ_FIFO) | RI_INJ_ARM | (every ? RI_INJ_EVERY : 0u);
  dev->reg_write(dev->ctx, RI_REG_INJ_CTRL, ctrl);
  return RI_OK;
}

int ri_npu_read_bar_waits(const ri_npu_t *dev, ri_bar_waits_t *waits)
{
  if (dev == NULL || waits == NULL) {
    return RI_E_ARG;
  }
  waits->load  = dev->reg_read(dev->ctx, RI_REG_PERF_BAR_LOAD);
  waits->in    = dev->reg_read(dev->ctx, RI_REG_PERF_BAR_IN);
  waits->out   = dev->reg_read(dev->ctx, RI_REG_PERF_BAR_OUT);
  waits->store = dev->reg_read(dev->ctx, RI_REG_PERF_BAR_STORE);
  return RI_OK;
}
