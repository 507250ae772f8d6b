#include <stdio.h>
#include <string.h>

#include "selftest_support.h"
#include "tsh_model_corr.h"
#include "tsh_model_motion.h"

#define WIDTH 256
#define HEIGHT 128
#define BLOCKS_X (WIDTH / 16)
#define BLOCKS (BLOCKS_X * HEIGHT / 8)
#define DEC_SLOT 0x200000ull
#define SPEC_SLOT 0x400000ull
#define VEC_SLOT 0x80000ull
#define PEAK_FRAC 0x40

/* every case has buffers of its own, because error ranges stay programmed */
typedef struct {
  uint64_t ref;
  uint64_t dec;
  uint64_t spec;
  uint64_t vec;
} buffers_t;

static buffers_t buffers_at(uint64_t area)
{
  buffers_t at;

  at.ref = area;
  at.dec = area + 0x1000000ull;
  at.spec = area + 0x2000000ull;
  at.vec = area + 0x3000000ull;
  return at;
}

static void start_frames(const buffers_t *at, int cut_frac)
{
  tsh_model_init(640, 64, 24);
  set_format(WIDTH, HEIGHT);
  set_base(TSH_REG_BASE + 0x00, at->ref);
  set_base(TSH_REG_BASE + 0x08, at->ref + 0x100000ull);
  set_base(TSH_REG_BASE + 0x10, at->ref + 0x200000ull);
  set_base(TSH_REG_BASE + 0x18, at->dec);
  set_base(TSH_REG_BASE + 0x20, at->spec);
  set_base(TSH_REG_BASE + 0x28, at->vec);
  reg_write(TSH_REG_SCENE, (uint32_t)cut_frac);
  reg_write(TSH_REG_CTRL, TSH_CTRL_EN);
}

/* random texture, smooth enough that a decimated window still correlates */
static unsigned texture(int x, int y, int scene)
{
  unsigned coarse = picture_hash(x >> 2, y >> 2, 31 + scene) & 0x7FFu;
  unsigned fine = picture_hash(x, y, 57 + scene) & 0x1FFu;
  unsigned chroma = 1024u + (picture_hash(x >> 1, y, 91 + scene) & 0x7FFu);

  return chroma << 12 | (512u + coarse + fine);
}

/* seed s is frame s of a pan of 8 pixels per frame, seeds from 100 another scene */
static unsigned picture_shift(int x, int y, int seed)
{
  if (seed >= 100)
    return texture(x + 8 * seed, y, seed);
  return texture(x + 8 * seed, y, 0);
}

static unsigned flat_level;
static unsigned step_level;

/* flat luma, with step_level added to the left half from seed 1 on */
static unsigned picture_step(int x, int y, int seed)
{
  unsigned luma = flat_level + (seed > 0 && x < WIDTH / 2 ? step_level : 0);

  (void)y;
  return 2048u << 12 | luma;
}

static void drain_output(void)
{
  svBitVecVal data[3];
  int user;
  int last;

  while (tsh_model_output_pop(data, &user, &last))
    ;
}

static uint32_t record_of(uint64_t slot, int bx, int by)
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

/* the DEC samples of a window, summed here from the picture */
static void window_samples(int seed, int wx, uint16_t samples[TSH_FFT_PLANE])
{
  int dx;
  int dy;
  int i;
  int j;

  for (dy = 0; dy < 32; dy++) {
    for (dx = 0; dx < 32; dx++) {
      unsigned sum = 0;
      for (j = 0; j < 4; j++) {
        for (i = 0; i < 4; i++)
          sum += luma_of(128 * wx + 4 * dx + i, 4 * dy + j, seed);
      }
      samples[32 * dy + dx] = (uint16_t)sum;
    }
  }
}

static uint32_t image_word(uint64_t addr, int *defined)
{
  int low_defined;
  int high_defined;
  unsigned low = image_u16(addr, &low_defined);
  unsigned high = image_u16(addr + 2, &high_defined);

  *defined = low_defined && high_defined;
  return low | high << 16;
}

/* peaks that the frame now at the input finds for window wx */
static void table_entry(int wx, tsh_window_peaks_t *entry)
{
  tsh_model_window_peaks(tsh_model_context(), wx, 0, entry);
}

static int valid_peaks(const tsh_window_peaks_t *entry)
{
  int count = 0;
  int n;

  for (n = 0; n < TSH_PEAKS_PER_WINDOW; n++)
    count += entry->peak[n].valid;
  return count;
}

/* frame f, then the first beat of frame f + 1 so that its context is committed */
static void next_frame(int seed)
{
  send_lines(seed, 0, HEIGHT, WIDTH, 1);
  drain_output();
}

static void begin_frame(int seed)
{
  send_beat(seed, 0, 0, 1, 0);
}

static void rest_of_frame(int seed)
{
  send_line_rest(seed, 0, 1, WIDTH / 4);
  send_lines(seed, 1, HEIGHT - 1, WIDTH, 0);
  drain_output();
}

void case_window_spectra(void)
{
  const buffers_t at = buffers_at(0x6000000000ull);
  uint16_t samples[TSH_FFT_PLANE];
  uint32_t spectrum[2][TSH_FFT_PLANE];
  tsh_corr_peaks_t want;
  tsh_window_peaks_t entry;
  int errors;
  int frame;
  int wx;
  int n;

  start_frames(&at, 0x80);
  picture = picture_shift;
  next_frame(0);
  next_frame(1);
  begin_frame(2);
  image_load();

  /* every stored point, and the peaks of pair (0, 1) */
  for (wx = 0; wx < 2; wx++) {
    window_samples(0, wx, samples);
    tsh_corr_window(samples, NULL, PEAK_FRAC, spectrum[0], &want, NULL);
    window_samples(1, wx, samples);
    tsh_corr_window(samples, spectrum[0], PEAK_FRAC, spectrum[1], &want, NULL);
    for (frame = 0; frame < 2; frame++) {
      errors = case_errors;
      for (n = 0; n < TSH_FFT_PLANE && errors == case_errors; n++) {
        int defined;
        uint64_t addr =
            at.spec + (uint64_t)frame * SPEC_SLOT + (uint64_t)wx * 4096 + 4u * (uint64_t)n;
        uint32_t word = image_word(addr, &defined);
        EXPECT("spectrum word defined", defined, 1);
        EXPECT("spectrum word", word, spectrum[frame][n]);
      }
    }
    table_entry(wx, &entry);
    EXPECT("zero test", entry.zero_pass, want.zero_pass);
    for (n = 0; n < TSH_PEAKS_PER_WINDOW; n++) {
      EXPECT("peak valid", entry.peak[n].valid, want.peak[n].valid);
      EXPECT("peak x", entry.peak[n].x, want.peak[n].mv_x);
      EXPECT("peak y", entry.peak[n].y, want.peak[n].mv_y);
      EXPECT("peak height", entry.peak[n].height, want.peak[n].height);
    }
    EXPECT("first peak near the pan", entry.peak[0].x >= 15 && entry.peak[0].x <= 17, 1);
    EXPECT("first peak without vertical motion", entry.peak[0].y >= -1 && entry.peak[0].y <= 1, 1);
  }

  /* the restarted frame stored its spectrum but left no peak */
  start_frames(&at, 0x80);
  next_frame(0);
  begin_frame(1);
  table_entry(0, &entry);
  EXPECT("peaks after a restarted frame", valid_peaks(&entry), 0);
  EXPECT("undefined bytes", tsh_model_undefined_reads(), 0);

  /* without the correlation unit nothing is stored and no window has a peak */
  tsh_model_correlation(0);
  start_frames(&at, 0x80);
  next_frame(0);
  next_frame(1);
  begin_frame(2);
  image_load();
  table_entry(0, &entry);
  EXPECT("peaks without correlation", valid_peaks(&entry), 0);
  EXPECT("spectrum beats without correlation",
         image_beats_in(at.spec, at.spec + 2 * SPEC_SLOT), 0);
  tsh_model_correlation(1);
}

/* DEC window 0 of slot 1 and SPEC window 1 of slot 0 return errors */
void case_aux_read_errors(void)
{
  const buffers_t at = buffers_at(0x6100000000ull);
  tsh_window_peaks_t entry;

  tsh_model_read_error(at.dec + DEC_SLOT, at.dec + DEC_SLOT + 2048, 2);
  tsh_model_read_error(at.spec + 4096, at.spec + 8192, 3);
  start_frames(&at, 0);
  picture = picture_shift;
  next_frame(0);
  next_frame(1);
  EXPECT("ERROR after the first DEC error", reg_read(TSH_REG_ERROR), TSH_ERROR_AUX_READ);

  /* frame 1 read both errors, so frame 2 has no peak */
  begin_frame(2);
  table_entry(0, &entry);
  EXPECT("DEC error, window 0 for frame 2", valid_peaks(&entry), 0);
  table_entry(1, &entry);
  EXPECT("SPEC error, window 1 for frame 2", valid_peaks(&entry), 0);
  rest_of_frame(2);

  /* frame 2 correlated with frame 1's spectrum of data as returned */
  begin_frame(3);
  table_entry(0, &entry);
  EXPECT("DEC error two frames on", valid_peaks(&entry), 0);
  table_entry(1, &entry);
  EXPECT("SPEC error one frame on", valid_peaks(&entry) > 0, 1);
  rest_of_frame(3);

  /* frame 3 read both errors again */
  begin_frame(4);
  table_entry(0, &entry);
  EXPECT("window 0 for frame 4", valid_peaks(&entry), 0);
  table_entry(1, &entry);
  EXPECT("window 1 for frame 4", valid_peaks(&entry), 0);
  rest_of_frame(4);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_AUX_READ);
  EXPECT("IRQ_STATUS", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_MEMORY_ERROR | TSH_IRQ_FRAME_DONE);
  EXPECT("undefined bytes", tsh_model_undefined_reads(), 0);
}

/* the SPEC write of window 0 into slot 1 is refused */
void case_spec_write_error(void)
{
  const buffers_t at = buffers_at(0x6200000000ull);
  tsh_window_peaks_t entry;

  tsh_model_write_error(at.spec + SPEC_SLOT, at.spec + SPEC_SLOT + 4096, 2);
  start_frames(&at, 0);
  picture = picture_shift;
  next_frame(0);
  next_frame(1);
  EXPECT("ERROR after the refused write", reg_read(TSH_REG_ERROR), TSH_ERROR_WRITE);
  image_load();
  EXPECT("refused spectrum", image_defined_in(at.spec + SPEC_SLOT, at.spec + SPEC_SLOT + 4096), 0);
  EXPECT("spectrum of window 1",
         image_defined_in(at.spec + SPEC_SLOT + 4096, at.spec + SPEC_SLOT + 8192), 4096);

  /* the peaks of pair (0, 1) are unchanged */
  begin_frame(2);
  table_entry(0, &entry);
  EXPECT("window 0 for frame 2", valid_peaks(&entry) > 0, 1);
  rest_of_frame(2);

  /* frame 2 would have read the refused spectrum */
  begin_frame(3);
  table_entry(0, &entry);
  EXPECT("window 0 for frame 3", valid_peaks(&entry), 0);
  table_entry(1, &entry);
  EXPECT("window 1 for frame 3", valid_peaks(&entry) > 0, 1);
  rest_of_frame(3);

  /* frame 3 read slot 0, frame 4 reads the slot that frame 3 failed to write */
  begin_frame(4);
  table_entry(0, &entry);
  EXPECT("window 0 for frame 4", valid_peaks(&entry) > 0, 1);
  rest_of_frame(4);
  begin_frame(5);
  table_entry(0, &entry);
  EXPECT("window 0 for frame 5", valid_peaks(&entry), 0);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_WRITE);
  EXPECT("undefined bytes", tsh_model_undefined_reads(), 0);
}

/* the windows that block (bx, by) asks for, own, horizontal and vertical, worked out here */
static void block_requests(int bx, int by, int windows_x, int windows_y, int wx[3], int wy[3])
{
  int own_x = bx * 16 / 128 < windows_x - 1 ? bx * 16 / 128 : windows_x - 1;
  int own_y = by * 8 / 128 < windows_y - 1 ? by * 8 / 128 : windows_y - 1;
  int side_x = bx * 16 + 8 < 128 * own_x + 64 ? -1 : 1;
  int side_y = by * 8 + 4 < 128 * own_y + 64 ? -1 : 1;

  if (own_x + side_x < 0 || own_x + side_x >= windows_x)
    side_x = -side_x;
  if (own_x + side_x < 0 || own_x + side_x >= windows_x)
    side_x = 0;
  if (own_y + side_y < 0 || own_y + side_y >= windows_y)
    side_y = -side_y;
  if (own_y + side_y < 0 || own_y + side_y >= windows_y)
    side_y = 0;
  wx[0] = own_x;
  wy[0] = own_y;
  wx[1] = own_x + side_x;
  wy[1] = own_y;
  wx[2] = own_x;
  wy[2] = own_y + side_y;
}

/* the answers of every block of a frame, ready unless the window is not_ready */
static void answer_frame(int commit, int not_ready_x, int not_ready_y)
{
  int wx[3];
  int wy[3];
  int bx;
  int by;
  int n;

  for (by = 0; by < HEIGHT / 8; by++) {
    for (bx = 0; bx < BLOCKS_X; bx++) {
      block_requests(bx, by, WIDTH / 128, HEIGHT / 128, wx, wy);
      for (n = 0; n < 3; n++) {
        int ready = wx[n] != not_ready_x || wy[n] != not_ready_y;
        tsh_model_peak_answer(commit, wx[n], wy[n], ready);
      }
    }
  }
}

/* three answers for block (bx, by) and what the rule gives it */
static void ask(int bx, int by, int ready_own, int ready_horizontal, int ready_vertical,
                tsh_window_peaks_t out[3])
{
  tsh_peak_request_t request[3];
  int wx[3];
  int wy[3];
  int n;

  block_requests(bx, by, WIDTH / 128, HEIGHT / 128, wx, wy);
  tsh_model_peak_answer(2, wx[0], wy[0], ready_own);
  tsh_model_peak_answer(2, wx[1], wy[1], ready_horizontal);
  tsh_model_peak_answer(2, wx[2], wy[2], ready_vertical);
  for (n = 0; n < 3; n++) {
    request[n].wx = wx[n];
    request[n].wy = wy[n];
    request[n].candidate = n != 2;
  }
  tsh_peaks_block(tsh_model_context(), bx, by, request, out);
}

void case_late_peaks(void)
{
  const buffers_t at = buffers_at(0x6300000000ull);
  tsh_window_peaks_t out[3];
  tsh_peak_request_t request[3];
  int publications;

  start_frames(&at, 0);
  picture = picture_shift;
  reg_write(TSH_REG_IRQ_ENABLE, TSH_IRQ_MEMORY_ERROR);
  tsh_model_peak_reporting(1);

  /* frame 1 follows a restarted frame, so a window not ready at its first block is not late */
  answer_frame(1, 0, 0);
  next_frame(0);
  next_frame(1);
  EXPECT("PEAK_LATE after a restarted frame", reg_read(TSH_REG_PEAK_LATE), 0);
  EXPECT("ERROR after a restarted frame", reg_read(TSH_REG_ERROR), 0);
  EXPECT("answers of frame 1", tsh_model_bad_peak_answers(), 0);

  /* a neighbour not ready before its first block gives nothing and is not late */
  begin_frame(2);
  ask(0, 0, 1, 0, 1, out);
  EXPECT("own window in time", valid_peaks(&out[0]) > 0, 1);
  EXPECT("neighbour before its first block", valid_peaks(&out[1]), 0);
  EXPECT("ERROR after an early neighbour", reg_read(TSH_REG_ERROR), 0);
  ask(1, 0, 1, 1, 1, out);
  EXPECT("neighbour ready before its first block", valid_peaks(&out[1]) > 0, 1);

  /* window 1 not ready at its first block is late for the rest of the frame */
  ask(8, 0, 0, 1, 0, out);
  EXPECT("late window at its first block", valid_peaks(&out[0]), 0);
  EXPECT("neighbour of the late block", valid_peaks(&out[1]) > 0, 1);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_PEAK_LATE);
  EXPECT("IRQ_STATUS", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_MEMORY_ERROR | TSH_IRQ_FRAME_DONE);
  ask(9, 0, 1, 1, 1, out);
  EXPECT("late window found ready later", valid_peaks(&out[0]), 0);
  ask(7, 1, 1, 1, 1, out);
  EXPECT("late window as a neighbour", valid_peaks(&out[1]), 0);
  EXPECT("answers so far", tsh_model_bad_peak_answers(), 0);

  /* answers the model cannot follow */
  ask(1, 1, 0, 1, 1, out);
  EXPECT("readiness that shrinks", tsh_model_bad_peak_answers(), 1);
  EXPECT("window not ready again", valid_peaks(&out[0]), 0);
  tsh_model_peak_answer(2, 1, 0, 1);
  request[0].wx = 0;
  request[0].wy = 0;
  request[0].candidate = 1;
  request[1] = request[0];
  request[2] = request[0];
  tsh_model_peak_answer(2, 0, 0, 1);
  tsh_model_peak_answer(2, 0, 0, 1);
  tsh_peaks_block(tsh_model_context(), 2, 1, request, out);
  EXPECT("answer for another window", tsh_model_bad_peak_answers(), 2);
  tsh_peaks_block(tsh_model_context(), 3, 1, request, out);
  EXPECT("missing answers", tsh_model_bad_peak_answers(), 5);
  tsh_model_peak_answer(1, 0, 0, 1);
  EXPECT("answer for a searched frame", tsh_model_bad_peak_answers(), 6);

  /* counted once at publication */
  tsh_model_peak_reporting(0);
  rest_of_frame(2);
  EXPECT("PEAK_LATE", reg_read(TSH_REG_PEAK_LATE), 1);
  publications = tsh_model_publications();
  EXPECT("publications", publications, 4);
  EXPECT("published frame", tsh_model_published_frame(publications - 1), 2);
  EXPECT("published PEAK_LATE", tsh_model_published(publications - 1, TSH_REG_PEAK_LATE), 1);

  /* a whole frame of answers, window 0 late, and leftovers counted at the next frame */
  tsh_model_peak_reporting(1);
  answer_frame(3, 0, 0);
  tsh_model_peak_answer(3, 0, 0, 1);
  next_frame(3);
  EXPECT("PEAK_LATE of frame 3", reg_read(TSH_REG_PEAK_LATE), 1);
  EXPECT("answers of frame 3", tsh_model_bad_peak_answers(), 6);
  begin_frame(4);
  EXPECT("answer nobody asked for", tsh_model_bad_peak_answers(), 7);
  tsh_model_peak_reporting(0);
  rest_of_frame(4);
  EXPECT("PEAK_LATE of the next frame", reg_read(TSH_REG_PEAK_LATE), 0);
}

static tsh_vec_record_t valid_record(int vx, int vy)
{
  return (tsh_vec_record_t)(uint8_t)(int8_t)vx | (tsh_vec_record_t)(uint8_t)(int8_t)vy << 8 |
         0x10000u;
}

static tsh_vec_record_t confident_record(int vx, int vy, unsigned confidence)
{
  return valid_record(vx, vy) | (tsh_vec_record_t)confidence << 24;
}

static int has_vector(const tsh_candidates_t *list, int vx, int vy)
{
  int n;

  for (n = 0; n < list->count; n++) {
    if (list->vx[n] == vx && list->vy[n] == vy)
      return 1;
  }
  return 0;
}

static int has_zero(const tsh_candidates_t *list)
{
  return has_vector(list, 0, 0);
}

/* a cost cone around (cone_x, 0), ten per half pixel, with cone_floor at its tip */
static int cone_x;
static unsigned cone_floor;

static unsigned cone_sad(void *context, int vx, int vy)
{
  (void)context;
  return (unsigned)(10 * (vx > cone_x ? vx - cone_x : cone_x - vx) + 10 * (vy < 0 ? -vy : vy)) +
         cone_floor;
}

/* the zero vector is a candidate where the window admits the fallback or the block is at rest */
void case_zero_candidate(void)
{
  const buffers_t at = buffers_at(0x6600000000ull);
  tsh_window_peaks_t entry;
  tsh_candidates_t list;
  tsh_search_result_t result;
  int admits;
  int gated;
  int given;

  /* ZERO_SAD of a search whose list holds no zero vector */
  list.count = 1;
  list.vx[0] = 4;
  list.vy[0] = 0;
  cone_x = 2;
  cone_floor = 5;
  tsh_search(&list, 0, 0, 0, cone_sad, NULL, &result);
  EXPECT("final x away from zero", result.vx, 2);
  EXPECT("zero never evaluated", result.zero_sad_valid, 0);
  list.vx[0] = 2;
  cone_x = 1;
  cone_floor = 0;
  tsh_search(&list, 0, 0, 0, cone_sad, NULL, &result);
  EXPECT("zero evaluated by a step", result.evaluated_vx[1] == 0 && result.evaluated_vy[1] == 0, 1);
  EXPECT("final x next to zero", result.vx, 1);
  EXPECT("zero evaluated but not final", result.zero_sad_valid, 0);
  cone_x = 0;
  cone_floor = 5;
  tsh_search(&list, 0, 0, 0, cone_sad, NULL, &result);
  EXPECT("final zero", result.vx == 0 && result.vy == 0, 1);
  EXPECT("ZERO_SAD of a final zero", result.zero_sad_valid && result.zero_sad == 5, 1);

  start_frames(&at, 0);
  picture = picture_shift;
  next_frame(0);

  /* frame 1 follows the restarted frame, so it has no peak, no previous record and no rest */
  begin_frame(1);
  EXPECT("frame 1 never at rest", tsh_block_at_rest(tsh_model_context(), 0, 1), 0);
  tsh_gather_candidates(tsh_model_context(), 16, 8, valid_record(10, -4), 0, &list, &admits,
                        &gated, &given);
  EXPECT("no peak admits", admits, 1);
  EXPECT("no peak gates", gated, 1);
  EXPECT("no peak given in frame 1", given, 0);
  EXPECT("zero first", list.vx[0] == 0 && list.vy[0] == 0, 1);
  EXPECT("no temporal candidate in frame 1", list.count, 1);
  rest_of_frame(1);

  /* frame 2 has a peak and reads frame 1's records, but has no temporal candidates */
  begin_frame(2);
  table_entry(0, &entry);
  EXPECT("peak of the pan x", entry.peak[0].x, 16);
  EXPECT("peak of the pan y", entry.peak[0].y, 0);
  EXPECT("zero test of the pan", entry.zero_pass, 0);
  tsh_gather_candidates(tsh_model_context(), 16, 8, confident_record(1, -2, 128), 0, &list,
                        &admits, &gated, &given);
  EXPECT("window with a peak", admits, 0);
  EXPECT("window that fails the zero test gates", gated, 1);
  EXPECT("peak given in frame 2", given, 1);
  EXPECT("confident record near zero at rest", list.vx[0] == 0 && list.vy[0] == 0, 1);
  EXPECT("first peak second x", list.vx[1], 16);
  EXPECT("first peak second y", list.vy[1], 0);
  tsh_gather_candidates(tsh_model_context(), 16, 8, confident_record(1, -2, 127), 0, &list,
                        &admits, &gated, &given);
  EXPECT("unconfident record not at rest", has_zero(&list), 0);
  tsh_gather_candidates(tsh_model_context(), 16, 8, confident_record(3, 0, 255), 0, &list,
                        &admits, &gated, &given);
  EXPECT("confident record 3 away not at rest", has_zero(&list), 0);
  EXPECT("no temporal candidate in frame 2", has_vector(&list, 3, 0), 0);
  tsh_gather_candidates(tsh_model_context(), 16, 8, 0, 0, &list, &admits, &gated, &given);
  EXPECT("invalid record at rest in frame 2", list.vx[0] == 0 && list.vy[0] == 0, 1);
  tsh_gather_candidates(tsh_model_context(), 16, 8, confident_record(8, 0, 255), 1, &list,
                        &admits, &gated, &given);
  EXPECT("errored record at rest in frame 2", list.vx[0] == 0 && list.vy[0] == 0, 1);
  rest_of_frame(2);

  /* frame 3 has temporal candidates, so a usable record near zero is at rest at any confidence */
  begin_frame(3);
  table_entry(0, &entry);
  EXPECT("peak of frame 3", entry.peak[0].valid && entry.peak[0].x == 16, 1);
  tsh_gather_candidates(tsh_model_context(), 16, 8, valid_record(10, -4), 0, &list, &admits,
                        &gated, &given);
  EXPECT("window of frame 3 with a peak", admits, 0);
  EXPECT("temporal first x", list.vx[0], 10);
  EXPECT("temporal first y", list.vy[0], -4);
  EXPECT("no zero candidate", has_zero(&list), 0);
  tsh_gather_candidates(tsh_model_context(), 16, 8, valid_record(3, 0), 0, &list, &admits, &gated, &given);
  EXPECT("temporal 3 away not at rest", has_zero(&list), 0);
  tsh_gather_candidates(tsh_model_context(), 16, 8, valid_record(0, -3), 0, &list, &admits, &gated, &given);
  EXPECT("temporal 3 below not at rest", has_zero(&list), 0);
  tsh_gather_candidates(tsh_model_context(), 16, 8, valid_record(1, 1), 0, &list, &admits, &gated, &given);
  EXPECT("temporal near zero at rest", list.vx[0] == 0 && list.vy[0] == 0, 1);
  EXPECT("temporal near zero kept", list.vx[1] == 1 && list.vy[1] == 1, 1);
  EXPECT("peak after the temporal", list.vx[2], 16);
  tsh_gather_candidates(tsh_model_context(), 16, 8, valid_record(0, 0), 0, &list, &admits, &gated, &given);
  EXPECT("temporal zero at rest", list.vx[0] == 0 && list.vy[0] == 0, 1);
  EXPECT("temporal zero dropped", list.vx[1], 16);
  tsh_gather_candidates(tsh_model_context(), 16, 8, valid_record(-2, 2), 0, &list, &admits, &gated, &given);
  EXPECT("temporal at a corner at rest", list.vx[0] == 0 && list.vy[0] == 0, 1);
  EXPECT("corner temporal kept", list.vx[1] == -2 && list.vy[1] == 2, 1);
  tsh_gather_candidates(tsh_model_context(), 16, 8, valid_record(0, 0), 1, &list, &admits, &gated, &given);
  EXPECT("errored record at rest", list.vx[0] == 0 && list.vy[0] == 0, 1);
  EXPECT("errored record gives no temporal", list.vx[1], 16);
  tsh_gather_candidates(tsh_model_context(), 16, 8, valid_record(10, -4) & 0xFFFFu, 0, &list,
                        &admits, &gated, &given);
  EXPECT("invalid record at rest", list.vx[0] == 0 && list.vy[0] == 0, 1);
  EXPECT("rest leaves the fallback to the window", admits, 0);
  rest_of_frame(3);
  EXPECT("undefined bytes", tsh_model_undefined_reads(), 0);
}

/*
 * A record error range of four bytes takes the whole beat of eight records. Frame 1 follows
 * the restarted frame and reads no vector field, frame 2 reads slot 1 and frame 3 slot 0.
 */
void case_record_beats(void)
{
  const buffers_t at = buffers_at(0x6700000000ull);
  const uint64_t second = at.vec + VEC_SLOT + 2 * 1024 + 3 * 4;
  const uint64_t record = at.vec + 2 * 1024 + 3 * 4;
  int bx;

  tsh_model_read_error(second, second + 4, 2);
  tsh_model_read_error(record, record + 4, 2);
  start_frames(&at, 0);
  picture = picture_shift;
  next_frame(0);
  next_frame(1);
  EXPECT("frame 1 without temporal candidates", tsh_model_commit_searched(1), 1);
  EXPECT("ERROR after frame 1", reg_read(TSH_REG_ERROR), 0);
  EXPECT("records of frame 1", tsh_motion.previous_state[2 * BLOCKS_X], 0);

  /* frame 2 reads slot 1, which frame 1 wrote */
  next_frame(2);
  EXPECT("ERROR after frame 2", reg_read(TSH_REG_ERROR), TSH_ERROR_AUX_READ);
  for (bx = 0; bx < BLOCKS_X; bx++) {
    EXPECT("record of frame 2 row 2 unusable", tsh_motion.previous_state[2 * BLOCKS_X + bx] != 0,
           bx < 8);
  }
  reg_write(TSH_REG_ERROR, TSH_ERROR_AUX_READ);
  reg_write(TSH_REG_IRQ_STATUS, 0xFFFFFFFFu);

  /* frame 3 reads slot 0, which frame 2 wrote */
  begin_frame(3);
  EXPECT("ERROR before the rows are read", reg_read(TSH_REG_ERROR), 0);
  rest_of_frame(3);
  for (bx = 0; bx < BLOCKS_X; bx++) {
    EXPECT("record of row 2 unusable", tsh_motion.previous_state[2 * BLOCKS_X + bx] != 0, bx < 8);
    EXPECT("record of row 1 usable", tsh_motion.previous_state[BLOCKS_X + bx], 0);
  }
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_AUX_READ);
  EXPECT("IRQ_STATUS", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_MEMORY_ERROR | TSH_IRQ_FRAME_DONE);
  EXPECT("undefined bytes", tsh_model_undefined_reads(), 0);
}

/* flat frames, the left half raised by step_level from frame 1 on */
void case_statistics(void)
{
  const buffers_t at = buffers_at(0x6400000000ull);
  unsigned entry;
  int n;

  start_frames(&at, 0x80);
  picture = picture_step;
  flat_level = 1000;
  step_level = 12;
  for (n = 0; n < TSH_NOISE_LUT_ENTRIES; n++)
    reg_write(TSH_REG_NOISE_LUT + 4u * (unsigned)n, 1);
  next_frame(0);
  EXPECT("restarted frame publishes zero", tsh_model_publications(), 2);
  EXPECT("CONFIDENCE of the restarted frame", reg_read(TSH_REG_CONFIDENCE), 0);

  /* still flat blocks, SAD 1536 on the left and 0 on the right */
  next_frame(1);
  for (entry = 0; entry < TSH_HIST_ENTRIES; entry++) {
    unsigned want = entry == 16 * 3 + 3 || entry == 16 * 3 ? BLOCKS / 2 : 0;
    EXPECT("HIST", reg_read(TSH_REG_HIST + 4 * entry), want);
  }
  EXPECT("CONFIDENCE", reg_read(TSH_REG_CONFIDENCE), (128 * 208 + 128 * 255) / 256);

  /* a step of 100 is low confidence, and the frame holds no peak to declare a cut with */
  step_level = 112;
  next_frame(2);
  EXPECT("CONFIDENCE of the step", reg_read(TSH_REG_CONFIDENCE), (uint32_t)128 << 16 | 127);
  EXPECT("HIST of the step", reg_read(TSH_REG_HIST + 4 * (16 * 3)), BLOCKS / 2);
  EXPECT("HIST of the raised half", reg_read(TSH_REG_HIST + 4 * (16 * 4 + 15)), 0);
  EXPECT("SCENE_CUTS without a peak", reg_read(TSH_REG_SCENE_CUTS), 0);

  /* a frame with EN clear publishes nothing */
  reg_write(TSH_REG_CTRL, 0);
  next_frame(3);
  EXPECT("publications", tsh_model_publications(), 4);
  EXPECT("CONFIDENCE kept", reg_read(TSH_REG_CONFIDENCE), (uint32_t)128 << 16 | 127);
}

/* a pan of 8 pixels per frame, another scene in frame 3 */
void case_scene_cut(void)
{
  const buffers_t at = buffers_at(0x6500000000ull);
  const uint64_t cut_vec = at.vec + VEC_SLOT;
  tsh_window_peaks_t entry;
  int bx;
  int by;

  start_frames(&at, 0x40);
  picture = picture_shift;
  next_frame(0);
  next_frame(1);
  next_frame(2);
  EXPECT("SCENE_CUTS before the new scene", reg_read(TSH_REG_SCENE_CUTS), 0);

  /* every block of frame 3 has low confidence, so block 63 brings the count to 64 */
  next_frame(103);
  image_load();
  EXPECT("SCENE_CUTS", reg_read(TSH_REG_SCENE_CUTS), 1);
  EXPECT("IRQ_STATUS", reg_read(TSH_REG_IRQ_STATUS) & TSH_IRQ_SCENE_CUT, TSH_IRQ_SCENE_CUT);
  EXPECT("CONFIDENCE low count", reg_read(TSH_REG_CONFIDENCE) >> 16, BLOCKS);
  for (by = 0; by < HEIGHT / 8; by++) {
    for (bx = 0; bx < BLOCKS_X; bx++) {
      uint32_t record = record_of(cut_vec, bx, by);
      int block = by * BLOCKS_X + bx;
      if (block < 64)
        EXPECT("record before the cut has VALID", (record >> 16) & 1u, 1);
      else
        EXPECT("record after the cut", record, 0);
    }
  }

  /* frame 4 is restarted when it is searched, although its commit did not restart it */
  send_lines(104, 0, HEIGHT, WIDTH, 1);
  expect_lines(104, 0, HEIGHT, WIDTH);
  check_output("frame after the cut");
  image_load();
  EXPECT("commit of frame 4", tsh_model_commit_status(4), TSH_STATUS_EN_ACTIVE);
  EXPECT("STATUS of frame 4", reg_read(TSH_REG_STATUS) & 0x1Fu, TSH_STATUS_EN_ACTIVE);
  for (by = 0; by < HEIGHT / 8; by++) {
    for (bx = 0; bx < BLOCKS_X; bx++)
      EXPECT("record of the restarted frame", record_of(at.vec, bx, by), 0);
  }
  EXPECT("spectrum of the restarted frame", image_defined_in(at.spec, at.spec + 8192), 8192);
  EXPECT("zero statistics", reg_read(TSH_REG_CONFIDENCE), 0);

  /* frame 5 has no peak and no late window, so another scene declares no cut */
  tsh_model_peak_reporting(1);
  answer_frame(5, 1, 0);
  begin_frame(105);
  table_entry(0, &entry);
  EXPECT("peaks after the restarted frame", valid_peaks(&entry), 0);
  table_entry(1, &entry);
  EXPECT("peaks of window 1 after the restarted frame", valid_peaks(&entry), 0);
  rest_of_frame(105);
  EXPECT("SCENE_CUTS after frame 5", reg_read(TSH_REG_SCENE_CUTS), 1);
  EXPECT("low count of frame 5", reg_read(TSH_REG_CONFIDENCE) >> 16, BLOCKS);
  EXPECT("PEAK_LATE of frame 5", reg_read(TSH_REG_PEAK_LATE), 0);
  EXPECT("ERROR of frame 5", reg_read(TSH_REG_ERROR) & TSH_ERROR_PEAK_LATE, 0);
  EXPECT("answers of frame 5", tsh_model_bad_peak_answers(), 0);
  tsh_model_peak_reporting(0);
}

/*
 * The frame restarted by a cut reads no reference, no previous vector and no peak, and its
 * correlation reads the cut frame's spectra as a searched frame would.
 */
void case_cut_restart(void)
{
  const buffers_t at = buffers_at(0x6900000000ull);

  start_frames(&at, 0x40);
  picture = picture_shift;
  next_frame(0);
  next_frame(1);
  next_frame(2);
  next_frame(103);
  EXPECT("SCENE_CUTS", reg_read(TSH_REG_SCENE_CUTS), 1);
  EXPECT("ERROR before the restarted frame", reg_read(TSH_REG_ERROR), 0);

  /* frame 3 wrote reference buffer 0, VEC slot 1 and SPEC slot 1 */
  tsh_model_read_error(at.ref, at.ref + 0x100000ull, 2);
  tsh_model_read_error(at.vec + VEC_SLOT, at.vec + 2 * VEC_SLOT, 2);
  tsh_model_read_error(at.spec + SPEC_SLOT, at.spec + SPEC_SLOT + 4096, 2);
  tsh_model_peak_reporting(1);
  answer_frame(4, -1, -1);
  next_frame(104);
  EXPECT("commit of frame 4 not searched", tsh_model_commit_searched(4), 0);
  EXPECT("ERROR of the restarted frame", reg_read(TSH_REG_ERROR), TSH_ERROR_AUX_READ);
  EXPECT("undefined bytes", tsh_model_undefined_reads(), 0);

  /* the answers to frame 4 are found when frame 5 starts */
  begin_frame(105);
  EXPECT("answers of the restarted frame", tsh_model_bad_peak_answers(), 3 * BLOCKS);
  tsh_model_peak_reporting(0);
}

/* a cut at block 3, before the first block of window 1, which is then late */
void case_late_after_cut(void)
{
  const buffers_t at = buffers_at(0x6800000000ull);

  start_frames(&at, 0);
  picture = picture_shift;
  next_frame(0);
  next_frame(1);
  next_frame(2);

  /* blocks 0 to 7 ask window 1 as a neighbour, and block 8 finds it not ready */
  reg_write(TSH_REG_SCENE, 0x04);
  tsh_model_peak_reporting(1);
  answer_frame(3, 1, 0);
  next_frame(103);
  image_load();
  EXPECT("SCENE_CUTS", reg_read(TSH_REG_SCENE_CUTS), 1);
  EXPECT("cut block has VALID", (record_of(at.vec + VEC_SLOT, 3, 0) >> 16) & 1u, 1);
  EXPECT("record after the cut", record_of(at.vec + VEC_SLOT, 4, 0), 0);
  EXPECT("PEAK_LATE after the cut", reg_read(TSH_REG_PEAK_LATE), 1);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR) & TSH_ERROR_PEAK_LATE, TSH_ERROR_PEAK_LATE);
  EXPECT("every block asked", tsh_model_bad_peak_answers(), 0);
  tsh_model_peak_reporting(0);
}

/* bytes without their strobe keep their value, and clear nothing in ERROR and IRQ_STATUS */
void case_strobes(void)
{
  const uint64_t ref = 0x6600000000ull;

  tsh_model_read_error(ref + 2 * 4096, ref + 5 * 4096, 3);
  tsh_model_init(640, 64, 24);
  set_format(128, 128);
  set_base(TSH_REG_BASE + 0x00, ref);
  set_base(TSH_REG_BASE + 0x08, ref + 0x100000);
  set_base(TSH_REG_BASE + 0x20, ref + 0x1000000);
  reg_write(TSH_REG_CTRL, TSH_CTRL_EN);
  picture = picture_hash;
  send_frame(0, 128, 128);
  send_frame(1, 128, 128);
  drain_output();
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_REF_READ | TSH_ERROR_TABLE_FULL);

  tsh_model_apb_write(TSH_REG_ERROR, 0xFFFFFFFFu, 0x0);
  EXPECT("ERROR after no strobe", reg_read(TSH_REG_ERROR),
         TSH_ERROR_REF_READ | TSH_ERROR_TABLE_FULL);
  tsh_model_apb_write(TSH_REG_ERROR, 0xFFFFFFFFu, 0xD);
  EXPECT("ERROR after bytes 0, 2 and 3", reg_read(TSH_REG_ERROR), TSH_ERROR_TABLE_FULL);
  tsh_model_apb_write(TSH_REG_ERROR, 0xFFFFFFFFu, 0x2);
  EXPECT("ERROR after byte 1", reg_read(TSH_REG_ERROR), 0);
  tsh_model_apb_write(TSH_REG_IRQ_STATUS, 0xFFFFFFFFu, 0xE);
  EXPECT("IRQ_STATUS after bytes 1 to 3", reg_read(TSH_REG_IRQ_STATUS),
         TSH_IRQ_MEMORY_ERROR | TSH_IRQ_FRAME_DONE);
  tsh_model_apb_write(TSH_REG_IRQ_STATUS, TSH_IRQ_FRAME_DONE, 0x1);
  EXPECT("IRQ_STATUS after byte 0", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_MEMORY_ERROR);
  EXPECT("ERROR ever", tsh_model_status_ever(TSH_REG_ERROR),
         TSH_ERROR_REF_READ | TSH_ERROR_TABLE_FULL);

  /* read-write registers merge, and FMT is limited after the merge */
  tsh_model_apb_write(TSH_REG_CTRL, TSH_CTRL_RESTART | TSH_CTRL_EN, 0xF);
  tsh_model_apb_write(TSH_REG_CTRL, 0, 0xE);
  EXPECT("CTRL kept", reg_read(TSH_REG_CTRL), TSH_CTRL_RESTART | TSH_CTRL_EN);
  reg_write(TSH_REG_FMT, 640u | 256u << 16);
  tsh_model_apb_write(TSH_REG_FMT, 0x00000085u, 0x1);
  EXPECT("FMT width byte", reg_read(TSH_REG_FMT), 640u | 256u << 16);
  tsh_model_apb_write(TSH_REG_FMT, 0xFFFF0000u, 0x8);
  EXPECT("FMT height byte", reg_read(TSH_REG_FMT), 640u | 4096u << 16);
  tsh_model_apb_write(TSH_REG_FMT, 0x00000185u, 0x3);
  EXPECT("FMT width rounded", reg_read(TSH_REG_FMT), 384u | 4096u << 16);

  /* a HI write without strobes still forms the pair */
  set_base(TSH_REG_BASE + 0x28, 0x3400000000ull);
  reg_write(TSH_REG_BASE + 0x28, 0x55555000u);
  tsh_model_apb_write(TSH_REG_BASE + 0x2C, 0x99u, 0x0);
  EXPECT("HI kept", reg_read(TSH_REG_BASE + 0x2C), 0x34);
  send_frame(2, 384, 128);
  EXPECT("pair formed", tsh_model_context()->vec_wr_base, 0x3455555000ull);
}
