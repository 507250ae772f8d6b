#include <cstdint>
#include <cstring>

#include "svdpi.h"
#include "tsh_model_corr.h"
#include "verilated.h"

namespace {

const int kRing = 8;
const int kDecMax = 16 * 4095;
const int kCrossLimit = 1 << 17;

enum Kind { kRandom, kImpulse, kConstant, kFullScale, kLowLevel, kTextured };
enum Products { kCross, kRandomProducts, kExtremeProducts, kZeroProducts };

struct Window {
  uint16_t samples[TSH_FFT_PLANE];
  uint32_t normalized[TSH_FFT_PLANE];
  tsh_fft_point_t spectrum[TSH_FFT_PLANE];
  tsh_fft_point_t products[TSH_FFT_PLANE];
  tsh_fft_point_t plane[TSH_FFT_PLANE];
  int spectrum_exponent;
  int plane_exponent;
};

struct Scene {
  bool open;
  uint32_t seed;
  int shift_x;
  int shift_y;
  double sigma;
  double contrast;
};

Window ring[kRing];
Scene scene;
uint32_t previous[TSH_FFT_PLANE];
bool have_previous;
uint64_t state = 1;

uint32_t next_random() {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return static_cast<uint32_t>(state >> 16);
}

int below(int limit) { return static_cast<int>(next_random() % static_cast<uint32_t>(limit)); }

int reverse5(int value) {
  int reversed = 0;
  for (int bit = 0; bit < 5; bit++) reversed |= ((value >> bit) & 1) << (4 - bit);
  return reversed;
}

// value noise over octaves of 64 down to 2 pixels, with a lattice hash per octave
double lattice(uint32_t seed, int octave, int x, int y) {
  uint32_t h = seed * 0x9E3779B1u ^ static_cast<uint32_t>(octave) * 0x85EBCA77u;
  h ^= static_cast<uint32_t>(x) * 0xC2B2AE3Du;
  h = (h ^ (h >> 15)) * 0x27D4EB2Fu;
  h ^= static_cast<uint32_t>(y) * 0x165667B1u;
  h = (h ^ (h >> 13)) * 0x85EBCA6Bu;
  h ^= h >> 16;
  return static_cast<double>(h & 0xFFFF) / 32768.0 - 1.0;
}

int floor_div(int value, int divisor) {
  return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

double texture(uint32_t seed, int x, int y) {
  double sum = 0.0;
  int octave = 0;
  for (int cell = 64; cell >= 2; cell /= 2, octave++) {
    int cx = floor_div(x, cell);
    int cy = floor_div(y, cell);
    double fx = static_cast<double>(x - cx * cell) / cell;
    double fy = static_cast<double>(y - cy * cell) / cell;
    double top = lattice(seed, octave, cx, cy) * (1.0 - fx) + lattice(seed, octave, cx + 1, cy) * fx;
    double bottom =
        lattice(seed, octave, cx, cy + 1) * (1.0 - fx) + lattice(seed, octave, cx + 1, cy + 1) * fx;
    sum += (top * (1.0 - fy) + bottom * fy) * cell;
  }
  return sum;
}

double gaussian() {
  double sum = 0.0;
  for (int i = 0; i < 12; i++) sum += static_cast<double>(next_random() & 0xFFFF) / 65536.0;
  return sum - 6.0;
}

void textured(uint16_t *samples, uint32_t seed, int shift_x, int shift_y, double sigma,
              double contrast) {
  for (int dy = 0; dy < TSH_FFT_SIZE; dy++) {
    for (int dx = 0; dx < TSH_FFT_SIZE; dx++) {
      int sum = 0;
      for (int j = 0; j < 4; j++) {
        for (int i = 0; i < 4; i++) {
          int x = 4 * dx + i - shift_x;
          int y = 4 * dy + j - shift_y;
          double value = 2048.0 + contrast * texture(seed, x, y) + sigma * gaussian();
          int code = static_cast<int>(value + 0.5);
          sum += code < 0 ? 0 : code > 4095 ? 4095 : code;
        }
      }
      samples[TSH_FFT_SIZE * dy + dx] = static_cast<uint16_t>(sum);
    }
  }
}

void make_samples(uint16_t *samples, int kind, int number) {
  switch (kind) {
    case kRandom:
      for (int i = 0; i < TSH_FFT_PLANE; i++) samples[i] = static_cast<uint16_t>(below(kDecMax + 1));
      break;
    case kImpulse: {
      static const int corners[] = {0, 31, 992, 1023, 33, 528};
      int position = number < 6 ? corners[number] : below(TSH_FFT_PLANE);
      std::memset(samples, 0, TSH_FFT_PLANE * sizeof(samples[0]));
      samples[position] = static_cast<uint16_t>(number % 2 ? kDecMax : 1 + below(kDecMax));
      break;
    }
    case kConstant: {
      int level = number == 0 ? 0 : number == 1 ? kDecMax : below(kDecMax + 1);
      for (int i = 0; i < TSH_FFT_PLANE; i++) samples[i] = static_cast<uint16_t>(level);
      break;
    }
    case kFullScale: {
      int style = number % 4;
      int period = 2 + below(15);
      for (int i = 0; i < TSH_FFT_PLANE; i++) {
        int x = i % TSH_FFT_SIZE;
        int y = i / TSH_FFT_SIZE;
        bool high = style == 0   ? (x + y) % 2 == 0
                    : style == 1 ? (next_random() & 1) != 0
                    : style == 2 ? x < period
                                 : (x / period + y / period) % 2 == 0;
        samples[i] = static_cast<uint16_t>(high ? kDecMax : 0);
      }
      break;
    }
    case kLowLevel: {
      int base = number % 2 ? below(kDecMax - 64) : 0;
      int spread = 2 + below(63);
      for (int i = 0; i < TSH_FFT_PLANE; i++) samples[i] = static_cast<uint16_t>(base + below(spread));
      break;
    }
    default:
      break;
  }
}

void make_products(Window *window, int products) {
  for (int i = 0; i < TSH_FFT_PLANE; i++) {
    tsh_fft_point_t *g = &window->products[i];
    switch (products) {
      case kCross:
        *g = have_previous ? tsh_corr_cross(window->normalized[i], previous[i], i % TSH_FFT_SIZE,
                                            i / TSH_FFT_SIZE)
                           : tsh_corr_cross(window->normalized[i], window->normalized[i],
                                            i % TSH_FFT_SIZE, i / TSH_FFT_SIZE);
        break;
      case kRandomProducts:
        g->re = below(2 * kCrossLimit) - kCrossLimit;
        g->im = below(2 * kCrossLimit) - kCrossLimit;
        break;
      case kExtremeProducts:
        g->re = next_random() & 1 ? kCrossLimit - 1 : -kCrossLimit;
        g->im = next_random() & 1 ? kCrossLimit - 1 : -kCrossLimit;
        break;
      default:
        g->re = 0;
        g->im = 0;
        break;
    }
  }
}

void run_model(Window *window, int products) {
  tsh_fft_point_t input[TSH_FFT_PLANE];
  tsh_fft_point_t rows[TSH_FFT_PLANE];
  tsh_fft_point_t columns[TSH_FFT_PLANE];
  int l0 = tsh_fft_window_input(window->samples, input);
  int l1;
  int l3;

  tsh_fft_pass(TSH_FFT_FORWARD_ROWS, 0, input, rows);
  l1 = tsh_fft_block_shift(rows);
  tsh_fft_pass(TSH_FFT_FORWARD_COLUMNS, l1, rows, window->spectrum);
  for (int i = 0; i < TSH_FFT_PLANE; i++) window->normalized[i] = tsh_corr_normalize(window->spectrum[i]);
  window->spectrum_exponent = 10 - l0 - l1;

  make_products(window, products);
  tsh_fft_pass(TSH_FFT_INVERSE_COLUMNS, 0, window->products, columns);
  l3 = tsh_fft_block_shift(columns);
  tsh_fft_pass(TSH_FFT_INVERSE_ROWS, l3, columns, window->plane);
  window->plane_exponent = 10 - l3;

  std::memcpy(previous, window->normalized, sizeof(previous));
  have_previous = true;
}

}  // namespace

extern "C" {

int tsh_fft_tb_error_count() { return Verilated::threadContextp()->errorCount(); }

void tsh_fft_tb_seed(int seed) {
  state = 0x9E3779B97F4A7C15ull ^ static_cast<uint64_t>(static_cast<uint32_t>(seed));
  for (int i = 0; i < 8; i++) next_random();
  have_previous = false;
  scene.open = false;
}

int tsh_fft_tb_random(int limit) { return limit > 0 ? below(limit) : 0; }

// textured windows come in pairs of one scene, the second moved by a shift in range
void tsh_fft_tb_make(int window, int kind, int products) {
  Window *slot = &ring[window % kRing];
  if (kind == kTextured && !scene.open) {
    scene.seed = next_random();
    scene.shift_x = below(97) - 48;
    scene.shift_y = below(49) - 24;
    scene.sigma = below(3) == 0 ? 0.0 : below(2) ? 8.0 : 32.0;
    scene.contrast = 2.0 + below(9);
    scene.open = true;
    textured(slot->samples, scene.seed, 0, 0, scene.sigma, scene.contrast);
  } else if (kind == kTextured) {
    scene.open = false;
    textured(slot->samples, scene.seed, scene.shift_x, scene.shift_y, scene.sigma, scene.contrast);
  } else {
    make_samples(slot->samples, kind, window);
  }
  run_model(slot, products);
}

int tsh_fft_tb_sample(int window, int index) { return ring[window % kRing].samples[index]; }

// products go in the order the spectrum leaves, n = 32u + v
void tsh_fft_tb_product(int window, int n, int *re, int *im) {
  const tsh_fft_point_t *g = &ring[window % kRing].products[TSH_FFT_SIZE * (n % 32) + n / 32];
  *re = g->re;
  *im = g->im;
}

void tsh_fft_tb_expected(int window, int plane, int n, int *index, int *re, int *im, int *exponent) {
  const Window *slot = &ring[window % kRing];
  if (!plane) {
    *index = TSH_FFT_SIZE * (n % 32) + n / 32;
    *re = slot->spectrum[*index].re;
    *im = slot->spectrum[*index].im;
    *exponent = slot->spectrum_exponent;
  } else {
    *index = TSH_FFT_SIZE * (n / 32) + reverse5(n % 32);
    *re = slot->plane[*index].re;
    *im = -slot->plane[*index].im;
    *exponent = slot->plane_exponent;
  }
}
}
