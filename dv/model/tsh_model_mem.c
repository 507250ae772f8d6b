#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tsh_model_internal.h"

/* strb marks the bytes of the image, ever the bytes written at least once */
typedef struct {
  tsh_addr_t addr;
  uint8_t data[TSH_BEAT_BYTES];
  uint32_t strb;
  uint32_t ever;
} tsh_mem_beat_t;

typedef struct {
  tsh_addr_t lo;
  tsh_addr_t hi;
  int resp;
} tsh_error_range_t;

typedef struct {
  tsh_error_range_t *range;
  size_t count;
  size_t capacity;
} tsh_error_list_t;

static tsh_mem_beat_t *beats;
static size_t beat_count;
static size_t beat_capacity;

/* open addressing, slot holds index + 1 */
static size_t *table;
static size_t table_size;

static size_t *order;
static int order_valid;

static tsh_error_list_t read_errors;
static tsh_error_list_t write_errors;

static void *checked_realloc(void *pointer, size_t bytes)
{
  void *grown = realloc(pointer, bytes);
  if (grown == NULL) {
    fprintf(stderr, "tsh_model: out of memory\n");
    exit(1);
  }
  return grown;
}

static size_t hash_slot(tsh_addr_t addr)
{
  uint64_t key = (addr >> 5) * 0x9E3779B97F4A7C15ull;
  return (size_t)(key >> 20) & (table_size - 1);
}

static void table_insert(size_t index)
{
  size_t slot = hash_slot(beats[index].addr);
  while (table[slot] != 0)
    slot = (slot + 1) & (table_size - 1);
  table[slot] = index + 1;
}

static void table_grow(void)
{
  size_t index;

  table_size = table_size ? 2 * table_size : 4096;
  free(table);
  table = (size_t *)calloc(table_size, sizeof(size_t));
  if (table == NULL) {
    fprintf(stderr, "tsh_model: out of memory\n");
    exit(1);
  }
  for (index = 0; index < beat_count; index++)
    table_insert(index);
}

static tsh_mem_beat_t *beat_find(tsh_addr_t addr)
{
  size_t slot;

  if (table_size == 0)
    return NULL;
  slot = hash_slot(addr);
  while (table[slot] != 0) {
    if (beats[table[slot] - 1].addr == addr)
      return &beats[table[slot] - 1];
    slot = (slot + 1) & (table_size - 1);
  }
  return NULL;
}

static tsh_mem_beat_t *beat_at(tsh_addr_t addr)
{
  tsh_mem_beat_t *beat = beat_find(addr);

  if (beat != NULL)
    return beat;

  /* keep the table at most half full */
  if (2 * (beat_count + 1) > table_size)
    table_grow();
  if (beat_count == beat_capacity) {
    beat_capacity = beat_capacity ? 2 * beat_capacity : 4096;
    beats = (tsh_mem_beat_t *)checked_realloc(beats, beat_capacity * sizeof(tsh_mem_beat_t));
  }
  beat = &beats[beat_count];
  memset(beat, 0, sizeof(*beat));
  beat->addr = addr;
  table_insert(beat_count);
  beat_count++;
  order_valid = 0;
  return beat;
}

/* error ranges belong to the memory, so a reset of the block keeps them */
void tsh_mem_clear(void)
{
  beat_count = 0;
  if (table != NULL)
    memset(table, 0, table_size * sizeof(size_t));
  order_valid = 0;
}

static void range_add(tsh_error_list_t *list, tsh_addr_t lo, tsh_addr_t hi, int resp)
{
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 16;
    list->range = (tsh_error_range_t *)checked_realloc(
        list->range, list->capacity * sizeof(tsh_error_range_t));
  }
  list->range[list->count].lo = lo;
  list->range[list->count].hi = hi;
  list->range[list->count].resp = resp;
  list->count++;
}

/* the first range programmed that the access touches decides */
static int range_response(const tsh_error_list_t *list, tsh_addr_t addr, size_t length)
{
  size_t entry;

  for (entry = 0; entry < list->count; entry++) {
    if (addr < list->range[entry].hi && addr + length > list->range[entry].lo)
      return list->range[entry].resp;
  }
  return 0;
}

/* addresses wrap at 2^40, and a later write to a byte replaces it even where stores overlap */
void tsh_mem_write(tsh_addr_t addr, const uint8_t *bytes, size_t length)
{
  size_t done = 0;
  int refused = range_response(&write_errors, addr & TSH_ADDR_MASK, length) != 0;

  while (done < length) {
    tsh_addr_t byte_addr = (addr + done) & TSH_ADDR_MASK;
    unsigned offset = (unsigned)(byte_addr % TSH_BEAT_BYTES);
    tsh_addr_t beat_addr = byte_addr - offset;
    tsh_mem_beat_t *beat = refused ? beat_find(beat_addr) : beat_at(beat_addr);

    for (; offset < TSH_BEAT_BYTES && done < length; offset++, done++) {
      /* the memory keeps nothing of a refused byte, so it leaves the image */
      if (refused && range_response(&write_errors, beat_addr + offset, 1) != 0) {
        if (beat != NULL)
          beat->strb &= ~(1u << offset);
        continue;
      }
      if (beat == NULL)
        beat = beat_at(beat_addr);
      beat->data[offset] = bytes[done];
      beat->strb |= 1u << offset;
      beat->ever |= 1u << offset;
    }
  }

  if (refused)
    tsh_regs_error(TSH_ERROR_WRITE);
}

/*
 * a refused byte keeps what was written there before, as in the DDR model, and bytes never
 * written read as zero and are counted, so a test that relies on them shows
 */
size_t tsh_mem_read(tsh_addr_t addr, uint8_t *bytes, size_t length)
{
  size_t undefined = 0;
  size_t done = 0;

  while (done < length) {
    tsh_addr_t byte_addr = (addr + done) & TSH_ADDR_MASK;
    unsigned offset = (unsigned)(byte_addr % TSH_BEAT_BYTES);
    const tsh_mem_beat_t *beat = beat_find(byte_addr - offset);

    for (; offset < TSH_BEAT_BYTES && done < length; offset++, done++) {
      if (beat != NULL && ((beat->ever >> offset) & 1u)) {
        bytes[done] = beat->data[offset];
      } else {
        bytes[done] = 0;
        undefined++;
      }
    }
  }
  return undefined;
}

size_t tsh_mem_count(void)
{
  return beat_count;
}

static int compare_beats(const void *left, const void *right)
{
  tsh_addr_t a = beats[*(const size_t *)left].addr;
  tsh_addr_t b = beats[*(const size_t *)right].addr;
  return (a > b) - (a < b);
}

void tsh_mem_get(size_t index, tsh_addr_t *addr, uint8_t data[TSH_BEAT_BYTES], uint32_t *strb)
{
  size_t entry;

  if (index >= beat_count) {
    *addr = 0;
    memset(data, 0, TSH_BEAT_BYTES);
    *strb = 0;
    return;
  }

  /* sort by address once per change of the image */
  if (!order_valid) {
    order = (size_t *)checked_realloc(order, (beat_count ? beat_count : 1) * sizeof(size_t));
    for (entry = 0; entry < beat_count; entry++)
      order[entry] = entry;
    qsort(order, beat_count, sizeof(size_t), compare_beats);
    order_valid = 1;
  }

  entry = order[index];
  *addr = beats[entry].addr;
  memcpy(data, beats[entry].data, TSH_BEAT_BYTES);
  *strb = beats[entry].strb;
}

void tsh_mem_read_error(tsh_addr_t lo, tsh_addr_t hi, int resp)
{
  range_add(&read_errors, lo, hi, resp);
}

int tsh_mem_read_response(tsh_addr_t addr, size_t length)
{
  return range_response(&read_errors, addr, length);
}

void tsh_mem_write_error(tsh_addr_t lo, tsh_addr_t hi, int resp)
{
  range_add(&write_errors, lo, hi, resp);
}

int tsh_mem_write_response(tsh_addr_t addr, size_t length)
{
  return range_response(&write_errors, addr, length);
}
