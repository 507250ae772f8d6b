#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tsh_model.h"
#include "tsh_model_internal.h"
#include "tsh_model_motion.h"

tsh_model_t tsh_model;

static void require_init(const char *caller)
{
  if (tsh_model.max_line_width == 0) {
    fprintf(stderr, "tsh_model: %s called before tsh_model_init\n", caller);
    exit(1);
  }
}

void tsh_model_init(int max_line_width, int cache_kb, int max_outstanding_reads)
{
  if (max_line_width < 640 || max_line_width > 4096 || max_line_width % 64 != 0 ||
      cache_kb < 16 || cache_kb > 128 || (cache_kb & (cache_kb - 1)) != 0 ||
      max_outstanding_reads < 8 || max_outstanding_reads > 32) {
    fprintf(stderr, "tsh_model: parameters %d %d %d are out of range\n", max_line_width, cache_kb,
            max_outstanding_reads);
    exit(1);
  }

  tsh_model.max_line_width = max_line_width;
  tsh_model.cache_kb = cache_kb;
  tsh_model.max_outstanding_reads = max_outstanding_reads;
  tsh_regs_reset();
  tsh_frame_reset();
  tsh_model.output_head = 0;
  tsh_model.output_count = 0;

  /* the memory system is reset with the block, so the image restarts empty */
  tsh_mem_clear();
}

/* without the correlation unit no SPEC slot is written and no window has a valid peak */
void tsh_model_correlation(int built)
{
  tsh_peaks_enable(built);
}

void tsh_model_apb_write(int addr, unsigned data, int strb)
{
  require_init("tsh_model_apb_write");
  tsh_regs_write_strobed((unsigned)addr & 0xFFFu, data, (unsigned)strb & 0xFu);
}

void tsh_model_input_beat(const svBitVecVal *tdata, int tuser, int tlast)
{
  uint32_t data[TSH_BEAT_WORDS];
  int word;

  require_init("tsh_model_input_beat");
  for (word = 0; word < TSH_BEAT_WORDS; word++)
    data[word] = tdata[word];
  tsh_frame_beat(data, tuser != 0, tlast != 0);
}

void tsh_model_read_error(long long addr_lo, long long addr_hi, int resp)
{
  tsh_mem_read_error((tsh_addr_t)addr_lo, (tsh_addr_t)addr_hi, resp);
}

void tsh_model_write_error(long long addr_lo, long long addr_hi, int resp)
{
  tsh_mem_write_error((tsh_addr_t)addr_lo, (tsh_addr_t)addr_hi, resp);
}

void tsh_output_push(const uint32_t data[TSH_BEAT_WORDS], int user, int last)
{
  tsh_model_t *model = &tsh_model;
  tsh_beat_t *beat;

  /* grow the ring, unwrapping it into the new space */
  if (model->output_count == model->output_capacity) {
    size_t capacity = model->output_capacity ? 2 * model->output_capacity : 4096;
    tsh_beat_t *grown = (tsh_beat_t *)malloc(capacity * sizeof(tsh_beat_t));
    size_t index;
    if (grown == NULL) {
      fprintf(stderr, "tsh_model: out of memory\n");
      exit(1);
    }
    for (index = 0; index < model->output_count; index++)
      grown[index] = model->output[(model->output_head + index) % model->output_capacity];
    free(model->output);
    model->output = grown;
    model->output_capacity = capacity;
    model->output_head = 0;
  }

  beat = &model->output[(model->output_head + model->output_count) % model->output_capacity];
  memcpy(beat->data, data, sizeof(beat->data));
  beat->user = user;
  beat->last = last;
  model->output_count++;
}

int tsh_model_output_count(void)
{
  return (int)(tsh_model.output_count < 0x7FFFFFFF ? tsh_model.output_count : 0x7FFFFFFF);
}

int tsh_model_output_pop(svBitVecVal *tdata, int *tuser, int *tlast)
{
  tsh_model_t *model = &tsh_model;
  const tsh_beat_t *beat;
  int word;

  if (model->output_count == 0)
    return 0;

  beat = &model->output[model->output_head];
  for (word = 0; word < TSH_BEAT_WORDS; word++)
    tdata[word] = beat->data[word];
  *tuser = beat->user;
  *tlast = beat->last;
  model->output_head = (model->output_head + 1) % model->output_capacity;
  model->output_count--;
  return 1;
}

int tsh_model_mem_count(void)
{
  return (int)tsh_mem_count();
}

void tsh_model_mem_get(int index, long long *addr, svBitVecVal *data, unsigned *strb)
{
  tsh_addr_t beat_addr;
  uint8_t bytes[TSH_BEAT_BYTES];
  uint32_t beat_strb;
  int word;

  tsh_mem_get(index < 0 ? tsh_mem_count() : (size_t)index, &beat_addr, bytes, &beat_strb);
  *addr = (long long)beat_addr;
  for (word = 0; word < TSH_BEAT_DATA_WORDS; word++) {
    data[word] = (uint32_t)bytes[4 * word] | (uint32_t)bytes[4 * word + 1] << 8 |
                 (uint32_t)bytes[4 * word + 2] << 16 | (uint32_t)bytes[4 * word + 3] << 24;
  }
  *strb = beat_strb;
}

int tsh_model_undefined_reads(void)
{
  return (int)(tsh_motion.undefined < 0x7FFFFFFFul ? tsh_motion.undefined : 0x7FFFFFFFul);
}

unsigned tsh_model_reg_read(int addr)
{
  return tsh_regs_read((unsigned)addr & 0xFFFu);
}

/* frame counts commits since reset from 0 */
void tsh_model_peak_answer(int frame, int window_x, int window_y, int ready)
{
  tsh_peaks_answer(frame, window_x, window_y, ready);
}

void tsh_model_peak_reporting(int reported)
{
  tsh_peaks_reported(reported);
}

int tsh_model_bad_peak_answers(void)
{
  return tsh_peaks_bad_answers();
}

int tsh_model_publications(void)
{
  return (int)tsh_stats_publications();
}

unsigned tsh_model_published(int index, int addr)
{
  return index < 0 ? 0 : tsh_stats_published((size_t)index, (unsigned)addr & 0xFFCu);
}

int tsh_model_published_frame(int index)
{
  return index < 0 ? -1 : tsh_stats_published_commit((size_t)index);
}

unsigned tsh_model_status_ever(int addr)
{
  if (addr == TSH_REG_ERROR)
    return tsh_model.regs.error_ever;
  if (addr == TSH_REG_IRQ_STATUS)
    return tsh_model.regs.irq_ever;
  return 0;
}

/* RESTARTED, EN_ACTIVE and BYPASS_ACTIVE as committed, or -1 for a frame not yet committed */
int tsh_model_commit_status(int frame)
{
  if (frame < 0 || frame >= tsh_model.commits || frame >= TSH_COMMIT_HISTORY)
    return -1;
  return tsh_model.commit_status[frame];
}

/* 1 when the frame was searched, 0 when it was restarted, also by a scene cut, or left unchanged */
int tsh_model_commit_searched(int frame)
{
  if (frame < 0 || frame >= tsh_model.commits || frame >= TSH_COMMIT_HISTORY)
    return -1;
  return tsh_model.commit_searched[frame];
}

const tsh_context_t *tsh_model_context(void)
{
  return &tsh_model.frame.ctx;
}
