#ifndef TSH_MODEL_MOTION_H
#define TSH_MODEL_MOTION_H

#include "tsh_model_internal.h"

#ifdef __cplusplus
extern "C" {
#endif

/* vectors and search */
#define TSH_MV_X_LIMIT 96
#define TSH_MV_Y_LIMIT 48
#define TSH_MAX_CANDIDATES 8
#define TSH_MAX_EVALUATIONS 14
#define TSH_PEAKS_PER_WINDOW 4
#define TSH_CONFIDENCE_LOW 128
#define TSH_TABLE_LINES 16
#define TSH_LOW_PEAK_HEIGHT 8192u
#define TSH_STEP_SAD_FACTOR 6u
#define TSH_DETAIL_NOISE_SIGMAS 16u
#define TSH_DETAIL_FACTOR 13u
#define TSH_DETAIL_GATE 29u
#define TSH_REST_DISTANCE 2
#define TSH_REST_CONFIDENCE 128u

/* reads of 20 x 5 samples */
#define TSH_READ_WIDTH 20
#define TSH_READ_HEIGHT 5

/* filter */
#define TSH_K_ONE 128
#define TSH_ERROR_PASS 4095
#define TSH_T_ONE_SIGMA 256
#define TSH_T_BOUND 768
#define TSH_T_MAX 4095
#define TSH_RHO_MAX 65535u

/* errors around a block: columns -1 to 16 and rows -1 to 8 */
#define TSH_OWN_WIDTH (TSH_BLOCK_WIDTH + 1)
#define TSH_OWN_HEIGHT (TSH_BLOCK_HEIGHT + 1)
#define TSH_GRID_WIDTH (TSH_BLOCK_WIDTH + 2)
#define TSH_GRID_HEIGHT (TSH_BLOCK_HEIGHT + 2)

/* peak input, filled by the correlation model */
typedef struct {
  int valid;
  int x;
  int y;
  unsigned height;
} tsh_peak_t;

typedef struct {
  int zero_pass;
  tsh_peak_t peak[TSH_PEAKS_PER_WINDOW];
} tsh_window_peaks_t;

/* the entry of window (wx, wy) in the table that the frame with context ctx searches with */
void tsh_model_window_peaks(const tsh_context_t *ctx, int wx, int wy, tsh_window_peaks_t *peaks);
int tsh_window_admits(const tsh_window_peaks_t *peaks);
int tsh_window_gates(const tsh_window_peaks_t *peaks);

/* one peak request of a block, and whether its answer can give candidates */
typedef struct {
  int wx;
  int wy;
  int candidate;
} tsh_peak_request_t;

/* correlation of the frame at the input and the peak tables */
#define TSH_WINDOW_COLUMNS_MAX 32
#define TSH_WINDOW_ROWS_MAX 32
#define TSH_WINDOWS_MAX (TSH_WINDOW_COLUMNS_MAX * TSH_WINDOW_ROWS_MAX)

void tsh_peaks_reset(void);
void tsh_peaks_enable(int enabled);
void tsh_peaks_begin_frame(const tsh_context_t *ctx);
void tsh_peaks_window_row(const tsh_context_t *ctx, int wy);
void tsh_peaks_reported(int reported);
void tsh_peaks_answer(int commit, int wx, int wy, int ready);
void tsh_peaks_block(const tsh_context_t *ctx, int bx, int by, const tsh_peak_request_t request[3],
                     tsh_window_peaks_t out[3]);
int tsh_peaks_bad_answers(void);
int tsh_peaks_gave_peak(void);
int tsh_peaks_late_count(void);

/* noise and scene statistics */
#define TSH_HIST_ENTRIES 256
#define TSH_HIST_DIFF_BINS 16
#define TSH_FLAT_SIGMAS 24
#define TSH_STILL_SIGMAS 5
#define TSH_COUNT_MAX 65535u

void tsh_stats_reset(void);
void tsh_stats_begin_frame(const tsh_context_t *ctx);
unsigned tsh_block_activity_sum(const int luma[TSH_BLOCK_HEIGHT][TSH_BLOCK_WIDTH]);
unsigned tsh_block_activity(unsigned activity_sum);
int tsh_block_still(int mode, unsigned sad, unsigned zero_sad, int zero_sad_valid,
                    unsigned sigma);
int tsh_stats_block(const tsh_context_t *ctx, int confidence, int still, int flat, unsigned mean,
                    unsigned zero_sad);
int tsh_stats_cut(void);
void tsh_stats_end_frame(const tsh_context_t *ctx);
uint32_t tsh_stats_read(unsigned addr);
size_t tsh_stats_publications(void);
uint32_t tsh_stats_published(size_t index, unsigned addr);
int tsh_stats_published_commit(size_t index);

/* reference planes */
typedef struct {
  int width;
  int height;
  const tsh_sample_t *luma;
  const tsh_sample_t *chroma;
} tsh_reference_t;

int tsh_ref_luma(const tsh_reference_t *ref, int x, int y);
int tsh_ref_chroma(const tsh_reference_t *ref, int x, int y);
int tsh_clamp_chroma_column(int x, int width);
int tsh_predict_luma(const tsh_reference_t *ref, int x, int y, int vx, int vy);
int tsh_predict_chroma(const tsh_reference_t *ref, int x, int y, int vx, int vy);

/* candidates and search */
typedef struct {
  int count;
  int vx[TSH_MAX_CANDIDATES];
  int vy[TSH_MAX_CANDIDATES];
} tsh_candidates_t;

typedef unsigned (*tsh_sad_fn)(void *context, int vx, int vy);

typedef struct {
  int vx;
  int vy;
  unsigned sad;
  unsigned cost;
  unsigned reference_sad;
  unsigned largest_step_sad;
  unsigned zero_sad;
  int zero_sad_valid;
  int evaluations;
  int evaluated_vx[TSH_MAX_EVALUATIONS];
  int evaluated_vy[TSH_MAX_EVALUATIONS];
} tsh_search_result_t;

int tsh_floor_shift(int value, int shift);
int tsh_clamp(int value, int low, int high);
int tsh_median3(int a, int b, int c);
void tsh_add_candidate(tsh_candidates_t *list, int vx, int vy);
void tsh_predictor(const tsh_vec_record_t *above_row, int blocks, int bx, int *px, int *py);
void tsh_search(const tsh_candidates_t *candidates, int px, int py, int lambda, tsh_sad_fn sad,
                void *context, tsh_search_result_t *result);

/* confidence and mode */
typedef enum { TSH_MODE_PASS, TSH_MODE_FILTER, TSH_MODE_FALLBACK } tsh_mode_t;

int tsh_half_pel_vector(int vx, int vy);
unsigned tsh_excess(unsigned cost, unsigned sigma);
unsigned tsh_block_excess(unsigned sad, unsigned reference_sad, unsigned largest_step_sad,
                          unsigned activity, unsigned sigma, int half_pel, int given_peak);
int tsh_confidence_of_excess(unsigned excess, unsigned conf_gain);
int tsh_confidence(unsigned sad, unsigned reference_sad, unsigned largest_step_sad,
                   unsigned activity, unsigned sigma, int half_pel, int given_peak,
                   unsigned conf_gain);
int tsh_gain_confidence(unsigned sad, unsigned sigma, unsigned conf_gain);
tsh_mode_t tsh_search_mode(int confidence, int vx, int vy, int admits_fallback);

/* prediction and filter arithmetic */
typedef struct {
  int first_column;
  int last_column;
  int first_row;
  int last_row;
} tsh_block_edges_t;

int tsh_seam_blend(int own, int above, int left, int above_blended, int left_blended);
void tsh_gather_errors(const int own[TSH_OWN_HEIGHT][TSH_OWN_WIDTH],
                       const uint16_t left[TSH_OWN_HEIGHT], const uint16_t above[TSH_GRID_WIDTH],
                       const tsh_block_edges_t *edges, int grid[TSH_GRID_HEIGHT][TSH_GRID_WIDTH]);
void tsh_gather_inside_errors(const int own[TSH_OWN_HEIGHT][TSH_OWN_WIDTH],
                              const tsh_block_edges_t *edges,
                              int grid[TSH_GRID_HEIGHT][TSH_GRID_WIDTH]);
int tsh_smooth(const int grid[TSH_GRID_HEIGHT][TSH_GRID_WIDTH], int i, int j);
unsigned tsh_noise_scale(unsigned sigma);
unsigned tsh_normalized_error(unsigned s, unsigned rho);
int tsh_gain_of_error(unsigned t, int k_min, int k_max);
int tsh_filter_gain(int k_of_t, int gain_confidence);
int tsh_chroma_gain(int k, int chroma_gain);
int tsh_blend(int prediction, int cur, int k);
int tsh_fallback_gain(unsigned s, unsigned s0, unsigned rho, int k_min, int k_max, int gated,
                      int gain_confidence, int zero_gain_confidence, int *use_zero);
int tsh_half_pel_block(int mode, int vx, int vy);
int tsh_core(int smoothed, unsigned sigma);
int tsh_half_pel_correction(int smoothed, int error);

/* per-block results of the block row being processed */
typedef struct {
  tsh_mode_t mode;
  int vx;
  int vy;
  int confidence;
  int gain_confidence;
  int zero_gain_confidence;
  int admits_fallback;
  int gated;
  int given_peak;
  tsh_vec_record_t record;
  tsh_search_result_t search;
} tsh_block_result_t;

/* luma at columns 0 to 16 and rows 0 to 8, chroma inside the block */
typedef struct {
  int luma[TSH_OWN_HEIGHT][TSH_OWN_WIDTH];
  int chroma[TSH_BLOCK_HEIGHT][TSH_BLOCK_WIDTH];
} tsh_prediction_t;

void tsh_predict_block(const tsh_reference_t *ref, int x0, int y0, int vx, int vy,
                       const tsh_block_result_t *above, const tsh_block_result_t *left,
                       tsh_prediction_t *out);
int tsh_block_at_rest(const tsh_context_t *ctx, tsh_vec_record_t previous, int previous_error);
void tsh_gather_candidates(const tsh_context_t *ctx, int x0, int y0, tsh_vec_record_t previous,
                           int previous_error, tsh_candidates_t *list, int *admits_fallback,
                           int *gated, int *given_peak);

/* motion state of the searched frame at the input */
typedef struct {
  int width;
  int height;
  int blocks_x;
  int tiles_x;
  int tiles_y;
  tsh_sample_t *ref_luma;
  tsh_sample_t *ref_chroma;
  size_t ref_capacity;
  uint8_t *plane_error;
  uint8_t *line_counted;
  size_t tile_capacity;
  tsh_vec_record_t *previous;
  uint8_t *previous_state;
  tsh_block_result_t *above;
  tsh_block_result_t *current;
  uint16_t *error_row;
  uint16_t *next_error_row;
  int errored_lines;
  int table_full;
  unsigned long undefined;
} tsh_motion_t;

extern tsh_motion_t tsh_motion;

/* frame flow */
void tsh_motion_reset(void);
void tsh_motion_begin_frame(const tsh_context_t *ctx);
void match_block_row(const tsh_context_t *ctx, int by, const tsh_pixel_t *rows, size_t stride);
void filter_block_row(const tsh_context_t *ctx, int by, int has_next, const tsh_pixel_t *rows,
                      size_t stride, tsh_pixel_t *out);
void tsh_motion_end_row(void);

#ifdef __cplusplus
}
#endif

#endif
