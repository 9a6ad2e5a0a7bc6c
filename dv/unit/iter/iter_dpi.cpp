// DPI-C shim between the solver chain testbench and the reference model

#include <cstdint>
#include <cstdlib>
#include <random>
#include <vector>

#include "rtm_model.h"

namespace {

// Hold the input planes and the model's result after each count
struct IterCase {
  int width = 0;
  int height = 0;
  rtm::Plane32 du;
  rtm::Plane64 g;
  std::vector<rtm::Plane32> expect;  // index k: k iterations
  uint64_t change_sum = 0;
  int window_x0 = 0;  // a stripe's read window, the whole level by default
  int window_w = 0;
};

IterCase the_case;

constexpr uint32_t kAlpha2 = 1600;

uint64_t pack_record(int ix, int iy, int it, uint16_t r) {
  return uint64_t(uint16_t(ix)) | (uint64_t(uint16_t(iy)) << 16) | (uint64_t(uint16_t(it)) << 32) |
         (uint64_t(r) << 48);
}

// Map an index inside the read window to the level plane
size_t level_index(int index) {
  const int w = the_case.window_w;
  return size_t(index / w) * size_t(the_case.width) + size_t(the_case.window_x0 + index % w);
}

// Add |du' - du_c| + |dv' - dv_c| of the last iteration over columns lo to hi
uint64_t column_change(int lo, int hi) {
  const IterCase& c = the_case;
  const size_t last = c.expect.size() - 1;
  if (last == 0) return 0;
  uint64_t sum = 0;
  for (int y = 0; y < c.height; y++) {
    for (int x = lo; x <= hi; x++) {
      const size_t i = size_t(y) * c.width + x;
      const uint32_t now = c.expect[last][i];
      const uint32_t before = c.expect[last - 1][i];
      sum += uint64_t(std::abs(int(int16_t(now)) - int(int16_t(before))));
      sum += uint64_t(std::abs(int(int16_t(now >> 16)) - int(int16_t(before >> 16))));
    }
  }
  return sum;
}

int uniform(std::mt19937& rng, int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

// Pick one du word
uint32_t make_du(std::mt19937& rng, int du_mode) {
  switch (du_mode) {
    case 0:
      return 0;
    case 1:
      return uint32_t(uint16_t(uniform(rng, -4096, 4096))) |
             (uint32_t(uint16_t(uniform(rng, -4096, 4096))) << 16);
    case 3:
      return uint32_t(uint16_t(uniform(rng, -64, 64))) | (uint32_t(uint16_t(uniform(rng, -64, 64))) << 16);
    default: {
      // Full range, with the extremes drawn often
      auto pick = [&]() {
        const int choice = uniform(rng, 0, 7);
        if (choice == 0) return -32768;
        if (choice == 1) return 32767;
        return uniform(rng, -32768, 32767);
      };
      return uint32_t(uint16_t(pick())) | (uint32_t(uint16_t(pick())) << 16);
    }
  }
}

// Pick one gradient record for pixel (x, y)
uint64_t make_g(std::mt19937& rng, int g_mode, int x, int y) {
  switch (g_mode) {
    case 0: {
      const int ix = uniform(rng, -1024, 1024);
      const int iy = uniform(rng, -1024, 1024);
      const int it = uniform(rng, -2048, 2048);
      return pack_record(ix, iy, it, rtm::recip(kAlpha2, ix, iy));
    }
    case 1: {
      // Flat blocks carry no gradient, so R is 1/alpha^2 alone
      const bool flat = ((x / 5) + (y / 3)) % 3 == 0;
      if (flat) return pack_record(0, 0, 0, rtm::recip(kAlpha2, 0, 0));
      const int ix = uniform(rng, -2048, 2048);
      const int iy = uniform(rng, -2048, 2048);
      const int it = uniform(rng, -4096, 4096);
      return pack_record(ix, iy, it, rtm::recip(kAlpha2, ix, iy));
    }
    case 2: {
      // Steep gradients with a large R drive t and du' into saturation
      auto steep = [&]() {
        const int choice = uniform(rng, 0, 3);
        if (choice == 0) return -32768;
        if (choice == 1) return 32767;
        return uniform(rng, -32768, 32767);
      };
      const int ix = steep();
      const int iy = steep();
      const int it = steep();
      const uint16_t r = uint16_t((uniform(rng, 0, 6) << 11) | uniform(rng, 0, 2047));
      return pack_record(ix, iy, it, r);
    }
    case 3:
      return (uint64_t(rng()) << 32) | uint64_t(rng());
    default: {
      // A small S over every exponent, most often near the switch from left
      // to right shift, keeps t off its limits so each shift's rounding shows
      const int ix = uniform(rng, -16384, 16384);
      const int iy = uniform(rng, -16384, 16384);
      const int it = uniform(rng, -256, 256);
      const int e = uniform(rng, 0, 1) ? uniform(rng, 0, 31) : uniform(rng, 2, 8);
      const uint16_t r = uint16_t((e << 11) | uniform(rng, 0, 2047));
      return pack_record(ix, iy, it, r);
    }
  }
}

}  // namespace

extern "C" {

// Build a case and run the model for 0 to iterations iterations
int iter_case_setup(int width, int height, int du_mode, int g_mode, unsigned int seed, int iterations) {
  std::mt19937 rng(seed);
  IterCase c;
  c.width = width;
  c.height = height;
  const size_t pixels = size_t(width) * height;
  c.du.resize(pixels);
  c.g.resize(pixels);
  for (int y = 0; y < height; y++) {
    for (int x = 0; x < width; x++) {
      const size_t i = size_t(y) * width + x;
      c.du[i] = make_du(rng, du_mode);
      c.g[i] = make_g(rng, g_mode, x, y);
    }
  }

  // Run the model once per iteration count
  c.expect.push_back(c.du);
  for (int k = 1; k <= iterations; k++) {
    uint64_t sum = 0;
    c.expect.push_back(rtm::jacobi(c.du, c.g, width, height, k, &sum));
    if (k == iterations) c.change_sum = sum;
  }
  c.window_w = width;
  the_case = std::move(c);

  // The per-column sums must add up to the model's own change sum
  if (iterations > 0 && column_change(0, width - 1) != the_case.change_sum) return -1;
  return int(pixels);
}

// Select a stripe's read window, columns x0 to x0 + width - 1 of the level
void iter_window(int x0, int width) {
  the_case.window_x0 = x0;
  the_case.window_w = width;
}

unsigned int iter_du(int index) { return the_case.du.at(level_index(index)); }

unsigned long long iter_g(int index) { return the_case.g.at(level_index(index)); }

unsigned int iter_expect(int iterations, int index) {
  return the_case.expect.at(size_t(iterations)).at(level_index(index));
}

// Change sum of the last iteration over level columns lo to hi
unsigned long long iter_column_sum(int lo, int hi) { return column_change(lo, hi); }

unsigned long long iter_expect_sum() { return the_case.change_sum; }
}
