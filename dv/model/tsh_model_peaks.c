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
  int windows_x;
  int windows_y;
  tsh_window_peaks_t entry[TSH_WINDOWS_MAX];
  uint8_t spectrum_bad[TSH_WINDOWS_MAX];
} peak_table_t;

typedef struct {
  int commit;
  int wx;
  int wy;
} late_report_t;

typedef struct {
  int disabled;
  peak_table_t table[2];
  peak_table_t *building;
  peak_table_t *searching;
  int commit;
  int windows_x;
  int windows_y;
  uint8_t late[TSH_WINDOWS_MAX];
  uint8_t counted[TSH_WINDOWS_MAX];
  uint8_t used[TSH_WINDOWS_MAX];
  int late_count;
  int gave_peak;
  late_report_t *pending;
  size_t pending_count;
  size_t pending_capacity;
  int bad_reports;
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

/* the enable is a property of the build, so a reset keeps it */
void tsh_peaks_reset(void)
{
  memset(peaks.table, 0, sizeof(peaks.table));
  peaks.building = &peaks.table[0];
  peaks.searching = &peaks.table[1];
  peaks.commit = -1;
  peaks.windows_x = 0;
  peaks.windows_y = 0;
  memset(peaks.late, 0, sizeof(peaks.late));
  memset(peaks.counted, 0, sizeof(peaks.counted));
  memset(peaks.used, 0, sizeof(peaks.used));
  peaks.late_count = 0;
  peaks.gave_peak = 0;
  peaks.pending_count = 0;
  peaks.bad_reports = 0;
}

static void mark_late(int wx, int wy)
{
  int index = window_index(wx, wy);

  /* a late report after the window gave its peaks cannot be modelled */
  if (wx < 0 || wy < 0 || wx >= peaks.windows_x || wy >= peaks.windows_y ||
      (peaks.used[index] && !peaks.late[index])) {
    peaks.bad_reports++;
    return;
  }
  peaks.late[index] = 1;
}

/* the frame at the input searches with the table of the frame before it */
void tsh_peaks_begin_frame(const tsh_context_t *ctx)
{
  peak_table_t *table = peaks.searching;
  size_t kept = 0;
  size_t n;

  peaks.searching = peaks.building;
  peaks.building = table;
  memset(table, 0, sizeof(*table));
  table->correlated = ctx->process == TSH_PROCESS_SEARCH;
  table->windows_x = ctx->width / TSH_WINDOW_PIXELS;
  table->windows_y = ctx->height / TSH_WINDOW_PIXELS;

  peaks.commit = ctx->commit;
  peaks.windows_x = table->windows_x;
  peaks.windows_y = table->windows_y;
  memset(peaks.late, 0, sizeof(peaks.late));
  memset(peaks.counted, 0, sizeof(peaks.counted));
  memset(peaks.used, 0, sizeof(peaks.used));
  peaks.late_count = 0;
  peaks.gave_peak = 0;

  /* reports that came in before the model reached the frame */
  for (n = 0; n < peaks.pending_count; n++) {
    const late_report_t *report = &peaks.pending[n];
    if (report->commit == ctx->commit)
      mark_late(report->wx, report->wy);
    else if (report->commit > ctx->commit)
      peaks.pending[kept++] = *report;
    else
      peaks.bad_reports++;
  }
  peaks.pending_count = kept;
}

void tsh_peaks_late(int commit, int wx, int wy)
{
  late_report_t *report;

  if (commit == peaks.commit) {
    mark_late(wx, wy);
    return;
  }
  if (commit < peaks.commit) {
    peaks.bad_reports++;
    return;
  }
  if (peaks.pending_count == peaks.pending_capacity) {
    size_t capacity = peaks.pending_capacity ? 2 * peaks.pending_capacity : 64;
    late_report_t *grown =
        (late_report_t *)realloc(peaks.pending, capacity * sizeof(late_report_t));
    if (grown == NULL) {
      fprintf(stderr, "tsh_model: out of memory\n");
      exit(1);
    }
    peaks.pending = grown;
    peaks.pending_capacity = capacity;
  }
  report = &peaks.pending[peaks.pending_count++];
  report->commit = commit;
  report->wx = wx;
  report->wy = wy;
}

int tsh_peaks_bad_reports(void)
{
  return peaks.bad_reports;
}

int tsh_peaks_gave_peak(void)
{
  return peaks.gave_peak;
}

int tsh_peaks_late_count(void)
{
  return peaks.late_count;
}

/* a late window has no valid peak for the whole frame and is counted once */
void tsh_model_window_peaks(const tsh_context_t *ctx, int wx, int wy, tsh_window_peaks_t *out)
{
  const peak_table_t *table = peaks.searching;
  int index = window_index(wx, wy);
  int n;

  memset(out, 0, sizeof(*out));
  if (peaks.disabled || ctx->commit != peaks.commit || wx >= table->windows_x ||
      wy >= table->windows_y)
    return;

  peaks.used[index] = 1;
  if (peaks.late[index]) {
    if (!peaks.counted[index]) {
      peaks.counted[index] = 1;
      peaks.late_count++;
      tsh_regs_error(TSH_ERROR_PEAK_LATE);
    }
    return;
  }

  *out = table->entry[index];
  for (n = 0; n < TSH_PEAKS_PER_WINDOW; n++) {
    if (out->peak[n].valid)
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
  if (table->correlated) {
    if (tsh_mem_read_response(spec_in, SPEC_WINDOW_BYTES) != 0) {
      tsh_regs_error(TSH_ERROR_AUX_READ);
      usable = 0;
    }
    if (previous_table->spectrum_bad[index])
      usable = 0;
    previous_usable = !previous_table->spectrum_bad[index];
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
