#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tsh_model_motion.h"

#define LUMA_BIN_SHIFT 8
#define DIFF_BIN_SHIFT 9
#define MEAN_MASK 0xFFu
#define LOW_SHIFT 16

typedef struct {
  uint32_t confidence;
  uint32_t peak_late;
  uint16_t hist[TSH_HIST_ENTRIES];
  int commit;
} tsh_publication_t;

typedef struct {
  int searched;
  unsigned blocks;
  unsigned low;
  unsigned long sum;
  uint16_t hist[TSH_HIST_ENTRIES];
  unsigned threshold;
  int cut;
  tsh_publication_t *history;
  size_t count;
  size_t capacity;
} stats_state_t;

static stats_state_t stats;

static void publish(const tsh_publication_t *shown)
{
  if (stats.count == stats.capacity) {
    size_t capacity = stats.capacity ? 2 * stats.capacity : 16;
    tsh_publication_t *grown =
        (tsh_publication_t *)realloc(stats.history, capacity * sizeof(tsh_publication_t));
    if (grown == NULL) {
      fprintf(stderr, "tsh_model: out of memory\n");
      exit(1);
    }
    stats.history = grown;
    stats.capacity = capacity;
  }
  stats.history[stats.count++] = *shown;
}

/* the reset values are the first entry of the history */
void tsh_stats_reset(void)
{
  tsh_publication_t zero;

  stats.searched = 0;
  stats.cut = 0;
  stats.count = 0;
  memset(&zero, 0, sizeof(zero));
  zero.commit = -1;
  publish(&zero);
}

void tsh_stats_begin_frame(const tsh_context_t *ctx)
{
  unsigned frame_blocks =
      (unsigned)(ctx->width / TSH_BLOCK_WIDTH) * (unsigned)(ctx->height / TSH_BLOCK_HEIGHT);

  stats.searched = ctx->process == TSH_PROCESS_SEARCH;
  stats.blocks = 0;
  stats.low = 0;
  stats.sum = 0;
  memset(stats.hist, 0, sizeof(stats.hist));
  stats.threshold = ((unsigned)ctx->cut_frac * frame_blocks) >> 8;
  stats.cut = 0;
}

static unsigned absolute_difference(int a, int b)
{
  return (unsigned)(a > b ? a - b : b - a);
}

unsigned tsh_block_activity_sum(const int luma[TSH_BLOCK_HEIGHT][TSH_BLOCK_WIDTH])
{
  unsigned activity = 0;
  int i;
  int j;

  for (j = 0; j < TSH_BLOCK_HEIGHT; j++) {
    for (i = 0; i + 1 < TSH_BLOCK_WIDTH; i++)
      activity += absolute_difference(luma[j][i + 1], luma[j][i]);
  }
  for (j = 0; j + 1 < TSH_BLOCK_HEIGHT; j++) {
    for (i = 0; i < TSH_BLOCK_WIDTH; i++)
      activity += absolute_difference(luma[j + 1][i], luma[j][i]);
  }
  return activity;
}

/* the activity of the statistics, saturated to 16 bits */
unsigned tsh_block_activity(unsigned activity_sum)
{
  return activity_sum < TSH_COUNT_MAX ? activity_sum : TSH_COUNT_MAX;
}

/* a FILTER block whose zero vector costs at most 5 sigma more SAD than its final vector */
int tsh_block_still(int mode, unsigned sad, unsigned zero_sad, int zero_sad_valid,
                    unsigned sigma)
{
  if (mode != TSH_MODE_FILTER || !zero_sad_valid)
    return 0;
  return zero_sad <= sad + TSH_STILL_SIGMAS * sigma;
}

/* one block of a complete row, in block order, and whether it declares a scene cut */
int tsh_stats_block(const tsh_context_t *ctx, int confidence, int still, int flat, unsigned mean,
                    unsigned zero_sad)
{
  unsigned diff_bin = zero_sad >> DIFF_BIN_SHIFT;
  size_t entry;

  stats.blocks++;
  stats.sum += (unsigned long)confidence;
  if (confidence < TSH_CONFIDENCE_LOW)
    stats.low++;

  if (flat && still) {
    if (diff_bin > TSH_HIST_DIFF_BINS - 1)
      diff_bin = TSH_HIST_DIFF_BINS - 1;
    entry = (size_t)(TSH_HIST_DIFF_BINS * (mean >> LUMA_BIN_SHIFT) + diff_bin);
    if (stats.hist[entry] < TSH_COUNT_MAX)
      stats.hist[entry]++;
  }

  if (stats.cut || ctx->cut_frac == 0 || !tsh_peaks_gave_peak() || stats.low < stats.threshold)
    return 0;
  stats.cut = 1;
  tsh_regs_scene_cut();
  return 1;
}

int tsh_stats_cut(void)
{
  return stats.cut;
}

/* a restarted frame publishes zero statistics, a frame with EN clear publishes nothing */
void tsh_stats_end_frame(const tsh_context_t *ctx)
{
  tsh_publication_t shown;
  unsigned low;

  if (ctx->process == TSH_PROCESS_UNCHANGED)
    return;
  memset(&shown, 0, sizeof(shown));
  shown.commit = ctx->commit;
  if (stats.searched) {
    /* the low-confidence count saturates like the histogram */
    low = stats.low < TSH_COUNT_MAX ? stats.low : TSH_COUNT_MAX;
    shown.confidence = (uint32_t)low << LOW_SHIFT;
    if (stats.blocks > 0)
      shown.confidence |= (uint32_t)(stats.sum / stats.blocks) & MEAN_MASK;
    shown.peak_late = (uint32_t)tsh_peaks_late_count();
    memcpy(shown.hist, stats.hist, sizeof(shown.hist));
  }
  publish(&shown);
  stats.searched = 0;
}

static uint32_t publication_read(const tsh_publication_t *shown, unsigned addr)
{
  if (addr == TSH_REG_CONFIDENCE)
    return shown->confidence;
  if (addr == TSH_REG_PEAK_LATE)
    return shown->peak_late;
  if (addr >= TSH_REG_HIST && addr < TSH_REG_HIST_END)
    return shown->hist[(addr - TSH_REG_HIST) / 4];
  return 0;
}

uint32_t tsh_stats_read(unsigned addr)
{
  return publication_read(&stats.history[stats.count - 1], addr);
}

size_t tsh_stats_publications(void)
{
  return stats.count;
}

uint32_t tsh_stats_published(size_t index, unsigned addr)
{
  return index < stats.count ? publication_read(&stats.history[index], addr) : 0;
}

int tsh_stats_published_commit(size_t index)
{
  return index < stats.count ? stats.history[index].commit : -1;
}
