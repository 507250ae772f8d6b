#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tsh_model_motion.h"

tsh_motion_t tsh_motion;

/* plane_error bits per tile plane, and line_counted bits for the errored lines already counted */
#define HALF_ERRORED 0x2u

/* previous_state bits per vector record, set for every record of an errored read beat */
#define RECORD_READ_ERROR 0x1u

#define RECORD_MV_MASK 0xFFu
#define RECORD_VALID 0x10000u
#define RECORD_ERROR 0x20000u
#define RECORD_CONFIDENCE_SHIFT 24

/* integer helpers */
int tsh_floor_shift(int value, int shift)
{
  if (value >= 0)
    return value >> shift;
  return -((-value + (1 << shift) - 1) >> shift);
}

static int low_bits(int value, int shift)
{
  return value - tsh_floor_shift(value, shift) * (1 << shift);
}

int tsh_clamp(int value, int low, int high)
{
  if (value < low)
    return low;
  if (value > high)
    return high;
  return value;
}

static int absolute(int value)
{
  return value < 0 ? -value : value;
}

int tsh_median3(int a, int b, int c)
{
  if (a > b) {
    int swap = a;
    a = b;
    b = swap;
  }
  if (b > c)
    b = c;
  return a > b ? a : b;
}

/* reference samples */
int tsh_clamp_chroma_column(int x, int width)
{
  if (x < 0)
    return low_bits(x, 1);
  if (x >= width)
    return width - 2 + low_bits(x, 1);
  return x;
}

int tsh_ref_luma(const tsh_reference_t *ref, int x, int y)
{
  x = tsh_clamp(x, 0, ref->width - 1);
  y = tsh_clamp(y, 0, ref->height - 1);
  return ref->luma[(size_t)y * (size_t)ref->width + (size_t)x];
}

int tsh_ref_chroma(const tsh_reference_t *ref, int x, int y)
{
  x = tsh_clamp_chroma_column(x, ref->width);
  y = tsh_clamp(y, 0, ref->height - 1);
  return ref->chroma[(size_t)y * (size_t)ref->width + (size_t)x];
}

int tsh_predict_luma(const tsh_reference_t *ref, int x, int y, int vx, int vy)
{
  int a = x + tsh_floor_shift(vx, 1);
  int b = y + tsh_floor_shift(vy, 1);
  int fx = low_bits(vx, 1);
  int fy = low_bits(vy, 1);
  int top = (2 - fx) * tsh_ref_luma(ref, a, b) + fx * tsh_ref_luma(ref, a + 1, b);
  int bottom;

  if (!fy)
    return (top + 1) >> 1;
  bottom = (2 - fx) * tsh_ref_luma(ref, a, b + 1) + fx * tsh_ref_luma(ref, a + 1, b + 1);
  return (top + bottom + 2) >> 2;
}

int tsh_predict_chroma(const tsh_reference_t *ref, int x, int y, int vx, int vy)
{
  int a = x + 2 * tsh_floor_shift(vx, 2);
  int b = y + tsh_floor_shift(vy, 1);
  int g = low_bits(vx, 2);
  int fy = low_bits(vy, 1);
  int top = (4 - g) * tsh_ref_chroma(ref, a, b) + g * tsh_ref_chroma(ref, a + 2, b);
  int bottom;

  if (!fy)
    return (top + 2) >> 2;
  bottom = (4 - g) * tsh_ref_chroma(ref, a, b + 1) + g * tsh_ref_chroma(ref, a + 2, b + 1);
  return (top + bottom + 4) >> 3;
}

/* candidates */
static int in_range(int vx, int vy)
{
  return absolute(vx) <= TSH_MV_X_LIMIT && absolute(vy) <= TSH_MV_Y_LIMIT;
}

void tsh_add_candidate(tsh_candidates_t *list, int vx, int vy)
{
  int index;

  vx = tsh_clamp(vx, -TSH_MV_X_LIMIT, TSH_MV_X_LIMIT);
  vy = tsh_clamp(vy, -TSH_MV_Y_LIMIT, TSH_MV_Y_LIMIT);
  for (index = 0; index < list->count; index++) {
    if (vx == list->vx[index] && vy == list->vy[index])
      return;
  }
  if (list->count == TSH_MAX_CANDIDATES)
    return;
  list->vx[list->count] = vx;
  list->vy[list->count] = vy;
  list->count++;
}

static int record_mv_x(tsh_vec_record_t record)
{
  return (int)(int8_t)(uint8_t)(record & RECORD_MV_MASK);
}

static int record_mv_y(tsh_vec_record_t record)
{
  return (int)(int8_t)(uint8_t)((record >> 8) & RECORD_MV_MASK);
}

/* a missing or invalid neighbour falls back to the block above, then to zero */
void tsh_predictor(const tsh_vec_record_t *above_row, int blocks, int bx, int *px, int *py)
{
  int x[3];
  int y[3];
  int above_valid;
  int n;

  *px = 0;
  *py = 0;
  if (above_row == NULL)
    return;

  above_valid = (above_row[bx] & RECORD_VALID) != 0;
  for (n = 0; n < 3; n++) {
    int column = bx - 1 + n;
    if (column >= 0 && column < blocks && (above_row[column] & RECORD_VALID)) {
      x[n] = record_mv_x(above_row[column]);
      y[n] = record_mv_y(above_row[column]);
    } else if (above_valid) {
      x[n] = record_mv_x(above_row[bx]);
      y[n] = record_mv_y(above_row[bx]);
    } else {
      x[n] = 0;
      y[n] = 0;
    }
  }
  *px = tsh_median3(x[0], x[1], x[2]);
  *py = tsh_median3(y[0], y[1], y[2]);
}

/* search */
typedef struct {
  const tsh_candidates_t *candidates;
  int px;
  int py;
  int lambda;
  tsh_sad_fn sad;
  void *context;
  tsh_search_result_t *result;
  int have_best;
  unsigned sad_at_zero;
  unsigned last_sad;
} search_state_t;

static unsigned evaluate(search_state_t *state, int vx, int vy)
{
  tsh_search_result_t *result = state->result;
  unsigned sad = state->sad(state->context, vx, vy);
  unsigned distance = (unsigned)(absolute(vx - state->px) + absolute(vy - state->py));
  unsigned cost = sad + (unsigned)state->lambda * distance;

  state->last_sad = sad;
  if (result->evaluations < TSH_MAX_EVALUATIONS) {
    result->evaluated_vx[result->evaluations] = vx;
    result->evaluated_vy[result->evaluations] = vy;
  }
  result->evaluations++;
  if (vx == 0 && vy == 0)
    state->sad_at_zero = sad;
  if (!state->have_best || cost < result->cost) {
    state->have_best = 1;
    result->vx = vx;
    result->vy = vy;
    result->sad = sad;
    result->cost = cost;
  }
  return cost;
}

/* a skipped step counts as a cost that no evaluation reaches */
#define SKIPPED_COST ((1L << 20) - 1)

/* direction of a half step from the position of the best vector against c, -2, 0 or +2 */
static int half_step(int offset, long centre, long minus, long plus)
{
  if (offset == 2)
    return centre - plus < minus - centre ? -1 : 1;
  if (offset == -2)
    return centre - minus < plus - centre ? 1 : -1;
  return minus < plus ? -1 : 1;
}

void tsh_search(const tsh_candidates_t *candidates, int px, int py, int lambda, tsh_sad_fn sad,
                void *context, tsh_search_result_t *result)
{
  static const int step_x[4] = {-2, 2, 0, 0};
  static const int step_y[4] = {0, 0, -2, 2};
  search_state_t state;
  long step_cost[4];
  unsigned step_sad[4];
  long centre;
  unsigned centre_sad;
  unsigned best_sad;
  int lowest;
  int cx;
  int cy;
  int bx;
  int by;
  int index;
  int dir;

  memset(result, 0, sizeof(*result));
  state.candidates = candidates;
  state.px = px;
  state.py = py;
  state.lambda = lambda;
  state.sad = sad;
  state.context = context;
  state.result = result;
  state.have_best = 0;
  state.sad_at_zero = 0;
  state.last_sad = 0;

  /* ZERO_SAD is known only where the zero vector is a candidate or the final vector */
  for (index = 0; index < candidates->count; index++) {
    evaluate(&state, candidates->vx[index], candidates->vy[index]);
    if (candidates->vx[index] == 0 && candidates->vy[index] == 0) {
      result->zero_sad = state.sad_at_zero;
      result->zero_sad_valid = 1;
    }
  }
  cx = result->vx;
  cy = result->vy;
  centre = (long)result->cost;
  centre_sad = result->sad;

  /* integer steps around the best candidate, and the largest of their SADs */
  for (index = 0; index < 4; index++) {
    int vx = cx + step_x[index];
    int vy = cy + step_y[index];
    step_cost[index] = SKIPPED_COST;
    step_sad[index] = 0;
    if (in_range(vx, vy)) {
      step_cost[index] = (long)evaluate(&state, vx, vy);
      step_sad[index] = state.last_sad;
      if (state.last_sad > result->largest_step_sad)
        result->largest_step_sad = state.last_sad;
    }
  }

  /* reference SAD at c or at the first step of the lowest cost, unless a half step moves b */
  lowest = 0;
  for (index = 1; index < 4; index++) {
    if (step_cost[index] < step_cost[lowest])
      lowest = index;
  }
  result->reference_sad = centre > step_cost[lowest] ? centre_sad : step_sad[lowest];
  bx = result->vx;
  by = result->vy;
  best_sad = result->sad;

  /* half steps, directed by where the best vector lies against c */
  dir = half_step(result->vx - cx, centre, step_cost[0], step_cost[1]);
  if (in_range(result->vx + dir, result->vy))
    evaluate(&state, result->vx + dir, result->vy);
  dir = half_step(result->vy - cy, centre, step_cost[2], step_cost[3]);
  if (in_range(result->vx, result->vy + dir))
    evaluate(&state, result->vx, result->vy + dir);
  if (result->vx != bx || result->vy != by)
    result->reference_sad = best_sad;
  if (result->vx == 0 && result->vy == 0) {
    result->zero_sad = result->sad;
    result->zero_sad_valid = 1;
  }
}

/* confidence and mode */
int tsh_half_pel_vector(int vx, int vy)
{
  return low_bits(vx, 1) != 0 || low_bits(vy, 1) != 0;
}

unsigned tsh_excess(unsigned cost, unsigned sigma)
{
  unsigned expected = 9u * sigma;

  return cost > expected ? cost - expected : 0;
}

static unsigned half_pel_limit(unsigned excess, unsigned scaled)
{
  unsigned limit = excess > scaled ? 4u * (excess - scaled) : 0;

  return limit < excess ? limit : excess;
}

/*
 * A half-pel match is measured against the excess y at the reference vector and, for a block
 * given a valid peak, also against the excess g of the largest step SAD and, where the SAD
 * surface shows a minimum, against the detail of the block.
 */
unsigned tsh_block_excess(unsigned sad, unsigned reference_sad, unsigned largest_step_sad,
                          unsigned activity, unsigned sigma, int half_pel, int given_peak)
{
  unsigned excess = tsh_excess(sad, sigma);
  unsigned steps = tsh_excess(largest_step_sad, sigma);
  unsigned noise = TSH_DETAIL_NOISE_SIGMAS * sigma;
  unsigned detail = activity > noise ? activity - noise : 0;
  unsigned by_reference = half_pel_limit(excess, (9u * tsh_excess(reference_sad, sigma)) >> 4);
  unsigned by_steps = half_pel_limit(excess, (TSH_STEP_SAD_FACTOR * steps) >> 4);
  unsigned by_detail = half_pel_limit(excess, (TSH_DETAIL_FACTOR * detail) >> 5);
  unsigned best;

  if (!half_pel)
    return excess;
  if (!given_peak)
    return by_reference;
  best = by_steps < by_reference ? by_steps : by_reference;
  if (excess <= (TSH_DETAIL_GATE * steps) >> 5 && by_detail < best)
    return by_detail;
  return best;
}

int tsh_confidence_of_excess(unsigned excess, unsigned conf_gain)
{
  unsigned penalty = (excess * conf_gain) >> 10;

  return 255 - (int)(penalty < 255 ? penalty : 255);
}

int tsh_confidence(unsigned sad, unsigned reference_sad, unsigned largest_step_sad,
                   unsigned activity, unsigned sigma, int half_pel, int given_peak,
                   unsigned conf_gain)
{
  return tsh_confidence_of_excess(tsh_block_excess(sad, reference_sad, largest_step_sad, activity,
                                                   sigma, half_pel, given_peak),
                                  conf_gain);
}

/* the filter gain follows the whole error of the prediction, interpolation included */
int tsh_gain_confidence(unsigned sad, unsigned sigma, unsigned conf_gain)
{
  return tsh_confidence_of_excess(tsh_excess(sad, sigma), conf_gain);
}

tsh_mode_t tsh_search_mode(int confidence, int vx, int vy, int admits_fallback)
{
  if (confidence >= TSH_CONFIDENCE_LOW)
    return TSH_MODE_FILTER;
  if ((vx != 0 || vy != 0) && admits_fallback)
    return TSH_MODE_FALLBACK;
  return TSH_MODE_PASS;
}

/* frame state */
static void *allocate_zeroed(size_t count, size_t size)
{
  void *pointer = calloc(count ? count : 1, size);

  if (pointer == NULL) {
    fprintf(stderr, "tsh_model: out of memory\n");
    exit(1);
  }
  return pointer;
}

void tsh_motion_reset(void)
{
  tsh_motion_t *motion = &tsh_motion;
  size_t width = (size_t)tsh_model.max_line_width;
  size_t blocks = width / TSH_BLOCK_WIDTH;

  free(motion->ref_luma);
  free(motion->ref_chroma);
  free(motion->plane_error);
  free(motion->line_counted);
  free(motion->previous);
  free(motion->previous_state);
  free(motion->above);
  free(motion->current);
  free(motion->error_row);
  free(motion->next_error_row);
  memset(motion, 0, sizeof(*motion));

  motion->above = (tsh_block_result_t *)allocate_zeroed(blocks, sizeof(tsh_block_result_t));
  motion->current = (tsh_block_result_t *)allocate_zeroed(blocks, sizeof(tsh_block_result_t));
  motion->error_row = (uint16_t *)allocate_zeroed(width, sizeof(uint16_t));
  motion->next_error_row = (uint16_t *)allocate_zeroed(width, sizeof(uint16_t));
}

/* the frame arrays grow to the largest format seen since reset */
static void reserve(tsh_motion_t *motion, size_t pixels, size_t tiles)
{
  if (pixels > motion->ref_capacity) {
    free(motion->ref_luma);
    free(motion->ref_chroma);
    motion->ref_luma = (tsh_sample_t *)allocate_zeroed(pixels, sizeof(tsh_sample_t));
    motion->ref_chroma = (tsh_sample_t *)allocate_zeroed(pixels, sizeof(tsh_sample_t));
    motion->ref_capacity = pixels;
  }
  if (tiles > motion->tile_capacity) {
    free(motion->plane_error);
    free(motion->line_counted);
    free(motion->previous);
    free(motion->previous_state);
    motion->plane_error = (uint8_t *)allocate_zeroed(2 * tiles, 1);
    motion->line_counted = (uint8_t *)allocate_zeroed(2 * tiles, 1);
    motion->previous = (tsh_vec_record_t *)allocate_zeroed(tiles, sizeof(tsh_vec_record_t));
    motion->previous_state = (uint8_t *)allocate_zeroed(tiles, 1);
    motion->tile_capacity = tiles;
  }
}

static void unpack_plane(const uint8_t *slot, tsh_sample_t *plane, int width, int x0, int y0)
{
  int n;

  for (n = 0; n < TSH_BLOCK_WIDTH * TSH_BLOCK_HEIGHT; n++) {
    int bit = TSH_SAMPLE_BITS * n;
    unsigned pair = (unsigned)slot[bit / 8] | (unsigned)slot[bit / 8 + 1] << 8;
    size_t x = (size_t)(x0 + n % TSH_BLOCK_WIDTH);
    size_t y = (size_t)(y0 + n / TSH_BLOCK_WIDTH);
    plane[y * (size_t)width + x] = (tsh_sample_t)((pair >> (bit % 8)) & TSH_SAMPLE_MASK);
  }
}

/* the reference is read once, as the previous frame left it */
void tsh_motion_begin_frame(const tsh_context_t *ctx)
{
  tsh_motion_t *motion = &tsh_motion;
  tsh_addr_t pitch = (tsh_addr_t)TSH_TILE_BYTES << ctx->tile_pitch_log2;
  size_t pixels = (size_t)ctx->width * (size_t)ctx->height;
  size_t tiles;
  int tx;
  int ty;

  motion->width = ctx->width;
  motion->height = ctx->height;
  motion->blocks_x = ctx->width / TSH_BLOCK_WIDTH;
  motion->tiles_x = ctx->width / TSH_BLOCK_WIDTH;
  motion->tiles_y = ctx->height / TSH_BLOCK_HEIGHT;
  tiles = (size_t)motion->tiles_x * (size_t)motion->tiles_y;
  motion->errored_lines = 0;
  motion->table_full = 0;
  reserve(motion, pixels, tiles);
  memset(motion->line_counted, 0, 2 * tiles);

  /* tiles and the errors of their planes and half-tile lines */
  for (ty = 0; ty < motion->tiles_y; ty++) {
    for (tx = 0; tx < motion->tiles_x; tx++) {
      int plane;
      for (plane = 0; plane < 2; plane++) {
        tsh_addr_t slot =
            tsh_tile_plane_addr(ctx->ref_rd_base + (tsh_addr_t)ty * pitch, tx, plane) &
            TSH_ADDR_MASK;
        uint8_t bytes[TSH_TILE_USED_BYTES];
        uint8_t error = 0;
        int half;

        motion->undefined += (unsigned long)tsh_mem_read(slot, bytes, TSH_TILE_USED_BYTES);
        unpack_plane(bytes, plane ? motion->ref_chroma : motion->ref_luma, ctx->width,
                     tx * TSH_BLOCK_WIDTH, ty * TSH_BLOCK_HEIGHT);
        for (half = 0; half < 2; half++) {
          if (tsh_mem_read_response(slot + (tsh_addr_t)half * (TSH_TILE_USED_BYTES / 2),
                                    TSH_TILE_USED_BYTES / 2) != 0)
            error |= (uint8_t)(HALF_ERRORED << half);
        }
        motion->plane_error[2 * ((size_t)ty * (size_t)motion->tiles_x + (size_t)tx) +
                            (size_t)plane] = error;
      }
    }
  }

  /* previous records are read row by row, and only by a frame whose predecessor was searched */
  memset(motion->previous, 0, tiles * sizeof(tsh_vec_record_t));
  memset(motion->previous_state, 0, tiles);
}

/* one row of previous records, every errored beat setting AUX_READ */
static void read_previous_row(const tsh_context_t *ctx, int by)
{
  tsh_motion_t *motion = &tsh_motion;
  tsh_addr_t row = (ctx->vec_rd_base + (tsh_addr_t)by * TSH_VEC_ROW_BYTES) & TSH_ADDR_MASK;
  int per_beat = TSH_BEAT_BYTES / TSH_VEC_RECORD_BYTES;
  int bx;

  for (bx = 0; bx < motion->blocks_x; bx++) {
    tsh_addr_t addr = (row + (tsh_addr_t)bx * TSH_VEC_RECORD_BYTES) & TSH_ADDR_MASK;
    size_t index = (size_t)by * (size_t)motion->blocks_x + (size_t)bx;
    uint8_t bytes[TSH_VEC_RECORD_BYTES];
    int errored = tsh_mem_read_response(addr & ~(tsh_addr_t)(TSH_BEAT_BYTES - 1),
                                        TSH_BEAT_BYTES) != 0;

    motion->undefined += (unsigned long)tsh_mem_read(addr, bytes, sizeof(bytes));
    motion->previous[index] = (tsh_vec_record_t)bytes[0] | (tsh_vec_record_t)bytes[1] << 8 |
                              (tsh_vec_record_t)bytes[2] << 16 |
                              (tsh_vec_record_t)bytes[3] << 24;
    motion->previous_state[index] = errored ? RECORD_READ_ERROR : 0;
    if (errored && bx % per_beat == 0)
      tsh_regs_error(TSH_ERROR_AUX_READ);
  }
}

/* reads of 20 x 5 samples, errored when a half-tile plane they touch is */
static int read_errored(int chroma, int x0, int y0, int vx, int vy, int r)
{
  tsh_motion_t *motion = &tsh_motion;
  int left = chroma ? x0 + 2 * tsh_floor_shift(vx, 2) : x0 + tsh_floor_shift(vx, 1);
  int top = y0 + tsh_floor_shift(vy, 1) + TSH_READ_HEIGHT * r;
  int first_x;
  int last_x;
  int first_y = tsh_clamp(top, 0, motion->height - 1);
  int last_y = tsh_clamp(top + TSH_READ_HEIGHT - 1, 0, motion->height - 1);
  int errored = 0;
  int tx;
  int half_row;

  if (chroma) {
    first_x = tsh_clamp_chroma_column(left, motion->width);
    last_x = tsh_clamp_chroma_column(left + TSH_READ_WIDTH - 1, motion->width);
  } else {
    first_x = tsh_clamp(left, 0, motion->width - 1);
    last_x = tsh_clamp(left + TSH_READ_WIDTH - 1, 0, motion->width - 1);
  }

  for (half_row = first_y / 4; half_row <= last_y / 4; half_row++) {
    for (tx = first_x / TSH_BLOCK_WIDTH; tx <= last_x / TSH_BLOCK_WIDTH; tx++) {
      size_t plane = 2 * ((size_t)(half_row / 2) * (size_t)motion->tiles_x + (size_t)tx) +
                     (size_t)chroma;
      uint8_t half = (uint8_t)(HALF_ERRORED << (half_row % 2));

      if (motion->plane_error[plane] & half)
        errored = 1;
      if ((motion->plane_error[plane] & half) && !(motion->line_counted[plane] & half)) {
        motion->line_counted[plane] |= half;
        motion->errored_lines++;
      }
    }
  }
  return errored;
}

static int reads_errored(int x0, int y0, int vx, int vy, int chroma_too, int reads)
{
  int errored = 0;
  int r;

  for (r = 0; r < reads; r++) {
    errored |= read_errored(0, x0, y0, vx, vy, r);
    if (chroma_too)
      errored |= read_errored(1, x0, y0, vx, vy, r);
  }
  return errored;
}

/* candidate matcher */
typedef struct {
  tsh_reference_t ref;
  int x0;
  int y0;
  int luma[TSH_BLOCK_HEIGHT][TSH_BLOCK_WIDTH];
} block_context_t;

static unsigned block_sad(void *context, int vx, int vy)
{
  const block_context_t *block = (const block_context_t *)context;
  unsigned sad = 0;
  int i;
  int j;

  for (j = 0; j < TSH_BLOCK_HEIGHT; j++) {
    for (i = 0; i < TSH_BLOCK_WIDTH; i++) {
      int p = tsh_predict_luma(&block->ref, block->x0 + i, block->y0 + j, vx, vy);
      sad += (unsigned)absolute(block->luma[j][i] - p);
    }
  }
  return sad;
}

static int window_has_peak(const tsh_window_peaks_t *peaks)
{
  int n;

  for (n = 0; n < TSH_PEAKS_PER_WINDOW; n++) {
    if (peaks->peak[n].valid)
      return 1;
  }
  return 0;
}

/* a window without peaks, one that passes the zero test, or one whose best peak is low */
int tsh_window_admits(const tsh_window_peaks_t *peaks)
{
  return !window_has_peak(peaks) || peaks->zero_pass ||
         peaks->peak[0].height < TSH_LOW_PEAK_HEIGHT;
}

/* only a window whose zero test confirms the zero vector leaves its FALLBACK gains ungated */
int tsh_window_gates(const tsh_window_peaks_t *peaks)
{
  return !window_has_peak(peaks) || !peaks->zero_pass;
}

/* the nearer side, or the other one at the edge of the window grid */
static int nearest_window(int index, int count, int position)
{
  int side = position < TSH_WINDOW_PIXELS * index + TSH_WINDOW_PIXELS / 2 ? -1 : 1;

  if (index + side < 0 || index + side >= count)
    side = -side;
  if (index + side < 0 || index + side >= count)
    return -1;
  return index + side;
}

/* the own window, then the nearest ones, a missing neighbour asked as the own window again */
static void ask_peaks(const tsh_context_t *ctx, int x0, int y0, tsh_window_peaks_t answer[3])
{
  int windows_x = ctx->width / TSH_WINDOW_PIXELS;
  int windows_y = ctx->height / TSH_WINDOW_PIXELS;
  int wx = x0 / TSH_WINDOW_PIXELS < windows_x - 1 ? x0 / TSH_WINDOW_PIXELS : windows_x - 1;
  int wy = y0 / TSH_WINDOW_PIXELS < windows_y - 1 ? y0 / TSH_WINDOW_PIXELS : windows_y - 1;
  int near_x = nearest_window(wx, windows_x, x0 + TSH_BLOCK_WIDTH / 2);
  int near_y = nearest_window(wy, windows_y, y0 + TSH_BLOCK_HEIGHT / 2);
  tsh_peak_request_t request[3];

  request[0].wx = wx;
  request[0].wy = wy;
  request[0].candidate = 1;
  request[1].wx = near_x < 0 ? wx : near_x;
  request[1].wy = wy;
  request[1].candidate = near_x >= 0;
  request[2].wx = wx;
  request[2].wy = near_y < 0 ? wy : near_y;
  request[2].candidate = near_y >= 0;
  tsh_peaks_block(ctx, x0 / TSH_BLOCK_WIDTH, y0 / TSH_BLOCK_HEIGHT, request, answer);
}

/*
 * At rest after a searched frame when the previous record is not usable, or when its vector
 * lies near zero, which in a frame without temporal candidates must also be confident.
 */
int tsh_block_at_rest(const tsh_context_t *ctx, tsh_vec_record_t previous, int previous_error)
{
  if (!ctx->previous_searched)
    return 0;
  if (previous_error || !(previous & RECORD_VALID))
    return 1;
  if (abs(record_mv_x(previous)) > TSH_REST_DISTANCE ||
      abs(record_mv_y(previous)) > TSH_REST_DISTANCE)
    return 0;
  return ctx->temporal || (previous >> RECORD_CONFIDENCE_SHIFT) >= TSH_REST_CONFIDENCE;
}

/* zero when admitted or at rest, temporal, window peaks, then the first peaks of the nearest windows */
void tsh_gather_candidates(const tsh_context_t *ctx, int x0, int y0, tsh_vec_record_t previous,
                           int previous_error, tsh_candidates_t *list, int *admits_fallback,
                           int *gated, int *given_peak)
{
  tsh_window_peaks_t answer[3];
  const tsh_window_peaks_t *peaks = &answer[0];
  int n;

  ask_peaks(ctx, x0, y0, answer);
  *admits_fallback = tsh_window_admits(peaks);
  *gated = tsh_window_gates(peaks);
  *given_peak = window_has_peak(&answer[0]) || window_has_peak(&answer[1]) ||
                window_has_peak(&answer[2]);

  /* rest adds the zero candidate alone, and FALLBACK stays the window's */
  list->count = 0;
  if (*admits_fallback || tsh_block_at_rest(ctx, previous, previous_error))
    tsh_add_candidate(list, 0, 0);
  if (ctx->temporal && !previous_error && (previous & RECORD_VALID))
    tsh_add_candidate(list, record_mv_x(previous), record_mv_y(previous));
  for (n = 0; n < TSH_PEAKS_PER_WINDOW; n++) {
    const tsh_peak_t *peak = &peaks->peak[n];
    if (peak->valid && peak->height >= ((unsigned)ctx->peak_frac * peaks->peak[0].height) >> 8)
      tsh_add_candidate(list, peak->x, peak->y);
  }
  for (n = 1; n < 3; n++) {
    if (answer[n].peak[0].valid)
      tsh_add_candidate(list, answer[n].peak[0].x, answer[n].peak[0].y);
  }
}

void match_block_row(const tsh_context_t *ctx, int by, const tsh_pixel_t *rows, size_t stride)
{
  tsh_motion_t *motion = &tsh_motion;
  tsh_vec_record_t above_records[TSH_DIM_MASK / TSH_BLOCK_WIDTH + 1];
  block_context_t block;
  int bx;

  for (bx = 0; bx < motion->blocks_x && by > 0; bx++)
    above_records[bx] = motion->above[bx].record;

  block.ref.width = ctx->width;
  block.ref.height = ctx->height;
  block.ref.luma = motion->ref_luma;
  block.ref.chroma = motion->ref_chroma;

  /* rows 0 and 1 at the first block of row 0, then the row below at the first block of each row */
  if (ctx->previous_searched) {
    if (by == 0)
      read_previous_row(ctx, 0);
    if (by + 1 < motion->tiles_y)
      read_previous_row(ctx, by + 1);
  }

  for (bx = 0; bx < motion->blocks_x; bx++) {
    tsh_block_result_t *result = &motion->current[bx];
    const tsh_block_result_t *above = by > 0 ? &motion->above[bx] : NULL;
    size_t index = (size_t)by * (size_t)motion->blocks_x + (size_t)bx;
    tsh_candidates_t candidates;
    unsigned sum = 0;
    unsigned mean;
    unsigned sigma;
    unsigned activity;
    int px;
    int py;
    int errored = 0;
    int n;
    int i;
    int j;

    memset(result, 0, sizeof(*result));
    block.x0 = bx * TSH_BLOCK_WIDTH;
    block.y0 = by * TSH_BLOCK_HEIGHT;

    /* blocks that are not searched still ask for their peaks, so windows can become late */
    if (tsh_stats_cut() || motion->table_full) {
      tsh_window_peaks_t ignored[3];
      ask_peaks(ctx, block.x0, block.y0, ignored);
    }

    /* after a scene cut every block passes with a zero record */
    if (tsh_stats_cut()) {
      result->mode = TSH_MODE_PASS;
      tsh_stats_block(ctx, 0, 0, 0, 0, 0);
      continue;
    }

    /* the rest of the frame passes through once the error table is full */
    if (motion->table_full) {
      result->mode = TSH_MODE_PASS;
      result->record = RECORD_ERROR;
      tsh_stats_block(ctx, 0, 0, 0, 0, 0);
      continue;
    }

    /* current luma and its mean */
    for (j = 0; j < TSH_BLOCK_HEIGHT; j++) {
      const tsh_pixel_t *line = &rows[(size_t)((block.y0 + j) % TSH_HELD_LINES) * stride];
      for (i = 0; i < TSH_BLOCK_WIDTH; i++) {
        block.luma[j][i] = line[block.x0 + i].y;
        sum += line[block.x0 + i].y;
      }
    }
    mean = sum >> 7;
    activity = tsh_block_activity_sum(block.luma);
    sigma = ctx->noise_lut[mean >> 6];

    tsh_gather_candidates(ctx, block.x0, block.y0, motion->previous[index],
                          (motion->previous_state[index] & RECORD_READ_ERROR) != 0, &candidates,
                          &result->admits_fallback, &result->gated, &result->given_peak);

    /* search */
    tsh_predictor(by > 0 ? above_records : NULL, motion->blocks_x, bx, &px, &py);
    tsh_search(&candidates, px, py, ctx->lambda, block_sad, &block, &result->search);
    result->vx = result->search.vx;
    result->vy = result->search.vy;
    result->confidence =
        tsh_confidence(result->search.sad, result->search.reference_sad,
                       result->search.largest_step_sad, activity, sigma,
                       tsh_half_pel_vector(result->vx, result->vy), result->given_peak,
                       ctx->conf_gain);
    result->gain_confidence = tsh_gain_confidence(result->search.sad, sigma, ctx->conf_gain);
    result->zero_gain_confidence =
        result->search.zero_sad_valid
            ? tsh_gain_confidence(result->search.zero_sad, sigma, ctx->conf_gain)
            : 0;
    result->mode =
        tsh_search_mode(result->confidence, result->vx, result->vy, result->admits_fallback);

    /* reads of the search, then of the prediction, the top seam and the fallback */
    for (n = 0; n < result->search.evaluations; n++) {
      errored |= reads_errored(block.x0, block.y0, result->search.evaluated_vx[n],
                               result->search.evaluated_vy[n], 0, 2);
    }
    if (!errored && result->mode != TSH_MODE_PASS) {
      errored |= reads_errored(block.x0, block.y0, result->vx, result->vy, 1, 2);
      if (above != NULL && above->mode != TSH_MODE_PASS)
        errored |= reads_errored(block.x0, block.y0, above->vx, above->vy, 1, 1);
      if (result->mode == TSH_MODE_FALLBACK)
        errored |= reads_errored(block.x0, block.y0, 0, 0, 1, 2);
    }

    if (motion->errored_lines > TSH_TABLE_LINES) {
      motion->table_full = 1;
      tsh_regs_error(TSH_ERROR_TABLE_FULL);
    }
    if (errored) {
      tsh_regs_error(TSH_ERROR_REF_READ);
      result->mode = TSH_MODE_PASS;
      result->vx = 0;
      result->vy = 0;
      result->confidence = 0;
      result->gain_confidence = 0;
      result->zero_gain_confidence = 0;
      result->record = RECORD_ERROR;
    } else {
      result->record = ((tsh_vec_record_t)(uint8_t)(int8_t)result->vx) |
                       ((tsh_vec_record_t)(uint8_t)(int8_t)result->vy << 8) | RECORD_VALID |
                       ((tsh_vec_record_t)result->confidence << RECORD_CONFIDENCE_SHIFT);
    }

    /* statistics, and a cut that makes the rest of the frame pass */
    tsh_stats_block(ctx, result->confidence,
                    tsh_block_still(result->mode, result->search.sad, result->search.zero_sad,
                                    result->search.zero_sad_valid, sigma),
                    tsh_block_activity(activity) <= TSH_FLAT_SIGMAS * sigma, mean,
                    result->search.zero_sad);
  }
}

void tsh_motion_end_row(void)
{
  tsh_motion_t *motion = &tsh_motion;
  tsh_block_result_t *blocks = motion->above;
  uint16_t *errors = motion->error_row;

  motion->above = motion->current;
  motion->current = blocks;
  motion->error_row = motion->next_error_row;
  motion->next_error_row = errors;
}
