#include <string.h>

#include "tsh_model_motion.h"

static const tsh_addr_t slot_bytes[TSH_STORES] = {
    TSH_DEC_SLOT_BYTES, TSH_SPEC_SLOT_BYTES, TSH_VEC_SLOT_BYTES};

static int limit_width(uint32_t value)
{
  int width = (int)(value & TSH_DIM_MASK & ~15u);

  if (width < TSH_MIN_WIDTH)
    width = TSH_MIN_WIDTH;
  if (width > tsh_model.max_line_width)
    width = tsh_model.max_line_width;
  return width;
}

static int limit_height(uint32_t value)
{
  int height = (int)(value & TSH_DIM_MASK & ~7u);

  if (height < TSH_MIN_HEIGHT)
    height = TSH_MIN_HEIGHT;
  if (height > TSH_MAX_HEIGHT)
    height = TSH_MAX_HEIGHT;
  return height;
}

static int tile_pitch_log2(int width)
{
  int tiles = width / TSH_BLOCK_WIDTH;
  int log2 = 0;

  while ((1 << log2) < tiles)
    log2++;
  return log2;
}

void tsh_regs_reset(void)
{
  tsh_registers_t *regs = &tsh_model.regs;
  int entry;

  memset(regs, 0, sizeof(*regs));
  regs->width = limit_width(1920);
  regs->height = 1080;
  regs->strength = TSH_STRENGTH_RESET;
  regs->motion = TSH_MOTION_RESET;
  regs->scene = TSH_SCENE_RESET;
  for (entry = 0; entry < TSH_NOISE_LUT_ENTRIES; entry++)
    regs->noise_lut[entry] = TSH_NOISE_SIGMA_RESET;

  tsh_model.committed_any = 0;
  tsh_model.commits = 0;
  tsh_model.searched_run = 0;
  tsh_model.rotation = 0;
  tsh_model.parity = 0;
  memset(tsh_model.ref_written, 0, sizeof(tsh_model.ref_written));
  memset(tsh_model.slot_written, 0, sizeof(tsh_model.slot_written));
}

void tsh_regs_write(unsigned addr, uint32_t data)
{
  tsh_registers_t *regs = &tsh_model.regs;
  int index;

  /* an unaligned transfer completes with an error and changes nothing */
  if (addr & 3u)
    return;
  addr &= 0xFFCu;

  switch (addr) {
  case TSH_REG_CTRL:
    regs->ctrl = data & (TSH_CTRL_EN | TSH_CTRL_BYPASS);

    /* writing RESTART as zero leaves a pending request in place */
    if (data & TSH_CTRL_RESTART)
      regs->restart_pending = 1;
    return;
  case TSH_REG_FMT:
    regs->width = limit_width(data);
    regs->height = limit_height(data >> 16);
    return;
  case TSH_REG_STRENGTH:
    /* K_MIN and K_MAX above 128 are kept as written */
    regs->strength = data & 0x00FFFFFFu;
    return;
  case TSH_REG_MOTION:
    regs->motion = data & 0x00FFFFFFu;
    return;
  case TSH_REG_SCENE:
    regs->scene = data & 0xFFu;
    return;
  case TSH_REG_ERROR:
    /* a clear takes the bits set by the beats passed in so far, as the calls carry no clock */
    regs->error &= ~data;
    return;
  case TSH_REG_IRQ_STATUS:
    regs->irq_status &= ~data;
    return;
  case TSH_REG_IRQ_ENABLE:
    regs->irq_enable = data & TSH_IRQ_BITS;
    return;
  default:
    break;
  }

  /* base pairs */
  if (addr >= TSH_REG_BASE && addr < TSH_REG_BASE_END) {
    index = (int)(addr - TSH_REG_BASE) / 8;
    if ((addr & 4u) == 0)
      regs->base_staged[index] = data & TSH_BASE_LO_MASK;
    else
      regs->base[index] = ((tsh_addr_t)(data & TSH_BASE_HI_MASK) << 32) | regs->base_staged[index];
    return;
  }

  if (addr >= TSH_REG_NOISE_LUT && addr < TSH_REG_NOISE_LUT_END)
    regs->noise_lut[(addr - TSH_REG_NOISE_LUT) / 4] = (uint16_t)(data & TSH_SAMPLE_MASK);
}

/* a byte without its strobe keeps its value, and clears nothing in ERROR and IRQ_STATUS */
void tsh_regs_write_strobed(unsigned addr, uint32_t data, unsigned strb)
{
  uint32_t mask = 0;
  int lane;

  for (lane = 0; lane < 4; lane++) {
    if (strb & (1u << lane))
      mask |= 0xFFu << (8 * lane);
  }
  if (addr & 3u)
    return;
  if (addr == TSH_REG_ERROR || addr == TSH_REG_IRQ_STATUS) {
    tsh_regs_write(addr, data & mask);
    return;
  }
  tsh_regs_write(addr, (data & mask) | (tsh_regs_read(addr) & ~mask));
}

/* BYPASS_ACTIVE is the committed bit, whatever EN is */
static uint32_t status_value_of(const tsh_context_t *ctx)
{
  uint32_t status = 0;

  if (ctx->restart)
    status |= TSH_STATUS_RESTARTED;
  if (ctx->en)
    status |= TSH_STATUS_EN_ACTIVE;
  if (ctx->bypass)
    status |= TSH_STATUS_BYPASS_ACTIVE;
  return status;
}

static uint32_t status_value(void)
{
  const tsh_frame_t *frame = &tsh_model.frame;
  uint32_t status = 0;

  /* a frame still open at the input counts as inside the block */
  if (frame->open && !frame->ended) {
    status |= TSH_STATUS_IN_FRAME | (1u << TSH_STATUS_FRAMES_SHIFT);
    if (frame->lines > 0)
      status |= TSH_STATUS_OUT_FRAME;
  }
  if (tsh_model.committed_any)
    status |= status_value_of(&frame->ctx);
  return status;
}

uint32_t tsh_regs_read(unsigned addr)
{
  const tsh_registers_t *regs = &tsh_model.regs;
  int index;

  if (addr & 3u)
    return 0;
  addr &= 0xFFCu;

  switch (addr) {
  case TSH_REG_ID:
    return TSH_ID_VALUE;
  case TSH_REG_CTRL:
    return regs->ctrl | (regs->restart_pending ? TSH_CTRL_RESTART : 0);
  case TSH_REG_FMT:
    return (uint32_t)regs->width | ((uint32_t)regs->height << 16);
  case TSH_REG_STRENGTH:
    return regs->strength;
  case TSH_REG_MOTION:
    return regs->motion;
  case TSH_REG_SCENE:
    return regs->scene;
  case TSH_REG_STATUS:
    return status_value();
  case TSH_REG_ERROR:
    return regs->error;
  case TSH_REG_IRQ_STATUS:
    return regs->irq_status;
  case TSH_REG_IRQ_ENABLE:
    return regs->irq_enable;
  case TSH_REG_FRAME_IN:
    return regs->frame_in;
  case TSH_REG_FRAME_OUT:
    return regs->frame_out;
  case TSH_REG_SCENE_CUTS:
    return regs->scene_cuts;
  case TSH_REG_CONFIDENCE:
  case TSH_REG_PEAK_LATE:
    return tsh_stats_read(addr);
  default:
    break;
  }

  if (addr >= TSH_REG_BASE && addr < TSH_REG_BASE_END) {
    index = (int)(addr - TSH_REG_BASE) / 8;
    if ((addr & 4u) == 0)
      return regs->base_staged[index];
    return (uint32_t)(regs->base[index] >> 32) & TSH_BASE_HI_MASK;
  }

  if (addr >= TSH_REG_NOISE_LUT && addr < TSH_REG_NOISE_LUT_END)
    return regs->noise_lut[(addr - TSH_REG_NOISE_LUT) / 4];
  if (addr >= TSH_REG_HIST && addr < TSH_REG_HIST_END)
    return tsh_stats_read(addr);
  return 0;
}

static void rotate_slot(int store, tsh_addr_t *written, tsh_addr_t *read)
{
  int parity = tsh_model.parity;

  *written = (tsh_model.regs.base[TSH_BASE_DEC + store] + (tsh_addr_t)parity * slot_bytes[store]) &
             TSH_ADDR_MASK;
  *read = tsh_model.slot_written[store][1 - parity];
  tsh_model.slot_written[store][parity] = *written;
}

void tsh_regs_commit(tsh_context_t *next, int previous_errored, int previous_scene_cut)
{
  tsh_registers_t *regs = &tsh_model.regs;
  const tsh_context_t *previous = &tsh_model.frame.ctx;

  memset(next, 0, sizeof(*next));
  next->number = (uint16_t)regs->frame_in;
  next->en = (regs->ctrl & TSH_CTRL_EN) != 0;
  next->bypass = (regs->ctrl & TSH_CTRL_BYPASS) != 0;
  next->width = regs->width;
  next->height = regs->height;
  next->tile_pitch_log2 = tile_pitch_log2(regs->width);
  next->k_min = (uint8_t)regs->strength;
  next->k_max = (uint8_t)(regs->strength >> 8);
  next->chroma_gain = (uint8_t)(regs->strength >> 16);
  next->peak_frac = (uint8_t)regs->motion;
  next->lambda = (uint8_t)(regs->motion >> 8);
  next->conf_gain = (uint8_t)(regs->motion >> 16);
  next->cut_frac = (uint8_t)regs->scene;
  memcpy(next->noise_lut, regs->noise_lut, sizeof(next->noise_lut));

  /*
   * restart rule, applied with EN clear as well; a scene cut restarts the next frame when it
   * is searched, however late the cut came, so it leaves RESTARTED alone
   */
  next->restart = !tsh_model.committed_any || regs->restart_pending ||
                  (next->en && !previous->en) || next->width != previous->width ||
                  next->height != previous->height || previous_errored;
  regs->restart_pending = 0;

  if (!next->en)
    next->process = TSH_PROCESS_UNCHANGED;
  else if (next->restart || previous_scene_cut)
    next->process = TSH_PROCESS_RESTART;
  else
    next->process = TSH_PROCESS_SEARCH;
  next->cut_restart = next->en && !next->restart && previous_scene_cut;

  /* previous records need the frame before this one searched, temporal candidates the two */
  next->previous_searched = next->process == TSH_PROCESS_SEARCH && tsh_model.searched_run >= 1;
  next->temporal = next->process == TSH_PROCESS_SEARCH && tsh_model.searched_run >= 2;
  if (next->process != TSH_PROCESS_SEARCH)
    tsh_model.searched_run = 0;
  else if (tsh_model.searched_run < 2)
    tsh_model.searched_run++;

  /* buffer rotation and slot parity */
  if (next->en) {
    next->ref_wr_index = tsh_model.rotation;
    next->ref_rd_index = (tsh_model.rotation + TSH_REF_BUFFERS - 1) % TSH_REF_BUFFERS;
    next->ref_wr_base = regs->base[TSH_BASE_REF0 + tsh_model.rotation];
    next->ref_rd_base = tsh_model.ref_written[next->ref_rd_index];
    tsh_model.ref_written[tsh_model.rotation] = next->ref_wr_base;
    tsh_model.rotation = (tsh_model.rotation + 1) % TSH_REF_BUFFERS;

    rotate_slot(TSH_STORE_DEC, &next->dec_wr_base, &next->dec_rd_base);
    rotate_slot(TSH_STORE_SPEC, &next->spec_wr_base, &next->spec_rd_base);
    rotate_slot(TSH_STORE_VEC, &next->vec_wr_base, &next->vec_rd_base);
    tsh_model.parity = 1 - tsh_model.parity;
  }

  regs->frame_in = (regs->frame_in + 1) & TSH_COUNTER_MASK;
  tsh_model.committed_any = 1;
  next->commit = tsh_model.commits++;
  if (next->commit < TSH_COMMIT_HISTORY) {
    tsh_model.commit_status[next->commit] = (uint8_t)status_value_of(next);
    tsh_model.commit_searched[next->commit] = next->process == TSH_PROCESS_SEARCH;
  }
}

void tsh_regs_error(uint32_t bits)
{
  tsh_registers_t *regs = &tsh_model.regs;

  /* every event sets its interrupt bit, even when its ERROR bit was already set */
  regs->error |= bits;
  if (bits & TSH_ERROR_INPUT_BITS)
    regs->irq_status |= TSH_IRQ_INPUT_ERROR;
  if (bits & TSH_ERROR_MEMORY_BITS)
    regs->irq_status |= TSH_IRQ_MEMORY_ERROR;
  regs->error_ever |= regs->error;
  regs->irq_ever |= regs->irq_status;
}

void tsh_regs_irq(uint32_t bits)
{
  tsh_registers_t *regs = &tsh_model.regs;

  regs->irq_status |= bits;
  regs->irq_ever |= regs->irq_status;
}

void tsh_regs_scene_cut(void)
{
  tsh_model.regs.scene_cuts = (tsh_model.regs.scene_cuts + 1) & TSH_COUNTER_MASK;
  tsh_regs_irq(TSH_IRQ_SCENE_CUT);
}

void tsh_regs_frame_done(void)
{
  tsh_registers_t *regs = &tsh_model.regs;

  tsh_regs_irq(TSH_IRQ_FRAME_DONE);
  regs->frame_out = (regs->frame_out + 1) & TSH_COUNTER_MASK;
}
