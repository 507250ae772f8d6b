#include <stdio.h>

#include "selftest_support.h"

#define EN TSH_CTRL_EN
#define RESTART TSH_CTRL_RESTART

static void start(int max_line_width, int width, int height, uint32_t ctrl)
{
  tsh_model_init(max_line_width, 64, 24);
  set_format(width, height);
  reg_write(TSH_REG_CTRL, ctrl);
  picture = picture_hash;
}

/* tiles */

static void check_tiles(uint64_t base, uint64_t pitch, int width, int height, int seed)
{
  int errors = case_errors;
  int x;
  int y;

  for (y = 0; y < height && case_errors == errors; y++) {
    for (x = 0; x < width && case_errors == errors; x++) {
      uint64_t slot = tsh_tile_plane_addr(base + (uint64_t)(y / 8) * pitch, x / 16, 0);
      int n = 16 * (y % 8) + x % 16;
      int defined;
      unsigned luma = image_sample(slot, n, &defined);
      EXPECT("luma sample defined", defined, 1);
      EXPECT("luma sample", luma, luma_of(x, y, seed));
      unsigned chroma = image_sample(slot + TSH_TILE_CHROMA_OFFSET, n, &defined);
      EXPECT("chroma sample defined", defined, 1);
      EXPECT("chroma sample", chroma, chroma_of(x, y, seed));
    }
  }
}

static void case_tile_packing(void)
{
  const uint64_t base = 0x0123456000ull;
  const uint64_t vec = 0x0200000000ull;
  unsigned byte;
  int ty;
  int tx;

  /* 144 pixels make 9 tiles, so the pitch is 16 tiles of 512 bytes */
  start(640, 144, 128, EN);
  picture = picture_ramp;
  set_base(TSH_REG_BASE + 0x00, base);
  set_base(TSH_REG_BASE + 0x28, vec);
  send_frame(0, 144, 128);
  expect_lines(0, 0, 128, 144);
  check_output("output");
  image_load();

  check_tiles(base, 8192, 144, 128, 0);
  EXPECT("reference beats", image_beats_in(base, base + 16 * 8192), 9 * 16 * 2 * 6);
  for (ty = 0; ty < 16; ty++) {
    uint64_t row = base + (uint64_t)ty * 8192;
    /* tile 8 is the first of the second page */
    EXPECT("bytes past the last tile", image_defined_in(row + 4096 + 192, row + 4096 + 2048), 0);
    EXPECT("chroma past the last tile", image_defined_in(row + 6144 + 192, row + 8192), 0);
    EXPECT("luma page tail", image_defined_in(row + 1536, row + 2048), 0);
    EXPECT("chroma page tail", image_defined_in(row + 3584, row + 4096), 0);
    (void)tx;
  }

  /* tile (8, 1): Y 0x798 0x79f, C 0xf68 0xf75, last luma samples 0xb8f 0xb96 */
  image_byte(0x0123459000ull, &byte);
  EXPECT("luma byte 0", byte, 0x98);
  image_byte(0x0123459001ull, &byte);
  EXPECT("luma byte 1", byte, 0xF7);
  image_byte(0x0123459002ull, &byte);
  EXPECT("luma byte 2", byte, 0x79);
  image_byte(0x0123459800ull, &byte);
  EXPECT("chroma byte 0", byte, 0x68);
  image_byte(0x0123459801ull, &byte);
  EXPECT("chroma byte 1", byte, 0x5F);
  image_byte(0x0123459802ull, &byte);
  EXPECT("chroma byte 2", byte, 0xF7);
  image_byte(0x01234590BEull, &byte);
  EXPECT("luma byte 190", byte, 0x6B);
  image_byte(0x01234590BFull, &byte);
  EXPECT("luma byte 191", byte, 0xB9);

  /* 9 zero records per row: one full beat and 4 bytes of the next */
  EXPECT("vector beats", image_beats_in(vec, vec + 0x80000), 32);
  EXPECT("vector strobe", image_strb(vec + 5 * 1024), 0xFFFFFFFFu);
  EXPECT("vector tail strobe", image_strb(vec + 5 * 1024 + 32), 0x0000000Fu);
  image_byte(vec + 5 * 1024 + 35, &byte);
  EXPECT("vector byte", byte, 0);

  /* 1920 pixels make 120 tiles and a 65536-byte pitch */
  start(1920, 1920, 128, EN);
  set_base(TSH_REG_BASE + 0x00, 0x0001000000ull);
  send_frame(3, 1920, 128);
  expect_lines(3, 0, 128, 1920);
  check_output("output");
  image_load();
  check_tiles(0x0001000000ull, 65536, 1920, 128, 3);
  EXPECT("reference beats", image_beats_in(0x0001000000ull, 0x0001100000ull), 120 * 16 * 12);
  EXPECT("bytes past the last tile",
         image_defined_in(0x0001000000ull + 15 * 4096, 0x0001000000ull + 65536), 0);
}

/* decimated luma */

static void case_decimation(void)
{
  const uint64_t base = 0x0080000000ull;
  int defined;
  int dx;
  int dy;
  int errors;

  /* 272 x 136 holds two whole windows, the last four sample columns and two rows are cut */
  start(640, 272, 136, EN);
  picture = picture_slope;
  set_base(TSH_REG_BASE + 0x18, base);
  send_frame(0, 272, 136);
  expect_lines(0, 0, 136, 272);
  send_frame(1, 272, 136);
  expect_lines(1, 0, 136, 272);
  check_output("output");
  image_load();

  EXPECT("slot 0 beats", image_beats_in(base, base + 0x200000), 2 * 32 * 2);
  EXPECT("slot 1 beats", image_beats_in(base + 0x200000, base + 0x400000), 2 * 32 * 2);

  /* with Y = 3x + 5y a box sums to 192 dx + 320 dy + 192 */
  errors = case_errors;
  for (dy = 0; dy < 32 && case_errors == errors; dy++) {
    for (dx = 0; dx < 64 && case_errors == errors; dx++) {
      uint64_t addr =
          base + (uint64_t)(dx / 32) * 2048 + (uint64_t)dy * 64 + (uint64_t)(dx % 32) * 2;
      EXPECT("slot 0 sample", image_u16(addr, &defined), 192 * dx + 320 * dy + 192);
      EXPECT("slot 0 sample defined", defined, 1);
      EXPECT("slot 1 sample", image_u16(addr + 0x200000, &defined),
             192 * dx + 320 * dy + 192 + 16 * 977);
    }
  }

  EXPECT("sample (0, 0)", image_u16(base, &defined), 192);
  EXPECT("sample (31, 0)", image_u16(base + 62, &defined), 6144);
  EXPECT("sample (32, 0)", image_u16(base + 2048, &defined), 6336);
  EXPECT("sample (63, 31)", image_u16(base + 4094, &defined), 22208);
  EXPECT("third window", image_defined_in(base + 4096, base + 8192), 0);
  EXPECT("second window row", image_defined_in(base + 65536, base + 131072), 0);
}

/* length checks */

static void case_short_line(void)
{
  const uint64_t ref1 = 0x0000200000ull;
  int defined;

  start(640, 128, 128, EN);
  set_base(TSH_REG_BASE + 0x08, ref1);
  /* the reset DEC_BASE puts DEC slot 1 on ref1, over the packed luma planes */
  set_base(TSH_REG_BASE + 0x18, 0x0000400000ull);
  send_frame(1, 128, 128);
  expect_lines(1, 0, 128, 128);

  /* line 3 of frame 2 ends after 6 beats */
  send_lines(2, 0, 3, 128, 1);
  EXPECT("frame 2 restarted", reg_read(TSH_REG_STATUS) & TSH_STATUS_RESTARTED, 0);
  send_line(2, 3, 6, 1, 0);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_SHORT_LINE);
  send_lines(2, 4, 124, 128, 0);
  expect_lines(2, 0, 3, 128);
  expect_line(2, 3, 128, 6);
  expect_lines(2, 4, 124, 128);
  check_output("output");
  EXPECT("IRQ_STATUS", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_INPUT_ERROR | TSH_IRQ_FRAME_DONE);

  /* the padded pixel (127, 3) is pixel 3 of beat 5, (23, 3) */
  image_load();
  EXPECT("padded tile sample", image_sample(ref1 + 7 * 192, 16 * 3 + 15, &defined),
         luma_of(23, 3, 2));
  EXPECT("unpadded tile sample", image_sample(ref1, 16 * 3 + 7, &defined), luma_of(7, 3, 2));

  send_frame(3, 128, 128);
  expect_lines(3, 0, 128, 128);
  check_output("output");
  EXPECT("frame after the short line restarted",
         reg_read(TSH_REG_STATUS) & TSH_STATUS_RESTARTED, TSH_STATUS_RESTARTED);
}

static void case_long_line(void)
{
  start(640, 128, 128, EN);

  /* line 2 runs to 40 beats, line 5 to 33 */
  send_lines(1, 0, 2, 128, 1);
  send_line(1, 2, 40, 1, 0);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_LONG_LINE);
  send_lines(1, 3, 2, 128, 0);
  send_line(1, 5, 33, 1, 0);
  send_lines(1, 6, 122, 128, 0);
  expect_lines(1, 0, 128, 128);
  check_output("output");
  EXPECT("FRAME_OUT", reg_read(TSH_REG_FRAME_OUT), 1);

  /* a start of frame while a long line is being dropped ends a short frame */
  reg_write(TSH_REG_ERROR, 0xFFFFFFFFu);
  send_lines(2, 0, 10, 128, 1);
  send_line(2, 10, 36, 0, 0);
  send_frame(3, 128, 128);
  expect_lines(2, 0, 11, 128);
  expect_lines(3, 0, 128, 128);
  check_output("output");
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_LONG_LINE | TSH_ERROR_SHORT_FRAME);
}

static void case_truncated_then_full(void)
{
  const uint64_t ref0 = 0x0010000000ull;
  const uint64_t ref1 = 0x0020000000ull;
  const uint64_t vec = 0x0030000000ull;
  const uint64_t dec = 0x0040000000ull;
  unsigned byte;

  start(640, 128, 128, EN);
  set_base(TSH_REG_BASE + 0x00, ref0);
  set_base(TSH_REG_BASE + 0x08, ref1);
  set_base(TSH_REG_BASE + 0x18, dec);
  set_base(TSH_REG_BASE + 0x28, vec);

  send_lines(1, 0, 20, 128, 1);
  expect_lines(1, 0, 20, 128);
  check_output("first 20 lines");
  EXPECT("FRAME_OUT while open", reg_read(TSH_REG_FRAME_OUT), 0);
  EXPECT("STATUS while open", reg_read(TSH_REG_STATUS), 0x10F);
  EXPECT("ERROR while open", reg_read(TSH_REG_ERROR), 0);

  send_beat(2, 0, 0, 1, 0);
  EXPECT("FRAME_OUT at the next start", reg_read(TSH_REG_FRAME_OUT), 1);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_SHORT_FRAME);
  EXPECT("FRAME_DONE", reg_read(TSH_REG_IRQ_STATUS) & TSH_IRQ_FRAME_DONE, TSH_IRQ_FRAME_DONE);
  send_line_rest(2, 0, 1, 32);
  send_lines(2, 1, 127, 128, 0);
  expect_lines(2, 0, 128, 128);
  check_output("full frame");
  EXPECT("FRAME_IN", reg_read(TSH_REG_FRAME_IN), 2);
  EXPECT("FRAME_OUT", reg_read(TSH_REG_FRAME_OUT), 2);
  EXPECT("STATUS", reg_read(TSH_REG_STATUS), TSH_STATUS_RESTARTED | TSH_STATUS_EN_ACTIVE);

  /* 20 lines fill two block rows and five decimated rows */
  image_load();
  EXPECT("truncated frame tiles", image_beats_in(ref0, ref0 + 16 * 4096), 2 * 8 * 12);
  EXPECT("truncated frame tile row 2", image_defined_in(ref0 + 2 * 4096, ref0 + 3 * 4096), 0);
  check_tiles(ref0, 4096, 128, 16, 1);
  EXPECT("truncated frame records", image_beats_in(vec, vec + 0x80000), 2);
  EXPECT("record strobe", image_strb(vec + 1024), 0xFFFFFFFFu);
  image_byte(vec + 1024 + 31, &byte);
  EXPECT("record byte", byte, 0);
  EXPECT("truncated frame decimated rows", image_beats_in(dec, dec + 0x200000), 5 * 2);
  EXPECT("decimated row 5", image_defined_in(dec + 5 * 64, dec + 6 * 64), 0);

  EXPECT("full frame tiles", image_beats_in(ref1, ref1 + 16 * 4096), 16 * 8 * 12);
  check_tiles(ref1, 4096, 128, 128, 2);
  EXPECT("full frame records", image_beats_in(vec + 0x80000, vec + 0x100000), 16);
  EXPECT("full frame decimated rows", image_beats_in(dec + 0x200000, dec + 0x400000), 32 * 2);

  /* a short frame of exactly two block rows writes both */
  set_base(TSH_REG_BASE + 0x10, 0x0050000000ull);
  send_lines(4, 0, 16, 128, 1);
  send_frame(5, 128, 128);
  expect_lines(4, 0, 16, 128);
  expect_lines(5, 0, 128, 128);
  check_output("output");
  image_load();
  EXPECT("16-line frame tiles", image_beats_in(0x0050000000ull, 0x0050000000ull + 16 * 4096),
         2 * 8 * 12);
  EXPECT("16-line frame records", image_beats_in(vec, vec + 0x80000), 2);
  check_tiles(0x0050000000ull, 4096, 128, 16, 4);
}

static void case_midline_start(void)
{
  const uint64_t ref0 = 0x0010000000ull;
  const uint64_t dec = 0x0040000000ull;

  start(640, 128, 128, EN);
  set_base(TSH_REG_BASE + 0x00, ref0);
  set_base(TSH_REG_BASE + 0x08, 0x0020000000ull);
  set_base(TSH_REG_BASE + 0x10, 0x0030000000ull);
  set_base(TSH_REG_BASE + 0x18, dec);

  /* frame 1 stops 10 beats into line 5 */
  send_lines(1, 0, 5, 128, 1);
  send_line(1, 5, 10, 0, 0);
  EXPECT("ERROR before the start", reg_read(TSH_REG_ERROR), 0);
  send_frame(2, 128, 127);
  send_line(2, 127, 3, 0, 0);
  expect_lines(1, 0, 5, 128);
  expect_line(1, 5, 128, 10);
  expect_lines(2, 0, 127, 128);
  check_output("output");
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_SHORT_LINE | TSH_ERROR_SHORT_FRAME);
  EXPECT("FRAME_OUT", reg_read(TSH_REG_FRAME_OUT), 1);

  image_load();
  EXPECT("six-line frame tiles", image_beats_in(ref0, ref0 + 16 * 4096), 0);
  EXPECT("six-line frame decimated rows", image_beats_in(dec, dec + 0x200000), 2);

  /* frame 2 stops 3 beats into its last line, which makes no short frame */
  reg_write(TSH_REG_ERROR, 0xFFFFFFFFu);
  send_frame(3, 128, 128);
  expect_line(2, 127, 128, 3);
  expect_lines(3, 0, 128, 128);
  check_output("output");
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_SHORT_LINE);
  EXPECT("FRAME_OUT", reg_read(TSH_REG_FRAME_OUT), 3);

  image_load();
  EXPECT("frame 2 tiles", image_beats_in(0x0020000000ull, 0x0020000000ull + 16 * 4096),
         16 * 8 * 12);
  check_tiles(0x0020000000ull, 4096, 128, 127, 2);
}

static void case_long_frame(void)
{
  start(640, 128, 128, EN);

  /* lines before the first start of frame are dropped */
  send_lines(9, 0, 3, 128, 0);
  check_output("before the first start");
  EXPECT("FRAME_IN", reg_read(TSH_REG_FRAME_IN), 0);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), 0);

  send_frame(1, 128, 128);
  EXPECT("FRAME_DONE after line 127", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_FRAME_DONE);
  EXPECT("STATUS after line 127", reg_read(TSH_REG_STATUS),
         TSH_STATUS_RESTARTED | TSH_STATUS_EN_ACTIVE);
  send_lines(1, 128, 3, 128, 0);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_LONG_FRAME);
  EXPECT("IRQ_STATUS", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_FRAME_DONE | TSH_IRQ_INPUT_ERROR);
  send_frame(2, 128, 128);
  EXPECT("frame after the long one restarted", reg_read(TSH_REG_STATUS) & TSH_STATUS_RESTARTED,
         TSH_STATUS_RESTARTED);
  send_frame(3, 128, 128);
  EXPECT("next frame restarted", reg_read(TSH_REG_STATUS) & TSH_STATUS_RESTARTED, 0);
  expect_lines(1, 0, 128, 128);
  expect_lines(2, 0, 128, 128);
  expect_lines(3, 0, 128, 128);
  check_output("output");
  EXPECT("FRAME_IN", reg_read(TSH_REG_FRAME_IN), 3);
  EXPECT("FRAME_OUT", reg_read(TSH_REG_FRAME_OUT), 3);

  /* a long last line and then more lines */
  reg_write(TSH_REG_ERROR, 0xFFFFFFFFu);
  send_lines(4, 0, 127, 128, 1);
  send_line(4, 127, 36, 1, 0);
  EXPECT("STATUS after the long last line", reg_read(TSH_REG_STATUS), TSH_STATUS_EN_ACTIVE);
  send_lines(4, 128, 2, 128, 0);
  send_frame(5, 128, 128);
  expect_lines(4, 0, 128, 128);
  expect_lines(5, 0, 128, 128);
  check_output("output");
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_LONG_LINE | TSH_ERROR_LONG_FRAME);
}

/* frame processing, rotation and slots */

static void case_en_clear(void)
{
  const tsh_context_t *ctx;

  start(640, 128, 128, 0);
  set_base(TSH_REG_BASE + 0x00, 0x0100000000ull);
  set_base(TSH_REG_BASE + 0x18, 0x0200000000ull);
  send_frame(1, 128, 128);
  send_frame(2, 128, 128);
  expect_lines(1, 0, 128, 128);
  expect_lines(2, 0, 128, 128);
  check_output("output");
  EXPECT("memory beats", tsh_model_mem_count(), 0);
  EXPECT("STATUS", reg_read(TSH_REG_STATUS), 0);

  /* EN clear frames moved neither the rotation nor the slot parity */
  reg_write(TSH_REG_CTRL, EN);
  send_frame(3, 128, 128);
  expect_lines(3, 0, 128, 128);
  check_output("output");
  ctx = tsh_model_context();
  EXPECT("STATUS", reg_read(TSH_REG_STATUS), TSH_STATUS_RESTARTED | TSH_STATUS_EN_ACTIVE);
  EXPECT("write index", ctx->ref_wr_index, 0);
  EXPECT("write base", ctx->ref_wr_base, 0x0100000000ull);
  EXPECT("decimated write slot", ctx->dec_wr_base, 0x0200000000ull);
  image_load();
  EXPECT("reference beats", image_beats_in(0x0100000000ull, 0x0100100000ull), 16 * 8 * 12);
}

static void expect_context(int frame, int index, uint64_t ref_wr, uint64_t ref_rd, uint64_t dec_wr,
                           uint64_t dec_rd, uint64_t vec_wr, uint64_t vec_rd)
{
  const tsh_context_t *ctx = tsh_model_context();
  int errors = case_errors;

  EXPECT("write index", ctx->ref_wr_index, index);
  EXPECT("reference write base", ctx->ref_wr_base, ref_wr);
  EXPECT("reference read base", ctx->ref_rd_base, ref_rd);
  EXPECT("decimated write slot", ctx->dec_wr_base, dec_wr);
  EXPECT("decimated read slot", ctx->dec_rd_base, dec_rd);
  EXPECT("vector write slot", ctx->vec_wr_base, vec_wr);
  EXPECT("vector read slot", ctx->vec_rd_base, vec_rd);
  if (case_errors != errors)
    printf("  in frame %d\n", frame);
}

static void case_rotation(void)
{
  const uint64_t ref0 = 0x0100000000ull;
  const uint64_t ref1 = 0x0200000000ull;
  const uint64_t ref2 = 0x0300000000ull;
  const uint64_t ref1_new = 0x0400000000ull;
  const uint64_t dec = 0x0010000000ull;
  const uint64_t dec_new = 0x0050000000ull;
  const uint64_t vec = 0x0020000000ull;
  int defined;

  start(640, 128, 128, EN);
  set_base(TSH_REG_BASE + 0x00, ref0);
  set_base(TSH_REG_BASE + 0x08, ref1);
  set_base(TSH_REG_BASE + 0x10, ref2);
  set_base(TSH_REG_BASE + 0x18, dec);
  set_base(TSH_REG_BASE + 0x28, vec);

  send_frame(1, 128, 128);
  expect_context(1, 0, ref0, 0, dec, 0, vec, 0);

  /* REF_BASE1 is rewritten while frame 2 writes buffer 1 */
  send_lines(2, 0, 1, 128, 1);
  expect_context(2, 1, ref1, ref0, dec + 0x200000, dec, vec + 0x80000, vec);
  set_base(TSH_REG_BASE + 0x08, ref1_new);
  send_lines(2, 1, 127, 128, 0);

  /* DEC_BASE is rewritten while frame 3 writes slot 0 */
  send_lines(3, 0, 64, 128, 1);
  expect_context(3, 2, ref2, ref1, dec, dec + 0x200000, vec, vec + 0x80000);
  set_base(TSH_REG_BASE + 0x18, dec_new);
  send_lines(3, 64, 64, 128, 0);

  send_frame(4, 128, 128);
  expect_context(4, 0, ref0, ref2, dec_new + 0x200000, dec, vec + 0x80000, vec);
  send_frame(5, 128, 128);
  expect_context(5, 1, ref1_new, ref0, dec_new, dec_new + 0x200000, vec, vec + 0x80000);

  expect_lines(1, 0, 128, 128);
  expect_lines(2, 0, 128, 128);
  expect_lines(3, 0, 128, 128);
  expect_lines(4, 0, 128, 128);
  expect_lines(5, 0, 128, 128);
  check_output("output");

  /* buffer 0 holds frame 4 over frame 1 */
  image_load();
  EXPECT("buffer 0 beats", image_beats_in(ref0, ref0 + 0x100000), 16 * 8 * 12);
  check_tiles(ref0, 4096, 128, 128, 4);
  check_tiles(ref1, 4096, 128, 128, 2);
  check_tiles(ref2, 4096, 128, 128, 3);
  check_tiles(ref1_new, 4096, 128, 128, 5);
  EXPECT("decimated slot 1 of frame 2", image_beats_in(dec + 0x200000, dec + 0x400000), 64);
  EXPECT("decimated slot 0 of frame 3", image_beats_in(dec, dec + 0x200000), 64);
  EXPECT("decimated slots of frames 4 and 5", image_beats_in(dec_new, dec_new + 0x400000), 128);
  EXPECT("frame 3 decimated sample", image_u16(dec, &defined),
         luma_of(0, 0, 3) + luma_of(1, 0, 3) + luma_of(2, 0, 3) + luma_of(3, 0, 3) +
             luma_of(0, 1, 3) + luma_of(1, 1, 3) + luma_of(2, 1, 3) + luma_of(3, 1, 3) +
             luma_of(0, 2, 3) + luma_of(1, 2, 3) + luma_of(2, 2, 3) + luma_of(3, 2, 3) +
             luma_of(0, 3, 3) + luma_of(1, 3, 3) + luma_of(2, 3, 3) + luma_of(3, 3, 3));
  EXPECT("vector beats", image_beats_in(vec, vec + 0x100000), 2 * 16);
}

/* registers */

static void case_base_pair(void)
{
  start(640, 128, 128, EN);

  reg_write(TSH_REG_BASE + 0x18, 0x11111FFFu);
  EXPECT("DEC_BASE_LO staged", reg_read(TSH_REG_BASE + 0x18), 0x11111000u);
  EXPECT("DEC_BASE_HI", reg_read(TSH_REG_BASE + 0x1C), 0);

  /* the start of frame comes between the LO and the HI write */
  send_beat(1, 0, 0, 1, 0);
  reg_write(TSH_REG_BASE + 0x1C, 0x1FF);
  EXPECT("frame 1 slot", tsh_model_context()->dec_wr_base, 0);
  EXPECT("DEC_BASE_HI", reg_read(TSH_REG_BASE + 0x1C), 0xFF);
  send_line_rest(1, 0, 1, 32);
  send_lines(1, 1, 127, 128, 0);

  send_frame(2, 128, 128);
  EXPECT("frame 2 slot", tsh_model_context()->dec_wr_base, 0xFF11111000ull + 0x200000);

  /* HI again without LO pairs with the last staged LO */
  reg_write(TSH_REG_BASE + 0x1C, 0x22);
  send_frame(3, 128, 128);
  EXPECT("frame 3 slot", tsh_model_context()->dec_wr_base, 0x2211111000ull);

  /* LO alone changes nothing that a commit sees */
  reg_write(TSH_REG_BASE + 0x18, 0x33333000u);
  send_frame(4, 128, 128);
  EXPECT("frame 4 slot", tsh_model_context()->dec_wr_base, 0x2211111000ull + 0x200000);
  EXPECT("DEC_BASE_LO", reg_read(TSH_REG_BASE + 0x18), 0x33333000u);
  EXPECT("DEC_BASE_HI", reg_read(TSH_REG_BASE + 0x1C), 0x22);

  expect_lines(1, 0, 128, 128);
  expect_lines(2, 0, 128, 128);
  expect_lines(3, 0, 128, 128);
  expect_lines(4, 0, 128, 128);
  check_output("output");
}

static void expect_restarted(int frame, int restarted, int en)
{
  uint32_t status = reg_read(TSH_REG_STATUS);

  if ((status & TSH_STATUS_RESTARTED) != (restarted ? TSH_STATUS_RESTARTED : 0u) ||
      (status & TSH_STATUS_EN_ACTIVE) != (en ? TSH_STATUS_EN_ACTIVE : 0u))
    printf("  frame %d\n", frame);
  EXPECT("RESTARTED", status & TSH_STATUS_RESTARTED, restarted ? TSH_STATUS_RESTARTED : 0);
  EXPECT("EN_ACTIVE", status & TSH_STATUS_EN_ACTIVE, en ? TSH_STATUS_EN_ACTIVE : 0);
}

static void case_restart(void)
{
  int frame = 0;

  start(640, 128, 128, EN);
  send_frame(++frame, 128, 128);
  expect_restarted(frame, 1, 1);
  send_frame(++frame, 128, 128);
  expect_restarted(frame, 0, 1);

  /* RESTART with EN, twice, gives one restart */
  reg_write(TSH_REG_CTRL, EN | RESTART);
  EXPECT("CTRL pending", reg_read(TSH_REG_CTRL), EN | RESTART);
  reg_write(TSH_REG_CTRL, EN | RESTART);
  send_frame(++frame, 128, 128);
  expect_restarted(frame, 1, 1);
  EXPECT("CTRL consumed", reg_read(TSH_REG_CTRL), EN);
  send_frame(++frame, 128, 128);
  expect_restarted(frame, 0, 1);

  /* RESTART with EN clear is consumed by the EN clear frame */
  reg_write(TSH_REG_CTRL, RESTART);
  send_frame(++frame, 128, 128);
  expect_restarted(frame, 1, 0);
  EXPECT("CTRL consumed", reg_read(TSH_REG_CTRL), 0);
  reg_write(TSH_REG_CTRL, EN);
  send_frame(++frame, 128, 128);
  expect_restarted(frame, 1, 1);
  send_frame(++frame, 128, 128);
  expect_restarted(frame, 0, 1);

  /* writing RESTART as zero keeps a pending request */
  reg_write(TSH_REG_CTRL, EN | RESTART);
  reg_write(TSH_REG_CTRL, EN);
  EXPECT("CTRL pending", reg_read(TSH_REG_CTRL), EN | RESTART);
  send_frame(++frame, 128, 128);
  expect_restarted(frame, 1, 1);

  /* the same format again is no change, a new width is */
  set_format(128, 128);
  send_frame(++frame, 128, 128);
  expect_restarted(frame, 0, 1);

  /* a write in the clock of the commit applies from the next frame */
  send_beat(++frame, 0, 0, 1, 0);
  set_format(256, 128);
  send_line_rest(frame, 0, 1, 32);
  send_lines(frame, 1, 127, 128, 0);
  expect_restarted(frame, 0, 1);
  EXPECT("frame width", tsh_model_context()->width, 128);
  send_frame(++frame, 256, 128);
  expect_restarted(frame, 1, 1);
  EXPECT("frame width", tsh_model_context()->width, 256);
  EXPECT("BYPASS_ACTIVE", reg_read(TSH_REG_STATUS) & TSH_STATUS_BYPASS_ACTIVE, 0);

  /* BYPASS reports its committed state */
  reg_write(TSH_REG_CTRL, EN | TSH_CTRL_BYPASS);
  send_frame(++frame, 256, 128);
  expect_restarted(frame, 0, 1);
  EXPECT("BYPASS_ACTIVE", reg_read(TSH_REG_STATUS) & TSH_STATUS_BYPASS_ACTIVE,
         TSH_STATUS_BYPASS_ACTIVE);

  EXPECT("FRAME_IN", reg_read(TSH_REG_FRAME_IN), frame);
}

static void case_error_w1c(void)
{
  start(640, 128, 128, EN);

  send_lines(1, 0, 1, 128, 1);
  send_line(1, 1, 5, 1, 0);
  send_line(1, 2, 33, 1, 0);
  send_lines(1, 3, 125, 128, 0);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_SHORT_LINE | TSH_ERROR_LONG_LINE);
  EXPECT("IRQ_STATUS", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_INPUT_ERROR | TSH_IRQ_FRAME_DONE);

  reg_write(TSH_REG_ERROR, TSH_ERROR_SHORT_LINE);
  EXPECT("ERROR after clearing SHORT_LINE", reg_read(TSH_REG_ERROR), TSH_ERROR_LONG_LINE);
  EXPECT("IRQ_STATUS kept", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_INPUT_ERROR | TSH_IRQ_FRAME_DONE);
  reg_write(TSH_REG_ERROR, 0);
  EXPECT("ERROR after writing zero", reg_read(TSH_REG_ERROR), TSH_ERROR_LONG_LINE);
  reg_write(TSH_REG_ERROR, 0xFFFFFFFFu);
  EXPECT("ERROR after writing ones", reg_read(TSH_REG_ERROR), 0);

  reg_write(TSH_REG_IRQ_STATUS, TSH_IRQ_FRAME_DONE);
  EXPECT("IRQ_STATUS after clearing FRAME_DONE", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_INPUT_ERROR);
  reg_write(TSH_REG_IRQ_STATUS, 0xFFFFFFFFu);
  EXPECT("IRQ_STATUS after writing ones", reg_read(TSH_REG_IRQ_STATUS), 0);

  /* read-only registers ignore writes */
  reg_write(TSH_REG_ID, 0);
  reg_write(TSH_REG_STATUS, 0xFFFFFFFFu);
  reg_write(TSH_REG_FRAME_IN, 0x55);
  reg_write(TSH_REG_FRAME_OUT, 0x55);
  EXPECT("ID", reg_read(TSH_REG_ID), 0x74530100u);
  EXPECT("STATUS", reg_read(TSH_REG_STATUS), TSH_STATUS_RESTARTED | TSH_STATUS_EN_ACTIVE);
  EXPECT("FRAME_IN", reg_read(TSH_REG_FRAME_IN), 1);
  EXPECT("FRAME_OUT", reg_read(TSH_REG_FRAME_OUT), 1);

  /* INPUT_ERROR is set again by an event whose ERROR bit is still set */
  send_lines(2, 0, 1, 128, 1);
  send_line(2, 1, 5, 1, 0);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_SHORT_LINE);
  reg_write(TSH_REG_IRQ_STATUS, TSH_IRQ_INPUT_ERROR);
  send_line(2, 2, 7, 1, 0);
  EXPECT("IRQ_STATUS", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_INPUT_ERROR);
  send_lines(2, 3, 125, 128, 0);
  reg_write(TSH_REG_ERROR, 0xFFFFFFFFu);
  reg_write(TSH_REG_IRQ_STATUS, 0xFFFFFFFFu);

  /* the next event sets its bits again */
  send_lines(3, 0, 4, 128, 1);
  send_frame(4, 128, 128);
  EXPECT("ERROR", reg_read(TSH_REG_ERROR), TSH_ERROR_SHORT_FRAME);
  EXPECT("IRQ_STATUS", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_INPUT_ERROR | TSH_IRQ_FRAME_DONE);
}

static void case_fmt_limit(void)
{
  tsh_model_init(640, 64, 24);
  EXPECT("reset with 640-pixel lines", reg_read(TSH_REG_FMT), 0x04380280u);
  set_format(1920, 1080);
  EXPECT("1920 x 1080", reg_read(TSH_REG_FMT), 0x04380280u);
  set_format(100, 100);
  EXPECT("100 x 100", reg_read(TSH_REG_FMT), 0x00800080u);
  set_format(200, 1085);
  EXPECT("200 x 1085", reg_read(TSH_REG_FMT), 0x043800C0u);
  set_format(1000, 133);
  EXPECT("1000 x 133", reg_read(TSH_REG_FMT), 0x00800280u);
  reg_write(TSH_REG_FMT, 0);
  EXPECT("zero", reg_read(TSH_REG_FMT), 0x00800080u);
  reg_write(TSH_REG_FMT, 0xFFFFFFFFu);
  EXPECT("all ones", reg_read(TSH_REG_FMT), 0x10000280u);

  tsh_model_init(4096, 128, 32);
  EXPECT("reset with 4096-pixel lines", reg_read(TSH_REG_FMT), 0x04380780u);
  set_format(1000, 4100);
  EXPECT("1000 x 4100", reg_read(TSH_REG_FMT), 0x100003E0u);
  set_format(4095, 4095);
  EXPECT("4095 x 4095", reg_read(TSH_REG_FMT), 0x0FF80FF0u);
  reg_write(TSH_REG_FMT, 0xE000E100u);
  EXPECT("reserved bits", reg_read(TSH_REG_FMT), 0x00800100u);
}

static void case_register_map(void)
{
  static const unsigned unmapped[] = {0x018, 0x01C, 0x044, 0x07C, 0x0B0, 0x0FC, 0x600, 0xFFC};
  unsigned index;
  unsigned entry;
  const tsh_context_t *ctx;

  tsh_model_init(640, 64, 24);
  EXPECT("ID", reg_read(TSH_REG_ID), 0x74530100u);
  EXPECT("CTRL", reg_read(TSH_REG_CTRL), 0);
  EXPECT("STRENGTH", reg_read(TSH_REG_STRENGTH), 0x00408010u);
  EXPECT("MOTION", reg_read(TSH_REG_MOTION), 0x00200440u);
  EXPECT("SCENE", reg_read(TSH_REG_SCENE), 0x80u);
  EXPECT("IRQ_ENABLE", reg_read(TSH_REG_IRQ_ENABLE), 0);
  EXPECT("CONFIDENCE", reg_read(TSH_REG_CONFIDENCE), 0);
  EXPECT("PEAK_LATE", reg_read(TSH_REG_PEAK_LATE), 0);
  EXPECT("HIST[255]", reg_read(TSH_REG_HIST + 0x3FC), 0);
  for (entry = 0; entry < 64; entry++)
    EXPECT("NOISE_LUT", reg_read(TSH_REG_NOISE_LUT + 4 * entry), 0x200);
  for (index = 0; index < 12; index++)
    EXPECT("base", reg_read(TSH_REG_BASE + 4 * index), 0);

  /* reserved bits */
  reg_write(TSH_REG_CTRL, 0xFFFFFFFFu);
  EXPECT("CTRL", reg_read(TSH_REG_CTRL), 0x7);
  reg_write(TSH_REG_STRENGTH, 0xFFFFFFFFu);
  EXPECT("STRENGTH", reg_read(TSH_REG_STRENGTH), 0x00FFFFFFu);
  reg_write(TSH_REG_MOTION, 0xFFFFFFFFu);
  EXPECT("MOTION", reg_read(TSH_REG_MOTION), 0x00FFFFFFu);
  reg_write(TSH_REG_SCENE, 0xFFFFFFFFu);
  EXPECT("SCENE", reg_read(TSH_REG_SCENE), 0xFFu);
  reg_write(TSH_REG_IRQ_ENABLE, 0xFFFFFFFFu);
  EXPECT("IRQ_ENABLE", reg_read(TSH_REG_IRQ_ENABLE), 0xFu);
  reg_write(TSH_REG_NOISE_LUT + 0xFC, 0xFFFFFFFFu);
  EXPECT("NOISE_LUT[63]", reg_read(TSH_REG_NOISE_LUT + 0xFC), 0xFFFu);
  reg_write(TSH_REG_BASE + 0x28, 0xFFFFFFFFu);
  reg_write(TSH_REG_BASE + 0x2C, 0xFFFFFFFFu);
  EXPECT("VEC_BASE_LO", reg_read(TSH_REG_BASE + 0x28), 0xFFFFF000u);
  EXPECT("VEC_BASE_HI", reg_read(TSH_REG_BASE + 0x2C), 0xFFu);

  for (index = 0; index < sizeof(unmapped) / sizeof(unmapped[0]); index++) {
    reg_write(unmapped[index], 0xFFFFFFFFu);
    EXPECT("unmapped", reg_read(unmapped[index]), 0);
  }

  /* shadow copies reach the frame context at commit */
  tsh_model_init(640, 64, 24);
  set_format(128, 128);
  reg_write(TSH_REG_STRENGTH, 0x00102030u);
  reg_write(TSH_REG_MOTION, 0x00405060u);
  reg_write(TSH_REG_SCENE, 0x70u);
  reg_write(TSH_REG_NOISE_LUT + 4 * 5, 0x123u);
  send_frame(1, 128, 128);
  reg_write(TSH_REG_NOISE_LUT + 4 * 5, 0x456u);
  ctx = tsh_model_context();
  EXPECT("K_MIN", ctx->k_min, 0x30);
  EXPECT("K_MAX", ctx->k_max, 0x20);
  EXPECT("CHROMA_GAIN", ctx->chroma_gain, 0x10);
  EXPECT("PEAK_FRAC", ctx->peak_frac, 0x60);
  EXPECT("LAMBDA", ctx->lambda, 0x50);
  EXPECT("CONF_GAIN", ctx->conf_gain, 0x40);
  EXPECT("CUT_FRAC", ctx->cut_frac, 0x70);
  EXPECT("NOISE_LUT[5]", ctx->noise_lut[5], 0x123);
  EXPECT("NOISE_LUT[6]", ctx->noise_lut[6], 0x200);
  EXPECT("NOISE_LUT[5] shadow", reg_read(TSH_REG_NOISE_LUT + 4 * 5), 0x456);
  expect_lines(1, 0, 128, 128);
  check_output("output");
}

static void case_read_errors(void)
{
  tsh_model_read_error(0x1000, 0x2000, 2);
  tsh_model_read_error(0x1800, 0x3000, 3);
  tsh_model_init(640, 64, 24);
  EXPECT("below", tsh_mem_read_response(0x0FE0, 32), 0);
  EXPECT("touching the start", tsh_mem_read_response(0x0FE0, 64), 2);
  EXPECT("inside", tsh_mem_read_response(0x1FE0, 32), 2);
  EXPECT("second range", tsh_mem_read_response(0x2000, 32), 3);
  EXPECT("above", tsh_mem_read_response(0x3000, 512), 0);
}

/* write error ranges stay programmed, so this case runs last and uses its own addresses */
static void case_write_errors(void)
{
  const uint64_t base = 0x7000000000ull;
  const uint64_t dec = 0x7100000000ull;
  const uint64_t vec = 0x7200000000ull;
  const uint64_t refused_lo = base + 3 * 4096 + 192 + 64;
  const uint64_t refused_hi = base + 3 * 4096 + 2048 + 2 * 192;

  tsh_model_write_error(refused_lo, refused_hi, 2);
  tsh_model_write_error(vec + 0x80000 + 1024, vec + 0x80000 + 2048, 3);
  start(640, 128, 128, EN);
  set_base(TSH_REG_BASE + 0x00, base);
  set_base(TSH_REG_BASE + 0x18, dec);
  set_base(TSH_REG_BASE + 0x28, vec);
  reg_write(TSH_REG_IRQ_ENABLE, TSH_IRQ_MEMORY_ERROR);

  /* the error is set by the beat that completes tile row 3 */
  send_lines(5, 0, 31, 128, 1);
  EXPECT("ERROR before tile row 3", reg_read(TSH_REG_ERROR), 0);
  send_lines(5, 31, 1, 128, 0);
  EXPECT("ERROR after tile row 3", reg_read(TSH_REG_ERROR), TSH_ERROR_WRITE);
  EXPECT("IRQ_STATUS after tile row 3", reg_read(TSH_REG_IRQ_STATUS), TSH_IRQ_MEMORY_ERROR);
  send_lines(5, 32, 96, 128, 0);
  expect_lines(5, 0, 128, 128);
  check_output("output");
  image_load();

  EXPECT("refused bytes", image_defined_in(refused_lo, refused_hi), 0);
  EXPECT("luma bytes kept below", image_defined_in(base + 3 * 4096 + 192, refused_lo), 64);
  EXPECT("chroma bytes of the tile",
         image_defined_in(base + 3 * 4096 + 2048 + 192, base + 3 * 4096 + 2048 + 384), 0);
  EXPECT("chroma of the tile after the range",
         image_defined_in(base + 3 * 4096 + 2048 + 384, base + 3 * 4096 + 2048 + 576), 192);
  EXPECT("decimated bytes", image_defined_in(dec, dec + 2048), 2048);
  reg_write(TSH_REG_ERROR, 0xFFFFFFFFu);
  reg_write(TSH_REG_IRQ_STATUS, 0xFFFFFFFFu);

  /* the second frame writes vector slot 1, whose block row 1 is refused */
  send_frame(6, 128, 128);
  expect_lines(6, 0, 128, 128);
  check_output("second output");
  image_load();
  EXPECT("ERROR of the second frame", reg_read(TSH_REG_ERROR), TSH_ERROR_WRITE);
  EXPECT("IRQ_STATUS of the second frame", reg_read(TSH_REG_IRQ_STATUS),
         TSH_IRQ_MEMORY_ERROR | TSH_IRQ_FRAME_DONE);
  EXPECT("refused records", image_defined_in(vec + 0x80000 + 1024, vec + 0x80000 + 2048), 0);
  EXPECT("records kept", image_defined_in(vec + 0x80000, vec + 0x80000 + 1024), 32);
  EXPECT("third frame response", tsh_mem_write_response(vec + 0x80000 + 2016, 64), 3);
}

int main(void)
{
  static const struct {
    const char *name;
    void (*body)(void);
  } cases[] = {
      {"tile packing", case_tile_packing},
      {"decimation at window edges", case_decimation},
      {"short line padding", case_short_line},
      {"long line cut", case_long_line},
      {"truncated frame then full frame", case_truncated_then_full},
      {"start of frame inside a line", case_midline_start},
      {"long frame", case_long_frame},
      {"EN clear", case_en_clear},
      {"rotation over five frames", case_rotation},
      {"base pair and start of frame", case_base_pair},
      {"restart rule", case_restart},
      {"ERROR and IRQ_STATUS write one to clear", case_error_w1c},
      {"FMT limits", case_fmt_limit},
      {"register map", case_register_map},
      {"luma and chroma prediction", case_prediction},
      {"prediction at the frame edges", case_edge_clamp},
      {"search order and half steps", case_search_order},
      {"half-step direction", case_half_steps},
      {"candidate merge", case_merge},
      {"predictor median", case_predictor},
      {"temporal candidate", case_candidates},
      {"confidence and mode", case_confidence},
      {"half-pel confidence", case_half_pel_confidence},
      {"half-pel detail", case_half_pel_detail},
      {"seams", case_seams},
      {"errors at the block edges", case_error_edges},
      {"filter arithmetic", case_filter_arithmetic},
      {"fallback gain", case_fallback},
      {"half-pel correction", case_half_pel_arithmetic},
      {"output rounding", case_rounding},
      {"convex combination", case_convex},
      {"integer pan", case_integer_pan},
      {"half-pel pan", case_half_pel_pan},
      {"half-pel pan confidence", case_half_pel_pan_confidence},
      {"fallback gain gating", case_fallback_gate},
      {"read error blocks", case_read_error_blocks},
      {"error table full", case_error_table_full},
      {"read error ranges", case_read_errors},
      {"write error ranges", case_write_errors},
      {"window spectra and peaks", case_window_spectra},
      {"DEC and SPEC read errors", case_aux_read_errors},
      {"SPEC write error", case_spec_write_error},
      {"late peaks", case_late_peaks},
      {"zero-vector candidate", case_zero_candidate},
      {"previous records per read beat", case_record_beats},
      {"statistics", case_statistics},
      {"scene cut", case_scene_cut},
      {"late window after a scene cut", case_late_after_cut},
      {"restarted frame after a cut", case_cut_restart},
      {"still block and low first peak", case_still_rule},
      {"byte strobes", case_strobes},
  };
  int passed = 0;
  int failed = 0;
  unsigned index;

  for (index = 0; index < sizeof(cases) / sizeof(cases[0]); index++) {
    case_errors = 0;
    cases[index].body();
    printf("%s %s\n", case_errors ? "FAIL" : "PASS", cases[index].name);
    if (case_errors)
      failed++;
    else
      passed++;
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
