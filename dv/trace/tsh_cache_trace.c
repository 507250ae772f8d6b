#include <stdio.h>
#include <stdlib.h>
#include <string.h>

enum {
  FRAME_WIDTH = 1920,
  FRAME_HEIGHT = 1080,
  BLOCK_WIDTH = 16,
  BLOCK_HEIGHT = 8,
  BLOCK_COLUMNS = FRAME_WIDTH / BLOCK_WIDTH,
  BLOCK_ROWS = FRAME_HEIGHT / BLOCK_HEIGHT,
  BLOCK_COUNT = BLOCK_COLUMNS * BLOCK_ROWS,
  LINE_WIDTH = 16,
  LINE_HEIGHT = 4,
  TILE_COLUMNS = FRAME_WIDTH / LINE_WIDTH,
  HALF_ROWS = FRAME_HEIGHT / LINE_HEIGHT,
  LINE_COUNT = TILE_COLUMNS * HALF_ROWS,
  BEAT_BYTES = 32,
  LINE_BEATS = 3,
  WINDOW_SIZE = 128,
  WINDOW_COLUMNS = FRAME_WIDTH / WINDOW_SIZE,
  WINDOW_ROWS = FRAME_HEIGHT / WINDOW_SIZE,
  RANGE_X = 96,
  RANGE_Y = 48,
  MC_LAG = 2,
  COMPANION_LATENCY = 4,
  SET_SKEW = 4,
  MAX_OBJECTS = 8,
  MAX_CANDIDATES = 12,
  PLANES = 2
};

#define FRAME_BYTES (FRAME_WIDTH * FRAME_HEIGHT * 3.0)
#define PEAK_FRACTION 0.25
#define READ_LATENCY 128.0
#define BLOCK_CLOCKS 39.5
#define DEFAULT_PREFETCH_BLOCKS 5

enum { LUMA = 0, CHROMA = 1 };
enum { POLICY_DISTANCE = 0, POLICY_AGE = 1 };
enum { TILE_SAME_BLOCK = 0, TILE_NEXT_ROW = 1 };
enum { KEY_RANGE = 1 << 20 };

struct vector {
  int x;
  int y;
};

struct object {
  int x;
  int y;
  int width;
  int height;
  struct vector motion;
};

struct scene {
  const char *name;
  int multi_object;
  struct vector background;
  int object_count;
  struct object object[MAX_OBJECTS];
};

struct region {
  int left;
  int top;
  int right;
  int bottom;
};

struct line_list {
  int *offset;
  unsigned short *line;
  int used;
  int capacity;
};

struct bounds {
  int top;
  int bottom;
};

/* luma lines are looked up at prefetch, chroma lines at decision */
struct footprints {
  struct line_list lines[PLANES];
  struct bounds row_bounds[PLANES][BLOCK_ROWS];
  int future_left[PLANES][BLOCK_COUNT];
  int future_top[PLANES][BLOCK_COUNT];
  int final_outside;
};

struct slot {
  int tag;
  int pin;
  int age;
  int pending_until;
};

struct group {
  int sets;
  int ways;
  int classes;
  int row_shift;
  struct slot *slot;
  long beats;
  long misses;
  long whole_tiles;
  long lines_fetched;
  long stalls;
};

struct config {
  int data_kb;
  int luma_lines;
  int chroma_lines;
  int luma_ways;
  int chroma_ways;
  int prefetch_blocks;
  int victim_policy;
  int tile_policy;
};

struct result {
  double ratio;
  double luma_ratio;
  double chroma_ratio;
  double whole_tile_share;
  double reads_in_flight;
  long stalls;
};

static void fail(const char *message) {
  fprintf(stderr, "tsh_cache_trace: %s\n", message);
  exit(1);
}

static int floor_half(int value) {
  return value >= 0 ? value / 2 : -((-value + 1) / 2);
}

static int clamp(int value, int low, int high) {
  return value < low ? low : value > high ? high : value;
}

static struct vector clamp_vector(struct vector v) {
  v.x = clamp(v.x, -RANGE_X, RANGE_X);
  v.y = clamp(v.y, -RANGE_Y, RANGE_Y);
  return v;
}

static int same_vector(struct vector a, struct vector b) {
  return a.x == b.x && a.y == b.y;
}

/* scene */

static struct vector motion_at(const struct scene *scene, int previous, int x, int y) {
  struct vector v = scene->background;
  for (int i = 0; i < scene->object_count; i++) {
    const struct object *o = &scene->object[i];
    int left = o->x + (previous ? floor_half(o->motion.x) : 0);
    int top = o->y + (previous ? floor_half(o->motion.y) : 0);
    if (x >= left && x < left + o->width && y >= top && y < top + o->height) v = o->motion;
  }
  return v;
}

static struct vector block_motion(const struct scene *scene, int previous, int bx, int by, int *mixed) {
  struct vector counted[4];
  int count[4] = {0};
  int kinds = 0;
  for (int y = 0; y < BLOCK_HEIGHT; y += 2) {
    for (int x = 0; x < BLOCK_WIDTH; x += 2) {
      struct vector v = motion_at(scene, previous, bx * BLOCK_WIDTH + x, by * BLOCK_HEIGHT + y);
      int k = 0;
      while (k < kinds && !same_vector(counted[k], v)) k++;
      if (k == kinds && kinds < 4) counted[kinds++] = v;
      if (k < 4) count[k]++;
    }
  }
  int best = 0;
  for (int k = 1; k < kinds; k++)
    if (count[k] > count[best]) best = k;
  if (mixed) *mixed = kinds > 1;
  return counted[best];
}

/* window peaks of the previous frame pair */

struct peaks {
  int count;
  struct vector vector[4];
  int height[4];
};

static void window_peaks(const struct scene *scene, int wx, int wy, struct peaks *peaks) {
  struct vector seen[16];
  int area[16] = {0};
  int kinds = 0;
  int top = wy * WINDOW_SIZE;
  int bottom = wy == WINDOW_ROWS - 1 ? FRAME_HEIGHT : top + WINDOW_SIZE;
  for (int y = top; y < bottom; y += 4) {
    for (int x = wx * WINDOW_SIZE; x < (wx + 1) * WINDOW_SIZE; x += 4) {
      struct vector v = motion_at(scene, 1, x, y);
      int k = 0;
      while (k < kinds && !same_vector(seen[k], v)) k++;
      if (k == kinds && kinds < 16) seen[kinds++] = v;
      if (k < 16) area[k]++;
    }
  }
  peaks->count = 0;
  for (int pick = 0; pick < 4; pick++) {
    int best = -1;
    for (int k = 0; k < kinds; k++)
      if (area[k] > 0 && (best < 0 || area[k] > area[best])) best = k;
    if (best < 0) break;
    if (peaks->count > 0 && area[best] < PEAK_FRACTION * peaks->height[0]) break;
    peaks->vector[peaks->count] = seen[best];
    peaks->height[peaks->count] = area[best];
    peaks->count++;
    area[best] = 0;
  }
}

/* footprint construction */

static struct region luma_region(int bx, int by, struct vector v, int rows) {
  struct region r;
  r.left = bx * BLOCK_WIDTH + floor_half(v.x);
  r.top = by * BLOCK_HEIGHT + floor_half(v.y);
  r.right = r.left + 19;
  r.bottom = r.top + rows - 1;
  return r;
}

static struct region chroma_region(int bx, int by, struct vector v, int rows) {
  struct region r = luma_region(bx, by, v, rows);
  r.right = r.left + 21;
  return r;
}

static void list_init(struct line_list *list) {
  list->capacity = 1 << 20;
  list->line = malloc(sizeof(unsigned short) * list->capacity);
  list->offset = malloc(sizeof(int) * (BLOCK_COUNT + 1));
  if (!list->line || !list->offset) fail("out of memory");
  list->used = 0;
}

static void list_free(struct line_list *list) {
  free(list->line);
  free(list->offset);
}

static void list_push(struct line_list *list, int line) {
  if (list->used == list->capacity) {
    list->capacity *= 2;
    list->line = realloc(list->line, sizeof(unsigned short) * list->capacity);
    if (!list->line) fail("out of memory");
  }
  list->line[list->used++] = (unsigned short)line;
}

static int stamp[LINE_COUNT];
static int stamp_value;

static void add_region(struct line_list *list, struct region r, struct region *extent) {
  r.left = clamp(r.left, 0, FRAME_WIDTH - 1);
  r.right = clamp(r.right, 0, FRAME_WIDTH - 1);
  r.top = clamp(r.top, 0, FRAME_HEIGHT - 1);
  r.bottom = clamp(r.bottom, 0, FRAME_HEIGHT - 1);
  for (int hr = r.top / LINE_HEIGHT; hr <= r.bottom / LINE_HEIGHT; hr++) {
    for (int tc = r.left / LINE_WIDTH; tc <= r.right / LINE_WIDTH; tc++) {
      int line = hr * TILE_COLUMNS + tc;
      if (stamp[line] == stamp_value) continue;
      stamp[line] = stamp_value;
      list_push(list, line);
    }
  }
  if (r.left < extent->left) extent->left = r.left;
  if (r.top < extent->top) extent->top = r.top;
  if (r.right > extent->right) extent->right = r.right;
  if (r.bottom > extent->bottom) extent->bottom = r.bottom;
}

static const struct vector integer_step[5] = {{0, 0}, {2, 0}, {-2, 0}, {0, 2}, {0, -2}};

static int in_range(struct vector v) {
  return v.x >= -RANGE_X && v.x <= RANGE_X && v.y >= -RANGE_Y && v.y <= RANGE_Y;
}

static int gather_candidates(const struct scene *scene, const struct peaks *peaks, int bx, int by,
                             struct vector *candidate) {
  struct vector raw[MAX_CANDIDATES];
  int raw_count = 0;
  int wx = clamp(bx * BLOCK_WIDTH / WINDOW_SIZE, 0, WINDOW_COLUMNS - 1);
  int wy = clamp(by * BLOCK_HEIGHT / WINDOW_SIZE, 0, WINDOW_ROWS - 1);
  const struct peaks *own = &peaks[wy * WINDOW_COLUMNS + wx];

  for (int i = 0; i < own->count; i++) raw[raw_count++] = own->vector[i];
  raw[raw_count++] = block_motion(scene, 1, bx, by, NULL);

  int cx = bx * BLOCK_WIDTH + BLOCK_WIDTH / 2 - wx * WINDOW_SIZE;
  int cy = by * BLOCK_HEIGHT + BLOCK_HEIGHT / 2 - wy * WINDOW_SIZE;
  int nx = cx < WINDOW_SIZE / 2 ? wx - 1 : wx + 1;
  int ny = cy < WINDOW_SIZE / 2 ? wy - 1 : wy + 1;
  if (nx < 0 || nx >= WINDOW_COLUMNS) nx = cx < WINDOW_SIZE / 2 ? wx + 1 : wx - 1;
  if (ny < 0 || ny >= WINDOW_ROWS) ny = cy < WINDOW_SIZE / 2 ? wy + 1 : wy - 1;
  if (peaks[wy * WINDOW_COLUMNS + nx].count) raw[raw_count++] = peaks[wy * WINDOW_COLUMNS + nx].vector[0];
  if (peaks[ny * WINDOW_COLUMNS + wx].count) raw[raw_count++] = peaks[ny * WINDOW_COLUMNS + wx].vector[0];
  raw[raw_count].x = 0;
  raw[raw_count].y = 0;
  raw_count++;

  /* merge duplicates and candidates within a pixel of a better one */
  int count = 0;
  for (int i = 0; i < raw_count; i++) {
    struct vector v = clamp_vector(raw[i]);
    int keep = 1;
    for (int k = 0; k < count && keep; k++)
      if (abs(candidate[k].x - v.x) <= 2 && abs(candidate[k].y - v.y) <= 2) keep = 0;
    if (keep) candidate[count++] = v;
  }
  return count;
}

static struct vector pick_final(const struct vector *candidate, int count, struct vector truth) {
  struct vector best = candidate[0];
  int best_cost = 1 << 30;
  for (int c = 0; c < count; c++) {
    for (int s = 0; s < 5; s++) {
      for (int hy = -1; hy <= 1; hy++) {
        for (int hx = -1; hx <= 1; hx++) {
          struct vector u = {candidate[c].x + integer_step[s].x + hx, candidate[c].y + integer_step[s].y + hy};
          if (!in_range(u)) continue;
          int cost = abs(u.x - truth.x) + abs(u.y - truth.y);
          if (cost < best_cost) {
            best_cost = cost;
            best = u;
          }
        }
      }
    }
  }
  return best;
}

static void build_footprints(const struct scene *scene, struct footprints *fp) {
  static struct vector final_vector[BLOCK_COUNT];
  static struct region extent[PLANES][BLOCK_COUNT];
  struct peaks peaks[WINDOW_COLUMNS * WINDOW_ROWS];

  for (int wy = 0; wy < WINDOW_ROWS; wy++)
    for (int wx = 0; wx < WINDOW_COLUMNS; wx++) window_peaks(scene, wx, wy, &peaks[wy * WINDOW_COLUMNS + wx]);

  for (int p = 0; p < PLANES; p++) list_init(&fp->lines[p]);
  fp->final_outside = 0;

  for (int by = 0; by < BLOCK_ROWS; by++) {
    for (int bx = 0; bx < BLOCK_COLUMNS; bx++) {
      int n = by * BLOCK_COLUMNS + bx;
      struct vector candidate[MAX_CANDIDATES];
      int count = gather_candidates(scene, peaks, bx, by, candidate);
      int mixed;
      struct vector truth = clamp_vector(block_motion(scene, 0, bx, by, &mixed));
      struct vector final = pick_final(candidate, count, truth);
      int fallback = (mixed || abs(final.x - truth.x) + abs(final.y - truth.y) > 2) && (final.x || final.y);
      final_vector[n] = final;

      for (int p = 0; p < PLANES; p++) {
        extent[p][n].left = FRAME_WIDTH;
        extent[p][n].top = FRAME_HEIGHT;
        extent[p][n].right = -1;
        extent[p][n].bottom = -1;
        fp->lines[p].offset[n] = fp->lines[p].used;
      }

      /* luma at prefetch: every refinement of every candidate, the zero region and the top seam */
      stamp_value++;
      for (int c = 0; c < count; c++) {
        for (int s = 0; s < 5; s++) {
          for (int hy = -1; hy <= 1; hy++) {
            for (int hx = -1; hx <= 1; hx++) {
              struct vector u = {candidate[c].x + integer_step[s].x + hx, candidate[c].y + integer_step[s].y + hy};
              if (!in_range(u)) continue;
              add_region(&fp->lines[LUMA], luma_region(bx, by, u, 10), &extent[LUMA][n]);
            }
          }
        }
      }
      struct vector zero = {0, 0};
      add_region(&fp->lines[LUMA], luma_region(bx, by, zero, 10), &extent[LUMA][n]);
      if (by > 0) add_region(&fp->lines[LUMA], luma_region(bx, by, final_vector[n - BLOCK_COLUMNS], 5), &extent[LUMA][n]);

      /* the final vector must fall inside what was pinned */
      {
        struct region r = luma_region(bx, by, final, 10);
        for (int hr = clamp(r.top, 0, FRAME_HEIGHT - 1) / LINE_HEIGHT; hr <= clamp(r.bottom, 0, FRAME_HEIGHT - 1) / LINE_HEIGHT; hr++)
          for (int tc = clamp(r.left, 0, FRAME_WIDTH - 1) / LINE_WIDTH; tc <= clamp(r.right, 0, FRAME_WIDTH - 1) / LINE_WIDTH; tc++)
            if (stamp[hr * TILE_COLUMNS + tc] != stamp_value) fp->final_outside++;
      }

      /* chroma at decision, in block order: top seam, final vector, zero vector of fallback blocks */
      stamp_value++;
      if (by > 0) add_region(&fp->lines[CHROMA], chroma_region(bx, by, final_vector[n - BLOCK_COLUMNS], 5), &extent[CHROMA][n]);
      add_region(&fp->lines[CHROMA], chroma_region(bx, by, final, 10), &extent[CHROMA][n]);
      if (fallback) add_region(&fp->lines[CHROMA], chroma_region(bx, by, zero, 10), &extent[CHROMA][n]);
    }
  }
  for (int p = 0; p < PLANES; p++) fp->lines[p].offset[BLOCK_COUNT] = fp->lines[p].used;

  /* reach of each block row, and of the rest of a row, per plane */
  for (int p = 0; p < PLANES; p++) {
    for (int by = 0; by < BLOCK_ROWS; by++) {
      struct bounds *b = &fp->row_bounds[p][by];
      b->top = FRAME_HEIGHT;
      b->bottom = -1;
      int left = FRAME_WIDTH;
      int top = FRAME_HEIGHT;
      for (int bx = BLOCK_COLUMNS - 1; bx >= 0; bx--) {
        struct region *e = &extent[p][by * BLOCK_COLUMNS + bx];
        fp->future_left[p][by * BLOCK_COLUMNS + bx] = left;
        fp->future_top[p][by * BLOCK_COLUMNS + bx] = top;
        if (e->right < 0) continue;
        if (e->left < left) left = e->left;
        if (e->top < top) top = e->top;
        if (e->top < b->top) b->top = e->top;
        if (e->bottom > b->bottom) b->bottom = e->bottom;
      }
    }
  }
}

static void free_footprints(struct footprints *fp) {
  for (int p = 0; p < PLANES; p++) list_free(&fp->lines[p]);
}

/* cache */

static void group_init(struct group *g, int plane, int lines, int ways) {
  g->ways = ways;
  g->sets = lines / ways;
  g->classes = plane == LUMA ? 4 : 2;
  g->row_shift = plane == LUMA ? 1 : 0;
  if (g->sets < g->classes || g->sets % g->classes != 0) fail("set count must be a multiple of the line classes");
  g->slot = malloc(sizeof(struct slot) * g->sets * g->ways);
  if (!g->slot) fail("out of memory");
  for (int i = 0; i < g->sets * g->ways; i++) {
    g->slot[i].tag = -1;
    g->slot[i].pin = -1;
    g->slot[i].age = -1;
    g->slot[i].pending_until = -1;
  }
  g->beats = 0;
  g->misses = 0;
  g->whole_tiles = 0;
  g->lines_fetched = 0;
  g->stalls = 0;
}

/* the class bits select the data banks a line occupies, the rest is skewed by row */
static int set_of(const struct group *g, int line) {
  int hr = line / TILE_COLUMNS;
  int tc = line % TILE_COLUMNS;
  int per_class = g->sets / g->classes;
  int class = g->classes == 4 ? (hr & 1) * 2 + (tc & 1) : tc & 1;
  return class * per_class + ((tc >> 1) + SET_SKEW * (hr >> g->row_shift)) % per_class;
}

struct schedule {
  int prefetched;
  int decided;
  int oldest;
};

struct cache {
  struct group group[PLANES];
  const struct footprints *fp;
  struct schedule schedule;
};

static void lookup_block(struct cache *cache, int plane, const struct line_list *list, int block);

static void retire_or_decide(struct cache *cache, int requester) {
  struct schedule *s = &cache->schedule;
  if (s->oldest < s->decided && s->oldest < requester) {
    s->oldest++;
  } else if (s->decided < s->prefetched && s->decided < requester) {
    int d = s->decided++;
    lookup_block(cache, CHROMA, &cache->fp->lines[CHROMA], d);
  } else {
    fprintf(stderr, "tsh_cache_trace: block %d cannot allocate with every older block retired\n", requester);
    exit(1);
  }
}

static int victim_policy = POLICY_DISTANCE;
static int tile_policy = TILE_SAME_BLOCK;
static int member[PLANES][LINE_COUNT];

/* larger keys are evicted first, and a dead line beats any line still in reach */
static int victim_key(const struct cache *cache, int plane, const struct slot *slot, int block) {
  const struct footprints *fp = cache->fp;
  int hr = slot->tag / TILE_COLUMNS;
  int tc = slot->tag % TILE_COLUMNS;
  int top = hr * LINE_HEIGHT;
  int bottom = top + LINE_HEIGHT - 1;
  int right = tc * LINE_WIDTH + LINE_WIDTH - 1;
  int by = block / BLOCK_COLUMNS;
  int bx = block % BLOCK_COLUMNS;
  const struct bounds *current = &fp->row_bounds[plane][by];
  struct bounds next = {FRAME_HEIGHT, -1};
  if (by + 1 < BLOCK_ROWS) next = fp->row_bounds[plane][by + 1];
  int current_reach = right >= fp->future_left[plane][block] && bottom >= fp->future_top[plane][block] &&
                      top <= current->bottom;
  int next_reach = bottom >= next.top && top <= next.bottom;
  int below = top > next.bottom;

  if (victim_policy == POLICY_AGE) {
    int passed = right < fp->future_left[plane][block];
    if (bottom < fp->future_top[plane][block] && bottom < next.top) return 3 * KEY_RANGE - slot->age;
    if (passed && bottom < next.top) return 2 * KEY_RANGE - slot->age;
    return KEY_RANGE - slot->age;
  }
  if (!current_reach && !next_reach && !below) return 4 * KEY_RANGE - slot->age;
  if (current_reach) return tc - bx;
  if (next_reach) return TILE_COLUMNS + tc;
  return 2 * TILE_COLUMNS + tc;
}

static int find_victim(struct cache *cache, int plane, int set, int block) {
  struct group *g = &cache->group[plane];
  int best = -1;
  int best_key = 0;
  for (int w = 0; w < g->ways; w++) {
    struct slot *slot = &g->slot[set * g->ways + w];
    if (slot->tag < 0) return set * g->ways + w;
    if (slot->pin >= cache->schedule.oldest) continue;
    if (slot->pending_until > cache->schedule.prefetched) continue;
    int key = victim_key(cache, plane, slot, block);
    if (best < 0 || key > best_key) {
      best = set * g->ways + w;
      best_key = key;
    }
  }
  return best;
}

static int find_line(const struct group *g, int set, int line) {
  for (int w = 0; w < g->ways; w++)
    if (g->slot[set * g->ways + w].tag == line) return set * g->ways + w;
  return -1;
}

static void lookup_line(struct cache *cache, int plane, int line, int block) {
  struct group *g = &cache->group[plane];
  int set = set_of(g, line);
  int hit = find_line(g, set, line);
  if (hit >= 0) {
    if (g->slot[hit].pin < block) g->slot[hit].pin = block;
    if (g->slot[hit].age < block) g->slot[hit].age = block;
    return;
  }

  int victim;
  while ((victim = find_victim(cache, plane, set, block)) < 0) {
    g->stalls++;
    retire_or_decide(cache, block);
    hit = find_line(g, set, line);
    if (hit >= 0) {
      if (g->slot[hit].pin < block) g->slot[hit].pin = block;
      if (g->slot[hit].age < block) g->slot[hit].age = block;
      return;
    }
  }
  g->slot[victim].tag = line;
  g->slot[victim].pin = block;
  g->slot[victim].age = block;
  g->slot[victim].pending_until = -1;
  g->beats += LINE_BEATS;
  g->misses++;
  g->lines_fetched++;

  /* whole tile when the other half misses as well */
  int by = block / BLOCK_COLUMNS;
  int other = (line / TILE_COLUMNS ^ 1) * TILE_COLUMNS + line % TILE_COLUMNS;
  if (other / TILE_COLUMNS >= HALF_ROWS) return;
  if (tile_policy == TILE_SAME_BLOCK) {
    if (member[plane][other] != block + 1) return;
  } else {
    if (by + 1 >= BLOCK_ROWS) return;
    int other_top = other / TILE_COLUMNS * LINE_HEIGHT;
    const struct bounds *next = &cache->fp->row_bounds[plane][by + 1];
    if (other_top + LINE_HEIGHT - 1 < next->top || other_top > next->bottom) return;
  }
  int other_set = set_of(g, other);
  if (find_line(g, other_set, other) >= 0) return;
  int companion = find_victim(cache, plane, other_set, block);
  if (companion < 0) return;
  g->slot[companion].tag = other;
  g->slot[companion].pin = tile_policy == TILE_SAME_BLOCK ? block : -1;
  g->slot[companion].age = block;
  g->slot[companion].pending_until = cache->schedule.prefetched + COMPANION_LATENCY;
  g->beats += LINE_BEATS;
  g->lines_fetched++;
  g->whole_tiles += 2;
}

static void lookup_block(struct cache *cache, int plane, const struct line_list *list, int block) {
  int first = list->offset[block];
  int last = list->offset[block + 1];
  for (int i = first; i < last; i++) member[plane][list->line[i]] = block + 1;
  for (int i = first; i < last; i++) lookup_line(cache, plane, list->line[i], block);
}

static struct result simulate(const struct footprints *fp, const struct config *cfg) {
  struct cache cache;
  struct result r;
  cache.fp = fp;
  group_init(&cache.group[LUMA], LUMA, cfg->luma_lines, cfg->luma_ways);
  group_init(&cache.group[CHROMA], CHROMA, cfg->chroma_lines, cfg->chroma_ways);
  struct schedule *s = &cache.schedule;
  victim_policy = cfg->victim_policy;
  tile_policy = cfg->tile_policy;
  s->prefetched = 0;
  s->decided = 0;
  s->oldest = 0;

  for (int n = 0; n < BLOCK_COUNT; n++) {
    while (s->decided < n - cfg->prefetch_blocks + 1) {
      int d = s->decided++;
      lookup_block(&cache, CHROMA, &fp->lines[CHROMA], d);
    }
    while (s->oldest < s->decided - MC_LAG) s->oldest++;
    s->prefetched = n;
    lookup_block(&cache, LUMA, &fp->lines[LUMA], n);
    s->prefetched = n + 1;
  }
  while (s->decided < BLOCK_COUNT) {
    int d = s->decided++;
    lookup_block(&cache, CHROMA, &fp->lines[CHROMA], d);
  }

  long luma = cache.group[LUMA].beats;
  long chroma = cache.group[CHROMA].beats;
  long misses = cache.group[LUMA].lines_fetched + cache.group[CHROMA].lines_fetched;
  long tiles = cache.group[LUMA].whole_tiles + cache.group[CHROMA].whole_tiles;
  r.luma_ratio = luma * BEAT_BYTES / FRAME_BYTES;
  r.chroma_ratio = chroma * BEAT_BYTES / FRAME_BYTES;
  r.ratio = r.luma_ratio + r.chroma_ratio;
  r.whole_tile_share = misses ? (double)tiles / misses : 0.0;
  r.reads_in_flight = (double)(cache.group[LUMA].misses + cache.group[CHROMA].misses) * READ_LATENCY /
                      (BLOCK_COUNT * BLOCK_CLOCKS);
  r.stalls = cache.group[LUMA].stalls + cache.group[CHROMA].stalls;
  free(cache.group[LUMA].slot);
  free(cache.group[CHROMA].slot);
  return r;
}

/* sequences */

static int scene_count;
static struct scene scenes[32];
static struct footprints footprint[32];

static void add_pan(int x, int y) {
  struct scene *s = &scenes[scene_count++];
  static char names[32][32];
  snprintf(names[scene_count - 1], sizeof names[0], "pan (%+d, %+d)", x, y);
  memset(s, 0, sizeof *s);
  s->name = names[scene_count - 1];
  s->background.x = 2 * x;
  s->background.y = 2 * y;
}

static void add_objects(void) {
  static const struct object objects[] = {
      {300, 200, 256, 160, {-32, 12}},
      {1200, 500, 128, 128, {48, -20}},
      {700, 780, 400, 96, {-80, 0}},
      {1600, 150, 96, 64, {24, 40}},
      {100, 640, 200, 300, {0, -40}},
      {1500, 860, 240, 120, {-16, -24}}};
  struct scene *s = &scenes[scene_count++];
  memset(s, 0, sizeof *s);
  s->name = "objects on a (+4, +2) pan";
  s->multi_object = 1;
  s->background.x = 8;
  s->background.y = 4;
  s->object_count = (int)(sizeof objects / sizeof objects[0]);
  memcpy(s->object, objects, sizeof objects);
}

static void build_scenes(void) {
  add_pan(0, 0);
  add_pan(8, 4);
  add_pan(8, 5);
  add_pan(8, 6);
  add_pan(8, 7);
  add_pan(-8, -4);
  add_pan(16, 0);
  add_pan(0, 12);
  add_pan(-24, 10);
  add_pan(40, -20);
  add_objects();
}

/* configurations */

static void print_header(void) {
  printf("%-26s %4s %5s %6s %3s %3s %3s %-8s %-6s %7s %6s %6s %5s %6s %5s  %s\n", "sequence", "data", "luma", "chroma",
         "lw", "cw", "pf", "victim", "tile", "total", "luma", "chroma", "tile", "reads", "stall", "target");
}

static int report(const struct scene *scene, const struct footprints *fp, const struct config *cfg, int check) {
  struct result r = simulate(fp, cfg);
  double target = scene->multi_object ? 2.5 : 1.35;
  printf("%-26s %4d %5d %6d %3d %3d %3d %-8s %-6s %7.3f %6.3f %6.3f %5.2f %6.1f %5ld  %s\n", scene->name,
         cfg->data_kb, cfg->luma_lines, cfg->chroma_lines, cfg->luma_ways, cfg->chroma_ways, cfg->prefetch_blocks,
         cfg->victim_policy == POLICY_AGE ? "age" : "distance", cfg->tile_policy == TILE_NEXT_ROW ? "next" : "block",
         r.ratio, r.luma_ratio, r.chroma_ratio, r.whole_tile_share, r.reads_in_flight, r.stalls,
         !check ? "" : r.ratio <= target ? "met" : "MISSED");
  return check && r.ratio > target;
}

/* most lines one footprint can place in a set, counting every luma line in
   vector range and the three chroma regions (seam, final, zero) anywhere in range */
static void footprint_bounds(const struct config *cfg, int *bound) {
  struct group g[PLANES];
  static int count[4096];
  group_init(&g[LUMA], LUMA, cfg->luma_lines, cfg->luma_ways);
  group_init(&g[CHROMA], CHROMA, cfg->chroma_lines, cfg->chroma_ways);
  bound[LUMA] = 0;
  bound[CHROMA] = 0;
  for (int by = 0; by < BLOCK_ROWS; by++) {
    for (int bx = 0; bx < BLOCK_COLUMNS; bx++) {
      struct region box = {bx * BLOCK_WIDTH - RANGE_X / 2, by * BLOCK_HEIGHT - RANGE_Y / 2,
                           bx * BLOCK_WIDTH + RANGE_X / 2 + 19, by * BLOCK_HEIGHT + RANGE_Y / 2 + 9};
      memset(count, 0, sizeof(int) * g[LUMA].sets);
      for (int hr = clamp(box.top, 0, FRAME_HEIGHT - 1) / LINE_HEIGHT; hr <= clamp(box.bottom, 0, FRAME_HEIGHT - 1) / LINE_HEIGHT; hr++)
        for (int tc = clamp(box.left, 0, FRAME_WIDTH - 1) / LINE_WIDTH; tc <= clamp(box.right, 0, FRAME_WIDTH - 1) / LINE_WIDTH; tc++) {
          int c = ++count[set_of(&g[LUMA], hr * TILE_COLUMNS + tc)];
          if (c > bound[LUMA]) bound[LUMA] = c;
        }
    }
  }
  for (int rows = 5, region = 0; region < 3; region++, rows = 10) {
    int most = 0;
    for (int y = 0; y < 4 * g[CHROMA].sets; y++) {
      for (int x = 0; x < 16 * g[CHROMA].sets; x += 2) {
        memset(count, 0, sizeof(int) * g[CHROMA].sets);
        for (int hr = y / LINE_HEIGHT; hr <= (y + rows - 1) / LINE_HEIGHT; hr++)
          for (int tc = x / LINE_WIDTH; tc <= (x + 21) / LINE_WIDTH; tc++) {
            int c = ++count[set_of(&g[CHROMA], hr * TILE_COLUMNS + tc)];
            if (c > most) most = c;
          }
      }
    }
    bound[CHROMA] += most;
  }
  free(g[LUMA].slot);
  free(g[CHROMA].slot);
}

static int print_bounds(const struct config *cfg) {
  int bound[PLANES];
  footprint_bounds(cfg, bound);
  printf("%3d KiB of lines: luma %4d lines, %3d sets x %2d ways, bound %2d; chroma %3d lines, %2d sets x %2d ways, bound %2d%s\n",
         cfg->data_kb, cfg->luma_lines, cfg->luma_lines / cfg->luma_ways, cfg->luma_ways, bound[LUMA],
         cfg->chroma_lines, cfg->chroma_lines / cfg->chroma_ways, cfg->chroma_ways, bound[CHROMA],
         bound[LUMA] > cfg->luma_ways || bound[CHROMA] > cfg->chroma_ways ? "  ASSOCIATIVITY TOO LOW" : "");
  return bound[LUMA] > cfg->luma_ways || bound[CHROMA] > cfg->chroma_ways;
}

static struct config sized(int luma_lines, int luma_ways, int chroma_lines, int chroma_ways, int prefetch_blocks) {
  struct config c;
  c.data_kb = (luma_lines + chroma_lines) * 768 / 8192;
  c.luma_lines = luma_lines;
  c.luma_ways = luma_ways;
  c.chroma_lines = chroma_lines;
  c.chroma_ways = chroma_ways;
  c.prefetch_blocks = prefetch_blocks;
  c.victim_policy = POLICY_DISTANCE;
  c.tile_policy = TILE_SAME_BLOCK;
  return c;
}

/* luma 8 lines per KiB at 16 ways, chroma 2 lines per KiB at 8 ways, or at 16 ways below 16 sets */
static struct config size_rule(int cache_kb) {
  int chroma_lines = 2 * cache_kb;
  return sized(8 * cache_kb, 16, chroma_lines, chroma_lines >= 128 ? 8 : 16, DEFAULT_PREFETCH_BLOCKS);
}

static void run_table(const char *title, const struct config *configs, int config_count, const int *picks,
                      int pick_count) {
  printf("\n%s\n", title);
  print_header();
  for (int c = 0; c < config_count; c++)
    for (int p = 0; p < pick_count; p++) report(&scenes[picks[p]], &footprint[picks[p]], &configs[c], 0);
}

int main(int argc, char **argv) {
  int sweep = argc > 1 && strcmp(argv[1], "--sweep") == 0;
  int missed = 0;
  const struct config defaults = size_rule(64);
  static const int picks[] = {0, 1, 3, 4, 10};
  const int pick_count = (int)(sizeof picks / sizeof picks[0]);

  build_scenes();
  for (int i = 0; i < scene_count; i++) {
    build_footprints(&scenes[i], &footprint[i]);
    if (footprint[i].final_outside) fail("a final vector reads outside its footprint");
  }

  printf("default build\n");
  print_header();
  for (int i = 0; i < scene_count; i++) missed += report(&scenes[i], &footprint[i], &defaults, 1);
  if (print_bounds(&defaults)) fail("associativity below the footprint bound");

  if (sweep) {
    struct config rules[4];
    for (int v = 0; v < 2; v++) {
      for (int t = 0; t < 2; t++) {
        rules[v * 2 + t] = defaults;
        rules[v * 2 + t].victim_policy = v ? POLICY_AGE : POLICY_DISTANCE;
        rules[v * 2 + t].tile_policy = t ? TILE_NEXT_ROW : TILE_SAME_BLOCK;
      }
    }
    run_table("replacement rules", rules, 4, picks, pick_count);

    const struct config sizes[] = {size_rule(16), size_rule(32), size_rule(64), size_rule(128)};
    run_table("cache size", sizes, 4, picks, pick_count);
    printf("\nassociativity bound\n");
    for (int k = 0; k < 4; k++) print_bounds(&sizes[k]);

    const struct config splits[] = {sized(448, 16, 224, 8, 5), sized(512, 16, 160, 10, 5), sized(576, 16, 96, 8, 5)};
    run_table("luma and chroma split near 64 KiB", splits, 3, picks, pick_count);

    const struct config ways[] = {sized(512, 4, 128, 8, 5), sized(512, 8, 128, 8, 5), sized(512, 16, 128, 4, 5),
                                  sized(512, 16, 128, 16, 5)};
    run_table("associativity", ways, 4, picks, pick_count);

    const struct config depths[] = {sized(512, 16, 128, 8, 3), sized(512, 16, 128, 8, 8)};
    run_table("prefetch depth", depths, 2, picks, pick_count);
  }

  for (int i = 0; i < scene_count; i++) free_footprints(&footprint[i]);
  printf("\n%d of %d sequences missed their target in the default build\n", missed, scene_count);
  return 0;
}
