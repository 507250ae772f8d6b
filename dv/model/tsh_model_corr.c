#include <stddef.h>
#include <string.h>

#include "tsh_model_corr.h"

#define SEED_FIRST 32
#define SEED_COUNT 96
#define CROSS_LIMIT (1 << 17)
#define HEIGHT_MAX 65535u
#define FIT_MAX 4
#define HALF_PELS 8
#define RANGE_X 96
#define RANGE_Y 48

const int32_t tsh_corr_seed[SEED_COUNT] = {
    65030, 64052, 63117, 62222, 61363, 60540, 59748, 58987, 58254, 57548, 56867, 56210,
    55574, 54960, 54366, 53791, 53233, 52693, 52169, 51660, 51165, 50685, 50218, 49763,
    49321, 48890, 48470, 48061, 47663, 47273, 46894, 46523, 46161, 45807, 45462, 45124,
    44793, 44470, 44153, 43843, 43540, 43243, 42951, 42666, 42386, 42112, 41843, 41579,
    41320, 41065, 40816, 40571, 40330, 40093, 39861, 39632, 39408, 39187, 38970, 38756,
    38546, 38340, 38136, 37936, 37739, 37545, 37354, 37166, 36980, 36798, 36618, 36441,
    36266, 36093, 35924, 35756, 35591, 35428, 35267, 35109, 34953, 34798, 34646, 34496,
    34347, 34201, 34056, 33913, 33772, 33633, 33496, 33360, 33225, 33093, 32962, 32832};

static int64_t floor_shift(int64_t value, int shift)
{
  if (value >= 0) {
    return value >> shift;
  }
  return -((-value - 1) >> shift) - 1;
}

static int floor_log2(uint64_t value)
{
  int bit = -1;

  while (value != 0) {
    value >>= 1;
    bit++;
  }
  return bit;
}

static int32_t low_half(uint32_t word)
{
  return (int32_t)(int16_t)(uint16_t)(word & 0xFFFFu);
}

static int32_t high_half(uint32_t word)
{
  return (int32_t)(int16_t)(uint16_t)(word >> 16);
}

static int64_t limit(int64_t value, int64_t low, int64_t high)
{
  return value < low ? low : value > high ? high : value;
}

uint32_t tsh_corr_normalize(tsh_fft_point_t point)
{
  int64_t a = point.re;
  int64_t b = point.im;
  int64_t q = a * a + b * b;
  int k;
  int64_t m;
  int64_t r0;
  int64_t s;
  int64_t t;
  int64_t r1;
  int64_t re;
  int64_t im;

  if (q == 0) {
    return 0;
  }

  /* seed and one newton step */
  k = floor_log2((uint64_t)q) / 2;
  m = 14 - 2 * k >= 0 ? q << (14 - 2 * k) : q >> (2 * k - 14);
  r0 = tsh_corr_seed[(m >> 9) - SEED_FIRST];
  s = (r0 * r0 + (1 << 15)) >> 16;
  t = (m * s + (1 << 13)) >> 14;
  r1 = floor_shift(r0 * (3 * ((int64_t)1 << 16) - t) + ((int64_t)1 << 16), 17);

  re = floor_shift(a * r1 + ((int64_t)1 << (k + 1)), k + 2);
  im = floor_shift(b * r1 + ((int64_t)1 << (k + 1)), k + 2);
  return ((uint32_t)(uint16_t)im << 16) | (uint32_t)(uint16_t)re;
}

tsh_fft_point_t tsh_corr_cross(uint32_t current, uint32_t previous, int u, int v)
{
  int64_t sr = low_half(current);
  int64_t si = high_half(current);
  int64_t pr = low_half(previous);
  int64_t pi = high_half(previous);
  int u_low = u == 0 || u == 1 || u == TSH_FFT_SIZE - 1;
  int v_low = v == 0 || v == 1 || v == TSH_FFT_SIZE - 1;
  tsh_fft_point_t g;

  /* the nine points around zero frequency carry the mean, so they are cleared */
  if (u_low && v_low) {
    g.re = 0;
    g.im = 0;
    return g;
  }
  g.re = (int32_t)limit(floor_shift(sr * pr + si * pi + (1 << 10), 11), -CROSS_LIMIT, CROSS_LIMIT - 1);
  g.im = (int32_t)limit(floor_shift(si * pr - sr * pi + (1 << 10), 11), -CROSS_LIMIT, CROSS_LIMIT - 1);
  return g;
}

unsigned tsh_corr_height(int32_t rho, int shift)
{
  int64_t h = floor_shift((int64_t)rho + ((int64_t)1 << (shift + 1)), shift + 2);

  return (unsigned)limit(h, 0, HEIGHT_MAX);
}

static int32_t plane_at(const tsh_fft_point_t plane[TSH_FFT_PLANE], int x, int y)
{
  x &= TSH_FFT_SIZE - 1;
  y &= TSH_FFT_SIZE - 1;
  return plane[TSH_FFT_SIZE * y + x].re;
}

static int local_maximum(const tsh_fft_point_t plane[TSH_FFT_PLANE], int x, int y)
{
  int32_t c = plane_at(plane, x, y);

  return c > plane_at(plane, x - 1, y - 1) && c > plane_at(plane, x, y - 1) &&
         c > plane_at(plane, x + 1, y - 1) && c > plane_at(plane, x - 1, y) &&
         c >= plane_at(plane, x + 1, y) && c >= plane_at(plane, x - 1, y + 1) &&
         c >= plane_at(plane, x, y + 1) && c >= plane_at(plane, x + 1, y + 1);
}

static int parabolic(int64_t l, int64_t c, int64_t r)
{
  int64_t n = r - l;
  int64_t e = 2 * c - l - r;
  int64_t magnitude = n < 0 ? -n : n;
  int64_t quotient = (8 * magnitude + e) / (2 * e);

  return (int)(n < 0 ? -quotient : quotient);
}

static int signed_position(int index)
{
  return index >= TSH_FFT_SIZE / 2 ? index - TSH_FFT_SIZE : index;
}

void tsh_corr_peaks(const tsh_fft_point_t plane[TSH_FFT_PLANE], int l3, int peak_frac,
                    tsh_corr_peaks_t *peaks)
{
  int chosen[TSH_CORR_PEAKS];
  int count = 0;
  int kept = 0;
  unsigned first_height;

  memset(peaks, 0, sizeof(*peaks));

  /* four highest maxima, ties to the lower index */
  for (int index = 0; index < TSH_FFT_PLANE; index++) {
    int x = index % TSH_FFT_SIZE;
    int y = index / TSH_FFT_SIZE;
    int slot;

    if (tsh_corr_height(plane[index].re, l3) < 1 || !local_maximum(plane, x, y)) {
      continue;
    }
    slot = count < TSH_CORR_PEAKS ? count : TSH_CORR_PEAKS;
    while (slot > 0 && plane[chosen[slot - 1]].re < plane[index].re) {
      if (slot < TSH_CORR_PEAKS) {
        chosen[slot] = chosen[slot - 1];
      }
      slot--;
    }
    if (slot < TSH_CORR_PEAKS) {
      chosen[slot] = index;
      if (count < TSH_CORR_PEAKS) {
        count++;
      }
    }
  }
  peaks->found = count;

  /* fit, scale and range gate */
  for (int i = 0; i < count; i++) {
    int x = chosen[i] % TSH_FFT_SIZE;
    int y = chosen[i] / TSH_FFT_SIZE;
    int64_t c = plane_at(plane, x, y);
    int fx = parabolic(plane_at(plane, x - 1, y), c, plane_at(plane, x + 1, y));
    int fy = parabolic(plane_at(plane, x, y - 1), c, plane_at(plane, x, y + 1));
    int mv_x = -(HALF_PELS * signed_position(x) + fx);
    int mv_y = -(HALF_PELS * signed_position(y) + fy);
    tsh_corr_peak_t *entry;

    if (mv_x < -RANGE_X || mv_x > RANGE_X || mv_y < -RANGE_Y || mv_y > RANGE_Y) {
      continue;
    }
    entry = &peaks->peak[kept++];
    entry->valid = 1;
    entry->mv_x = mv_x;
    entry->mv_y = mv_y;
    entry->height = tsh_corr_height((int32_t)c, l3);
    entry->x = x;
    entry->y = y;
    entry->fx = fx;
    entry->fy = fy;
  }

  /* zero test */
  first_height = peaks->peak[0].valid ? peaks->peak[0].height : 0;
  peaks->zero_height = tsh_corr_height(plane[0].re, l3);
  peaks->zero_pass = peaks->zero_height >= (((unsigned)peak_frac * first_height) >> 8);
}

void tsh_corr_window(const uint16_t samples[TSH_FFT_PLANE], const uint32_t *previous,
                     int peak_frac, uint32_t spectrum[TSH_FFT_PLANE], tsh_corr_peaks_t *peaks,
                     tsh_corr_trace_t *trace)
{
  static tsh_corr_trace_t local;
  tsh_corr_trace_t *work = trace != NULL ? trace : &local;

  memset(work, 0, sizeof(*work));

  /* forward transform */
  work->l0 = tsh_fft_window_input(samples, work->input);
  tsh_fft_pass(TSH_FFT_FORWARD_ROWS, 0, work->input, work->rows);
  work->l1 = tsh_fft_block_shift(work->rows);
  tsh_fft_pass(TSH_FFT_FORWARD_COLUMNS, work->l1, work->rows, work->spectrum);
  for (int i = 0; i < TSH_FFT_PLANE; i++) {
    spectrum[i] = tsh_corr_normalize(work->spectrum[i]);
  }

  memset(peaks, 0, sizeof(*peaks));
  if (previous == NULL) {
    return;
  }

  /* cross-power and inverse transform */
  for (int i = 0; i < TSH_FFT_PLANE; i++) {
    work->cross[i] = tsh_corr_cross(spectrum[i], previous[i], i % TSH_FFT_SIZE, i / TSH_FFT_SIZE);
  }
  tsh_fft_pass(TSH_FFT_INVERSE_COLUMNS, 0, work->cross, work->columns);
  work->l3 = tsh_fft_block_shift(work->columns);
  tsh_fft_pass(TSH_FFT_INVERSE_ROWS, work->l3, work->columns, work->plane);

  tsh_corr_peaks(work->plane, work->l3, peak_frac, peaks);
}
