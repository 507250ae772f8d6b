#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "selftest_support.h"

int case_errors;

void expect_equal(const char *what, uint64_t got, uint64_t want, int line)
{
  if (got == want)
    return;
  case_errors++;
  printf("  line %d: %s is 0x%llx, expected 0x%llx\n", line, what, (unsigned long long)got,
         (unsigned long long)want);
}

/* pictures */
picture_t picture = picture_hash;

unsigned picture_ramp(int x, int y, int seed)
{
  unsigned luma = (unsigned)(7 * x + 131 * y + 977 * seed) & 0xFFFu;
  unsigned chroma = (unsigned)(13 * x + 29 * y + 389 * seed + 2048) & 0xFFFu;
  return chroma << 12 | luma;
}

unsigned picture_slope(int x, int y, int seed)
{
  unsigned luma = (unsigned)(3 * x + 5 * y + 977 * seed) & 0xFFFu;
  unsigned chroma = (unsigned)(x + y) & 0xFFFu;
  return chroma << 12 | luma;
}

unsigned picture_hash(int x, int y, int seed)
{
  uint32_t h = (uint32_t)x * 0x9E3779B1u ^ (uint32_t)y * 0x85EBCA77u ^ (uint32_t)seed * 0xC2B2AE3Du;
  h ^= h >> 15;
  h *= 0x2C1B3C6Du;
  h ^= h >> 12;
  return h & 0xFFFFFFu;
}

unsigned luma_of(int x, int y, int seed)
{
  return picture(x, y, seed) & 0xFFFu;
}

unsigned chroma_of(int x, int y, int seed)
{
  return picture(x, y, seed) >> 12;
}

/* four pixels of 24 bits into three words, written out bit by bit */
static void make_beat(int seed, int x0, int y, svBitVecVal data[3])
{
  int bit;

  data[0] = data[1] = data[2] = 0;
  for (bit = 0; bit < 96; bit++) {
    unsigned pixel = picture(x0 + bit / 24, y, seed);
    if ((pixel >> (bit % 24)) & 1u)
      data[bit / 32] |= 1u << (bit % 32);
  }
}

void send_beat(int seed, int x0, int y, int user, int last)
{
  svBitVecVal data[3];
  make_beat(seed, x0, y, data);
  tsh_model_input_beat(data, user, last);
}

void send_line(int seed, int y, int beats, int last_on_final, int user_first)
{
  int beat;

  for (beat = 0; beat < beats; beat++)
    send_beat(seed, 4 * beat, y, user_first && beat == 0, last_on_final && beat == beats - 1);
}

void send_line_rest(int seed, int y, int first, int beats)
{
  int beat;

  for (beat = first; beat < beats; beat++)
    send_beat(seed, 4 * beat, y, 0, beat == beats - 1);
}

void send_lines(int seed, int first, int count, int width, int user_first)
{
  int y;

  for (y = first; y < first + count; y++)
    send_line(seed, y, width / 4, 1, user_first && y == first);
}

void send_frame(int seed, int width, int lines)
{
  send_lines(seed, 0, lines, width, 1);
}

/* expected output */
typedef struct {
  svBitVecVal data[3];
  int user;
  int last;
} out_beat_t;

static out_beat_t *expected;
static int expected_count;
static int expected_capacity;

static void expect_beat(int seed, int x0, int y, int user, int last)
{
  out_beat_t *beat;

  if (expected_count == expected_capacity) {
    expected_capacity = expected_capacity ? 2 * expected_capacity : 65536;
    expected = (out_beat_t *)realloc(expected, (size_t)expected_capacity * sizeof(out_beat_t));
    if (expected == NULL) {
      printf("out of memory\n");
      exit(1);
    }
  }
  beat = &expected[expected_count++];
  make_beat(seed, x0, y, beat->data);
  beat->user = user;
  beat->last = last;
}

void expect_line(int seed, int y, int width, int received)
{
  int beats = width / 4;
  int beat;

  for (beat = 0; beat < beats; beat++) {
    int source = beat < received ? beat : received - 1;
    expect_beat(seed, 4 * source, y, y == 0 && beat == 0, beat == beats - 1);
  }
}

void expect_lines(int seed, int first, int count, int width)
{
  int y;

  for (y = first; y < first + count; y++)
    expect_line(seed, y, width, width / 4);
}

void check_output(const char *what)
{
  svBitVecVal data[3];
  int user;
  int last;
  int index = 0;
  int reported = 0;

  while (tsh_model_output_pop(data, &user, &last)) {
    if (index < expected_count && !reported) {
      const out_beat_t *want = &expected[index];
      if (memcmp(data, want->data, sizeof(data)) != 0 || user != want->user ||
          last != want->last) {
        case_errors++;
        reported = 1;
        printf("  %s: beat %d is %08x%08x%08x user %d last %d, expected %08x%08x%08x user %d "
               "last %d\n",
               what, index, data[2], data[1], data[0], user, last, want->data[2], want->data[1],
               want->data[0], want->user, want->last);
      }
    }
    index++;
  }
  if (index != expected_count) {
    case_errors++;
    printf("  %s: %d output beats, expected %d\n", what, index, expected_count);
  }
  expected_count = 0;
}

/* registers */
void reg_write(unsigned addr, uint32_t data)
{
  tsh_model_apb_write((int)addr, data, 0xF);
}

uint32_t reg_read(unsigned addr)
{
  return tsh_model_reg_read((int)addr);
}

void set_base(unsigned lo_addr, uint64_t base)
{
  reg_write(lo_addr, (uint32_t)base);
  reg_write(lo_addr + 4, (uint32_t)(base >> 32));
}

void set_format(int width, int height)
{
  reg_write(TSH_REG_FMT, (uint32_t)width | (uint32_t)height << 16);
}

/* memory image, sorted here rather than trusting the order of the model */
typedef struct {
  uint64_t addr;
  uint8_t data[32];
  uint32_t strb;
} image_beat_t;

static image_beat_t *image;
static int image_count;

static int compare_image(const void *left, const void *right)
{
  uint64_t a = ((const image_beat_t *)left)->addr;
  uint64_t b = ((const image_beat_t *)right)->addr;
  return (a > b) - (a < b);
}

void image_load(void)
{
  int index;

  image_count = tsh_model_mem_count();
  free(image);
  image = (image_beat_t *)calloc((size_t)(image_count ? image_count : 1), sizeof(image_beat_t));
  if (image == NULL) {
    printf("out of memory\n");
    exit(1);
  }
  for (index = 0; index < image_count; index++) {
    long long addr;
    svBitVecVal data[8];
    unsigned strb;
    int byte;
    tsh_model_mem_get(index, &addr, data, &strb);
    image[index].addr = (uint64_t)addr;
    for (byte = 0; byte < 32; byte++)
      image[index].data[byte] = (uint8_t)(data[byte / 4] >> (8 * (byte % 4)));
    image[index].strb = strb;
  }
  qsort(image, (size_t)image_count, sizeof(image_beat_t), compare_image);
  for (index = 1; index < image_count; index++) {
    if (image[index].addr == image[index - 1].addr) {
      case_errors++;
      printf("  image holds beat 0x%llx twice\n", (unsigned long long)image[index].addr);
    }
  }
}

static const image_beat_t *image_find(uint64_t beat_addr)
{
  int low = 0;
  int high = image_count - 1;

  while (low <= high) {
    int middle = (low + high) / 2;
    if (image[middle].addr == beat_addr)
      return &image[middle];
    if (image[middle].addr < beat_addr)
      low = middle + 1;
    else
      high = middle - 1;
  }
  return NULL;
}

int image_byte(uint64_t addr, unsigned *value)
{
  const image_beat_t *beat = image_find(addr & ~31ull);
  unsigned offset = (unsigned)(addr & 31u);

  *value = 0;
  if (beat == NULL || !((beat->strb >> offset) & 1u))
    return 0;
  *value = beat->data[offset];
  return 1;
}

unsigned image_sample(uint64_t slot, int n, int *defined)
{
  unsigned value = 0;
  int bit;

  *defined = 1;
  for (bit = 0; bit < 12; bit++) {
    int position = 12 * n + bit;
    unsigned byte;
    if (!image_byte(slot + (uint64_t)(position / 8), &byte))
      *defined = 0;
    value |= ((byte >> (position % 8)) & 1u) << bit;
  }
  return value;
}

unsigned image_u16(uint64_t addr, int *defined)
{
  unsigned low;
  unsigned high;
  int both = image_byte(addr, &low);

  both &= image_byte(addr + 1, &high);
  *defined = both;
  return low | high << 8;
}

int image_beats_in(uint64_t lo, uint64_t hi)
{
  int count = 0;
  int index;

  for (index = 0; index < image_count; index++)
    count += image[index].addr >= lo && image[index].addr < hi;
  return count;
}

int image_defined_in(uint64_t lo, uint64_t hi)
{
  int count = 0;
  int index;
  int byte;

  for (index = 0; index < image_count; index++) {
    for (byte = 0; byte < 32; byte++) {
      uint64_t addr = image[index].addr + (uint64_t)byte;
      count += addr >= lo && addr < hi && ((image[index].strb >> byte) & 1u);
    }
  }
  return count;
}

uint32_t image_strb(uint64_t beat_addr)
{
  const image_beat_t *beat = image_find(beat_addr);
  return beat ? beat->strb : 0;
}
