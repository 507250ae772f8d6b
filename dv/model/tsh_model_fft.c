#include "tsh_model_corr.h"

#define WINDOW_HALF 16
#define WINDOW_BANDS 16
#define WINDOW_BAND_OFFSET 16
#define WINDOW_SHIFT 32
#define WINDOW_ROUND ((int64_t)1 << (WINDOW_SHIFT - 1))
#define GUARD_BITS 4
#define TWIDDLE_BITS 14
#define BLOCK_TOP_BIT 17
#define BLOCK_SHIFT_EMPTY 18

const int32_t tsh_fft_window_coefficients[WINDOW_HALF] = {
    158,   1411,  3869,  7438,  11980, 17321, 23256, 29556,
    35980, 42280, 48215, 53556, 58098, 61667, 64125, 65378};

const int32_t tsh_fft_twiddle_cos[22] = {
    16384,  16069,  15137,  13623,  11585,  9102,   6270,   3196,   0,      -3196,  -6270,
    -9102,  -11585, -13623, -15137, -16069, -16384, -16069, -15137, -13623, -11585, -9102};

const int32_t tsh_fft_twiddle_sin[22] = {
    0,      -3196,  -6270,  -9102,  -11585, -13623, -15137, -16069, -16384, -16069, -15137,
    -13623, -11585, -9102,  -6270,  -3196,  0,      3196,   6270,   9102,   11585,  13623};

static int32_t largest_internal;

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

static int32_t coefficient(int n)
{
  return tsh_fft_window_coefficients[n < WINDOW_HALF ? n : TSH_FFT_SIZE - 1 - n];
}

static int reverse5(int k)
{
  int r = 0;

  for (int bit = 0; bit < 5; bit++) {
    r |= ((k >> bit) & 1) << (4 - bit);
  }
  return r;
}

static void note_internal(int64_t value)
{
  int64_t magnitude = value < 0 ? -value : value;

  if (magnitude > largest_internal) {
    largest_internal = (int32_t)(magnitude > INT32_MAX ? INT32_MAX : magnitude);
  }
}

static void minus_j(int64_t *re, int64_t *im)
{
  int64_t old_re = *re;

  *re = *im;
  *im = -old_re;
}

static void twiddle(int64_t *re, int64_t *im, int e)
{
  int64_t c = tsh_fft_twiddle_cos[e];
  int64_t s = tsh_fft_twiddle_sin[e];
  int64_t new_re = floor_shift(*re * c - *im * s + (1 << (TWIDDLE_BITS - 1)), TWIDDLE_BITS);
  int64_t new_im = floor_shift(*re * s + *im * c + (1 << (TWIDDLE_BITS - 1)), TWIDDLE_BITS);

  *re = new_re;
  *im = new_im;
  note_internal(new_re);
  note_internal(new_im);
}

int32_t tsh_fft_largest_internal(int clear)
{
  int32_t value = largest_internal;

  if (clear) {
    largest_internal = 0;
  }
  return value;
}

int tsh_fft_window_input(const uint16_t samples[TSH_FFT_PLANE], tsh_fft_point_t out[TSH_FFT_PLANE])
{
  int64_t sum = 0;
  int64_t mean;
  int64_t band_top[WINDOW_BANDS];
  int64_t bound = 0;
  int l0;

  for (int i = 0; i < TSH_FFT_PLANE; i++) {
    sum += samples[i];
  }
  mean = sum >> 10;

  /* scale from the largest deviation per band */
  for (int j = 0; j < WINDOW_BANDS; j++) {
    band_top[j] = -1;
  }
  for (int y = 0; y < TSH_FFT_SIZE; y++) {
    for (int x = 0; x < TSH_FFT_SIZE; x++) {
      int64_t product = (int64_t)coefficient(x) * coefficient(y);
      int64_t d = (int64_t)samples[TSH_FFT_SIZE * y + x] - mean;
      int64_t magnitude = d < 0 ? -d : d;
      int band = floor_log2((uint64_t)product) - WINDOW_BAND_OFFSET;

      if (band < 0) {
        band = 0;
      }
      if (magnitude > band_top[band]) {
        band_top[band] = magnitude;
      }
    }
  }
  for (int j = 0; j < WINDOW_BANDS; j++) {
    if (band_top[j] > 0 && band_top[j] * ((int64_t)1 << (j + 1)) > bound) {
      bound = band_top[j] * ((int64_t)1 << (j + 1));
    }
  }
  l0 = bound == 0 ? 0 : 33 - floor_log2((uint64_t)bound);

  /* mean removal and exact window */
  for (int y = 0; y < TSH_FFT_SIZE; y++) {
    for (int x = 0; x < TSH_FFT_SIZE; x++) {
      int64_t product = (int64_t)coefficient(x) * coefficient(y);
      int64_t d = (int64_t)samples[TSH_FFT_SIZE * y + x] - mean;
      int64_t scaled = d * product * ((int64_t)1 << l0);

      out[TSH_FFT_SIZE * y + x].re = (int32_t)floor_shift(scaled + WINDOW_ROUND, WINDOW_SHIFT);
      out[TSH_FFT_SIZE * y + x].im = 0;
    }
  }
  return l0;
}

void tsh_fft_transform(const tsh_fft_point_t in[TSH_FFT_SIZE], tsh_fft_point_t out[TSH_FFT_SIZE])
{
  int64_t re[TSH_FFT_SIZE];
  int64_t im[TSH_FFT_SIZE];

  for (int n = 0; n < TSH_FFT_SIZE; n++) {
    re[n] = (int64_t)in[n].re * (1 << GUARD_BITS);
    im[n] = (int64_t)in[n].im * (1 << GUARD_BITS);
  }

  for (int span = TSH_FFT_SIZE / 2; span >= 1; span /= 2) {
    /* butterflies */
    for (int p = 0; p < TSH_FFT_SIZE; p++) {
      if (p % (2 * span) < span) {
        int64_t sum_re = floor_shift(re[p] + re[p + span] + 1, 1);
        int64_t sum_im = floor_shift(im[p] + im[p + span] + 1, 1);
        int64_t diff_re = floor_shift(re[p] - re[p + span] + 1, 1);
        int64_t diff_im = floor_shift(im[p] - im[p + span] + 1, 1);

        re[p] = sum_re;
        im[p] = sum_im;
        re[p + span] = diff_re;
        im[p + span] = diff_im;
        note_internal(sum_re);
        note_internal(sum_im);
        note_internal(diff_re);
        note_internal(diff_im);
      }
    }

    /* rotations between stages */
    for (int p = 0; p < TSH_FFT_SIZE; p++) {
      switch (span) {
        case 16:
          if (p >= 24) {
            minus_j(&re[p], &im[p]);
          }
          break;
        case 8:
          twiddle(&re[p], &im[p], (p % 8) * (((p >> 4) & 1) + 2 * ((p >> 3) & 1)));
          break;
        case 4:
          if (p % 8 >= 6) {
            minus_j(&re[p], &im[p]);
          }
          break;
        case 2:
          twiddle(&re[p], &im[p], 4 * (p & 1) * (((p >> 2) & 1) + 2 * ((p >> 1) & 1)));
          break;
        default:
          break;
      }
    }
  }

  for (int k = 0; k < TSH_FFT_SIZE; k++) {
    out[k].re = (int32_t)floor_shift(re[reverse5(k)] + 8, GUARD_BITS);
    out[k].im = (int32_t)floor_shift(im[reverse5(k)] + 8, GUARD_BITS);
  }
}

int tsh_fft_block_shift(const tsh_fft_point_t points[TSH_FFT_PLANE])
{
  uint32_t ored = 0;

  for (int i = 0; i < TSH_FFT_PLANE; i++) {
    ored |= (uint32_t)(points[i].re >= 0 ? points[i].re : -points[i].re - 1);
    ored |= (uint32_t)(points[i].im >= 0 ? points[i].im : -points[i].im - 1);
  }
  if (ored == 0) {
    return BLOCK_SHIFT_EMPTY;
  }
  return BLOCK_TOP_BIT - floor_log2(ored);
}

int32_t tsh_fft_shifted(int32_t value, int shift)
{
  if (shift < 0) {
    return (int32_t)floor_shift((int64_t)value + 1, 1);
  }
  return (int32_t)((int64_t)value * ((int64_t)1 << shift));
}

void tsh_fft_pass(int pass, int shift, const tsh_fft_point_t in[TSH_FFT_PLANE],
                  tsh_fft_point_t out[TSH_FFT_PLANE])
{
  int along_rows = pass == TSH_FFT_FORWARD_ROWS || pass == TSH_FFT_INVERSE_ROWS;
  int conjugate = pass == TSH_FFT_INVERSE_COLUMNS;
  tsh_fft_point_t line[TSH_FFT_SIZE];
  tsh_fft_point_t result[TSH_FFT_SIZE];

  /* the inverse column pass reads (Gr, -Gi), the other passes take their input as it is */
  for (int outer = 0; outer < TSH_FFT_SIZE; outer++) {
    for (int n = 0; n < TSH_FFT_SIZE; n++) {
      int index = along_rows ? TSH_FFT_SIZE * outer + n : TSH_FFT_SIZE * n + outer;

      line[n].re = tsh_fft_shifted(in[index].re, shift);
      line[n].im = tsh_fft_shifted(conjugate ? -in[index].im : in[index].im, shift);
    }
    tsh_fft_transform(line, result);
    for (int k = 0; k < TSH_FFT_SIZE; k++) {
      int index = along_rows ? TSH_FFT_SIZE * outer + k : TSH_FFT_SIZE * k + outer;

      out[index] = result[k];
    }
  }
}
