#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tsh_model_motion.h"

static void *allocate(size_t count, size_t size)
{
  void *pointer = calloc(count ? count : 1, size);
  if (pointer == NULL) {
    fprintf(stderr, "tsh_model: out of memory\n");
    exit(1);
  }
  return pointer;
}

void tsh_frame_reset(void)
{
  tsh_model_t *model = &tsh_model;
  size_t width = (size_t)model->max_line_width;

  free(model->line);
  free(model->held_lines);
  free(model->filtered_row);
  free(model->dec_sum);
  free(model->records);
  model->line = (uint32_t(*)[TSH_BEAT_WORDS])allocate(width / TSH_BEAT_PIXELS,
                                                       sizeof(*model->line));
  model->held_lines = (tsh_pixel_t *)allocate(TSH_HELD_LINES * width, sizeof(tsh_pixel_t));
  model->filtered_row = (tsh_pixel_t *)allocate(TSH_BLOCK_HEIGHT * width, sizeof(tsh_pixel_t));
  model->dec_sum = (uint32_t *)allocate(width / TSH_DECIMATION, sizeof(uint32_t));
  model->records =
      (tsh_vec_record_t *)allocate(width / TSH_BLOCK_WIDTH, sizeof(tsh_vec_record_t));

  tsh_motion_reset();
  tsh_peaks_reset();
  tsh_stats_reset();

  memset(&model->frame, 0, sizeof(model->frame));
  model->input_state = TSH_INPUT_DROP;
  model->line_beats = 0;
}

/* beat packing */
static uint32_t beat_field(const uint32_t data[TSH_BEAT_WORDS], int lsb, int width)
{
  int word = lsb / 32;
  uint64_t window = data[word];

  if (word + 1 < TSH_BEAT_WORDS)
    window |= (uint64_t)data[word + 1] << 32;
  return (uint32_t)(window >> (lsb % 32)) & ((1u << width) - 1);
}

static void unpack_beat(const uint32_t data[TSH_BEAT_WORDS], tsh_pixel_t *pixels)
{
  int index;

  for (index = 0; index < TSH_BEAT_PIXELS; index++) {
    int lsb = index * TSH_PIXEL_BITS;
    pixels[index].y = (tsh_sample_t)beat_field(data, lsb, TSH_SAMPLE_BITS);
    pixels[index].c = (tsh_sample_t)beat_field(data, lsb + TSH_SAMPLE_BITS, TSH_SAMPLE_BITS);
  }
}

static void pack_beat(const tsh_pixel_t *pixels, uint32_t data[TSH_BEAT_WORDS])
{
  uint64_t low = 0;
  uint64_t high = 0;
  int index;

  for (index = 0; index < TSH_BEAT_PIXELS; index++) {
    uint64_t pixel = ((uint64_t)(pixels[index].c & TSH_SAMPLE_MASK) << TSH_SAMPLE_BITS) |
                     (pixels[index].y & TSH_SAMPLE_MASK);
    int lsb = index * TSH_PIXEL_BITS;
    if (lsb + TSH_PIXEL_BITS <= 64) {
      low |= pixel << lsb;
    } else if (lsb >= 64) {
      high |= pixel << (lsb - 64);
    } else {
      low |= pixel << lsb;
      high |= pixel >> (64 - lsb);
    }
  }
  data[0] = (uint32_t)low;
  data[1] = (uint32_t)(low >> 32);
  data[2] = (uint32_t)high;
}

/* ingress decimation */
static void decimate_line(const tsh_frame_t *frame, int y, const tsh_pixel_t *row)
{
  const tsh_context_t *ctx = &frame->ctx;
  uint32_t *sum = tsh_model.dec_sum;
  int samples = ctx->width / TSH_DECIMATION;
  int phase = y % TSH_DECIMATION;
  int window_cols = ctx->width / TSH_WINDOW_PIXELS;
  int window_rows = ctx->height / TSH_WINDOW_PIXELS;
  int dx;
  int dy;
  int wx;

  for (dx = 0; dx < samples; dx++) {
    const tsh_pixel_t *group = &row[TSH_DECIMATION * dx];
    uint32_t line_sum = (uint32_t)group[0].y + group[1].y + group[2].y + group[3].y;
    sum[dx] = phase == 0 ? line_sum : sum[dx] + line_sum;
  }
  if (phase != TSH_DECIMATION - 1)
    return;

  dy = y / TSH_DECIMATION;
  if (dy >= window_rows * TSH_WINDOW_SIZE)
    return;

  for (wx = 0; wx < window_cols; wx++) {
    uint8_t bytes[TSH_DEC_ROW_BYTES];
    tsh_addr_t addr = ctx->dec_wr_base +
                      (tsh_addr_t)(dy / TSH_WINDOW_SIZE) * TSH_DEC_WINDOW_ROW_PITCH +
                      (tsh_addr_t)wx * TSH_DEC_WINDOW_BYTES +
                      (tsh_addr_t)(dy % TSH_WINDOW_SIZE) * TSH_DEC_ROW_BYTES;
    int index;

    for (index = 0; index < TSH_WINDOW_SIZE; index++) {
      tsh_dec_sample_t sample = (tsh_dec_sample_t)sum[wx * TSH_WINDOW_SIZE + index];
      bytes[2 * index] = (uint8_t)sample;
      bytes[2 * index + 1] = (uint8_t)(sample >> 8);
    }
    tsh_mem_write(addr, bytes, sizeof(bytes));
  }
  if (dy % TSH_WINDOW_SIZE == TSH_WINDOW_SIZE - 1)
    tsh_peaks_window_row(ctx, dy / TSH_WINDOW_SIZE);
}

/* writer */
static void write_line(const tsh_frame_t *frame, int y, const tsh_pixel_t *row)
{
  int beats = frame->ctx.width / TSH_BEAT_PIXELS;
  int beat;

  for (beat = 0; beat < beats; beat++) {
    uint32_t data[TSH_BEAT_WORDS];
    pack_beat(&row[beat * TSH_BEAT_PIXELS], data);
    tsh_output_push(data, y == 0 && beat == 0, beat == beats - 1);
  }
}

static void pack_plane(const tsh_pixel_t *rows, int x0, int chroma,
                       uint8_t slot[TSH_TILE_USED_BYTES])
{
  size_t stride = (size_t)tsh_model.max_line_width;
  int n;

  memset(slot, 0, TSH_TILE_USED_BYTES);
  for (n = 0; n < TSH_BLOCK_WIDTH * TSH_BLOCK_HEIGHT; n++) {
    const tsh_pixel_t *pixel = &rows[(n / TSH_BLOCK_WIDTH) * stride + x0 + n % TSH_BLOCK_WIDTH];
    uint32_t sample = chroma ? pixel->c : pixel->y;
    int bit = TSH_SAMPLE_BITS * n;
    uint32_t shifted = sample << (bit % 8);
    slot[bit / 8] |= (uint8_t)shifted;
    slot[bit / 8 + 1] |= (uint8_t)(shifted >> 8);
  }
}

static void write_block_row(const tsh_frame_t *frame, int by, const tsh_pixel_t *rows,
                            const tsh_vec_record_t *records)
{
  const tsh_context_t *ctx = &frame->ctx;
  int blocks = ctx->width / TSH_BLOCK_WIDTH;
  tsh_addr_t pitch = (tsh_addr_t)TSH_TILE_BYTES << ctx->tile_pitch_log2;
  tsh_addr_t row_addr = ctx->ref_wr_base + (tsh_addr_t)by * pitch;
  uint8_t bytes[TSH_VEC_ROW_BYTES];
  int bx;

  /* tiles */
  for (bx = 0; bx < blocks; bx++) {
    uint8_t slot[TSH_TILE_USED_BYTES];
    pack_plane(rows, bx * TSH_BLOCK_WIDTH, 0, slot);
    tsh_mem_write(tsh_tile_plane_addr(row_addr, bx, 0), slot, sizeof(slot));
    pack_plane(rows, bx * TSH_BLOCK_WIDTH, 1, slot);
    tsh_mem_write(tsh_tile_plane_addr(row_addr, bx, 1), slot, sizeof(slot));
  }

  /* vector records */
  for (bx = 0; bx < blocks; bx++) {
    bytes[4 * bx] = (uint8_t)records[bx];
    bytes[4 * bx + 1] = (uint8_t)(records[bx] >> 8);
    bytes[4 * bx + 2] = (uint8_t)(records[bx] >> 16);
    bytes[4 * bx + 3] = (uint8_t)(records[bx] >> 24);
  }
  tsh_mem_write(ctx->vec_wr_base + (tsh_addr_t)by * TSH_VEC_ROW_BYTES, bytes,
                (size_t)blocks * TSH_VEC_RECORD_BYTES);
}

/* block rows */
static tsh_pixel_t *held_line(int y)
{
  return &tsh_model.held_lines[(size_t)(y % TSH_HELD_LINES) * (size_t)tsh_model.max_line_width];
}

/* a restarted frame has no reference, so it passes through with zero records */
static void restart_block_row(const tsh_frame_t *frame, int by)
{
  size_t stride = (size_t)tsh_model.max_line_width;
  int blocks = frame->ctx.width / TSH_BLOCK_WIDTH;
  int j;

  for (j = 0; j < TSH_BLOCK_HEIGHT; j++) {
    memcpy(&tsh_model.filtered_row[(size_t)j * stride], held_line(by * TSH_BLOCK_HEIGHT + j),
           (size_t)frame->ctx.width * sizeof(tsh_pixel_t));
  }
  memset(tsh_model.records, 0, (size_t)blocks * sizeof(tsh_vec_record_t));
  write_block_row(frame, by, tsh_model.filtered_row, tsh_model.records);
}

/* a searched block row leaves once the line below it has arrived or the frame has ended */
static void search_block_row(const tsh_frame_t *frame, int by, int has_next)
{
  size_t stride = (size_t)tsh_model.max_line_width;
  int blocks = frame->ctx.width / TSH_BLOCK_WIDTH;
  int bx;
  int j;

  match_block_row(&frame->ctx, by, tsh_model.held_lines, stride);
  filter_block_row(&frame->ctx, by, has_next, tsh_model.held_lines, stride,
                   tsh_model.filtered_row);
  for (bx = 0; bx < blocks; bx++)
    tsh_model.records[bx] = tsh_motion.current[bx].record;
  for (j = 0; j < TSH_BLOCK_HEIGHT; j++)
    write_line(frame, by * TSH_BLOCK_HEIGHT + j, &tsh_model.filtered_row[(size_t)j * stride]);
  write_block_row(frame, by, tsh_model.filtered_row, tsh_model.records);
  tsh_motion_end_row();
}

/* frame assembly */
static void input_error(uint32_t bit)
{
  tsh_model.frame.errors |= bit;
  tsh_regs_error(bit);
}

/* the lines of a partial last block row are not searched and leave unchanged */
static void flush_search(const tsh_frame_t *frame)
{
  int complete = frame->lines / TSH_BLOCK_HEIGHT;
  int y;

  if (complete > 0 && frame->lines % TSH_BLOCK_HEIGHT == 0)
    search_block_row(frame, complete - 1, 0);
  for (y = complete * TSH_BLOCK_HEIGHT; y < frame->lines; y++)
    write_line(frame, y, held_line(y));
}

static void end_frame(void)
{
  tsh_frame_t *frame = &tsh_model.frame;

  frame->ended = 1;
  if (frame->ctx.process == TSH_PROCESS_SEARCH)
    flush_search(frame);
  frame->scene_cut = frame->ctx.process == TSH_PROCESS_SEARCH && tsh_stats_cut();
  tsh_stats_end_frame(&frame->ctx);
  tsh_regs_frame_done();
}

static void complete_line(void)
{
  tsh_model_t *model = &tsh_model;
  tsh_frame_t *frame = &model->frame;
  int beats = frame->ctx.width / TSH_BEAT_PIXELS;
  int y = frame->lines;
  tsh_pixel_t *row = held_line(y);
  int beat;

  /* short line padding */
  for (beat = model->line_beats; beat < beats; beat++)
    memcpy(model->line[beat], model->line[model->line_beats - 1], sizeof(model->line[beat]));
  model->line_beats = 0;

  for (beat = 0; beat < beats; beat++)
    unpack_beat(model->line[beat], &row[beat * TSH_BEAT_PIXELS]);

  /* padded pixels count as received, so a padded line is decimated like any other */
  if (frame->ctx.en)
    decimate_line(frame, y, row);
  frame->lines++;

  /* a complete block row is tiled even when it holds the last line of a short frame */
  if (frame->ctx.process == TSH_PROCESS_SEARCH) {
    if (y > 0 && y % TSH_BLOCK_HEIGHT == 0)
      search_block_row(frame, y / TSH_BLOCK_HEIGHT - 1, 1);
  } else {
    write_line(frame, y, row);
    if (frame->ctx.process == TSH_PROCESS_RESTART && y % TSH_BLOCK_HEIGHT == TSH_BLOCK_HEIGHT - 1)
      restart_block_row(frame, y / TSH_BLOCK_HEIGHT);
  }

  if (frame->lines == frame->ctx.height) {
    end_frame();
    if (model->input_state == TSH_INPUT_LINE)
      model->input_state = TSH_INPUT_AFTER;
  }
}

static void start_frame(void)
{
  tsh_model_t *model = &tsh_model;
  tsh_frame_t *frame = &model->frame;
  tsh_context_t next;

  /* end the open frame early */
  if (frame->open && !frame->ended) {
    if (model->input_state == TSH_INPUT_LINE && model->line_beats > 0) {
      input_error(TSH_ERROR_SHORT_LINE);
      complete_line();
    }
    if (!frame->ended) {
      input_error(TSH_ERROR_SHORT_FRAME);
      end_frame();
    }
  }

  tsh_regs_commit(&next, frame->errors != 0, frame->scene_cut);
  frame->ctx = next;
  frame->open = 1;
  frame->ended = 0;
  frame->lines = 0;
  frame->errors = 0;
  frame->scene_cut = 0;
  model->input_state = TSH_INPUT_LINE;
  model->line_beats = 0;
  tsh_peaks_begin_frame(&frame->ctx);
  tsh_stats_begin_frame(&frame->ctx);
  if (next.process == TSH_PROCESS_SEARCH)
    tsh_motion_begin_frame(&frame->ctx);
}

void tsh_frame_beat(const uint32_t data[TSH_BEAT_WORDS], int user, int last)
{
  tsh_model_t *model = &tsh_model;
  int beats;

  if (user) {
    start_frame();
  } else if (model->input_state == TSH_INPUT_DROP) {
    /* dropped lines get no length checks */
    return;
  } else if (model->input_state == TSH_INPUT_TAIL) {
    if (last)
      model->input_state = model->frame.ended ? TSH_INPUT_AFTER : TSH_INPUT_LINE;
    return;
  } else if (model->input_state == TSH_INPUT_AFTER) {
    /* the first beat past line HEIGHT - 1 already makes the frame long */
    input_error(TSH_ERROR_LONG_FRAME);
    model->input_state = TSH_INPUT_DROP;
    return;
  }

  beats = model->frame.ctx.width / TSH_BEAT_PIXELS;
  memcpy(model->line[model->line_beats], data, sizeof(model->line[0]));
  model->line_beats++;

  if (model->line_beats == beats) {
    if (!last) {
      input_error(TSH_ERROR_LONG_LINE);
      model->input_state = TSH_INPUT_TAIL;
    }
    complete_line();
  } else if (last) {
    input_error(TSH_ERROR_SHORT_LINE);
    complete_line();
  }
}
