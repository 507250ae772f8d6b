#include <string.h>

#include "tsh_model_motion.h"

static int absolute(int value)
{
  return value < 0 ? -value : value;
}

/* seams on the top and left side */
int tsh_seam_blend(int own, int above, int left, int above_blended, int left_blended)
{
  if (above_blended && left_blended)
    return (2 * own + above + left + 2) >> 2;
  if (above_blended)
    return (3 * own + above + 2) >> 2;
  if (left_blended)
    return (3 * own + left + 2) >> 2;
  return own;
}

/* error positions beyond a frame edge move to the nearest row or column of this block */
static void edge_position(const tsh_block_edges_t *edges, int *i, int *j)
{
  if (*j < 0 && edges->first_row)
    *j = 0;
  if (*j == TSH_BLOCK_HEIGHT && edges->last_row)
    *j = TSH_BLOCK_HEIGHT - 1;
  if (*i < 0 && edges->first_column)
    *i = 0;
  if (*i == TSH_BLOCK_WIDTH && edges->last_column)
    *i = TSH_BLOCK_WIDTH - 1;
}

void tsh_gather_errors(const int own[TSH_OWN_HEIGHT][TSH_OWN_WIDTH],
                       const uint16_t left[TSH_OWN_HEIGHT], const uint16_t above[TSH_GRID_WIDTH],
                       const tsh_block_edges_t *edges, int grid[TSH_GRID_HEIGHT][TSH_GRID_WIDTH])
{
  int i;
  int j;

  for (j = -1; j <= TSH_BLOCK_HEIGHT; j++) {
    for (i = -1; i <= TSH_BLOCK_WIDTH; i++) {
      int column = i;
      int row = j;
      int value;

      edge_position(edges, &column, &row);
      if (row < 0)
        value = above[column + 1];
      else if (column < 0)
        value = left[row];
      else
        value = own[row][column];
      grid[j + 1][i + 1] = value;
    }
  }
}

/* the zero-vector and signed errors never take a neighbour's value */
void tsh_gather_inside_errors(const int own[TSH_OWN_HEIGHT][TSH_OWN_WIDTH],
                              const tsh_block_edges_t *edges,
                              int grid[TSH_GRID_HEIGHT][TSH_GRID_WIDTH])
{
  int i;
  int j;

  for (j = -1; j <= TSH_BLOCK_HEIGHT; j++) {
    for (i = -1; i <= TSH_BLOCK_WIDTH; i++) {
      int column = i < 0 ? 0 : i;
      int row = j < 0 ? 0 : j;

      edge_position(edges, &column, &row);
      grid[j + 1][i + 1] = own[row][column];
    }
  }
}

int tsh_smooth(const int grid[TSH_GRID_HEIGHT][TSH_GRID_WIDTH], int i, int j)
{
  static const int weight[3][3] = {{1, 2, 1}, {2, 4, 2}, {1, 2, 1}};
  int sum = 0;
  int di;
  int dj;

  for (dj = 0; dj < 3; dj++) {
    for (di = 0; di < 3; di++)
      sum += weight[dj][di] * grid[j + dj][i + di];
  }
  return tsh_floor_shift(sum + 8, 4);
}

/* gain */
unsigned tsh_noise_scale(unsigned sigma)
{
  unsigned rho = (1u << 20) / (sigma > 0 ? sigma : 1u);

  return rho < TSH_RHO_MAX ? rho : TSH_RHO_MAX;
}

unsigned tsh_normalized_error(unsigned s, unsigned rho)
{
  unsigned t = (s * rho) >> 8;

  return t < TSH_T_MAX ? t : TSH_T_MAX;
}

int tsh_gain_of_error(unsigned t, int k_min, int k_max)
{
  int k_lo = k_min < TSH_K_ONE ? k_min : TSH_K_ONE;
  int k_hi = k_max < TSH_K_ONE ? k_max : TSH_K_ONE;
  int excess = tsh_clamp((int)t - TSH_T_ONE_SIGMA, 0, 2 * TSH_T_ONE_SIGMA);

  if (k_hi < k_lo)
    k_hi = k_lo;
  return k_lo + (((k_hi - k_lo) * excess) >> 9);
}

int tsh_filter_gain(int k_of_t, int gain_confidence)
{
  return k_of_t + (((TSH_K_ONE - k_of_t) * (255 - gain_confidence)) >> 8);
}

int tsh_chroma_gain(int k, int chroma_gain)
{
  int gain = (k * chroma_gain) >> 6;

  return gain < TSH_K_ONE ? gain : TSH_K_ONE;
}

int tsh_blend(int prediction, int cur, int k)
{
  return prediction + tsh_floor_shift(k * (cur - prediction) + 64, 7);
}

/* the prediction follows s0 < s alone, also where both errors exceed the bound */
int tsh_fallback_gain(unsigned s, unsigned s0, unsigned rho, int k_min, int k_max, int gated,
                      int gain_confidence, int zero_gain_confidence, int *use_zero)
{
  unsigned t = tsh_normalized_error(s, rho);
  unsigned t0 = tsh_normalized_error(s0, rho);
  int k;

  *use_zero = s0 < s;
  if (t >= TSH_T_BOUND && t0 >= TSH_T_BOUND)
    return TSH_K_ONE;
  k = tsh_gain_of_error(*use_zero ? t0 : t, k_min, k_max);
  if (!gated)
    return k;
  return tsh_filter_gain(k, *use_zero ? zero_gain_confidence : gain_confidence);
}

/* half-pel correction of a FILTER block */
int tsh_half_pel_block(int mode, int vx, int vy)
{
  return mode == TSH_MODE_FILTER && tsh_half_pel_vector(vx, vy);
}

/* coring by half of sigma in codes */
int tsh_core(int smoothed, unsigned sigma)
{
  int threshold = (int)(sigma >> 5);

  if (smoothed > threshold)
    return smoothed - threshold;
  if (smoothed < -threshold)
    return smoothed + threshold;
  return 0;
}

int tsh_half_pel_correction(int smoothed, int error)
{
  return tsh_clamp(smoothed, error < 0 ? error : 0, error > 0 ? error : 0);
}

/* predictions, unblended at column 16 and row 8 */
void tsh_predict_block(const tsh_reference_t *ref, int x0, int y0, int vx, int vy,
                       const tsh_block_result_t *above, const tsh_block_result_t *left,
                       tsh_prediction_t *out)
{
  int i;
  int j;

  for (j = 0; j < TSH_OWN_HEIGHT; j++) {
    for (i = 0; i < TSH_OWN_WIDTH; i++) {
      int x = x0 + i;
      int y = y0 + j;
      int inside = i < TSH_BLOCK_WIDTH && j < TSH_BLOCK_HEIGHT;
      int above_blended = inside && above != NULL && j < 2;
      int left_blended = inside && left != NULL && i < 2;
      int own = tsh_predict_luma(ref, x, y, vx, vy);

      out->luma[j][i] = tsh_seam_blend(
          own, above_blended ? tsh_predict_luma(ref, x, y, above->vx, above->vy) : 0,
          left_blended ? tsh_predict_luma(ref, x, y, left->vx, left->vy) : 0, above_blended,
          left_blended);
      if (!inside)
        continue;

      own = tsh_predict_chroma(ref, x, y, vx, vy);
      out->chroma[j][i] = tsh_seam_blend(
          own, above_blended ? tsh_predict_chroma(ref, x, y, above->vx, above->vy) : 0,
          left_blended ? tsh_predict_chroma(ref, x, y, left->vx, left->vy) : 0, above_blended,
          left_blended);
    }
  }
}

/* recursive filter */
static const tsh_pixel_t *pixel_at(const tsh_pixel_t *rows, size_t stride, int x, int y)
{
  return &rows[(size_t)(y % TSH_HELD_LINES) * stride + (size_t)x];
}

static void signed_errors(const tsh_pixel_t *rows, size_t stride, int x0, int y0,
                          const tsh_block_edges_t *edges, const tsh_prediction_t *prediction,
                          int own[TSH_OWN_HEIGHT][TSH_OWN_WIDTH])
{
  int i;
  int j;

  for (j = 0; j < TSH_OWN_HEIGHT; j++) {
    for (i = 0; i < TSH_OWN_WIDTH; i++) {
      if ((i == TSH_BLOCK_WIDTH && edges->last_column) ||
          (j == TSH_BLOCK_HEIGHT && edges->last_row)) {
        own[j][i] = 0;
        continue;
      }
      own[j][i] = (int)pixel_at(rows, stride, x0 + i, y0 + j)->y - prediction->luma[j][i];
    }
  }
}

static void own_errors(const tsh_pixel_t *rows, size_t stride, int x0, int y0,
                       const tsh_block_edges_t *edges, const tsh_prediction_t *prediction,
                       int own[TSH_OWN_HEIGHT][TSH_OWN_WIDTH])
{
  int i;
  int j;

  signed_errors(rows, stride, x0, y0, edges, prediction, own);
  for (j = 0; j < TSH_OWN_HEIGHT; j++) {
    for (i = 0; i < TSH_OWN_WIDTH; i++)
      own[j][i] = absolute(own[j][i]);
  }
}

void filter_block_row(const tsh_context_t *ctx, int by, int has_next, const tsh_pixel_t *rows,
                      size_t stride, tsh_pixel_t *out)
{
  tsh_motion_t *motion = &tsh_motion;
  tsh_reference_t ref;
  uint16_t left[TSH_OWN_HEIGHT];
  int bx;

  ref.width = ctx->width;
  ref.height = ctx->height;
  ref.luma = motion->ref_luma;
  ref.chroma = motion->ref_chroma;
  for (bx = 0; bx < TSH_OWN_HEIGHT; bx++)
    left[bx] = TSH_ERROR_PASS;

  for (bx = 0; bx < motion->blocks_x; bx++) {
    const tsh_block_result_t *block = &motion->current[bx];
    const tsh_block_result_t *above = by > 0 ? &motion->above[bx] : NULL;
    const tsh_block_result_t *left_block = bx > 0 ? &motion->current[bx - 1] : NULL;
    int x0 = bx * TSH_BLOCK_WIDTH;
    int y0 = by * TSH_BLOCK_HEIGHT;
    tsh_block_edges_t edges;
    tsh_prediction_t prediction;
    tsh_prediction_t zero;
    int own[TSH_OWN_HEIGHT][TSH_OWN_WIDTH];
    int own_zero[TSH_OWN_HEIGHT][TSH_OWN_WIDTH];
    uint16_t above_errors[TSH_GRID_WIDTH];
    int grid[TSH_GRID_HEIGHT][TSH_GRID_WIDTH];
    int grid_zero[TSH_GRID_HEIGHT][TSH_GRID_WIDTH];
    int own_signed[TSH_OWN_HEIGHT][TSH_OWN_WIDTH];
    int grid_signed[TSH_GRID_HEIGHT][TSH_GRID_WIDTH];
    int fallback = block->mode == TSH_MODE_FALLBACK;
    int half_pel = tsh_half_pel_block(block->mode, block->vx, block->vy);
    int i;
    int j;

    for (j = 0; j < TSH_BLOCK_HEIGHT; j++) {
      memcpy(&out[(size_t)j * stride + (size_t)x0], pixel_at(rows, stride, x0, y0 + j),
             TSH_BLOCK_WIDTH * sizeof(tsh_pixel_t));
    }

    /* a PASS block leaves unchanged and shows its neighbours saturated errors */
    if (ctx->bypass || block->mode == TSH_MODE_PASS) {
      for (j = 0; j < TSH_OWN_HEIGHT; j++)
        left[j] = TSH_ERROR_PASS;
      for (i = 0; i < TSH_BLOCK_WIDTH; i++)
        motion->next_error_row[x0 + i] = TSH_ERROR_PASS;
      continue;
    }

    edges.first_column = bx == 0;
    edges.last_column = bx == motion->blocks_x - 1;
    edges.first_row = by == 0;
    edges.last_row = !has_next;

    /* predictions M and Z */
    tsh_predict_block(&ref, x0, y0, block->vx, block->vy,
                  above != NULL && above->mode != TSH_MODE_PASS ? above : NULL,
                  left_block != NULL && left_block->mode != TSH_MODE_PASS ? left_block : NULL,
                  &prediction);
    if (fallback)
      tsh_predict_block(&ref, x0, y0, 0, 0, NULL, NULL, &zero);

    /* errors with the neighbours' */
    for (i = 0; i < TSH_GRID_WIDTH; i++) {
      int x = x0 - 1 + i;
      above_errors[i] = by > 0 && x >= 0 && x < ctx->width ? motion->error_row[x] : 0;
    }
    own_errors(rows, stride, x0, y0, &edges, &prediction, own);
    tsh_gather_errors(own, left, above_errors, &edges, grid);
    if (fallback) {
      own_errors(rows, stride, x0, y0, &edges, &zero, own_zero);
      tsh_gather_inside_errors(own_zero, &edges, grid_zero);
    }
    if (half_pel) {
      signed_errors(rows, stride, x0, y0, &edges, &prediction, own_signed);
      tsh_gather_inside_errors(own_signed, &edges, grid_signed);
    }

    for (j = 0; j < TSH_BLOCK_HEIGHT; j++) {
      for (i = 0; i < TSH_BLOCK_WIDTH; i++) {
        const tsh_pixel_t *cur = pixel_at(rows, stride, x0 + i, y0 + j);
        tsh_pixel_t *result = &out[(size_t)j * stride + (size_t)(x0 + i)];
        unsigned sigma = ctx->noise_lut[cur->y >> 6];
        unsigned rho = tsh_noise_scale(sigma);
        unsigned s = (unsigned)tsh_smooth(grid, i, j);
        int k = tsh_gain_of_error(tsh_normalized_error(s, rho), ctx->k_min, ctx->k_max);
        int luma = prediction.luma[j][i];
        int chroma = prediction.chroma[j][i];

        /* the correction moves the luma prediction alone, and the gain stays that of s */
        if (half_pel) {
          luma += tsh_half_pel_correction(tsh_core(tsh_smooth(grid_signed, i, j), sigma),
                                          own_signed[j][i]);
        }

        if (!fallback) {
          k = tsh_filter_gain(k, block->gain_confidence);
        } else {
          int use_zero;
          k = tsh_fallback_gain(s, (unsigned)tsh_smooth(grid_zero, i, j), rho, ctx->k_min,
                                ctx->k_max, block->gated, block->gain_confidence,
                                block->zero_gain_confidence, &use_zero);
          if (use_zero) {
            luma = zero.luma[j][i];
            chroma = zero.chroma[j][i];
          }
        }
        result->y = (tsh_sample_t)tsh_blend(luma, cur->y, k);
        result->c = (tsh_sample_t)tsh_blend(chroma, cur->c, tsh_chroma_gain(k, ctx->chroma_gain));
      }
    }

    /* errors of this block's own M for the block on the right and the row below */
    for (j = 0; j < TSH_OWN_HEIGHT; j++)
      left[j] = (uint16_t)own[j][TSH_BLOCK_WIDTH - 1];
    for (i = 0; i < TSH_BLOCK_WIDTH; i++)
      motion->next_error_row[x0 + i] = (uint16_t)own[TSH_BLOCK_HEIGHT - 1][i];
  }
}
