// Warp unit test stimulus and reference values

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <random>

#include "rtm_model.h"

namespace {

// Flow fields the testbench asks for
enum FlowKind {
  FLOW_ZERO = 0,
  FLOW_CONST = 1,
  FLOW_SMOOTH = 2,
  FLOW_RANDOM = 3,
};

struct WarpCase {
  int w = 0, h = 0, wc = 0, hc = 0;
  bool tri = false;
  bool coarsest = false;
  rtm::Plane32 coarse;
  rtm::Plane32 up;
  rtm::Plane16 i0, ip, im;
  rtm::Plane16 warped_p, warped_m;
  uint32_t clamped = 0;
};

WarpCase g_case;

uint16_t to16(int64_t value) {
  return uint16_t(std::min<int64_t>(32767, std::max<int64_t>(-32768, value)));
}

uint32_t flow_word(int64_t u, int64_t v) { return uint32_t(to16(u)) | (uint32_t(to16(v)) << 16); }

// Fill a frame with texture plus noise over the whole 16-bit range
rtm::Plane16 make_frame(std::mt19937& rng, int w, int h) {
  rtm::Plane16 frame(size_t(w) * h);
  std::uniform_int_distribution<int> noise(-2048, 2047);
  std::uniform_real_distribution<double> phase(0.0, 6.28);
  const double px = phase(rng), py = phase(rng);
  for (int y = 0; y < h; y++) {
    for (int x = 0; x < w; x++) {
      const double wave = 20000.0 * std::sin(0.21 * x + px) * std::cos(0.17 * y + py);
      const int64_t value = 32768 + int64_t(wave) + noise(rng) * 4;
      frame[size_t(y) * w + x] = uint16_t(std::min<int64_t>(65535, std::max<int64_t>(0, value)));
    }
  }
  return frame;
}

// Coarse flow F(l+1), components in Q9.6
rtm::Plane32 make_flow(std::mt19937& rng, int wc, int hc, int kind, int p0, int p1) {
  rtm::Plane32 flow(size_t(wc) * hc, 0);
  std::uniform_real_distribution<double> phase(0.0, 6.28);
  std::uniform_int_distribution<int> noise(-40, 40);
  std::uniform_int_distribution<uint32_t> any(0, 0xFFFFFFFFu);
  const double pu = phase(rng), pv = phase(rng);
  for (int y = 0; y < hc; y++) {
    for (int x = 0; x < wc; x++) {
      uint32_t word = 0;
      switch (kind) {
        case FLOW_CONST:
          word = flow_word(p0, p1);
          break;
        case FLOW_SMOOTH: {
          // p0 and p1 are the amplitudes of u and v
          const double u = p0 * std::sin(0.09 * x + 0.05 * y + pu);
          const double v = p1 * std::cos(0.07 * x - 0.08 * y + pv);
          word = flow_word(int64_t(std::lround(u)) + noise(rng), int64_t(std::lround(v)) + noise(rng));
          break;
        }
        case FLOW_RANDOM:
          word = any(rng);
          break;
        default:
          break;
      }
      flow[size_t(y) * wc + x] = word;
    }
  }
  return flow;
}

}  // namespace

extern "C" {

// Build one pass worth of inputs and the model's outputs
int warp_case_build(int w, int h, int tri, int coarsest, int kind, int p0, int p1, int seed) {
  std::mt19937 rng{static_cast<uint32_t>(seed)};
  WarpCase& c = g_case;
  c = WarpCase();
  c.w = w;
  c.h = h;
  c.wc = (w + 1) >> 1;
  c.hc = (h + 1) >> 1;
  c.tri = tri != 0;
  c.coarsest = coarsest != 0;
  c.coarse = make_flow(rng, c.wc, c.hc, kind, p0, p1);
  c.up = c.coarsest ? rtm::Plane32(size_t(w) * h, 0) : rtm::upsample(c.coarse, c.wc, c.hc, w, h);
  c.i0 = make_frame(rng, w, h);
  c.ip = make_frame(rng, w, h);
  c.im = make_frame(rng, w, h);
  uint32_t count_p = 0, count_m = 0;
  c.warped_p = rtm::warp(c.ip, c.up, w, h, false, &count_p);
  if (c.tri) {
    c.warped_m = rtm::warp(c.im, c.up, w, h, true, &count_m);
  } else {
    c.warped_m = rtm::Plane16(size_t(w) * h, 0);
  }
  c.clamped = count_p + count_m;
  return int(c.clamped);
}

// Coarse flow word, raster index over Wc x Hc
int warp_flow_word(int index) { return int(g_case.coarse.at(size_t(index))); }

// Input frame pixel: 0 unwarped, 1 warped at x + U, 2 warped at x - U
int warp_frame_pixel(int frame, int index) {
  const rtm::Plane16& plane = frame == 0 ? g_case.i0 : (frame == 1 ? g_case.ip : g_case.im);
  return int(plane.at(size_t(index)));
}

// Model upsampler output
int warp_expect_up(int index) { return int(g_case.up.at(size_t(index))); }

// Model warp outputs: 1 at x + U, 2 at x - U (zero in two-frame mode)
int warp_expect_sample(int frame, int index) {
  const rtm::Plane16& plane = frame == 1 ? g_case.warped_p : g_case.warped_m;
  return int(plane.at(size_t(index)));
}

int warp_expect_clamped() { return int(g_case.clamped); }
}
