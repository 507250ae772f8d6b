#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tsh_model_corr.h"
#include "tsh_model_motion.h"

#define SPEC_POINT_BYTES 4
#define SPEC_WINDOW_BYTES (TSH_FFT_PLANE * SPEC_POINT_BYTES)
#define SPEC_WINDOW_ROW_PITCH 131072ull
#define DEC_SAMPLE_BYTES 2

/* the peaks of one frame pair, filled while the second frame is at the input */
typedef struct {
  int correlated;
  int reads_previous;
  int windows_x;
  int windows_y;
  tsh_window_peaks_t entry[TSH_WINDOWS_MAX];
  uint8_t spectrum_bad[TSH_WINDOWS_MAX];
} peak_table_t;

/* one answer of the peak table, in request order */
typedef struct {
  int commit;
  int wx;
  int wy;
  int ready;
} peak_answer_t;

typedef struct {
  int disabled;
  int reported;
  peak_table_t table[2];
  peak_table_t *building;
  peak_table_t *searching;
  int commit;
  int windows_x;
  int windows_y;
  uint8_t asked[TSH_WINDOWS_MAX];
  uint8_t late[TSH_WINDOWS_MAX];
  int late_count;
  int gave_peak;
  int every_block;
  peak_answer_t *answers;
  size_t answer_head;
  size_t answer_count;
  size_t answer_capacity;
  int bad_answers;
} peaks_state_t;

static peaks_state_t peaks;

static int window_index(int wx, int wy)
{
  return wy * TSH_WINDOW_COLUMNS_MAX + wx;
}

void tsh_peaks_enable(int enabled)
{
  peaks.disabled = !enabled;
}

void tsh_peaks_reported(int reported)
{
  peaks.reported = reported;
}

/* the enable and the reporting are properties of the build, so a reset keeps them */
void tsh_peaks_reset(void)
{
  memset(peaks.table, 0, sizeof(peaks.table));
  peaks.building = &peaks.table[0];
  peaks.searching = &peaks.table[1];
  peaks.commit = -1;
  peaks.windows_x = 0;
  peaks.windows_y = 0;
  memset(peaks.asked, 0, sizeof(peaks.asked));
  memset(peaks.late, 0, sizeof(peaks.late));
  peaks.late_count = 0;
  peaks.gave_peak = 0;
  peaks.every_block = 0;
  peaks.answer_head = 0;
  peaks.answer_count = 0;
  peaks.bad_answers = 0;
}

static void bad_answer(const char *what, int commit, int wx, int wy)
{
  if (peaks.bad_answers < 8)
    fprintf(stderr, "tsh_model: peak answer of frame %d window (%d, %d): %s\n", commit, wx, wy,
            what);
  peaks.bad_answers++;
}

/* every block of a searched frame's complete rows asks, so answers left over were never asked for */
static void drop_answers_before(int commit)
{
  while (peaks.answer_count > 0 && peaks.answers[peaks.answer_head].commit < commit) {
    const peak_answer_t *answer = &peaks.answers[peaks.answer_head];
    if (peaks.every_block && answer->commit == peaks.commit)
      bad_answer("no searched block asked for it", answer->commit, answer->wx, answer->wy);
    else if (answer->commit < TSH_COMMIT_HISTORY && !tsh_model.commit_searched[answer->commit])
      bad_answer("its frame is not searched", answer->commit, answer->wx, answer->wy);
    peaks.answer_head++;
    peaks.answer_count--;
  }
  if (peaks.answer_count == 0)
    peaks.answer_head = 0;
}

/* the frame at the input searches with the table of the frame before it */
void tsh_peaks_begin_frame(const tsh_context_t *ctx)
{
  peak_table_t *table = peaks.searching;

  drop_answers_before(ctx->commit);
  peaks.searching = peaks.building;
  peaks.building = table;
  memset(table, 0, sizeof(*table));
  table->correlated = ctx->process == TSH_PROCESS_SEARCH;

  /* a frame restarted by a cut starts its correlation before the cut is known */
  table->reads_previous = table->correlated || ctx->cut_restart;
  table->windows_x = ctx->width / TSH_WINDOW_PIXELS;
  table->windows_y = ctx->height / TSH_WINDOW_PIXELS;

  peaks.commit = ctx->commit;
  peaks.windows_x = table->windows_x;
  peaks.windows_y = table->windows_y;
  memset(peaks.asked, 0, sizeof(peaks.asked));
  memset(peaks.late, 0, sizeof(peaks.late));
  peaks.late_count = 0;
  peaks.gave_peak = 0;
  peaks.every_block = ctx->process == TSH_PROCESS_SEARCH && peaks.reported && !peaks.disabled;
}

void tsh_peaks_answer(int commit, int wx, int wy, int ready)
{
  peak_answer_t *answer;

  if (commit < peaks.commit) {
    bad_answer("its frame has already been searched", commit, wx, wy);
    return;
  }
  if (peaks.answer_head + peaks.answer_count == peaks.answer_capacity) {
    if (peaks.answer_head > 0) {
      memmove(peaks.answers, &peaks.answers[peaks.answer_head],
              peaks.answer_count * sizeof(peak_answer_t));
      peaks.answer_head = 0;
    } else {
      size_t capacity = peaks.answer_capacity ? 2 * peaks.answer_capacity : 1024;
      peak_answer_t *grown =
          (peak_answer_t *)realloc(peaks.answers, capacity * sizeof(peak_answer_t));
      if (grown == NULL) {
        fprintf(stderr, "tsh_model: out of memory\n");
        exit(1);
      }
      peaks.answers = grown;
      peaks.answer_capacity = capacity;
    }
  }
  answer = &peaks.answers[peaks.answer_head + peaks.answer_count++];
  answer->commit = commit;
  answer->wx = wx;
  answer->wy = wy;
  answer->ready = ready;
}

int tsh_peaks_bad_answers(void)
{
  return peaks.bad_answers;
}

int tsh_peaks_gave_peak(void)
{
  return peaks.gave_peak;
}

int tsh_peaks_late_count(void)
{
  return peaks.late_count;
}

/* the entry that the table holds for window (wx, wy) of the frame with context ctx */
void tsh_model_window_peaks(const tsh_context_t *ctx, int wx, int wy, tsh_window_peaks_t *out)
{
  const peak_table_t *table = peaks.searching;

  memset(out, 0, sizeof(*out));
  if (peaks.disabled || ctx->commit != peaks.commit || wx < 0 || wy < 0 ||
      wx >= table->windows_x || wy >= table->windows_y)
    return;
  *out = table->entry[window_index(wx, wy)];
}

/* readiness of the next answer, which must be for the window the block asks for */
static int next_answer(const tsh_context_t *ctx, int wx, int wy)
{
  const peak_answer_t *answer;

  if (!peaks.reported)
    return 1;
  drop_answers_before(ctx->commit);
  if (peaks.answer_count == 0 || peaks.answers[peaks.answer_head].commit != ctx->commit) {
    bad_answer("missing when the model searched the block", ctx->commit, wx, wy);
    return 1;
  }
  answer = &peaks.answers[peaks.answer_head];
  if (answer->wx != wx || answer->wy != wy)
    bad_answer("given for another window than the block asked for", answer->commit, answer->wx,
               answer->wy);
  peaks.answer_head++;
  peaks.answer_count--;
  return answer->ready;
}

/*
 * The requests of block (bx, by), in order: its own window, the horizontally and the
 * vertically nearest. A window is late when it is not ready at the own request of its
 * first block, and a late window gives nothing for the rest of the frame.
 */
void tsh_peaks_block(const tsh_context_t *ctx, int bx, int by, const tsh_peak_request_t request[3],
                     tsh_window_peaks_t out[3])
{
  const peak_table_t *table = peaks.searching;
  int role;

  for (role = 0; role < 3; role++) {
    int wx = request[role].wx;
    int wy = request[role].wy;
    int index = window_index(wx, wy);
    int ready;

    memset(&out[role], 0, sizeof(out[role]));
    if (peaks.disabled || ctx->commit != peaks.commit)
      continue;
    ready = next_answer(ctx, wx, wy);

    /* after a restarted frame no window holds a peak or can be late */
    if (!table->correlated)
      continue;
    if (role == 0 && bx == wx * TSH_WINDOW_PIXELS / TSH_BLOCK_WIDTH &&
        by == wy * TSH_WINDOW_PIXELS / TSH_BLOCK_HEIGHT) {
      peaks.asked[index] = 1;
      if (!ready) {
        peaks.late[index] = 1;
        peaks.late_count++;
        tsh_regs_error(TSH_ERROR_PEAK_LATE);
      }
    }
    if (peaks.late[index])
      continue;
    if (!ready) {
      if (peaks.asked[index])
        bad_answer("not ready after its first block found it ready", ctx->commit, wx, wy);
      continue;
    }
    if (!request[role].candidate)
      continue;
    out[role] = table->entry[index];
    if (out[role].peak[0].valid)
      peaks.gave_peak = 1;
  }
}

static void read_words(tsh_addr_t addr, uint32_t *words, size_t count)
{
  uint8_t bytes[SPEC_WINDOW_BYTES];
  size_t n;

  tsh_motion.undefined += (unsigned long)tsh_mem_read(addr, bytes, count * SPEC_POINT_BYTES);
  for (n = 0; n < count; n++) {
    words[n] = (uint32_t)bytes[4 * n] | (uint32_t)bytes[4 * n + 1] << 8 |
               (uint32_t)bytes[4 * n + 2] << 16 | (uint32_t)bytes[4 * n + 3] << 24;
  }
}

/* one window: its DEC samples, the previous spectrum, the transform and the stored spectrum */
static void correlate_window(const tsh_context_t *ctx, int wx, int wy)
{
  peak_table_t *table = peaks.building;
  const peak_table_t *previous_table = peaks.searching;
  int index = window_index(wx, wy);
  tsh_addr_t dec = (ctx->dec_wr_base + (tsh_addr_t)wy * TSH_DEC_WINDOW_ROW_PITCH +
                    (tsh_addr_t)wx * TSH_DEC_WINDOW_BYTES) &
                   TSH_ADDR_MASK;
  tsh_addr_t offset = (tsh_addr_t)wy * SPEC_WINDOW_ROW_PITCH + (tsh_addr_t)wx * SPEC_WINDOW_BYTES;
  tsh_addr_t spec_out = (ctx->spec_wr_base + offset) & TSH_ADDR_MASK;
  tsh_addr_t spec_in = (ctx->spec_rd_base + offset) & TSH_ADDR_MASK;
  uint8_t dec_bytes[TSH_FFT_PLANE * DEC_SAMPLE_BYTES];
  uint8_t spec_bytes[SPEC_WINDOW_BYTES];
  uint16_t samples[TSH_FFT_PLANE];
  uint32_t previous[TSH_FFT_PLANE];
  uint32_t spectrum[TSH_FFT_PLANE];
  tsh_corr_peaks_t found;
  int dec_error;
  int previous_usable = 0;
  int usable;
  int n;

  /* DEC samples, as the memory returns them even with an error response */
  tsh_motion.undefined += (unsigned long)tsh_mem_read(dec, dec_bytes, sizeof(dec_bytes));
  for (n = 0; n < TSH_FFT_PLANE; n++)
    samples[n] = (uint16_t)(dec_bytes[2 * n] | dec_bytes[2 * n + 1] << 8);
  dec_error = tsh_mem_read_response(dec, sizeof(dec_bytes)) != 0;
  if (dec_error)
    tsh_regs_error(TSH_ERROR_AUX_READ);

  /* the previous spectrum is read for every correlated window, and used when it is clean */
  usable = table->correlated && !dec_error;
  if (table->reads_previous) {
    if (tsh_mem_read_response(spec_in, SPEC_WINDOW_BYTES) != 0) {
      tsh_regs_error(TSH_ERROR_AUX_READ);
      usable = 0;
    }
    if (previous_table->spectrum_bad[index])
      usable = 0;
    previous_usable = table->correlated && !previous_table->spectrum_bad[index];
  }
  if (previous_usable)
    read_words(spec_in, previous, TSH_FFT_PLANE);

  tsh_corr_window(samples, table->correlated && previous_usable ? previous : NULL,
                  ctx->peak_frac, spectrum, &found, NULL);

  /* stored spectrum */
  for (n = 0; n < TSH_FFT_PLANE; n++) {
    spec_bytes[4 * n] = (uint8_t)spectrum[n];
    spec_bytes[4 * n + 1] = (uint8_t)(spectrum[n] >> 8);
    spec_bytes[4 * n + 2] = (uint8_t)(spectrum[n] >> 16);
    spec_bytes[4 * n + 3] = (uint8_t)(spectrum[n] >> 24);
  }
  tsh_mem_write(spec_out, spec_bytes, sizeof(spec_bytes));
  table->spectrum_bad[index] =
      (uint8_t)(dec_error || tsh_mem_write_response(spec_out, SPEC_WINDOW_BYTES) != 0);

  /* the window's entry for the next frame */
  if (!usable)
    return;
  table->entry[index].zero_pass = found.zero_pass;
  for (n = 0; n < TSH_PEAKS_PER_WINDOW; n++) {
    table->entry[index].peak[n].valid = found.peak[n].valid;
    table->entry[index].peak[n].x = found.peak[n].mv_x;
    table->entry[index].peak[n].y = found.peak[n].mv_y;
    table->entry[index].peak[n].height = found.peak[n].height;
  }
}

/* a window row is processed once its last decimated row is in memory */
void tsh_peaks_window_row(const tsh_context_t *ctx, int wy)
{
  int wx;

  if (peaks.disabled || !ctx->en)
    return;
  for (wx = 0; wx < peaks.building->windows_x; wx++)
    correlate_window(ctx, wx, wy);
}
