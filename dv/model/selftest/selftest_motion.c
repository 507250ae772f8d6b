#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "selftest_support.h"
#include "tsh_model_motion.h"

#define REF_WIDTH 32
#define REF_HEIGHT 16
#define BIG_WIDTH 64
#define BIG_HEIGHT 32

static tsh_sample_t ref_luma[BIG_WIDTH * BIG_HEIGHT];
static tsh_sample_t ref_chroma[BIG_WIDTH * BIG_HEIGHT];

/* luma 10x + 100y, chroma with Cb and Cr far apart so that mixing them shows */
static tsh_reference_t linear_reference(void)
{
  tsh_reference_t ref;
  int x;
  int y;

  for (y = 0; y < REF_HEIGHT; y++) {
    for (x = 0; x < REF_WIDTH; x++) {
      ref_luma[y * REF_WIDTH + x] = (tsh_sample_t)(10 * x + 100 * y);
      ref_chroma[y * REF_WIDTH + x] = (tsh_sample_t)((x & 1 ? 3000 : 1000) + 10 * x + 100 * y);
    }
  }
  ref.width = REF_WIDTH;
  ref.height = REF_HEIGHT;
  ref.luma = ref_luma;
  ref.chroma = ref_chroma;
  return ref;
}

static void set_luma(int width, int x, int y, int value)
{
  ref_luma[y * width + x] = (tsh_sample_t)value;
}

static void set_chroma(int width, int x, int y, int value)
{
  ref_chroma[y * width + x] = (tsh_sample_t)value;
}

/* prediction */

void case_prediction(void)
{
  tsh_reference_t ref = linear_reference();

  /* luma at every fraction, R(10, 5) = 600 */
  EXPECT("luma (0, 0)", tsh_predict_luma(&ref, 10, 5, 0, 0), 600);
  EXPECT("luma (1, 0)", tsh_predict_luma(&ref, 10, 5, 1, 0), 605);
  EXPECT("luma (0, 1)", tsh_predict_luma(&ref, 10, 5, 0, 1), 650);
  EXPECT("luma (1, 1)", tsh_predict_luma(&ref, 10, 5, 1, 1), 655);
  EXPECT("luma (-1, -1)", tsh_predict_luma(&ref, 10, 5, -1, -1), 545);
  EXPECT("luma (3, -2)", tsh_predict_luma(&ref, 10, 5, 3, -2), 515);
  EXPECT("luma (-3, 3)", tsh_predict_luma(&ref, 10, 5, -3, 3), 735);

  /* rounding on the patch 101 102 / 104 107 at (20, 10) */
  set_luma(REF_WIDTH, 20, 10, 101);
  set_luma(REF_WIDTH, 21, 10, 102);
  set_luma(REF_WIDTH, 20, 11, 104);
  set_luma(REF_WIDTH, 21, 11, 107);
  EXPECT("luma rounding (1, 0)", tsh_predict_luma(&ref, 20, 10, 1, 0), 102);
  EXPECT("luma rounding (0, 1)", tsh_predict_luma(&ref, 20, 10, 0, 1), 103);
  EXPECT("luma rounding (1, 1)", tsh_predict_luma(&ref, 20, 10, 1, 1), 104);
  EXPECT("luma rounding (-1, 0)", tsh_predict_luma(&ref, 21, 10, -1, 0), 102);
  EXPECT("luma rounding (0, -1)", tsh_predict_luma(&ref, 20, 11, 0, -1), 103);

  /* chroma in quarter samples, Q(10, 5) = 1600 is Cb */
  EXPECT("chroma g 0", tsh_predict_chroma(&ref, 10, 5, 0, 0), 1600);
  EXPECT("chroma g 1", tsh_predict_chroma(&ref, 10, 5, 1, 0), 1605);
  EXPECT("chroma g 2", tsh_predict_chroma(&ref, 10, 5, 2, 0), 1610);
  EXPECT("chroma g 3", tsh_predict_chroma(&ref, 10, 5, 3, 0), 1615);
  EXPECT("chroma one sample", tsh_predict_chroma(&ref, 10, 5, 4, 0), 1620);
  EXPECT("chroma -1", tsh_predict_chroma(&ref, 10, 5, -1, 0), 1595);
  EXPECT("chroma -2", tsh_predict_chroma(&ref, 10, 5, -2, 0), 1590);
  EXPECT("chroma -6", tsh_predict_chroma(&ref, 10, 5, -6, 0), 1570);
  EXPECT("chroma (1, 1)", tsh_predict_chroma(&ref, 10, 5, 1, 1), 1655);
  EXPECT("chroma Cr g 2", tsh_predict_chroma(&ref, 11, 5, 2, 0), 3620);

  /* chroma rounding on Cb 1001 and 1004 at (20, 10) and (22, 10) */
  set_chroma(REF_WIDTH, 20, 10, 1001);
  set_chroma(REF_WIDTH, 22, 10, 1004);
  EXPECT("chroma rounding g 1", tsh_predict_chroma(&ref, 20, 10, 1, 0), 1002);
  EXPECT("chroma rounding g 2", tsh_predict_chroma(&ref, 20, 10, 2, 0), 1003);
  EXPECT("chroma rounding g 3", tsh_predict_chroma(&ref, 20, 10, 3, 0), 1003);
}

void case_edge_clamp(void)
{
  tsh_reference_t ref = linear_reference();

  /* luma takes the nearest edge sample */
  EXPECT("luma left of the frame", tsh_predict_luma(&ref, -3, 5, 0, 0), 500);
  EXPECT("luma right of the frame", tsh_predict_luma(&ref, 40, 5, 0, 0), 810);
  EXPECT("luma above the frame", tsh_predict_luma(&ref, 10, -2, 0, 0), 100);
  EXPECT("luma below the frame", tsh_predict_luma(&ref, 10, 20, 0, 0), 1600);
  EXPECT("luma half step off the left", tsh_predict_luma(&ref, 0, 3, -1, 0), 300);
  EXPECT("luma corner", tsh_predict_luma(&ref, 31, 15, 1, 1), 1810);

  /* chroma keeps its parity at both edges */
  EXPECT("column -1", tsh_clamp_chroma_column(-1, REF_WIDTH), 1);
  EXPECT("column -2", tsh_clamp_chroma_column(-2, REF_WIDTH), 0);
  EXPECT("column -3", tsh_clamp_chroma_column(-3, REF_WIDTH), 1);
  EXPECT("column -4", tsh_clamp_chroma_column(-4, REF_WIDTH), 0);
  EXPECT("column 31", tsh_clamp_chroma_column(31, REF_WIDTH), 31);
  EXPECT("column 32", tsh_clamp_chroma_column(32, REF_WIDTH), 30);
  EXPECT("column 33", tsh_clamp_chroma_column(33, REF_WIDTH), 31);
  EXPECT("column 34", tsh_clamp_chroma_column(34, REF_WIDTH), 30);
  EXPECT("column 35", tsh_clamp_chroma_column(35, REF_WIDTH), 31);
  EXPECT("Cb off the left", tsh_predict_chroma(&ref, 0, 5, -4, 0), 1500);
  EXPECT("Cr off the left", tsh_predict_chroma(&ref, 1, 5, -4, 0), 3510);
  EXPECT("Cb quarter off the left", tsh_predict_chroma(&ref, 0, 5, -1, 0), 1500);
  EXPECT("Cb off the right", tsh_predict_chroma(&ref, 30, 5, 4, 0), 1800);
  EXPECT("Cr off the right", tsh_predict_chroma(&ref, 31, 5, 6, 0), 3810);
  EXPECT("chroma above the frame", tsh_predict_chroma(&ref, 10, -3, 0, 0), 1100);
}

/* search */

typedef struct {
  int x;
  int y;
  int weight_x;
  int weight_y;
  int floor;
} bowl_t;

static unsigned bowl_sad(void *context, int vx, int vy)
{
  const bowl_t *bowl = (const bowl_t *)context;
  int dx = vx > bowl->x ? vx - bowl->x : bowl->x - vx;
  int dy = vy > bowl->y ? vy - bowl->y : bowl->y - vy;

  return (unsigned)(bowl->weight_x * dx + bowl->weight_y * dy + bowl->floor);
}

static void expect_order(const char *what, const tsh_search_result_t *result, const int *order,
                         int count)
{
  int n;

  EXPECT(what, result->evaluations, count);
  for (n = 0; n < count && n < result->evaluations; n++) {
    if (result->evaluated_vx[n] != order[2 * n] || result->evaluated_vy[n] != order[2 * n + 1]) {
      printf("  %s: evaluation %d\n", what, n);
      EXPECT("evaluated x", result->evaluated_vx[n], order[2 * n]);
      EXPECT("evaluated y", result->evaluated_vy[n], order[2 * n + 1]);
    }
  }
}

static void two_candidates(tsh_candidates_t *list, int vx, int vy)
{
  list->count = 2;
  list->vx[0] = 0;
  list->vy[0] = 0;
  list->vx[1] = vx;
  list->vy[1] = vy;
}

void case_search_order(void)
{
  static const int order_plus[] = {0, 0, 10, 4, 8, 4, 12, 4, 10, 2, 10, 6, 13, 4, 13, 5};
  static const int order_minus[] = {0, 0, 10, 4, 8, 4, 12, 4, 10, 2, 10, 6, 13, 4, 13, 3};
  static const int order_corner[] = {0, 0, 96, -48, 94, -48, 96, -46, 95, -48, 96, -47};
  static const int order_limit[] = {0, 0, 94, 0, 92, 0, 96, 0, 94, -2, 94, 2, 96, 1};
  static const int order_low[] = {0, 0, -95, 0, -93, 0, -95, -2, -95, 2, -94, 0, -95, 1};
  tsh_candidates_t list;
  tsh_search_result_t result;
  bowl_t bowl = {13, 5, 1, 1, 100};

  /* integer steps around the best candidate, half steps from the best so far */
  two_candidates(&list, 10, 4);
  tsh_search(&list, 0, 0, 0, bowl_sad, &bowl, &result);
  expect_order("towards +1", &result, order_plus, 8);
  EXPECT("final x", result.vx, 13);
  EXPECT("final y", result.vy, 5);
  EXPECT("final SAD", result.sad, 100);
  EXPECT("final cost", result.cost, 100);
  EXPECT("ZERO_SAD", result.zero_sad, 118);

  /* an equal cost keeps the earlier vector, and the vertical step goes to -1 */
  bowl.y = 1;
  tsh_search(&list, 0, 0, 0, bowl_sad, &bowl, &result);
  expect_order("towards -1", &result, order_minus, 8);
  EXPECT("final x", result.vx, 13);
  EXPECT("final y", result.vy, 3);

  /* skipped steps at a corner of the range lose their comparison */
  bowl.x = 96;
  bowl.y = -48;
  bowl.floor = 10;
  two_candidates(&list, 96, -48);
  tsh_search(&list, 0, 0, 0, bowl_sad, &bowl, &result);
  expect_order("corner", &result, order_corner, 6);
  EXPECT("corner x", result.vx, 96);
  EXPECT("corner y", result.vy, -48);

  /* a half step that would leave the range is skipped */
  bowl.x = 97;
  bowl.y = 0;
  bowl.weight_x = 3;
  bowl.weight_y = 2;
  bowl.floor = 0;
  two_candidates(&list, 94, 0);
  tsh_search(&list, 0, 0, 0, bowl_sad, &bowl, &result);
  expect_order("half step at +96", &result, order_limit, 7);
  EXPECT("limit x", result.vx, 96);
  EXPECT("limit y", result.vy, 0);

  /* a skipped -2 sends the half step to +1 even though -1 would be better */
  bowl.x = -96;
  bowl.y = 0;
  bowl.weight_x = 2;
  bowl.weight_y = 1;
  two_candidates(&list, -95, 0);
  tsh_search(&list, 0, 0, 0, bowl_sad, &bowl, &result);
  expect_order("half step at -96", &result, order_low, 7);
  EXPECT("low x", result.vx, -95);

  /* the smoothness penalty */
  bowl.x = 0;
  bowl.weight_x = 0;
  bowl.weight_y = 0;
  bowl.floor = 50;
  two_candidates(&list, 4, 0);
  tsh_search(&list, 4, 0, 2, bowl_sad, &bowl, &result);
  EXPECT("penalised zero x", result.vx, 4);
  EXPECT("penalised zero cost", result.cost, 50);
  EXPECT("penalised zero ZERO_SAD", result.zero_sad, 50);
  tsh_search(&list, 0, 0, 2, bowl_sad, &bowl, &result);
  EXPECT("penalised candidate x", result.vx, 0);
  EXPECT("penalised candidate evaluations", result.evaluations, 8);
}

/* costs listed per vector, every other vector costs 1000 */
typedef struct {
  int count;
  int vx[16];
  int vy[16];
  unsigned sad[16];
} cost_table_t;

static unsigned table_sad(void *context, int vx, int vy)
{
  const cost_table_t *table = (const cost_table_t *)context;
  int n;

  for (n = 0; n < table->count; n++) {
    if (table->vx[n] == vx && table->vy[n] == vy)
      return table->sad[n];
  }
  return 1000;
}

static void table_set(cost_table_t *table, int vx, int vy, unsigned sad)
{
  table->vx[table->count] = vx;
  table->vy[table->count] = vy;
  table->sad[table->count] = sad;
  table->count++;
}

/* c with cost K and its four integer steps, -1 for a step that is left at 1000 */
static void table_around(cost_table_t *table, int cx, int cy, int k, int left, int right, int up,
                         int down)
{
  table->count = 0;
  table_set(table, cx, cy, (unsigned)k);
  if (left >= 0)
    table_set(table, cx - 2, cy, (unsigned)left);
  if (right >= 0)
    table_set(table, cx + 2, cy, (unsigned)right);
  if (up >= 0)
    table_set(table, cx, cy - 2, (unsigned)up);
  if (down >= 0)
    table_set(table, cx, cy + 2, (unsigned)down);
}

/* the last two evaluations, and the final vector */
static void expect_half_steps(const char *what, cost_table_t *table, int cx, int cy, int hx,
                              int hy, int vx, int vy, int final_x, int final_y)
{
  tsh_candidates_t list;
  tsh_search_result_t result;
  int errors = case_errors;
  int count;

  two_candidates(&list, cx, cy);
  tsh_search(&list, 0, 0, 0, table_sad, table, &result);
  count = result.evaluations;
  if (hx != INT32_MIN && vx != INT32_MIN) {
    EXPECT("horizontal x", result.evaluated_vx[count - 2], hx);
    EXPECT("horizontal y", result.evaluated_vy[count - 2], hy);
  }
  if (hx != INT32_MIN && vx == INT32_MIN) {
    EXPECT("horizontal x", result.evaluated_vx[count - 1], hx);
    EXPECT("horizontal y", result.evaluated_vy[count - 1], hy);
  }
  if (vx != INT32_MIN) {
    EXPECT("vertical x", result.evaluated_vx[count - 1], vx);
    EXPECT("vertical y", result.evaluated_vy[count - 1], vy);
  }
  EXPECT("final x", result.vx, final_x);
  EXPECT("final y", result.vy, final_y);
  if (case_errors != errors)
    printf("  in %s\n", what);
}

#define SKIP INT32_MIN

void case_half_steps(void)
{
  cost_table_t table;

  /* b at c + (2, 0), K - R against L - K */
  table_around(&table, 10, 4, 100, 130, 90, 200, 200);
  expect_half_steps("b at c + (2, 0), towards -1", &table, 10, 4, 11, 4, 12, 5, 12, 4);
  table_around(&table, 10, 4, 100, 105, 90, 150, 200);
  expect_half_steps("b at c + (2, 0), towards +1", &table, 10, 4, 13, 4, 12, 3, 12, 4);
  table_around(&table, 10, 4, 100, 110, 90, 200, 200);
  expect_half_steps("b at c + (2, 0), equal differences", &table, 10, 4, 13, 4, 12, 5, 12, 4);

  /* b at c - (2, 0), K - L against R - K */
  table_around(&table, 10, 4, 100, 80, 130, 200, 150);
  expect_half_steps("b at c - (2, 0), towards +1", &table, 10, 4, 9, 4, 8, 5, 8, 4);
  table_around(&table, 10, 4, 100, 80, 105, 200, 200);
  table_set(&table, 7, 4, 70);
  expect_half_steps("b at c - (2, 0), towards -1", &table, 10, 4, 7, 4, 7, 5, 7, 4);

  /* b at c, L against R */
  table_around(&table, 10, 4, 100, 120, 130, 200, 200);
  expect_half_steps("b at c, L lower", &table, 10, 4, 9, 4, 10, 5, 10, 4);
  table_around(&table, 10, 4, 100, 120, 120, 110, 200);
  expect_half_steps("b at c, L equal to R", &table, 10, 4, 11, 4, 10, 3, 10, 4);

  /* vertical steps from b at c + (0, 2) and c - (0, 2) */
  table_around(&table, 10, 4, 100, 200, 200, 130, 90);
  expect_half_steps("b at c + (0, 2), towards -1", &table, 10, 4, 11, 6, 10, 5, 10, 6);
  table_around(&table, 10, 4, 100, 200, 200, 105, 90);
  expect_half_steps("b at c + (0, 2), towards +1", &table, 10, 4, 11, 6, 10, 7, 10, 6);
  table_around(&table, 10, 4, 100, 200, 200, 80, 130);
  expect_half_steps("b at c - (0, 2), towards +1", &table, 10, 4, 11, 2, 10, 3, 10, 2);
  table_around(&table, 10, 4, 100, 200, 200, 80, 105);
  expect_half_steps("b at c - (0, 2), towards -1", &table, 10, 4, 11, 2, 10, 1, 10, 2);

  /* the vertical position counts after a horizontal step has moved b */
  table_around(&table, 10, 4, 100, 200, 200, 130, 90);
  table_set(&table, 11, 6, 85);
  expect_half_steps("b moved to c + (1, 2)", &table, 10, 4, 11, 6, 11, 5, 11, 6);
  table_around(&table, 10, 4, 100, 130, 90, 120, 110);
  table_set(&table, 11, 4, 80);
  expect_half_steps("b moved to c + (1, 0)", &table, 10, 4, 11, 4, 11, 5, 11, 4);

  /* skipped integer steps count as 2^20 - 1 */
  table_around(&table, -96, 0, 100, -1, 90, 200, 200);
  expect_half_steps("L skipped at -96", &table, -96, 0, -95, 0, -94, 1, -94, 0);
  table_around(&table, 96, 0, 100, 90, -1, 200, 200);
  expect_half_steps("R skipped at +96", &table, 96, 0, 95, 0, 94, 1, 94, 0);
  table_around(&table, 0, -48, 100, 200, 200, -1, 90);
  expect_half_steps("U skipped at -48", &table, 0, -48, 1, -46, 0, -47, 0, -46);
  table_around(&table, 0, 48, 100, 200, 200, 90, -1);
  expect_half_steps("D skipped at +48", &table, 0, 48, 1, 46, 0, 47, 0, 46);
  table_around(&table, 96, 48, 100, 120, -1, 130, -1);
  expect_half_steps("R and D skipped at the corner", &table, 96, 48, 95, 48, 96, 47, 96, 48);

  /* half steps that would leave the range are skipped */
  table_around(&table, 94, 0, 100, 105, 90, 200, 200);
  expect_half_steps("horizontal step to 97 skipped", &table, 94, 0, SKIP, 0, 96, 1, 96, 0);
  table_around(&table, 0, 46, 100, 200, 200, 105, 90);
  expect_half_steps("vertical step to 49 skipped", &table, 0, 46, 1, 48, SKIP, 0, 0, 48);
}

static void expect_list(const char *what, const tsh_candidates_t *list, const int *vectors,
                        int count)
{
  int n;

  EXPECT(what, list->count, count);
  for (n = 0; n < count && n < list->count; n++) {
    if (list->vx[n] != vectors[2 * n] || list->vy[n] != vectors[2 * n + 1]) {
      printf("  %s: candidate %d\n", what, n);
      EXPECT("candidate x", list->vx[n], vectors[2 * n]);
      EXPECT("candidate y", list->vy[n], vectors[2 * n + 1]);
    }
  }
}

void case_merge(void)
{
  static const int equal[] = {0, 0, -96, 48, 96, -48};
  static const int neighbours[] = {10, 10, 11, 10, 12, 11, 12, 12, 10, 12, 9, 10, 8, 8, 10, 9};
  static const int order_peak[] = {0, 0, 2, 1, 0, 1, 4, 1, 2, -1, 2, 3, 3, 3, 3, 4};
  tsh_candidates_t list;
  tsh_search_result_t result;
  cost_table_t table;

  /* equal vectors dropped, also those that only clamping makes equal */
  list.count = 0;
  tsh_add_candidate(&list, 0, 0);
  tsh_add_candidate(&list, 0, 0);
  tsh_add_candidate(&list, -100, 60);
  tsh_add_candidate(&list, -96, 48);
  tsh_add_candidate(&list, -120, 49);
  tsh_add_candidate(&list, 97, -49);
  tsh_add_candidate(&list, 127, -128);
  tsh_add_candidate(&list, 0, 0);
  expect_list("equal candidates", &list, equal, 3);

  /* neighbours at (1, 0), (2, 1), (2, 2), (0, 2) and their mirrors kept, a repeat dropped */
  list.count = 0;
  tsh_add_candidate(&list, 10, 10);
  tsh_add_candidate(&list, 11, 10);
  tsh_add_candidate(&list, 12, 11);
  tsh_add_candidate(&list, 12, 12);
  tsh_add_candidate(&list, 10, 12);
  tsh_add_candidate(&list, 12, 11);
  tsh_add_candidate(&list, 9, 10);
  tsh_add_candidate(&list, 8, 8);
  tsh_add_candidate(&list, 10, 9);
  expect_list("neighbours", &list, neighbours, 8);

  /* A block with the zero candidate and a first peak at (2, 1). Both are evaluated, the steps
     go around the peak, and the half steps end at (3, 3), which zero alone never reaches. */
  list.count = 0;
  tsh_add_candidate(&list, 0, 0);
  tsh_add_candidate(&list, 2, 1);
  table_around(&table, 2, 1, 400, 450, 420, 480, 300);
  table_set(&table, 0, 0, 500);
  table_set(&table, 3, 3, 200);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  expect_order("zero and peak (2, 1)", &result, order_peak, 8);
  EXPECT("peak final x", result.vx, 3);
  EXPECT("peak final y", result.vy, 3);
  EXPECT("peak final SAD", result.sad, 200);
  EXPECT("peak ZERO_SAD", result.zero_sad_valid && result.zero_sad == 500, 1);
}

static tsh_vec_record_t record(int vx, int vy, int valid)
{
  return (tsh_vec_record_t)(uint8_t)(int8_t)vx | (tsh_vec_record_t)(uint8_t)(int8_t)vy << 8 |
         (valid ? 0x10000u : 0u);
}

void case_predictor(void)
{
  tsh_vec_record_t row[4];
  int px;
  int py;

  tsh_predictor(NULL, 4, 2, &px, &py);
  EXPECT("row 0 x", px, 0);
  EXPECT("row 0 y", py, 0);

  row[0] = record(6, 2, 1);
  row[1] = record(4, 2, 1);
  row[2] = record(8, -2, 1);
  row[3] = record(-10, 4, 1);
  tsh_predictor(row, 4, 0, &px, &py);
  EXPECT("first column x", px, 6);
  EXPECT("first column y", py, 2);
  tsh_predictor(row, 4, 1, &px, &py);
  EXPECT("median x", px, 6);
  EXPECT("median y", py, 2);
  tsh_predictor(row, 4, 3, &px, &py);
  EXPECT("last column x", px, -10);
  EXPECT("last column y", py, 4);

  /* an invalid block above is replaced by zero, like every invalid neighbour then */
  row[0] = record(6, 2, 1);
  row[1] = record(4, 2, 0);
  row[2] = record(-4, 4, 1);
  tsh_predictor(row, 4, 1, &px, &py);
  EXPECT("invalid above x", px, 0);
  EXPECT("invalid above y", py, 2);
  row[1] = 0x20000u;
  tsh_predictor(row, 4, 1, &px, &py);
  EXPECT("errored above x", px, 0);
  EXPECT("errored above y", py, 2);

  /* an invalid neighbour is replaced by the valid block above */
  row[0] = record(1, 5, 1);
  row[1] = record(3, -1, 1);
  row[2] = record(9, 9, 0);
  tsh_predictor(row, 4, 1, &px, &py);
  EXPECT("invalid above-right x", px, 3);
  EXPECT("invalid above-right y", py, -1);
}

void case_candidates(void)
{
  tsh_context_t ctx;
  tsh_candidates_t list;
  int admits;
  int gated;
  int given;

  tsh_model_init(640, 64, 24);
  memset(&ctx, 0, sizeof(ctx));
  ctx.width = 256;
  ctx.height = 128;
  ctx.peak_frac = 0x40;
  ctx.previous_searched = 1;
  ctx.temporal = 1;

  tsh_gather_candidates(&ctx, 16, 8, record(10, -4, 1), 0, &list, &admits, &gated, &given);
  EXPECT("temporal kept", list.count, 2);
  EXPECT("temporal x", list.vx[1], 10);
  EXPECT("temporal y", list.vy[1], -4);
  EXPECT("no peaks admit the fallback", admits, 1);
  EXPECT("no peaks gate the fallback", gated, 1);
  EXPECT("no peaks given", given, 0);

  tsh_gather_candidates(&ctx, 16, 8, record(10, -4, 0), 0, &list, &admits, &gated, &given);
  EXPECT("invalid temporal", list.count, 1);
  tsh_gather_candidates(&ctx, 16, 8, record(2, -1, 1), 0, &list, &admits, &gated, &given);
  EXPECT("temporal next to zero kept", list.count, 2);
  EXPECT("temporal next to zero x", list.vx[1], 2);
  EXPECT("temporal next to zero y", list.vy[1], -1);
  tsh_gather_candidates(&ctx, 16, 8, record(0, 0, 1), 0, &list, &admits, &gated, &given);
  EXPECT("temporal zero dropped", list.count, 1);
  tsh_gather_candidates(&ctx, 16, 8, record(120, 60, 1), 0, &list, &admits, &gated, &given);
  EXPECT("temporal clamped x", list.vx[1], 96);
  EXPECT("temporal clamped y", list.vy[1], 48);
  EXPECT("ERROR before a read error", reg_read(TSH_REG_ERROR), 0);

  /* AUX_READ comes from the read of the row, not from the block */
  tsh_gather_candidates(&ctx, 16, 8, record(10, -4, 1), 1, &list, &admits, &gated, &given);
  EXPECT("errored temporal", list.count, 1);
  EXPECT("ERROR after an errored record", reg_read(TSH_REG_ERROR), 0);
}

/* still blocks and the zero-vector fallback of a window */
void case_still_rule(void)
{
  tsh_window_peaks_t peaks;

  EXPECT("ZERO_SAD at the margin",
         tsh_block_still(TSH_MODE_FILTER, 1000, 1000 + 5 * 512, 1, 512), 1);
  EXPECT("ZERO_SAD past the margin",
         tsh_block_still(TSH_MODE_FILTER, 1000, 1001 + 5 * 512, 1, 512), 0);
  EXPECT("final zero", tsh_block_still(TSH_MODE_FILTER, 700, 700, 1, 16), 1);
  EXPECT("ZERO_SAD not evaluated", tsh_block_still(TSH_MODE_FILTER, 0, 0, 0, 4095), 0);
  EXPECT("ZERO_SAD of 65535", tsh_block_still(TSH_MODE_FILTER, 65535, 65535, 1, 16), 1);
  EXPECT("PASS block", tsh_block_still(TSH_MODE_PASS, 1000, 1000, 1, 512), 0);
  EXPECT("FALLBACK block", tsh_block_still(TSH_MODE_FALLBACK, 1000, 1000, 1, 512), 0);

  memset(&peaks, 0, sizeof(peaks));
  EXPECT("no valid peak admits", tsh_window_admits(&peaks), 1);
  peaks.peak[0].valid = 1;
  peaks.peak[0].height = 8191;
  EXPECT("first peak below 8192 admits", tsh_window_admits(&peaks), 1);
  peaks.peak[0].height = 8192;
  EXPECT("first peak at 8192", tsh_window_admits(&peaks), 0);
  peaks.zero_pass = 1;
  peaks.peak[0].height = 30000;
  EXPECT("zero test admits", tsh_window_admits(&peaks), 1);

  /* FALLBACK gains are gated unless a valid peak and the zero test confirm the zero vector */
  EXPECT("zero test leaves ungated", tsh_window_gates(&peaks), 0);
  peaks.peak[0].height = 100;
  EXPECT("zero test with a low peak leaves ungated", tsh_window_gates(&peaks), 0);
  peaks.zero_pass = 0;
  EXPECT("low peak without the zero test gates", tsh_window_gates(&peaks), 1);
  peaks.peak[0].height = 30000;
  EXPECT("high peak without the zero test gates", tsh_window_gates(&peaks), 1);
  memset(&peaks, 0, sizeof(peaks));
  peaks.zero_pass = 1;
  EXPECT("zero test without a valid peak gates", tsh_window_gates(&peaks), 1);
  peaks.peak[2].valid = 1;
  EXPECT("a later valid peak and the zero test leave ungated", tsh_window_gates(&peaks), 0);
}

/* confidence and mode */

void case_confidence(void)
{
  EXPECT("SAD at E", tsh_gain_confidence(4608, 512, 32), 255);
  EXPECT("SAD below E", tsh_gain_confidence(0, 512, 32), 255);
  EXPECT("one step above E", tsh_gain_confidence(4640, 512, 32), 254);
  EXPECT("last high", tsh_gain_confidence(8703, 512, 32), 128);
  EXPECT("first low", tsh_gain_confidence(8704, 512, 32), 127);
  EXPECT("saturated", tsh_gain_confidence(12768, 512, 32), 0);
  EXPECT("far above", tsh_gain_confidence(100000, 512, 32), 0);
  EXPECT("no gain", tsh_gain_confidence(100000, 512, 0), 255);
  EXPECT("zero sigma", tsh_gain_confidence(32, 0, 32), 254);

  /* an integer vector ignores F and G */
  EXPECT("integer last high", tsh_confidence(8703, 20000, 20000, 0, 512, 0, 1, 32), 128);
  EXPECT("integer first low", tsh_confidence(8704, 20000, 20000, 0, 512, 0, 1, 32), 127);
  EXPECT("integer excess", tsh_block_excess(6608, 8608, 8608, 0, 512, 0, 1), 2000);
  EXPECT("integer confidence", tsh_confidence(6608, 8608, 8608, 0, 512, 0, 0, 32), 193);
  EXPECT("integer gain confidence", tsh_gain_confidence(6608, 512, 32), 193);

  EXPECT("high", tsh_search_mode(200, 2, 0, 1), TSH_MODE_FILTER);
  EXPECT("128 is high", tsh_search_mode(128, 0, 0, 1), TSH_MODE_FILTER);
  EXPECT("low with a vector", tsh_search_mode(127, 2, 0, 1), TSH_MODE_FALLBACK);
  EXPECT("low with a vertical vector", tsh_search_mode(127, 0, -1, 1), TSH_MODE_FALLBACK);
  EXPECT("low at zero", tsh_search_mode(127, 0, 0, 1), TSH_MODE_PASS);
  EXPECT("low without the fallback", tsh_search_mode(127, 2, 0, 0), TSH_MODE_PASS);
}

/* one term of the half-pel excess, from the definition */
static long piecewise(long x, long z, long factor)
{
  long floor_part = (factor * z - (factor * z) % 16) / 16;

  if (16 * x <= factor * z)
    return 0;
  if (3 * x >= 4 * floor_part)
    return x;
  return 4 * (x - floor_part);
}

/*
 * E = 4608 at sigma 512, so F = 8608 gives y = 4000 and (9y) >> 4 = 2250, and G = 8608 gives
 * g = 4000 and (6g) >> 4 = 1500.
 */
void case_half_pel_confidence(void)
{
  cost_table_t table;
  tsh_candidates_t list;
  tsh_search_result_t result;
  uint32_t seed = 99u;
  int failures = 0;
  int n;

  /* half-pel vectors */
  EXPECT("odd vx", tsh_half_pel_vector(1, 0), 1);
  EXPECT("odd vy", tsh_half_pel_vector(0, -1), 1);
  EXPECT("both odd", tsh_half_pel_vector(-3, 5), 1);
  EXPECT("even", tsh_half_pel_vector(2, -2), 0);
  EXPECT("zero", tsh_half_pel_vector(0, 0), 0);
  EXPECT("even limits", tsh_half_pel_vector(-96, 48), 0);

  /* the reference term alone without a valid peak, cut to zero up to (9y) >> 4 */
  EXPECT("cut to zero", tsh_block_excess(6608, 8608, 0, 0, 512, 1, 0), 0);
  EXPECT("cut to zero confidence", tsh_confidence(6608, 8608, 0, 0, 512, 1, 0, 32), 255);
  EXPECT("cut to zero gain confidence", tsh_gain_confidence(6608, 512, 32), 193);
  EXPECT("x at (9y) >> 4", tsh_block_excess(6858, 8608, 0, 0, 512, 1, 0), 0);
  EXPECT("x one above", tsh_block_excess(6859, 8608, 0, 0, 512, 1, 0), 4);
  EXPECT("9y floor, y 4001", tsh_block_excess(6859, 8609, 0, 0, 512, 1, 0), 4);
  EXPECT("9y floor, y 4002", tsh_block_excess(6859, 8610, 0, 0, 512, 1, 0), 0);
  EXPECT("SAD below E", tsh_block_excess(4000, 8608, 0, 0, 512, 1, 0), 0);
  EXPECT("between", tsh_block_excess(7208, 8608, 0, 0, 512, 1, 0), 1400);
  EXPECT("between confidence", tsh_confidence(7208, 8608, 0, 0, 512, 1, 0, 32), 212);
  EXPECT("one below 3y / 4", tsh_block_excess(7607, 8608, 0, 0, 512, 1, 0), 2996);
  EXPECT("at 3y / 4", tsh_block_excess(7608, 8608, 0, 0, 512, 1, 0), 3000);
  EXPECT("no better than F", tsh_block_excess(8608, 8608, 0, 0, 512, 1, 0), 4000);
  EXPECT("F below E", tsh_block_excess(2900, 3000, 0, 0, 512, 1, 0), 0);
  EXPECT("F below the final SAD", tsh_block_excess(8000, 6000, 0, 0, 512, 1, 0), 3392);
  EXPECT("F below E, x above", tsh_block_excess(4708, 1000, 0, 0, 512, 1, 0), 100);
  EXPECT("largest SAD", tsh_block_excess(524160, 600000, 0, 0, 0, 1, 0), 524160);
  EXPECT("saturated", tsh_confidence(8608, 8608, 0, 0, 512, 1, 0, 255), 0);

  /* without a valid peak G is ignored, however large */
  EXPECT("no peak ignores G", tsh_block_excess(7108, 6608, 10608, 0, 512, 1, 0), 2500);
  EXPECT("no peak ignores the largest G", tsh_block_excess(6109, 0, 524160, 0, 512, 1, 0), 1501);
  EXPECT("no peak confidence", tsh_confidence(7108, 6608, 10608, 0, 512, 1, 0, 32), 177);

  /* with a valid peak each of the three terms can decide */
  EXPECT("x decides", tsh_block_excess(8608, 8608, 8608, 0, 512, 1, 1), 4000);
  EXPECT("reference decides", tsh_block_excess(7108, 8608, 8608, 0, 512, 1, 1), 1000);
  EXPECT("reference decides confidence", tsh_confidence(7108, 8608, 8608, 0, 512, 1, 1, 32), 224);
  EXPECT("steps decide", tsh_block_excess(7108, 6608, 10608, 0, 512, 1, 1), 1000);
  EXPECT("steps decide confidence", tsh_confidence(7108, 6608, 10608, 0, 512, 1, 1, 32), 224);
  EXPECT("steps cut to zero", tsh_block_excess(7108, 6608, 12608, 0, 512, 1, 1), 0);
  EXPECT("G below the reference", tsh_block_excess(7108, 8608, 6608, 0, 512, 1, 1), 1000);
  EXPECT("G below E", tsh_block_excess(7108, 0, 4000, 0, 512, 1, 1), 2500);

  /* the step term with F at zero: 0 up to (6g) >> 4, and the floor of 6g / 16 */
  EXPECT("x at (6g) >> 4", tsh_block_excess(6108, 0, 8608, 0, 512, 1, 1), 0);
  EXPECT("x one above (6g) >> 4", tsh_block_excess(6109, 0, 8608, 0, 512, 1, 1), 4);
  EXPECT("6g floor, g 4002", tsh_block_excess(6109, 0, 8610, 0, 512, 1, 1), 4);
  EXPECT("6g floor, g 4003", tsh_block_excess(6109, 0, 8611, 0, 512, 1, 1), 0);
  EXPECT("one below 4/3 of the step floor", tsh_block_excess(6607, 0, 8608, 0, 512, 1, 1), 1996);
  EXPECT("at 4/3 of the step floor", tsh_block_excess(6608, 0, 8608, 0, 512, 1, 1), 2000);
  EXPECT("small x at the largest G", tsh_block_excess(196560, 0, 524160, 0, 0, 1, 1), 0);

  /* an integer final vector keeps x whatever F, G and the peak are */
  EXPECT("integer keeps x", tsh_block_excess(6608, 8608, 8608, 0, 512, 0, 1), 2000);
  EXPECT("integer keeps x without a peak", tsh_block_excess(6608, 8608, 8608, 0, 512, 0, 0), 2000);
  EXPECT("integer confidence", tsh_confidence(6608, 8608, 12608, 0, 512, 0, 1, 32), 193);

  /* high confidence for the mode while the gain sees low confidence */
  EXPECT("mode confidence", tsh_confidence(7208, 8608, 0, 0, 512, 1, 1, 64), 168);
  EXPECT("gain confidence", tsh_gain_confidence(7208, 512, 64), 93);
  EXPECT("mode of the confidence", tsh_search_mode(168, 1, 0, 1), TSH_MODE_FILTER);
  EXPECT("mode of the gain confidence", tsh_search_mode(93, 1, 0, 1), TSH_MODE_FALLBACK);
  EXPECT("gain from q", tsh_filter_gain(16, 93), 86);

  /* without a half step F is the SAD at c when a step costs less than K, else at the first
     step of the lowest cost, and G the largest step SAD */
  table_around(&table, 10, 4, 100, 130, 120, 150, 140);
  two_candidates(&list, 10, 4);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("final at c", result.vx, 10);
  EXPECT("F from the lowest step", result.reference_sad, 120);
  EXPECT("G at the up step", result.largest_step_sad, 150);
  tsh_search(&list, 10, 4, 3, table_sad, &table, &result);
  EXPECT("F without the penalty of the step", result.reference_sad, 120);
  EXPECT("G without the penalty", result.largest_step_sad, 150);
  table_around(&table, 10, 4, 100, 130, 120, 140, 170);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("G at the down step", result.largest_step_sad, 170);
  table_around(&table, 10, 4, 100, 130, 90, 200, 200);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("step below K", result.vx, 12);
  EXPECT("F from c", result.reference_sad, 100);
  EXPECT("G of two equal steps", result.largest_step_sad, 200);
  tsh_search(&list, 0, 0, 3, table_sad, &table, &result);
  EXPECT("step below K with the penalty", result.vx, 12);
  EXPECT("F without the penalty of c", result.reference_sad, 100);
  table_around(&table, 10, 4, 100, 180, 90, 140, 150);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("G at the left step", result.largest_step_sad, 180);
  table_around(&table, 10, 4, 100, 120, 200, 140, 150);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("G at the right step", result.largest_step_sad, 200);

  /* ties: K equal to the lowest step cost, and two steps of equal cost */
  table_around(&table, 10, 4, 100, 110, 200, 200, 200);
  tsh_search(&list, 8, 4, 5, table_sad, &table, &result);
  EXPECT("tie final at c", result.vx, 10);
  EXPECT("tie of K takes the step", result.reference_sad, 110);
  table_around(&table, 10, 4, 100, 120, 130, 200, 200);
  tsh_search(&list, 11, 4, 5, table_sad, &table, &result);
  EXPECT("equal steps final at c", result.vx, 10);
  EXPECT("equal steps take the first", result.reference_sad, 120);

  /* a half step that moves b takes F at b, while G stays the largest step SAD */
  table_around(&table, 10, 4, 100, 130, 90, 200, 190);
  table_set(&table, 11, 4, 80);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("horizontal half step moved", result.vx, 11);
  EXPECT("F at the step b", result.reference_sad, 90);
  EXPECT("G after a half step", result.largest_step_sad, 200);
  table_around(&table, 10, 4, 100, 130, 120, 150, 140);
  table_set(&table, 10, 5, 95);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("vertical half step moved", result.vy, 5);
  EXPECT("F at c as b", result.reference_sad, 100);

  /* skipped steps never count towards F or G */
  table_around(&table, 96, 0, 100, 130, -1, 150, 140);
  two_candidates(&list, 96, 0);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("R skipped F", result.reference_sad, 130);
  EXPECT("R skipped G", result.largest_step_sad, 150);
  table_around(&table, 0, 48, 100, 130, 120, 110, -1);
  two_candidates(&list, 0, 48);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("D skipped", result.largest_step_sad, 130);
  table_around(&table, -96, -48, 100, -1, 160, -1, 170);
  two_candidates(&list, -96, -48);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("L and U skipped F", result.reference_sad, 160);
  EXPECT("L and U skipped G", result.largest_step_sad, 170);
  table_around(&table, 96, 48, 100, 190, -1, 180, -1);
  two_candidates(&list, 96, 48);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("R and D skipped", result.largest_step_sad, 190);

  /* a half step from b = c with sigma 16: x = 206, y = 336 and g = 456, so the reference
     term 4 (206 - 189) decides over the step term 4 (206 - 171) */
  table_around(&table, 10, 4, 480, 560, 520, 600, 580);
  table_set(&table, 11, 4, 350);
  two_candidates(&list, 10, 4);
  tsh_search(&list, 0, 0, 0, table_sad, &table, &result);
  EXPECT("half-pel x", result.vx, 11);
  EXPECT("half-pel y", result.vy, 4);
  EXPECT("half-pel SAD", result.sad, 350);
  EXPECT("half-pel F", result.reference_sad, 480);
  EXPECT("half-pel G", result.largest_step_sad, 600);
  EXPECT("half-pel excess",
         tsh_block_excess(result.sad, result.reference_sad, result.largest_step_sad, 0, 16, 1, 1),
         68);
  EXPECT("half-pel confidence",
         tsh_confidence(result.sad, result.reference_sad, result.largest_step_sad, 0, 16, 1, 1,
                        255),
         239);
  EXPECT("half-pel gain confidence", tsh_gain_confidence(result.sad, 16, 255), 204);

  /* the piecewise form of each term, 0 while 16x <= a z, x while 3x >= 4 floor(a z / 16) and
     4 (x - floor) between, the smaller term deciding where the block was given a peak */
  for (n = 0; n < 100000 && failures < 5; n++) {
    unsigned sigma;
    unsigned sad;
    unsigned reference;
    unsigned largest;
    int given;
    long x;
    long y;
    long g;
    long by_reference;
    long by_steps;
    long want;

    seed = seed * 1103515245u + 12345u;
    sigma = (seed >> 8) % 4096;
    seed = seed * 1103515245u + 12345u;
    sad = (seed >> 4) % 524161;
    seed = seed * 1103515245u + 12345u;
    reference = (seed >> 6) % (sad + 60000);
    seed = seed * 1103515245u + 12345u;
    largest = (seed >> 6) % (2 * sad + 60000);
    largest = largest > 524160 ? 524160 : largest;
    given = (int)((seed >> 3) & 1u);
    x = (long)sad - 9L * (long)sigma;
    y = (long)reference - 9L * (long)sigma;
    g = (long)largest - 9L * (long)sigma;
    x = x < 0 ? 0 : x;
    y = y < 0 ? 0 : y;
    g = g < 0 ? 0 : g;
    by_reference = piecewise(x, y, 9);
    by_steps = piecewise(x, g, 6);
    want = given && by_steps < by_reference ? by_steps : by_reference;
    if ((long)tsh_block_excess(sad, reference, largest, 0, sigma, 1, given) != want ||
        (long)tsh_block_excess(sad, reference, largest, 0, sigma, 0, given) != x ||
        tsh_confidence(sad, reference, largest, 0, sigma, 1, given, 255) <
            tsh_gain_confidence(sad, sigma, 255)) {
      failures++;
      case_errors++;
      printf("  SAD %u F %u G %u sigma %u peak %d: excess %u, want %ld\n", sad, reference,
             largest, sigma, given,
             tsh_block_excess(sad, reference, largest, 0, sigma, 1, given), want);
    }
  }
}

/* At sigma 32 codes E is 4608 and the noise activity 8192. x is 10000, y and g are 12000, so F
   and G leave the excess at x, and 29g / 32 = 10875 lets the detail term decide. A detail of
   24616 allows 10000, 23693 allows 9625 and leaves 1500. The gate passes down to g = 11035. */
void case_half_pel_detail(void)
{
  EXPECT("detail allows x", tsh_block_excess(14608, 16608, 16608, 32808, 512, 1, 1), 0);
  EXPECT("detail allows x confidence", tsh_confidence(14608, 16608, 16608, 32808, 512, 1, 1, 32),
         255);
  EXPECT("detail one below", tsh_block_excess(14608, 16608, 16608, 32807, 512, 1, 1), 4);
  EXPECT("detail between", tsh_block_excess(14608, 16608, 16608, 31885, 512, 1, 1), 1500);
  EXPECT("detail between confidence", tsh_confidence(14608, 16608, 16608, 31885, 512, 1, 1, 32),
         209);
  EXPECT("detail below the noise", tsh_block_excess(14608, 16608, 16608, 8000, 512, 1, 1), 10000);
  EXPECT("gate at 29g / 32", tsh_block_excess(14608, 16608, 15643, 32808, 512, 1, 1), 0);
  EXPECT("gate one below", tsh_block_excess(14608, 16608, 15642, 32808, 512, 1, 1), 10000);
  EXPECT("no peak keeps F", tsh_block_excess(14608, 16608, 16608, 32808, 512, 1, 0), 10000);
  EXPECT("integer keeps x", tsh_block_excess(14608, 16608, 16608, 32808, 512, 0, 1), 10000);
  EXPECT("largest detail", tsh_block_excess(400000, 600000, 600000, 950040, 0, 1, 1), 56188);
}

/* seams */

void case_seams(void)
{
  tsh_reference_t ref;
  tsh_prediction_t prediction;
  tsh_block_result_t above;
  tsh_block_result_t left;
  int x;
  int y;

  EXPECT("both", tsh_seam_blend(100, 200, 40, 1, 1), 110);
  EXPECT("above", tsh_seam_blend(100, 200, 40, 1, 0), 125);
  EXPECT("left", tsh_seam_blend(100, 200, 40, 0, 1), 85);
  EXPECT("none", tsh_seam_blend(100, 200, 40, 0, 0), 100);
  EXPECT("rounding down", tsh_seam_blend(1, 2, 0, 1, 0), 1);
  EXPECT("rounding up", tsh_seam_blend(1, 3, 0, 1, 0), 2);

  for (y = 0; y < BIG_HEIGHT; y++) {
    for (x = 0; x < BIG_WIDTH; x++) {
      set_luma(BIG_WIDTH, x, y, 10 * x + 100 * y);
      set_chroma(BIG_WIDTH, x, y, (x & 1 ? 2000 : 1000) + 10 * x + 20 * y);
    }
  }
  ref.width = BIG_WIDTH;
  ref.height = BIG_HEIGHT;
  ref.luma = ref_luma;
  ref.chroma = ref_chroma;
  memset(&above, 0, sizeof(above));
  memset(&left, 0, sizeof(left));
  above.vx = 2;
  left.vy = 2;

  /* block (1, 1) at zero, the block above at (2, 0) and the block on the left at (0, 2) */
  tsh_predict_block(&ref, 16, 8, 0, 0, &above, &left, &prediction);
  EXPECT("luma corner (0, 0)", prediction.luma[0][0], 988);
  EXPECT("luma corner (1, 1)", prediction.luma[1][1], 1098);
  EXPECT("luma top seam", prediction.luma[0][5], 1013);
  EXPECT("luma top seam row 1", prediction.luma[1][5], 1113);
  EXPECT("luma below the seam", prediction.luma[2][5], 1210);
  EXPECT("luma left seam", prediction.luma[4][0], 1385);
  EXPECT("luma left seam column 1", prediction.luma[7][1], 1695);
  EXPECT("luma right of the seam", prediction.luma[4][2], 1380);
  EXPECT("luma top seam column 15", prediction.luma[1][15], 1213);
  EXPECT("luma column 16", prediction.luma[0][16], 1120);
  EXPECT("luma row 8", prediction.luma[8][0], 1760);
  EXPECT("luma (16, 8)", prediction.luma[8][16], 1920);
  EXPECT("chroma corner Cb", prediction.chroma[0][0], 1328);
  EXPECT("chroma corner Cr", prediction.chroma[0][1], 2338);
  EXPECT("chroma top seam", prediction.chroma[0][5], 2373);
  EXPECT("chroma left seam", prediction.chroma[5][0], 1425);
  EXPECT("chroma inside", prediction.chroma[4][4], 1440);

  tsh_predict_block(&ref, 16, 8, 0, 0, NULL, NULL, &prediction);
  EXPECT("no seam", prediction.luma[0][0], 960);
  EXPECT("no seam chroma", prediction.chroma[0][0], 1320);
}

/* errors around a block */

static int own[TSH_OWN_HEIGHT][TSH_OWN_WIDTH];
static uint16_t left_errors[TSH_OWN_HEIGHT];
static uint16_t above_errors[TSH_GRID_WIDTH];
static int grid[TSH_GRID_HEIGHT][TSH_GRID_WIDTH];

static void fill_errors(void)
{
  int i;
  int j;

  for (j = 0; j < TSH_OWN_HEIGHT; j++) {
    for (i = 0; i < TSH_OWN_WIDTH; i++)
      own[j][i] = 100 * j + i;
    left_errors[j] = (uint16_t)(1000 + j);
  }
  for (i = 0; i < TSH_GRID_WIDTH; i++)
    above_errors[i] = (uint16_t)(2000 + i);
}

static int grid_at(int i, int j)
{
  return grid[j + 1][i + 1];
}

static void gather(int first_column, int last_column, int first_row, int last_row)
{
  tsh_block_edges_t edges;

  edges.first_column = first_column;
  edges.last_column = last_column;
  edges.first_row = first_row;
  edges.last_row = last_row;
  tsh_gather_errors(own, left_errors, above_errors, &edges, grid);
}

static void gather_inside(int first_column, int last_column, int first_row, int last_row)
{
  tsh_block_edges_t edges;

  edges.first_column = first_column;
  edges.last_column = last_column;
  edges.first_row = first_row;
  edges.last_row = last_row;
  tsh_gather_inside_errors(own, &edges, grid);
}

void case_error_edges(void)
{
  fill_errors();

  gather(0, 0, 0, 0);
  EXPECT("inside", grid_at(5, 3), 305);
  EXPECT("above-left", grid_at(-1, -1), 2000);
  EXPECT("above", grid_at(5, -1), 2006);
  EXPECT("above-right", grid_at(16, -1), 2017);
  EXPECT("left", grid_at(-1, 3), 1003);
  EXPECT("below-left", grid_at(-1, 8), 1008);
  EXPECT("column 16", grid_at(16, 3), 316);
  EXPECT("row 8", grid_at(5, 8), 805);
  EXPECT("below-right", grid_at(16, 8), 816);

  gather(1, 0, 0, 0);
  EXPECT("left edge", grid_at(-1, 3), 300);
  EXPECT("left edge above", grid_at(-1, -1), 2001);
  EXPECT("left edge below", grid_at(-1, 8), 800);

  gather(0, 1, 0, 0);
  EXPECT("right edge", grid_at(16, 3), 315);
  EXPECT("right edge above", grid_at(16, -1), 2016);
  EXPECT("right edge below", grid_at(16, 8), 815);

  gather(0, 0, 1, 0);
  EXPECT("top edge", grid_at(5, -1), 5);
  EXPECT("top edge left", grid_at(-1, -1), 1000);
  EXPECT("top edge right", grid_at(16, -1), 16);

  gather(0, 0, 0, 1);
  EXPECT("bottom edge", grid_at(5, 8), 705);
  EXPECT("bottom edge left", grid_at(-1, 8), 1007);
  EXPECT("bottom edge right", grid_at(16, 8), 716);

  gather(1, 0, 1, 0);
  EXPECT("top-left corner", grid_at(-1, -1), 0);
  gather(0, 1, 1, 0);
  EXPECT("top-right corner", grid_at(16, -1), 15);
  gather(1, 0, 0, 1);
  EXPECT("bottom-left corner", grid_at(-1, 8), 700);
  gather(0, 1, 0, 1);
  EXPECT("bottom-right corner", grid_at(16, 8), 715);

  /* zero-vector errors take the nearest position inside columns 0 to 16 and rows 0 to 8 */
  gather_inside(0, 0, 0, 0);
  EXPECT("zero above-left", grid_at(-1, -1), 0);
  EXPECT("zero left", grid_at(-1, 5), 500);
  EXPECT("zero above-right", grid_at(16, -1), 16);
  EXPECT("zero below-right", grid_at(16, 8), 816);
  gather_inside(0, 1, 0, 1);
  EXPECT("zero right edge", grid_at(16, 3), 315);
  EXPECT("zero bottom edge", grid_at(3, 8), 703);
}

/* filter arithmetic */

void case_filter_arithmetic(void)
{
  int i;
  int j;

  /* smoothing weights and rounding */
  for (j = 0; j < TSH_GRID_HEIGHT; j++) {
    for (i = 0; i < TSH_GRID_WIDTH; i++)
      grid[j][i] = 10;
  }
  grid[4][6] = 26;
  EXPECT("centre weight", tsh_smooth(grid, 5, 3), 14);
  memset(grid, 0, sizeof(grid));
  grid[3][4] = 9;
  EXPECT("corner weight", tsh_smooth(grid, 4, 3), 1);
  grid[3][4] = 0;
  grid[4][6] = 2;
  EXPECT("rounding up", tsh_smooth(grid, 5, 3), 1);
  grid[4][6] = 1;
  EXPECT("rounding down", tsh_smooth(grid, 5, 3), 0);

  /* rho and t */
  EXPECT("rho at 32 codes", tsh_noise_scale(512), 2048);
  EXPECT("rho at zero sigma", tsh_noise_scale(0), 65535);
  EXPECT("rho at 16", tsh_noise_scale(16), 65535);
  EXPECT("rho at 17", tsh_noise_scale(17), 61680);
  EXPECT("rho at 4095", tsh_noise_scale(4095), 256);
  EXPECT("t of one sigma", tsh_normalized_error(32, 2048), 256);
  EXPECT("t of half a sigma", tsh_normalized_error(16, 2048), 128);
  EXPECT("t saturated", tsh_normalized_error(4095, 65535), 4095);
  EXPECT("t floor", tsh_normalized_error(3, 100), 1);

  /* k(t) between K_MIN and K_MAX */
  EXPECT("k at 0", tsh_gain_of_error(0, 16, 128), 16);
  EXPECT("k at 256", tsh_gain_of_error(256, 16, 128), 16);
  EXPECT("k at 257", tsh_gain_of_error(257, 16, 128), 16);
  EXPECT("k at 512", tsh_gain_of_error(512, 16, 128), 72);
  EXPECT("k at 768", tsh_gain_of_error(768, 16, 128), 128);
  EXPECT("k at 4095", tsh_gain_of_error(4095, 16, 128), 128);
  EXPECT("K_MIN above 128", tsh_gain_of_error(0, 200, 255), 128);
  EXPECT("K_MAX below K_MIN", tsh_gain_of_error(4095, 100, 50), 100);
  EXPECT("K_MAX above 128", tsh_gain_of_error(768, 0, 255), 128);

  /* gating by confidence and the chroma gain */
  EXPECT("full confidence", tsh_filter_gain(16, 255), 16);
  EXPECT("confidence 127", tsh_filter_gain(16, 127), 72);
  EXPECT("confidence 0", tsh_filter_gain(16, 0), 127);
  EXPECT("k of one stays", tsh_filter_gain(128, 0), 128);
  EXPECT("chroma unity", tsh_chroma_gain(100, 64), 100);
  EXPECT("chroma doubled", tsh_chroma_gain(100, 128), 128);
  EXPECT("chroma halved", tsh_chroma_gain(100, 32), 50);
  EXPECT("chroma off", tsh_chroma_gain(100, 0), 0);
}

void case_fallback(void)
{
  int use_zero;

  /* at full confidence the gains are k(t0) and k(t) */
  EXPECT("zero smaller", tsh_fallback_gain(20, 10, 2048, 16, 128, 1, 255, 255, &use_zero), 16);
  EXPECT("zero smaller takes Z", use_zero, 1);
  EXPECT("zero larger", tsh_fallback_gain(10, 20, 2048, 16, 128, 1, 255, 255, &use_zero), 16);
  EXPECT("zero larger takes M", use_zero, 0);
  tsh_fallback_gain(10, 10, 2048, 16, 128, 1, 255, 255, &use_zero);
  EXPECT("equal takes M", use_zero, 0);
  EXPECT("zero gain from t0", tsh_fallback_gain(400, 50, 2048, 16, 128, 1, 255, 255, &use_zero),
         47);
  EXPECT("own gain from t", tsh_fallback_gain(50, 400, 2048, 16, 128, 1, 255, 255, &use_zero), 47);
  EXPECT("both above the bound", tsh_fallback_gain(400, 300, 2048, 16, 128, 1, 0, 0, &use_zero),
         128);
  EXPECT("both above the bound takes Z", use_zero, 1);
  EXPECT("both at the bound", tsh_fallback_gain(96, 96, 2048, 0, 0, 1, 255, 255, &use_zero), 128);
  EXPECT("one below the bound", tsh_fallback_gain(96, 95, 2048, 0, 0, 1, 255, 255, &use_zero), 0);
  EXPECT("one below the bound, q0 0", tsh_fallback_gain(96, 95, 2048, 0, 0, 1, 255, 0, &use_zero),
         127);

  /* Z takes q0 and M takes q */
  EXPECT("Z at high q0", tsh_fallback_gain(20, 10, 2048, 16, 128, 1, 0, 200, &use_zero), 40);
  EXPECT("Z at low q0", tsh_fallback_gain(20, 10, 2048, 16, 128, 1, 255, 0, &use_zero), 127);
  EXPECT("Z at q0 127", tsh_fallback_gain(20, 10, 2048, 16, 128, 1, 255, 127, &use_zero), 72);
  EXPECT("M at q 127", tsh_fallback_gain(10, 20, 2048, 16, 128, 1, 127, 0, &use_zero), 72);
  EXPECT("M at q 0", tsh_fallback_gain(10, 20, 2048, 16, 128, 1, 0, 255, &use_zero), 127);
  EXPECT("M from t at q 100", tsh_fallback_gain(72, 400, 2048, 16, 128, 1, 100, 255, &use_zero),
         111);
  EXPECT("Z from t0 at q0 176", tsh_fallback_gain(400, 72, 2048, 16, 128, 1, 0, 176, &use_zero),
         98);
  EXPECT("ungated Z", tsh_fallback_gain(20, 10, 2048, 16, 128, 0, 0, 0, &use_zero), 16);
  EXPECT("ungated Z takes Z", use_zero, 1);
  EXPECT("ungated M", tsh_fallback_gain(10, 20, 2048, 16, 128, 0, 0, 0, &use_zero), 16);
  EXPECT("ungated M from t", tsh_fallback_gain(72, 400, 2048, 16, 128, 0, 0, 0, &use_zero), 86);
  EXPECT("ungated Z from t0", tsh_fallback_gain(400, 72, 2048, 16, 128, 0, 0, 0, &use_zero), 86);
  EXPECT("ungated above the bound",
         tsh_fallback_gain(400, 300, 2048, 16, 128, 0, 255, 255, &use_zero), 128);
  EXPECT("k of one at the top of the range",
         tsh_fallback_gain(10, 20, 2048, 128, 128, 1, 0, 0, &use_zero), 128);
}

void case_half_pel_arithmetic(void)
{
  static int errors[TSH_OWN_HEIGHT][TSH_OWN_WIDTH];
  static int signed_grid[TSH_GRID_HEIGHT][TSH_GRID_WIDTH];
  tsh_block_edges_t edges;
  int i;
  int j;

  /* which blocks are corrected */
  EXPECT("odd vx", tsh_half_pel_block(TSH_MODE_FILTER, 1, 0), 1);
  EXPECT("odd vy", tsh_half_pel_block(TSH_MODE_FILTER, -2, -1), 1);
  EXPECT("both odd", tsh_half_pel_block(TSH_MODE_FILTER, -3, 5), 1);
  EXPECT("integer vector", tsh_half_pel_block(TSH_MODE_FILTER, 2, -4), 0);
  EXPECT("zero vector", tsh_half_pel_block(TSH_MODE_FILTER, 0, 0), 0);
  EXPECT("FALLBACK", tsh_half_pel_block(TSH_MODE_FALLBACK, 1, 1), 0);
  EXPECT("PASS", tsh_half_pel_block(TSH_MODE_PASS, 1, 1), 0);

  /* signed smoothing floors */
  memset(signed_grid, 0, sizeof(signed_grid));
  signed_grid[4][6] = -3;
  EXPECT("minus 12 floors to -1", tsh_smooth(signed_grid, 5, 3), -1);
  signed_grid[4][6] = -2;
  EXPECT("minus 8 rounds to 0", tsh_smooth(signed_grid, 5, 3), 0);
  signed_grid[4][6] = 2;
  EXPECT("plus 8 rounds to 1", tsh_smooth(signed_grid, 5, 3), 1);
  signed_grid[4][6] = 1;
  EXPECT("plus 4 rounds to 0", tsh_smooth(signed_grid, 5, 3), 0);
  signed_grid[3][5] = -16;
  signed_grid[4][6] = 0;
  EXPECT("corner weight", tsh_smooth(signed_grid, 5, 3), -1);
  for (j = 0; j < TSH_GRID_HEIGHT; j++) {
    for (i = 0; i < TSH_GRID_WIDTH; i++)
      signed_grid[j][i] = -4095;
  }
  EXPECT("lowest", tsh_smooth(signed_grid, 0, 0), -4095);
  for (j = 0; j < TSH_GRID_HEIGHT; j++) {
    for (i = 0; i < TSH_GRID_WIDTH; i++)
      signed_grid[j][i] = 4095;
  }
  EXPECT("highest", tsh_smooth(signed_grid, 15, 7), 4095);

  /* the correction lies between 0 and the pixel's own error */
  EXPECT("inside, positive", tsh_half_pel_correction(5, 10), 5);
  EXPECT("above the error", tsh_half_pel_correction(15, 10), 10);
  EXPECT("opposite sign, positive error", tsh_half_pel_correction(-5, 10), 0);
  EXPECT("inside, negative", tsh_half_pel_correction(-5, -10), -5);
  EXPECT("below the error", tsh_half_pel_correction(-15, -10), -10);
  EXPECT("opposite sign, negative error", tsh_half_pel_correction(5, -10), 0);
  EXPECT("no error", tsh_half_pel_correction(7, 0), 0);

  /* coring by sigma >> 5 codes */
  EXPECT("below the core", tsh_core(10, 512), 0);
  EXPECT("at the core", tsh_core(16, 512), 0);
  EXPECT("one above the core", tsh_core(17, 512), 1);
  EXPECT("above the core", tsh_core(20, 512), 4);
  EXPECT("at the negative core", tsh_core(-16, 512), 0);
  EXPECT("one below the negative core", tsh_core(-17, 512), -1);
  EXPECT("below the negative core", tsh_core(-20, 512), -4);
  EXPECT("sigma below two codes", tsh_core(5, 31), 5);
  EXPECT("sigma zero", tsh_core(-5, 0), -5);
  EXPECT("highest sigma", tsh_core(4095, 4095), 3968);
  EXPECT("highest sigma, negative", tsh_core(-4095, 4095), -3968);

  /* positions of the zero-vector errors, never a neighbour's */
  for (j = 0; j < TSH_OWN_HEIGHT; j++) {
    for (i = 0; i < TSH_OWN_WIDTH; i++)
      errors[j][i] = -100 * j - i;
  }
  edges.first_column = 0;
  edges.last_column = 0;
  edges.first_row = 0;
  edges.last_row = 0;
  tsh_gather_inside_errors(errors, &edges, signed_grid);
  EXPECT("inside", signed_grid[4][6], -305);
  EXPECT("above-left", signed_grid[0][0], 0);
  EXPECT("left", signed_grid[6][0], -500);
  EXPECT("above", signed_grid[0][6], -5);
  EXPECT("above-right", signed_grid[0][17], -16);
  EXPECT("below-right", signed_grid[9][17], -816);
  edges.last_column = 1;
  edges.last_row = 1;
  tsh_gather_inside_errors(errors, &edges, signed_grid);
  EXPECT("right edge", signed_grid[4][17], -315);
  EXPECT("bottom edge", signed_grid[9][4], -703);
  EXPECT("bottom-right corner", signed_grid[9][17], -715);
}

void case_rounding(void)
{
  EXPECT("k 0 above", tsh_blend(1000, 1100, 0), 1000);
  EXPECT("k 0 below", tsh_blend(1000, 900, 0), 1000);
  EXPECT("k 64 one above", tsh_blend(1000, 1001, 64), 1001);
  EXPECT("k 64 one below", tsh_blend(1000, 999, 64), 1000);
  EXPECT("k 64 three above", tsh_blend(1000, 1003, 64), 1002);
  EXPECT("k 64 three below", tsh_blend(1000, 997, 64), 999);
  EXPECT("k 64 even", tsh_blend(1000, 1100, 64), 1050);
  EXPECT("k 128 above", tsh_blend(1000, 1100, 128), 1100);
  EXPECT("k 128 below", tsh_blend(1000, 900, 128), 900);
  EXPECT("k 128 at the codes' ends", tsh_blend(4095, 0, 128), 0);
  EXPECT("k 1 one below", tsh_blend(1000, 999, 1), 1000);
  EXPECT("k 127 far below", tsh_blend(4095, 0, 127), 32);
}

static uint32_t lcg_state = 12345u;

static unsigned random_below(unsigned limit)
{
  lcg_state = lcg_state * 1664525u + 1013904223u;
  return (lcg_state >> 8) % limit;
}

void case_convex(void)
{
  int failures = 0;
  int n;

  for (n = 0; n < 200000 && failures < 5; n++) {
    int p = (int)random_below(4096);
    int cur = (int)random_below(4096);
    int k_of_t = tsh_gain_of_error(random_below(4096), (int)random_below(256),
                                   (int)random_below(256));
    int k = tsh_filter_gain(k_of_t, (int)random_below(256));
    int use_zero;
    int k_zero = tsh_fallback_gain(random_below(4096), random_below(4096),
                                   tsh_noise_scale(random_below(4096)), (int)random_below(256),
                                   (int)random_below(256), (int)random_below(2),
                                   (int)random_below(256), (int)random_below(256), &use_zero);
    int k_chroma = tsh_chroma_gain(k, (int)random_below(256));
    int low = p < cur ? p : cur;
    int high = p < cur ? cur : p;
    int out = tsh_blend(p, cur, k);
    int out_zero = tsh_blend(p, cur, k_zero);
    int out_chroma = tsh_blend(p, cur, k_chroma);

    if (k_of_t < 0 || k_of_t > 128 || k < k_of_t || k > 128 || k_zero < 0 || k_zero > 128 ||
        k_chroma < 0 || k_chroma > 128 || out < low || out > high || out_zero < low ||
        out_zero > high || out_chroma < low || out_chroma > high) {
      failures++;
      case_errors++;
      printf("  p %d cur %d k %d %d %d: out %d %d %d\n", p, cur, k, k_zero, k_chroma, out,
             out_zero, out_chroma);
    }
  }
}

/* frames through the whole model */

static void start_motion(int width, int height)
{
  tsh_model_init(640, 64, 24);
  set_format(width, height);
  reg_write(TSH_REG_CTRL, TSH_CTRL_EN);
}

static unsigned picture_flat(int x, int y, int seed)
{
  (void)x;
  (void)y;
  return seed ? (2056u << 12 | 2016u) : (2048u << 12 | 2000u);
}

/* random luma and chroma planes linear along the row, so a one-pixel shift is exact in both */
static unsigned picture_pan(int x, int y, int seed)
{
  unsigned luma = picture_hash(x + seed, y, 77) & 0xFFFu;
  unsigned chroma = (unsigned)((x & 1 ? 2000 : 500) + 4 * (x + seed) + 4 * y);

  return chroma << 12 | luma;
}

static unsigned frame_pixels[128 * 128];

static int collect_frame(int width, int height)
{
  svBitVecVal data[3];
  int user;
  int last;
  int count = 0;

  while (count < width * height && tsh_model_output_pop(data, &user, &last)) {
    int p;
    for (p = 0; p < 4; p++) {
      int lsb = 24 * p;
      unsigned pixel = 0;
      int bit;
      for (bit = 0; bit < 24; bit++) {
        if ((data[(lsb + bit) / 32] >> ((lsb + bit) % 32)) & 1u)
          pixel |= 1u << bit;
      }
      frame_pixels[count++] = pixel;
    }
  }
  return count;
}

static uint32_t record_at(uint64_t slot, int bx, int by)
{
  uint32_t value = 0;
  int k;

  for (k = 0; k < 4; k++) {
    unsigned byte;
    image_byte(slot + (uint64_t)by * 1024 + (uint64_t)bx * 4 + (uint64_t)k, &byte);
    value |= (uint32_t)byte << (8 * k);
  }
  return value;
}

static void expect_pixel(const char *what, int x, int y, unsigned luma, unsigned chroma)
{
  unsigned pixel = frame_pixels[y * 128 + x];

  if ((pixel & 0xFFFu) != luma || pixel >> 12 != chroma)
    printf("  %s at (%d, %d)\n", what, x, y);
  EXPECT("luma", pixel & 0xFFFu, luma);
  EXPECT("chroma", pixel >> 12, chroma);
}

static int tile_affected(int bx, int by)
{
  return (bx >= 2 && bx <= 4 && by >= 4 && by <= 5) || ((bx == 2 || bx == 3) && by == 6);
}

/* error ranges stay programmed, so the frame cases use addresses of their own */
void case_read_error_blocks(void)
{
  const uint64_t ref = 0x7800000000ull;
  const uint64_t vec = 0x7810000000ull;
  int bx;
  int by;

  /* both planes of tile (3, 5) */
  tsh_model_read_error(ref + 5 * 4096 + 3 * 192, ref + 5 * 4096 + 4 * 192, 2);
  tsh_model_read_error(ref + 5 * 4096 + 2048 + 3 * 192, ref + 5 * 4096 + 2048 + 4 * 192, 2);
  start_motion(128, 128);
  set_base(TSH_REG_BASE + 0x00, ref);
  set_base(TSH_REG_BASE + 0x08, ref + 0x100000);
  set_base(TSH_REG_BASE + 0x28, vec);
  picture = picture_flat;
  send_frame(0, 128, 128);
  expect_lines(0, 0, 128, 128);
  check_output("restarted frame");
  send_frame(1, 128, 128);
  EXPECT("output pixels", collect_frame(128, 128), 128 * 128);
  image_load();

  /* blocks whose search reads touch tile (3, 5) */
  for (by = 0; by < 16; by++) {
    for (bx = 0; bx < 8; bx++) {
      uint32_t want = tile_affected(bx, by) ? 0x00020000u : 0xFF010000u;
      if (record_at(vec + 0x80000, bx, by) != want)
        printf("  record of block (%d, %d)\n", bx, by);
      EXPECT("record", record_at(vec + 0x80000, bx, by), want);
    }
  }
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_REF_READ);
  EXPECT("IRQ_STATUS", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_MEMORY_ERROR | TSH_IRQ_FRAME_DONE);

  /* saturated errors next to PASS blocks give k = 1 there */
  expect_pixel("PASS block", 40, 36, 2016, 2056);
  expect_pixel("below-right of the PASS blocks, corner", 64, 48, 2016, 2056);
  expect_pixel("below-right of the PASS blocks, inside", 69, 51, 2002, 2049);
  expect_pixel("below a PASS block", 69, 48, 2016, 2056);
  expect_pixel("second row below a PASS block", 69, 49, 2002, 2049);
  expect_pixel("right of a PASS block", 64, 51, 2016, 2056);
  expect_pixel("second column right of a PASS block", 65, 51, 2002, 2049);
  expect_pixel("right of a PASS block above", 80, 43, 2016, 2056);
  expect_pixel("left of a PASS block", 31, 35, 2002, 2049);
  expect_pixel("above a PASS block", 37, 31, 2002, 2049);
  expect_pixel("below a PASS block in the next row", 37, 56, 2016, 2056);
  expect_pixel("diagonal to a PASS block", 80, 48, 2016, 2056);
  expect_pixel("next to the diagonal", 81, 48, 2002, 2049);
  expect_pixel("frame corner", 0, 0, 2002, 2049);
  expect_pixel("last frame corner", 127, 127, 2002, 2049);
}

void case_error_table_full(void)
{
  const uint64_t ref = 0x7900000000ull;
  const uint64_t vec = 0x7910000000ull;
  int bx;
  int by;

  /* tile rows 2 to 4 hold 96 errored lines */
  tsh_model_read_error(ref + 2 * 4096, ref + 5 * 4096, 3);
  start_motion(128, 128);
  set_base(TSH_REG_BASE + 0x00, ref);
  set_base(TSH_REG_BASE + 0x08, ref + 0x100000);
  set_base(TSH_REG_BASE + 0x28, vec);
  picture = picture_flat;
  send_frame(0, 128, 128);
  expect_lines(0, 0, 128, 128);
  check_output("restarted frame");
  send_frame(1, 128, 128);
  EXPECT("first block row", collect_frame(128, 8), 128 * 8);
  expect_pixel("first block row", 5, 3, 2002, 2049);
  expect_lines(1, 8, 120, 128);
  check_output("passed-through rows");
  image_load();

  for (bx = 0; bx < 8; bx++)
    EXPECT("row 0 record", record_at(vec + 0x80000, bx, 0), 0xFF010000u);
  for (by = 1; by < 16; by++) {
    for (bx = 0; bx < 8; bx++)
      EXPECT("record after the table filled", record_at(vec + 0x80000, bx, by), 0x00020000u);
  }
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_REF_READ | TSH_ERROR_TABLE_FULL);
}

void case_integer_pan(void)
{
  const uint64_t vec = 0x7A10000000ull;
  int errors;
  int bx;
  int by;
  int x;
  int y;

  start_motion(128, 128);
  set_base(TSH_REG_BASE + 0x00, 0x7A00000000ull);
  set_base(TSH_REG_BASE + 0x08, 0x7A00100000ull);
  set_base(TSH_REG_BASE + 0x28, vec);
  picture = picture_pan;
  send_frame(0, 128, 128);
  expect_lines(0, 0, 128, 128);
  check_output("restarted frame");
  send_frame(1, 128, 128);
  EXPECT("output pixels", collect_frame(128, 128), 128 * 128);
  image_load();

  /* content one pixel to the right in the reference gives (2, 0) with SAD 0 */
  for (by = 0; by < 16; by++) {
    for (bx = 0; bx < 7; bx++)
      EXPECT("record", record_at(vec + 0x80000, bx, by), 0xFF010002u);
  }
  errors = case_errors;
  for (y = 0; y < 128 && errors == case_errors; y++) {
    for (x = 0; x < 112 && errors == case_errors; x++)
      EXPECT("pixel", frame_pixels[y * 128 + x], picture_pan(x, y, 1));
  }
  EXPECT("undefined bytes", tsh_model_undefined_reads(), 0);
}

/* a luma ramp along the row and constant chroma. Seed 1 lies six codes above the ramp's
   half-pixel prediction, or above its integer prediction one pixel on. */
static unsigned picture_half_pel(int x, int y, int seed)
{
  (void)y;
  return seed ? (2148u << 12 | (unsigned)(32 * x + 22)) : (2048u << 12 | (unsigned)(32 * x));
}

static unsigned picture_integer_offset(int x, int y, int seed)
{
  int luma = 32 * x + 38;

  (void)y;
  if (luma > 4095)
    luma = 4095;
  return seed ? (2148u << 12 | (unsigned)luma) : (2048u << 12 | (unsigned)(32 * x));
}

static void ramp_pair(uint64_t area, picture_t pair, unsigned sigma, uint32_t motion)
{
  int n;

  start_motion(128, 128);
  reg_write(TSH_REG_MOTION, motion);
  for (n = 0; n < TSH_NOISE_LUT_ENTRIES; n++)
    reg_write(TSH_REG_NOISE_LUT + 4u * (unsigned)n, sigma);
  set_base(TSH_REG_BASE + 0x00, area);
  set_base(TSH_REG_BASE + 0x08, area + 0x100000);
  set_base(TSH_REG_BASE + 0x28, area + 0x10000000);
  picture = pair;
  send_frame(0, 128, 128);
  expect_lines(0, 0, 128, 128);
  check_output("restarted frame");
  send_frame(1, 128, 128);
  EXPECT("output pixels", collect_frame(128, 128), 128 * 128);
  image_load();
}

/* At a sigma of 6 codes an error of 6 gives K_MIN 16 at full confidence. The half-pel
   prediction is lifted by the error cored by 3 codes, and the integer one is not. */
void case_half_pel_pan(void)
{
  int errors;
  int bx;
  int by;
  int x;
  int y;

  ramp_pair(0x7B00000000ull, picture_half_pel, 96, TSH_MOTION_RESET);
  for (by = 0; by < 16; by++) {
    for (bx = 0; bx < 7; bx++)
      EXPECT("half-pel record", record_at(0x7B10080000ull, bx, by), 0xFF010001u);
  }
  errors = case_errors;
  for (y = 0; y < 128 && errors == case_errors; y++) {
    for (x = 0; x < 112 && errors == case_errors; x++)
      expect_pixel("half-pel block", x, y, (unsigned)(32 * x + 19), 2061);
  }

  ramp_pair(0x7C00000000ull, picture_integer_offset, 96, TSH_MOTION_RESET);
  for (by = 0; by < 16; by++) {
    for (bx = 0; bx < 7; bx++)
      EXPECT("integer record", record_at(0x7C10080000ull, bx, by), 0xFF010002u);
  }
  errors = case_errors;
  for (y = 0; y < 128 && errors == case_errors; y++) {
    for (x = 0; x < 112 && errors == case_errors; x++)
      expect_pixel("integer block", x, y, (unsigned)(32 * x + 33), 2061);
  }
  EXPECT("undefined bytes", tsh_model_undefined_reads(), 0);
}

/* The same half-pel ramp with CONF_GAIN 255. The searched frame follows a restart, so no block
   is given a valid peak and F alone judges the match. The search steps from zero to b = (2, 0)
   and a half step moves it to (1, 0), so F is the SAD at (2, 0), 10 codes a pixel. The excess
   is cut to zero and the record shows 255. At a sigma of 4 codes the gain takes q = 208 from x = 192,
   which gives k = 44 + 15 = 59. */
void case_half_pel_pan_confidence(void)
{
  const uint32_t motion = (TSH_MOTION_RESET & 0xFF00FFFFu) | 255u << 16;
  int errors;
  int bx;
  int by;
  int x;
  int y;

  ramp_pair(0x7D00000000ull, picture_half_pel, 64, motion);
  for (by = 0; by < 16; by++) {
    for (bx = 0; bx < 8; bx++)
      EXPECT("record", record_at(0x7D10080000ull, bx, by), 0xFF010001u);
  }
  EXPECT("CONFIDENCE", reg_read(TSH_REG_CONFIDENCE), 255);
  errors = case_errors;
  for (y = 0; y < 128 && errors == case_errors; y++) {
    for (x = 0; x < 112 && errors == case_errors; x++)
      expect_pixel("gain from q", x, y, (unsigned)(32 * x + 21), 2094);
  }

  /* At a sigma of 1 code q is 100 or below, which would be low and make the blocks FALLBACK.
     The last column has x = 752 and y = 1232 from the clamped edge, so its excess is 236. */
  ramp_pair(0x7E00000000ull, picture_half_pel, 16, motion);
  for (by = 0; by < 16; by++) {
    for (bx = 0; bx < 8; bx++)
      EXPECT("record at low q", record_at(0x7E10080000ull, bx, by),
             bx < 7 ? 0xFF010001u : 0xC5010001u);
  }
  EXPECT("CONFIDENCE at low q", reg_read(TSH_REG_CONFIDENCE), 247);
  errors = case_errors;
  for (y = 0; y < 128 && errors == case_errors; y++) {
    for (x = 0; x < 128 && errors == case_errors; x++)
      EXPECT("pixel at k 128", frame_pixels[y * 128 + x], picture_half_pel(x, y, 1));
  }
  EXPECT("undefined bytes", tsh_model_undefined_reads(), 0);
}

/* Vertical stripes of 2000 and 2000 + B, and a current frame whose columns 0 to 5 of every
   block stay and lie e_z above the reference while columns 6 to 15 move by one pixel and lie
   e above it. The frame after the restart has no peak, so every block searches zero alone
   and ends at (-2, 0) with low confidence, which makes it FALLBACK. Inside the block the
   still columns 1 to 4 take Z with s0 = e_z against s = B, and the moving columns 7 to 14
   take M with s = e against s0 = B. */
static unsigned stripes(int x, int stripe)
{
  return 2000u + (unsigned)(stripe * (x & 1));
}

static unsigned picture_gate(int x, int y, int seed, int stripe, int still, int moving)
{
  (void)y;
  if (!seed)
    return 2048u << 12 | stripes(x, stripe);
  if (x % 16 < 6)
    return 2148u << 12 | (stripes(x, stripe) + (unsigned)still);
  return 2148u << 12 | (stripes(x + 1, stripe) + (unsigned)moving);
}

/* B 40, e_z 16, e 6: ZERO_SAD 3968 and SAD 2400 give q0 0 and q 99 at sigma 8 codes */
static unsigned picture_gate_low(int x, int y, int seed)
{
  return picture_gate(x, y, seed, 40, 16, 6);
}

/* B 10, e_z 2, e 9 below block row 0, whose content all moves and matches exactly. LAMBDA
   255 keeps the blocks below it on their predictor (-2, 0) although ZERO_SAD 896 lies below
   their SAD 1200, so q0 is 176 and q 100 at sigma 4 codes. */
static unsigned picture_gate_high(int x, int y, int seed)
{
  if (seed && y < 8)
    return 2148u << 12 | stripes(x + 1, 10);
  return picture_gate(x, y, seed, 10, 2, 9);
}

static void expect_gate_pixels(const char *what, int first_row, unsigned still, unsigned still_c,
                               unsigned moving, unsigned moving_c, int stripe)
{
  int errors = case_errors;
  int x;
  int y;

  for (y = first_row * 8; y < 128 && errors == case_errors; y++) {
    if (y % 8 == 0 || y % 8 == 7)
      continue;
    for (x = 16; x < 112 && errors == case_errors; x++) {
      if (x % 16 >= 1 && x % 16 <= 4)
        expect_pixel(what, x, y, stripes(x, stripe) + still, still_c);
      if (x % 16 >= 7 && x % 16 <= 14)
        expect_pixel(what, x, y, stripes(x + 1, stripe) + moving, moving_c);
    }
  }
}

void case_fallback_gate(void)
{
  const uint32_t low_motion = (TSH_MOTION_RESET & 0xFF00FFFFu) | 128u << 16;
  const uint32_t high_motion = (TSH_MOTION_RESET & 0xFF0000FFu) | 255u << 8 | 255u << 16;
  int bx;
  int by;

  /* Z at k = G(72, 0) = 127 and M at k = G(16, 99) = 84 */
  ramp_pair(0x7F00000000ull, picture_gate_low, 128, low_motion);
  for (by = 0; by < 16; by++) {
    for (bx = 1; bx < 7; bx++)
      EXPECT("record at low q0", record_at(0x7F10080000ull, bx, by), 0x630100FEu);
  }
  expect_gate_pixels("low q0", 0, 16, 2147, 4, 2114, 40);
  EXPECT("undefined bytes at low q0", tsh_model_undefined_reads(), 0);

  /* Z at k = G(16, 176) = 50 and M at k = G(86, 100) = 111 */
  ramp_pair(0x8000000000ull, picture_gate_high, 64, high_motion);
  for (bx = 1; bx < 7; bx++)
    EXPECT("record of block row 0", record_at(0x8010080000ull, bx, 0), 0xFF0100FEu);
  for (by = 1; by < 16; by++) {
    for (bx = 1; bx < 7; bx++)
      EXPECT("record at high q0", record_at(0x8010080000ull, bx, by), 0x640100FEu);
  }
  expect_gate_pixels("high q0", 1, 1, 2087, 8, 2135, 10);
  EXPECT("undefined bytes at high q0", tsh_model_undefined_reads(), 0);
}
