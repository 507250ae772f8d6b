#ifndef TSH_MODEL_CORR_H
#define TSH_MODEL_CORR_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * A plane of 1024 points is indexed 32 * row + column: sample s(x, y) and
 * phase-plane point (x, y) at 32y + x, spectrum point (u, v) at 32v + u as in
 * the SPEC layout, and the row-pass and inverse column-pass results F1(u, y)
 * and H1(u, y) at 32y + u.
 */
#define TSH_FFT_SIZE 32
#define TSH_FFT_PLANE 1024
#define TSH_CORR_PEAKS 4

typedef struct {
  int32_t re;
  int32_t im;
} tsh_fft_point_t;

/* pass numbers, as fft_pass_e */
enum {
  TSH_FFT_FORWARD_ROWS = 0,
  TSH_FFT_FORWARD_COLUMNS = 1,
  TSH_FFT_INVERSE_COLUMNS = 2,
  TSH_FFT_INVERSE_ROWS = 3
};

/* constant tables, exported so that the checks can compare them with their formulas */
extern const int32_t tsh_fft_window_coefficients[TSH_FFT_SIZE / 2];
extern const int32_t tsh_fft_twiddle_cos[22];
extern const int32_t tsh_fft_twiddle_sin[22];
extern const int32_t tsh_corr_seed[96];

/* steps of the transform */
int tsh_fft_window_input(const uint16_t samples[TSH_FFT_PLANE], tsh_fft_point_t out[TSH_FFT_PLANE]);
void tsh_fft_transform(const tsh_fft_point_t in[TSH_FFT_SIZE], tsh_fft_point_t out[TSH_FFT_SIZE]);
int tsh_fft_block_shift(const tsh_fft_point_t points[TSH_FFT_PLANE]);
int32_t tsh_fft_shifted(int32_t value, int shift);
void tsh_fft_pass(int pass, int shift, const tsh_fft_point_t in[TSH_FFT_PLANE],
                  tsh_fft_point_t out[TSH_FFT_PLANE]);
int32_t tsh_fft_largest_internal(int clear);

/* steps of the correlation */
uint32_t tsh_corr_normalize(tsh_fft_point_t point);
tsh_fft_point_t tsh_corr_cross(uint32_t current, uint32_t previous, int u, int v);
unsigned tsh_corr_height(int32_t rho, int shift);

typedef struct {
  int valid;
  int mv_x;
  int mv_y;
  unsigned height;
  int x;
  int y;
  int fx;
  int fy;
} tsh_corr_peak_t;

typedef struct {
  int found;
  int zero_pass;
  unsigned zero_height;
  tsh_corr_peak_t peak[TSH_CORR_PEAKS];
} tsh_corr_peaks_t;

typedef struct {
  int l0;
  int l1;
  int l3;
  tsh_fft_point_t input[TSH_FFT_PLANE];
  tsh_fft_point_t rows[TSH_FFT_PLANE];
  tsh_fft_point_t spectrum[TSH_FFT_PLANE];
  tsh_fft_point_t cross[TSH_FFT_PLANE];
  tsh_fft_point_t columns[TSH_FFT_PLANE];
  tsh_fft_point_t plane[TSH_FFT_PLANE];
} tsh_corr_trace_t;

void tsh_corr_peaks(const tsh_fft_point_t plane[TSH_FFT_PLANE], int l3, int peak_frac,
                    tsh_corr_peaks_t *peaks);

/*
 * Frame model entry point, one call per window of frame N.
 *
 * samples     the window's 1024 decimated samples as read from DEC
 * previous    the window's 1024 SPEC words of frame N - 1 as read from memory,
 *             or NULL when frame N correlates nothing (restarted)
 * peak_frac   PEAK_FRAC committed for frame N, used by the zero test
 * spectrum    receives the 1024 SPEC words that frame N stores for the window
 * peaks       receives the window's four entries in table order (valid, mv_x,
 *             mv_y and height), found (maxima before the range gate) and
 *             zero_pass; everything is zero when previous is NULL
 * trace       receives the intermediate planes and shifts, or is NULL
 *
 * The call keeps no state between windows. Read errors, restarts and
 * readiness are left to the caller.
 */
void tsh_corr_window(const uint16_t samples[TSH_FFT_PLANE], const uint32_t *previous,
                     int peak_frac, uint32_t spectrum[TSH_FFT_PLANE], tsh_corr_peaks_t *peaks,
                     tsh_corr_trace_t *trace);

#ifdef __cplusplus
}
#endif

#endif
