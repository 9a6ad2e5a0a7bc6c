// Rotuma-OFA model self-test

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>

#include "rtm_model.h"

namespace {

int passed = 0;
int failed = 0;

void report(const std::string& name, bool ok, const std::string& detail = "") {
  if (ok) {
    passed++;
    std::printf("PASS %s%s%s\n", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
  } else {
    failed++;
    std::printf("FAIL %s%s%s\n", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
  }
  std::fflush(stdout);
}

int16_t lo(uint32_t word) { return int16_t(word & 0xFFFF); }
int16_t hi(uint32_t word) { return int16_t(word >> 16); }
uint32_t pack(int u, int v) { return uint32_t(uint16_t(u)) | (uint32_t(uint16_t(v)) << 16); }

// Build a gradient record from fields, with the reciprocal from the model
uint64_t record(int ix, int iy, int it, uint16_t r) {
  return uint64_t(uint16_t(ix)) | (uint64_t(uint16_t(iy)) << 16) | (uint64_t(uint16_t(it)) << 32) |
         (uint64_t(r) << 48);
}

double recip_value(uint16_t r) {
  const int m = r & 0x7FF;
  const int e = r >> 11;
  return (2048.0 + m) * std::ldexp(1.0, -(e + 11));
}

// Exhaustive mantissa step against exact integer rounding of 2^27 / x
void test_recip_of_x() {
  int bad = 0;
  uint32_t first = 0;
  for (uint32_t x = 32768; x < 65536; x++) {
    const uint64_t expect = ((uint64_t(1) << 28) + x) / (2 * uint64_t(x));
    if (rtm::recip_of_x(x) != expect) {
      if (!bad) first = x;
      bad++;
    }
  }
  report("recip_of_x over 32768 values", bad == 0,
         bad ? std::to_string(bad) + " wrong, first x=" + std::to_string(first) : "");
}

// Zero gradient: R must be 1/alpha2 rounded into the R format
void test_recip_alpha() {
  int bad = 0;
  uint32_t first = 0;
  for (uint32_t a = 1; a <= 65535; a++) {
    int e = 0;
    while ((uint64_t(1) << e) < a) e++;
    const uint64_t mant = ((uint64_t(1) << (e + 12)) + a) / (2 * uint64_t(a));
    const uint16_t expect = mant == 4096 ? uint16_t((e - 1) << 11) : uint16_t((e << 11) | (mant - 2048));
    if (rtm::recip(a, 0, 0) != expect) {
      if (!bad) first = a;
      bad++;
    }
  }
  report("recip of alpha2 1..65535 with zero gradient", bad == 0,
         bad ? std::to_string(bad) + " wrong, first alpha2=" + std::to_string(first) : "");
}

// Random gradients: relative error against the double reciprocal
void test_recip_random() {
  std::mt19937 gen(11);
  std::uniform_int_distribution<int> grad_dist(-32768, 32767);
  std::uniform_int_distribution<int> alpha_dist(1, 65535);
  double worst = 0.0;
  for (int i = 0; i < 200000; i++) {
    const int ix = grad_dist(gen) >> (i % 16);
    const int iy = grad_dist(gen) >> ((i / 16) % 16);
    const uint32_t a = uint32_t(alpha_dist(gen));
    const double d = double(a) + (double(ix) * ix + double(iy) * iy) / 1024.0;
    const double err = std::fabs(recip_value(rtm::recip(a, ix, iy)) * d - 1.0);
    worst = std::max(worst, err);
  }
  // One mantissa LSB plus the truncation of D to 16 bits
  const double limit = std::ldexp(1.0, -12) + std::ldexp(1.0, -15);
  char text[96];
  std::snprintf(text, sizeof text, "worst relative error %.3g, limit %.3g", worst, limit);
  report("recip with random gradients against double", worst <= limit, text);
}

void test_level_sizes() {
  bool ok = rtm::level_height(135, 1) == 68;
  const int spec[4] = {540, 270, 135, 68};
  for (int l = 1; l <= 4; l++) ok = ok && rtm::level_height(1080, l) == spec[l - 1];
  report("level sizes of 135 and 1080 rows", ok);

  int bad = 0;
  for (int n = 1; n < 4096; n++) {
    for (int l = 0; l <= 4; l++) {
      const int expect = (n + (1 << l) - 1) >> l;
      if (rtm::level_width(n, l) != expect || rtm::level_height(n, l) != expect) bad++;
    }
  }
  report("level sizes equal ceil(n / 2^l) for 1..4095", bad == 0, std::to_string(bad) + " wrong");
}

void test_layout() {
  const int w0 = 1920, h0 = 1080;
  uint64_t pyr = 0, work = 0, spad = 0;
  uint64_t grad_off[5] = {}, du_off[5] = {}, du2_off[5] = {}, pyr_off[5] = {};
  for (int l = 1; l <= 4; l++) {
    const uint64_t w = uint64_t(std::ceil(w0 / std::pow(2.0, l)));
    const uint64_t h = uint64_t(std::ceil(h0 / std::pow(2.0, l)));
    const uint64_t luma = (2 * w + 31) / 32 * 32;
    const uint64_t flow = (4 * w + 31) / 32 * 32;
    const uint64_t g = (8 * w + 31) / 32 * 32;
    pyr_off[l] = pyr;
    pyr += luma * h;
    grad_off[l] = work;
    du_off[l] = work + g * h;
    du2_off[l] = work + g * h + flow * h;
    work += (g + 2 * flow) * h;
    if (l >= 3) spad += (g + flow) * h;
  }
  bool ok = rtm::pyramid_bytes(w0, h0, 4) == pyr && rtm::work_bytes(w0, h0, 4) == work;
  for (int l = 1; l <= 4; l++) {
    ok = ok && rtm::pyramid_level_offset(w0, h0, l) == pyr_off[l];
    ok = ok && rtm::work_grad_offset(w0, h0, l) == grad_off[l];
    ok = ok && rtm::work_du_offset(w0, h0, l) == du_off[l];
    ok = ok && rtm::work_du2_offset(w0, h0, l) == du2_off[l];
  }
  char text[160];
  std::snprintf(text, sizeof text, "pyramid %llu bytes, work %llu bytes", (unsigned long long)pyr,
                (unsigned long long)work);
  report("layout of 1920x1080 with 4 levels", ok, text);

  // Scratchpad planes in order G(4), du(4), G(3), du(3), inside 512 KiB
  const uint32_t end = rtm::spad_du_offset(w0, h0, 3) + 135 * rtm::flow_stride(240);
  bool spad_ok = rtm::spad_grad_offset(w0, h0, 4) == 0 &&
                 rtm::spad_du_offset(w0, h0, 4) == 68 * rtm::grad_stride(120) &&
                 rtm::spad_grad_offset(w0, h0, 3) == rtm::spad_du_offset(w0, h0, 4) + 68 * rtm::flow_stride(120) &&
                 rtm::spad_du_offset(w0, h0, 3) == rtm::spad_grad_offset(w0, h0, 3) + 135 * rtm::grad_stride(240) &&
                 end == spad && end <= 524288;
  report("scratchpad layout of 1920x1080", spad_ok, std::to_string(end) + " bytes");
}

void test_median() {
  std::mt19937 gen(5);
  std::uniform_int_distribution<int> dist(-32768, 32767);
  int bad = 0;
  const int sizes[3][2] = {{1, 1}, {7, 5}, {33, 17}};
  for (auto& size : sizes) {
    const int w = size[0], h = size[1];
    rtm::Plane32 flow(size_t(w) * h);
    for (auto& word : flow) word = pack(dist(gen) >> (gen() % 8), dist(gen));
    const rtm::Plane32 out = rtm::median(flow, w, h);
    for (int y = 0; y < h; y++) {
      for (int x = 0; x < w; x++) {
        std::vector<int> us, vs;
        for (int yy = y - 1; yy <= y + 1; yy++) {
          for (int xx = x - 1; xx <= x + 1; xx++) {
            const uint32_t word = flow[size_t(std::clamp(yy, 0, h - 1)) * w + std::clamp(xx, 0, w - 1)];
            us.push_back(lo(word));
            vs.push_back(hi(word));
          }
        }
        std::sort(us.begin(), us.end());
        std::sort(vs.begin(), vs.end());
        if (lo(out[size_t(y) * w + x]) != us[4] || hi(out[size_t(y) * w + x]) != vs[4]) bad++;
      }
    }
  }
  report("median against a sort", bad == 0, std::to_string(bad) + " wrong pixels");
}

void test_jacobi_uniform() {
  const int w = 19, h = 11;
  const int values[4] = {0, 1234, -32768, 32767};
  bool zero_ok = true;
  for (int c : values) {
    rtm::Plane32 du(size_t(w) * h, pack(c, -c / 2));
    rtm::Plane64 g(size_t(w) * h, record(0, 0, 0, rtm::recip(1600, 0, 0)));
    uint64_t sum = 1;
    const rtm::Plane32 out = rtm::jacobi(du, g, w, h, 7, &sum);
    for (uint32_t word : out) zero_ok = zero_ok && word == pack(c, -c / 2);
    zero_ok = zero_ok && sum == 0;
  }
  report("jacobi keeps a uniform field with zero gradient", zero_ok);

  // Uniform gradient: the field changes but stays uniform
  bool uniform_ok = true;
  bool moved = false;
  const int ix = 700, iy = -300, it = 1500;
  rtm::Plane32 du(size_t(w) * h, pack(100, -50));
  rtm::Plane64 g(size_t(w) * h, record(ix, iy, it, rtm::recip(1600, ix, iy)));
  const rtm::Plane32 out = rtm::jacobi(du, g, w, h, 5, nullptr);
  for (uint32_t word : out) uniform_ok = uniform_ok && word == out[0];
  moved = out[0] != du[0];
  report("jacobi keeps a uniform field uniform with uniform gradient", uniform_ok && moved);
}

void test_pyramid_constant() {
  bool ok = true;
  const int sizes[3][2] = {{1920, 1080}, {37, 135}, {5, 4}};
  for (auto& size : sizes) {
    for (int c : {0, 513, 1023}) {
      int w = size[0], h = size[1];
      rtm::Plane16 level(size_t(w) * h, uint16_t(c | 0xFC00));
      for (int l = 1; l <= 4; l++) {
        level = rtm::pyr_level(level, w, h, 102, 63, 14, l == 1);
        w = (w + 1) / 2;
        h = (h + 1) / 2;
        ok = ok && level.size() == size_t(w) * h;
        for (uint16_t p : level) ok = ok && p == uint16_t(c * 64);
      }
    }
  }
  report("pyramid of a constant image stays constant", ok);
}

// One Jacobi step in fixed point against the same step in double
void test_jacobi_double() {
  std::mt19937 gen(23);
  const int w = 64, h = 48;
  const uint32_t alpha2 = 1600;
  std::uniform_int_distribution<int> gdist(-2000, 2000);
  std::uniform_int_distribution<int> ddist(-4096, 4096);
  rtm::Plane32 du(size_t(w) * h);
  rtm::Plane64 g(size_t(w) * h);
  for (size_t i = 0; i < du.size(); i++) {
    du[i] = pack(ddist(gen), ddist(gen));
    const int ix = gdist(gen), iy = gdist(gen), it = gdist(gen);
    g[i] = record(ix, iy, it, rtm::recip(alpha2, ix, iy));
  }
  const rtm::Plane32 out = rtm::jacobi(du, g, w, h, 1, nullptr);
  double worst = 0.0;
  int pixel_bad = 0;
  for (int y = 0; y < h; y++) {
    for (int x = 0; x < w; x++) {
      double avg[2];
      for (int k = 0; k < 2; k++) {
        double sum = 0.0;
        for (int dy = -1; dy <= 1; dy++) {
          for (int dx = -1; dx <= 1; dx++) {
            if (!dx && !dy) continue;
            const uint32_t word = du[size_t(std::clamp(y + dy, 0, h - 1)) * w + std::clamp(x + dx, 0, w - 1)];
            const double value = (k ? hi(word) : lo(word)) / 2048.0;
            sum += (dx && dy) ? value : 2.0 * value;
          }
        }
        avg[k] = sum / 12.0;
      }
      const uint64_t rec = g[size_t(y) * w + x];
      const double ix = int16_t(rec & 0xFFFF) / 32.0;
      const double iy = int16_t((rec >> 16) & 0xFFFF) / 32.0;
      const double it = int16_t((rec >> 32) & 0xFFFF) / 32.0;
      const double t = (ix * avg[0] + iy * avg[1] + it) / (alpha2 + ix * ix + iy * iy);
      const double eu = avg[0] - ix * t;
      const double ev = avg[1] - iy * t;
      const uint32_t word = out[size_t(y) * w + x];
      const double err = std::max(std::fabs(lo(word) / 2048.0 - eu), std::fabs(hi(word) / 2048.0 - ev));
      worst = std::max(worst, err);
      if (err > 2.0 / 2048.0) pixel_bad++;
    }
  }
  char text[128];
  std::snprintf(text, sizeof text, "worst error %.3f LSB of Q4.11, tolerance 2 LSB", worst * 2048.0);
  report("one jacobi step against double", pixel_bad == 0, text);
}

// jacobi_pixel must agree with the plane function for one iteration
void test_jacobi_pixel() {
  std::mt19937 gen(31);
  const int w = 9, h = 6;
  std::uniform_int_distribution<int> dist(-32768, 32767);
  rtm::Plane32 du(size_t(w) * h);
  rtm::Plane64 g(size_t(w) * h);
  for (size_t i = 0; i < du.size(); i++) {
    du[i] = pack(dist(gen), dist(gen));
    const int ix = dist(gen), iy = dist(gen), it = dist(gen);
    g[i] = record(ix, iy, it, rtm::recip(uint32_t(1 + gen() % 65535), ix, iy));
  }
  const rtm::Plane32 out = rtm::jacobi(du, g, w, h, 1, nullptr);
  int bad = 0;
  for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++)
      if (rtm::jacobi_pixel(du, g[size_t(y) * w + x], x, y, w, h) != out[size_t(y) * w + x]) bad++;
  report("jacobi_pixel agrees with jacobi over saturating inputs", bad == 0, std::to_string(bad) + " wrong");
}


// Warp re-derived in double coordinates, exact for dyadic positions
void test_warp_double() {
  std::mt19937 gen(17);
  int bad = 0;
  uint32_t clamp_total = 0;
  bool counts_ok = true;
  const int sizes[3][2] = {{37, 90}, {4, 4}, {64, 135}};
  for (auto& size : sizes) {
    const int w = size[0], h = size[1];
    rtm::Plane16 frame(size_t(w) * h);
    for (auto& p : frame) p = uint16_t(gen() & 0xFFFF);
    rtm::Plane32 up(size_t(w) * h);
    std::uniform_int_distribution<int> small(-200, 200), large(-32768, 32767), rows(-45 * 64, 45 * 64);
    for (size_t i = 0; i < up.size(); i++) {
      const int kind = int(gen() % 3);
      up[i] = kind == 0 ? pack(small(gen), small(gen)) : kind == 1 ? pack(large(gen), large(gen)) : pack(small(gen), rows(gen));
    }
    for (int negate = 0; negate <= 1; negate++) {
      uint32_t clamped = 12345;
      const rtm::Plane16 out = rtm::warp(frame, up, w, h, negate, &clamped);
      uint32_t count = 0;
      for (int y = 0; y < h; y++) {
        for (int x = 0; x < w; x++) {
          const uint32_t word = up[size_t(y) * w + x];
          const double sign = negate ? -1.0 : 1.0;
          const double px = std::clamp(x + sign * lo(word) / 64.0, 0.0, double(w - 1));
          const double py0 = std::clamp(y + sign * hi(word) / 64.0, 0.0, double(h - 1));
          const double top = std::max(0, y - 32), bot = std::min(h - 1, y + 33);
          const double py = std::clamp(py0, top, bot);
          if (py != py0) count++;
          const int xi = int(std::floor(px)), yi = int(std::floor(py));
          const double fx = px - xi, fy = py - yi;
          const int x1 = std::min(xi + 1, w - 1), y1 = std::min(yi + 1, int(bot));
          auto at = [&](int xx, int yy) { return double(frame[size_t(yy) * w + xx]); };
          const double value = (1 - fx) * (1 - fy) * at(xi, yi) + fx * (1 - fy) * at(x1, yi) +
                               (1 - fx) * fy * at(xi, y1) + fx * fy * at(x1, y1);
          if (out[size_t(y) * w + x] != uint16_t(std::floor(value + 0.5))) bad++;
        }
      }
      counts_ok = counts_ok && clamped == count;
      clamp_total += count;
    }
  }
  report("warp against double bilinear sampling", bad == 0 && counts_ok && clamp_total > 0,
         std::to_string(bad) + " wrong samples, " + std::to_string(clamp_total) + " clamped");
}

// Upsampler as twice the bilinear value at half coordinates
void test_upsample_double() {
  std::mt19937 gen(19);
  std::uniform_int_distribution<int> dist(-32768, 32767);
  int bad = 0;
  const int sizes[3][2] = {{9, 7}, {16, 135}, {5, 4}};
  for (auto& size : sizes) {
    const int w = size[0], h = size[1], wc = (w + 1) / 2, hc = (h + 1) / 2;
    rtm::Plane32 coarse(size_t(wc) * hc);
    for (auto& word : coarse) word = pack(dist(gen) >> (gen() % 4), dist(gen) >> (gen() % 12));
    const rtm::Plane32 out = rtm::upsample(coarse, wc, hc, w, h);
    for (int y = 0; y < h; y++) {
      for (int x = 0; x < w; x++) {
        const double cx = x / 2.0, cy = y / 2.0;
        const int xc = int(cx), yc = int(cy);
        const int xn = std::min(xc + 1, wc - 1), yn = std::min(yc + 1, hc - 1);
        const double fx = cx - xc, fy = cy - yc;
        for (int k = 0; k < 2; k++) {
          auto at = [&](int xx, int yy) {
            const uint32_t word = coarse[size_t(yy) * wc + xx];
            return double(k ? hi(word) : lo(word));
          };
          const double value = 2 * ((1 - fx) * (1 - fy) * at(xc, yc) + fx * (1 - fy) * at(xn, yc) +
                                    (1 - fx) * fy * at(xc, yn) + fx * fy * at(xn, yn));
          const double expect = std::clamp(std::floor(value + 0.5), -32768.0, 32767.0);
          const uint32_t word = out[size_t(y) * w + x];
          if ((k ? hi(word) : lo(word)) != int(expect)) bad++;
        }
      }
    }
  }
  report("upsample against double bilinear", bad == 0, std::to_string(bad) + " wrong components");
}

// Pyramid level in double: two roundings give at most 1 LSB
void test_pyramid_double() {
  std::mt19937 gen(29);
  double worst = 0.0;
  const int sizes[3][2] = {{37, 135}, {64, 48}, {6, 5}};
  for (auto& size : sizes) {
    const int w = size[0], h = size[1];
    rtm::Plane16 src(size_t(w) * h);
    for (auto& p : src) p = uint16_t(gen() & 0xFFFF);
    const int k0 = 90, k1 = 60, k2 = 23;
    for (int from0 = 0; from0 <= 1; from0++) {
      const rtm::Plane16 out = rtm::pyr_level(src, w, h, k0, k1, k2, from0);
      const int wo = (w + 1) / 2, ho = (h + 1) / 2;
      const double kernel[5] = {k2 / 256.0, k1 / 256.0, k0 / 256.0, k1 / 256.0, k2 / 256.0};
      for (int j = 0; j < ho; j++) {
        for (int i = 0; i < wo; i++) {
          double value = 0.0;
          for (int dy = -2; dy <= 2; dy++) {
            for (int dx = -2; dx <= 2; dx++) {
              const uint16_t raw = src[size_t(std::clamp(2 * j + dy, 0, h - 1)) * w + std::clamp(2 * i + dx, 0, w - 1)];
              const double p = from0 ? double(raw & 0x3FF) * 64.0 : double(raw);
              value += kernel[dx + 2] * kernel[dy + 2] * p;
            }
          }
          worst = std::max(worst, std::fabs(out[size_t(j) * wo + i] - value));
        }
      }
    }
  }
  char text[64];
  std::snprintf(text, sizeof text, "worst %.3f LSB, tolerance 1", worst);
  report("pyramid level against double filtering", worst <= 1.0, text);
}

// Gradient filters in double without intermediate rounding
void test_grad_double() {
  std::mt19937 gen(37);
  for (int tri = 0; tri <= 1; tri++) {
    const int w = 40, h = 33;
    rtm::JobCfg cfg;
    rtm::Plane16 i0(size_t(w) * h), ip(size_t(w) * h), im(size_t(w) * h);
    for (int y = 0; y < h; y++) {
      for (int x = 0; x < w; x++) {
        const double base = 30000 + 9000 * std::sin(x / 3.0 + y / 5.0);
        i0[size_t(y) * w + x] = uint16_t(base + gen() % 700);
        ip[size_t(y) * w + x] = uint16_t(base + 800 * std::cos(y / 2.0) + gen() % 700);
        im[size_t(y) * w + x] = uint16_t(base - 500 * std::sin(x / 4.0) + gen() % 700);
      }
    }
    const rtm::Plane64 g = rtm::grad(i0, ip, tri ? &im : nullptr, w, h, cfg);
    const double p0 = cfg.p0 / 16384.0, p1 = cfg.p1 / 16384.0, d1 = cfg.d1 / 16384.0;
    auto idx = [&](int x, int y) { return size_t(std::clamp(y, 0, h - 1)) * w + std::clamp(x, 0, w - 1); };
    auto a = [&](size_t i) {
      return tri ? p1 * (double(im[i]) + ip[i]) + p0 * i0[i] : (double(i0[i]) + ip[i]) / 2.0;
    };
    auto t = [&](size_t i) { return tri ? d1 * (double(ip[i]) - im[i]) : double(ip[i]) - i0[i]; };
    auto pa = [&](int x, int y) { return p1 * (a(idx(x, y - 1)) + a(idx(x, y + 1))) + p0 * a(idx(x, y)); };
    auto da = [&](int x, int y) { return d1 * (a(idx(x, y + 1)) - a(idx(x, y - 1))); };
    auto pt = [&](int x, int y) { return p1 * (t(idx(x, y - 1)) + t(idx(x, y + 1))) + p0 * t(idx(x, y)); };
    double worst = 0.0;
    bool recip_ok = true;
    for (int y = 0; y < h; y++) {
      for (int x = 0; x < w; x++) {
        const int xm = std::max(x - 1, 0), xp = std::min(x + 1, w - 1);
        const double ix = d1 * (pa(xp, y) - pa(xm, y)) / 2.0;
        const double iy = (p1 * (da(xm, y) + da(xp, y)) + p0 * da(x, y)) / 2.0;
        const double it = (p1 * (pt(xm, y) + pt(xp, y)) + p0 * pt(x, y)) / 2.0;
        const uint64_t rec = g[size_t(y) * w + x];
        const int fix = int16_t(rec & 0xFFFF), fiy = int16_t((rec >> 16) & 0xFFFF), fit = int16_t((rec >> 32) & 0xFFFF);
        worst = std::max({worst, std::fabs(fix - ix), std::fabs(fiy - iy), std::fabs(fit - it)});
        recip_ok = recip_ok && uint16_t(rec >> 48) == rtm::recip(cfg.alpha2, fix, fiy);
      }
    }
    char text[64];
    std::snprintf(text, sizeof text, "worst %.3f LSB of Q10.5, tolerance 1", worst);
    report(std::string("gradients against double filtering, ") + (tri ? "three-frame" : "two-frame"),
           worst <= 1.0 && recip_ok, text);
  }
}

// Confidence against the double residual
void test_confidence_double() {
  std::mt19937 gen(43);
  std::uniform_int_distribution<int> dist(-32768, 32767);
  int bad = 0, saturated = 0;
  for (int i = 0; i < 100000; i++) {
    const int ix = dist(gen) >> (gen() % 8), iy = dist(gen) >> (gen() % 8), it = dist(gen) >> (gen() % 8);
    const uint32_t du = pack(dist(gen) >> (gen() % 12), dist(gen) >> (gen() % 12));
    const uint32_t gain = uint32_t(gen() % 65536) >> (gen() % 12);
    const double r = ix / 32.0 * lo(du) / 2048.0 + iy / 32.0 * hi(du) / 2048.0 + it / 32.0;
    const double expect = 255.0 - std::min(255.0, std::fabs(r) * gain / 256.0);
    const int got = rtm::confidence(du, record(ix, iy, it, 0), gain);
    // Rounding r to Q18.5 moves it by 1/64, scaled by the gain, then the final rounding
    if (std::fabs(got - expect) > 0.5 + gain / (256.0 * 64.0) + 1e-9) bad++;
    if (got == 0) saturated++;
  }
  report("confidence against double residual", bad == 0 && saturated > 0, std::to_string(bad) + " outside 0.5 + gain/64");
}

// Small job in a flat memory: textured frames and preloaded pyramids
struct Fixture {
  rtm::JobCfg cfg;
  std::vector<uint8_t> memory;
  uint32_t prev_frame = 0, prev2_frame = 0;

  Fixture(int w, int h, int levels, bool tri, double shift_x, double shift_y, bool flat = false) {
    cfg.width = w;
    cfg.height = h;
    cfg.levels = levels;
    cfg.tri = tri;
    cfg.flags = 2;
    cfg.tag = 7;
    const uint32_t frame = uint32_t((2 * w + 31) / 32 * 32);
    cfg.in_stride = frame + 64;
    uint32_t top = 0x1000;
    auto take = [&](uint32_t bytes) {
      const uint32_t base = top;
      top += (bytes + 0xFFF) & ~0xFFFu;
      return base;
    };
    const uint32_t frame_bytes = cfg.in_stride * uint32_t(h);
    cfg.in_base = take(frame_bytes);
    prev_frame = take(frame_bytes);
    prev2_frame = take(frame_bytes);
    cfg.pyr_base = take(rtm::pyramid_bytes(w, h, levels));
    cfg.prev_base = take(rtm::pyramid_bytes(w, h, levels));
    cfg.prev2_base = take(rtm::pyramid_bytes(w, h, levels));
    cfg.work_base = take(rtm::work_bytes(w, h, levels));
    const int w1 = (w + 1) / 2, h1 = (h + 1) / 2;
    cfg.flow_stride = uint32_t((4 * w1 + 31) / 32 * 32 + 32);
    cfg.conf_stride = uint32_t((w1 + 31) / 32 * 32);
    cfg.flow_base = take(cfg.flow_stride * uint32_t(h1));
    cfg.conf_base = take(cfg.conf_stride * uint32_t(h1));
    memory.assign(top, 0);
    put_frame(cfg.in_base, shift_x, shift_y, flat);
    put_frame(prev_frame, 0, 0, flat);
    put_frame(prev2_frame, -shift_x, -shift_y, flat);
    put_pyramid(prev_frame, cfg.prev_base);
    put_pyramid(prev2_frame, cfg.prev2_base);
  }

  void put_frame(uint32_t base, double dx, double dy, bool flat) {
    for (int y = 0; y < cfg.height; y++) {
      for (int x = 0; x < cfg.width; x++) {
        const double xx = x - dx, yy = y - dy;
        const double v = flat ? 300.0
                              : 512 + 200 * std::sin(xx / 5.0) * std::cos(yy / 7.0) + 90 * std::sin((xx + yy) / 11.0);
        const uint16_t p = uint16_t(std::clamp(int(v), 0, 1023));
        memory[base + uint32_t(y) * cfg.in_stride + 2 * x] = uint8_t(p);
        memory[base + uint32_t(y) * cfg.in_stride + 2 * x + 1] = uint8_t(p >> 8);
      }
    }
  }

  void put_pyramid(uint32_t frame, uint32_t base) {
    rtm::Plane16 level(size_t(cfg.width) * cfg.height);
    for (int y = 0; y < cfg.height; y++)
      for (int x = 0; x < cfg.width; x++)
        level[size_t(y) * cfg.width + x] = uint16_t(memory[frame + uint32_t(y) * cfg.in_stride + 2 * x] |
                                                    (memory[frame + uint32_t(y) * cfg.in_stride + 2 * x + 1] << 8));
    for (int l = 1; l <= cfg.levels; l++) {
      level = rtm::pyr_level(level, rtm::level_width(cfg.width, l - 1), rtm::level_height(cfg.height, l - 1), 102,
                             63, 14, l == 1);
      const int w = rtm::level_width(cfg.width, l), h = rtm::level_height(cfg.height, l);
      for (int y = 0; y < h; y++)
        for (int x = 0; x < w; x++) {
          const uint32_t addr = base + rtm::pyramid_level_offset(cfg.width, cfg.height, l) +
                                uint32_t(y) * rtm::luma_stride(w) + 2u * uint32_t(x);
          memory[addr] = uint8_t(level[size_t(y) * w + x]);
          memory[addr + 1] = uint8_t(level[size_t(y) * w + x] >> 8);
        }
    }
  }

  rtm::MemRead reader() const {
    return [this](uint32_t addr, uint32_t size, uint8_t* out) {
      for (uint32_t i = 0; i < size; i++) out[i] = addr + i < memory.size() ? memory[addr + i] : 0;
    };
  }
};

rtm::Build small_build(int stages, bool spad) {
  rtm::Build build;
  build.stages = stages;
  build.spad_en = spad;
  return build;
}

std::string kinds_text(const rtm::JobResult& result) {
  const char* names[] = {"PYR", "S0", "S", "F", "P", "Z", "G"};
  std::string text;
  for (const auto& pass : result.passes) {
    text += names[pass.kind];
    if (pass.kind) text += std::to_string(pass.level);
    text += " ";
  }
  return text;
}

// Pass lists derived by hand from the rules for caps, early stop and deadline
void test_pass_sequences() {
  struct Case {
    const char* name;
    int levels;
    int caps[4];
    uint32_t thresh;
    bool flat;
    rtm::StopPoint stop;
    const char* expect;
    int passes[4];
    int early;
  };
  const Case cases[] = {
      {"caps 2,0,3,1", 4, {2, 0, 3, 1}, 0, false, {}, "PYR S04 P4 S03 S3 F3 Z2 S01 F1 ", {2, 0, 3, 1}, 0},
      {"caps 1 at one level", 1, {1, 0, 0, 0}, 0, false, {}, "PYR S01 P1 ", {1, 0, 0, 0}, 0},
      {"cap 0 at the coarsest level", 2, {3, 0, 0, 0}, 0, false, {}, "PYR Z2 S01 S1 F1 ", {3, 0, 0, 0}, 0},
      {"early stop on the first pass", 3, {4, 4, 4, 0}, 1, true, {}, "PYR S03 P3 S02 P2 S01 P1 ", {1, 1, 1, 0}, 7},
      {"threshold zero never stops", 2, {2, 2, 0, 0}, 0, true, {}, "PYR S02 F2 S01 F1 ", {2, 2, 0, 0}, 0},
      {"early stop with cap 1", 1, {1, 0, 0, 0}, 1, true, {}, "PYR S01 P1 ", {1, 0, 0, 0}, 1},
      {"deadline at the coarsest SOLVE0", 3, {2, 2, 2, 0}, 0, false, {true, 3, 0}, "PYR ", {0, 0, 0, 0}, 0},
      {"deadline at a level SOLVE0", 3, {2, 2, 2, 0}, 0, false, {true, 2, 0}, "PYR S03 F3 Z2 Z1 ", {0, 0, 2, 0}, 0},
      {"deadline mid-level", 3, {2, 4, 2, 0}, 0, false, {true, 2, 2}, "PYR S03 F3 S02 S2 P2 Z1 ", {0, 2, 2, 0}, 0},
      {"deadline before a fused final", 2, {3, 2, 0, 0}, 0, false, {true, 1, 2}, "PYR S02 F2 S01 S1 P1 ", {2, 2, 0, 0},
       0},
      {"deadline at a ZERO level", 3, {1, 0, 1, 0}, 0, false, {true, 2, 0}, "PYR S03 P3 Z2 Z1 ", {0, 0, 1, 0}, 0},
  };
  for (const Case& c : cases) {
    Fixture fixture(64, 72, c.levels, false, 1.5, 0.5, c.flat);
    for (int l = 0; l < 4; l++) fixture.cfg.caps[l] = c.caps[l];
    fixture.cfg.thresh = c.thresh;
    rtm::Engine engine(small_build(2, true));
    const rtm::JobResult result = engine.run_job(fixture.cfg, fixture.reader(), c.stop);
    const rtm::Completion& done = result.expect;
    bool ok = kinds_text(result) == c.expect && done.early_mask == c.early && done.outcome == 0;
    for (int l = 0; l < 4; l++) ok = ok && done.passes[l] == c.passes[l];
    ok = ok && done.deadline == c.stop.hit && done.dl_level == c.stop.level && done.dl_pass == c.stop.pass;
    ok = ok && done.no_flow == (c.stop.hit && c.stop.level == c.levels && c.stop.pass == 0);
    report(std::string("pass list, ") + c.name, ok, kinds_text(result));
  }

  // A stop point the job never reaches leaves the deadline flag clear
  Fixture fixture(40, 36, 2, false, 1.5, 0.5);
  fixture.cfg.caps[0] = 2;
  fixture.cfg.caps[1] = 2;
  rtm::Engine engine(small_build(2, true));
  const rtm::JobResult result = engine.run_job(fixture.cfg, fixture.reader(), {true, 1, 5});
  report("pass list, stop point never reached", !result.expect.deadline && kinds_text(result) == "PYR S02 F2 S01 F1 ",
         kinds_text(result));
}

// Byte counters from the routing table, summed over the pass list
void test_byte_counts() {
  for (int spad = 0; spad <= 1; spad++) {
    for (int tri = 0; tri <= 1; tri++) {
      Fixture fixture(70, 66, 4, tri, 1.0, -0.5);
      const int caps[4] = {2, 1, 3, 0};
      for (int l = 0; l < 4; l++) fixture.cfg.caps[l] = caps[l];
      rtm::Engine engine(small_build(3, spad));
      const rtm::JobResult result = engine.run_job(fixture.cfg, fixture.reader(), {});
      auto w = [&](int l) { return uint64_t(fixture.cfg.width + (1 << l) - 1) >> l; };
      auto h = [&](int l) { return uint64_t(fixture.cfg.height + (1 << l) - 1) >> l; };
      auto beats = [](uint64_t bytes) { return (bytes + 31) / 32 * 32; };
      auto on_axi = [&](int l) { return !(spad && l >= 3); };
      uint64_t rd = 0, wr = 0;
      bool planes_ok = true;
      for (const auto& pass : result.passes) {
        const int l = pass.level;
        const uint64_t coarse = (l && l < 4 && on_axi(l + 1)) ? h(l + 1) * beats(4 * w(l + 1)) : 0;
        const uint64_t out = l == 1 ? h(1) * (4 * w(1) + w(1)) : (on_axi(l) ? h(l) * 4 * w(l) : 0);
        switch (pass.kind) {
          case 0:
            rd += h(0) * beats(2 * w(0));
            for (int k = 1; k <= 4; k++) wr += h(k) * 2 * w(k);
            break;
          case 1:
            rd += (tri ? 3 : 2) * h(l) * beats(2 * w(l)) + coarse;
            if (on_axi(l)) wr += h(l) * 12 * w(l);
            break;
          case 2:
            if (on_axi(l)) rd += h(l) * (beats(4 * w(l)) + beats(8 * w(l)));
            if (on_axi(l)) wr += h(l) * 4 * w(l);
            break;
          case 3:
            if (on_axi(l)) rd += h(l) * (beats(4 * w(l)) + beats(8 * w(l)));
            rd += coarse;
            wr += out;
            break;
          case 4:
            if (on_axi(l)) rd += h(l) * beats(4 * w(l));
            if (l == 1) rd += h(1) * beats(8 * w(1));
            rd += coarse;
            wr += out;
            break;
          case 5:
            rd += coarse;
            wr += out;
            break;
        }
        for (const auto& plane : pass.writes) {
          planes_ok = planes_ok && plane.data.size() == size_t(plane.rows) * plane.row_bytes;
          planes_ok = planes_ok && plane.spad == (l >= 3 && spad && pass.kind != 0);
        }
      }
      const bool ok = result.expect.rd_bytes == rd && result.expect.wr_bytes == wr && planes_ok &&
                      kinds_text(result) == "PYR Z4 S03 S3 F3 S02 P2 S01 F1 ";
      char text[128];
      std::snprintf(text, sizeof text, "rd %u/%llu wr %u/%llu", result.expect.rd_bytes, (unsigned long long)rd,
                    result.expect.wr_bytes, (unsigned long long)wr);
      report(std::string("byte counts, ") + (spad ? "scratchpad" : "no scratchpad") + (tri ? ", three-frame" : ""),
             ok, text);
    }
  }
}

// Sequence start record across jobs
void test_sequence_start() {
  Fixture fixture(40, 36, 2, false, 1.0, 0.0);
  fixture.cfg.caps[0] = 1;
  fixture.cfg.caps[1] = 1;
  rtm::Engine engine(small_build(2, true));
  rtm::JobCfg job = fixture.cfg;
  job.flags = 0;

  // First job after reset: PYR alone
  rtm::JobResult first = engine.run_job(job, fixture.reader(), {});
  bool ok = first.expect.seq_start && first.expect.no_flow && kinds_text(first) == "PYR ";

  // Next job on the pyramid just built
  rtm::JobCfg second = job;
  second.prev_base = job.pyr_base;
  second.pyr_base = job.prev_base;
  rtm::JobResult next = engine.run_job(second, fixture.reader(), {});
  ok = ok && !next.expect.seq_start && kinds_text(next) == "PYR S02 P2 S01 P1 ";

  // A mismatched base, then the descriptor flag, then reset
  rtm::JobCfg third = second;
  third.prev_base = second.prev_base + 0x100;
  ok = ok && engine.run_job(third, fixture.reader(), {}).expect.seq_start;
  rtm::JobCfg fourth = second;
  fourth.prev_base = third.pyr_base;
  fourth.flags = 1;
  ok = ok && engine.run_job(fourth, fixture.reader(), {}).expect.seq_start;
  fourth.flags = 0;
  engine.reset();
  ok = ok && engine.run_job(fourth, fixture.reader(), {}).expect.seq_start;

  // More levels than were built is a sequence start
  rtm::JobCfg deeper = fourth;
  deeper.prev_base = fourth.pyr_base;
  deeper.levels = 3;
  ok = ok && engine.run_job(deeper, fixture.reader(), {}).expect.seq_start;
  report("sequence start record, two-frame", ok);

  // Three-frame mode needs two recorded pyramids
  Fixture tri_fixture(40, 36, 2, true, 1.0, 0.0);
  rtm::Engine tri_engine(small_build(2, true));
  rtm::JobCfg a = tri_fixture.cfg;
  a.flags = 0;
  a.pyr_base = tri_fixture.cfg.prev2_base;
  bool tri_ok = tri_engine.run_job(a, tri_fixture.reader(), {}).expect.seq_start;
  rtm::JobCfg b = a;
  b.pyr_base = tri_fixture.cfg.prev_base;
  b.prev_base = a.pyr_base;
  b.prev2_base = tri_fixture.cfg.work_base;
  tri_ok = tri_ok && tri_engine.run_job(b, tri_fixture.reader(), {}).expect.seq_start;
  rtm::JobCfg c = tri_fixture.cfg;
  c.flags = 0;
  const rtm::JobResult third_result = tri_engine.run_job(c, tri_fixture.reader(), {});
  tri_ok = tri_ok && !third_result.expect.seq_start && third_result.passes.size() > 1;
  report("sequence start record, three-frame", tri_ok, kinds_text(third_result));
}

// Validation codes and their order
void test_validation() {
  const rtm::Build build = small_build(32, true);
  Fixture fixture(64, 48, 2, false, 0, 0);
  const rtm::JobCfg good = fixture.cfg;
  struct Case {
    const char* name;
    std::function<void(rtm::JobCfg&, rtm::Build&)> change;
    int code;
  };
  const Case cases[] = {
      {"valid", [](rtm::JobCfg&, rtm::Build&) {}, 0},
      {"width 0 before levels 0", [](rtm::JobCfg& c, rtm::Build&) { c.width = 0; c.levels = 0; }, 1},
      {"width over two lines", [](rtm::JobCfg& c, rtm::Build& b) { c.width = 2 * b.line_w + 1; }, 1},
      {"levels 5 before level size", [](rtm::JobCfg& c, rtm::Build&) { c.levels = 5; c.height = 8; }, 2},
      {"level 2 height 3", [](rtm::JobCfg& c, rtm::Build&) { c.height = 10; c.in_base += 4; }, 1},
      {"misaligned base before cap", [](rtm::JobCfg& c, rtm::Build&) { c.work_base += 16; c.caps[2] = 17; }, 3},
      {"misaligned stride", [](rtm::JobCfg& c, rtm::Build&) { c.flow_stride += 8; }, 3},
      {"input stride short", [](rtm::JobCfg& c, rtm::Build&) { c.in_stride = 96; }, 3},
      {"flow stride short", [](rtm::JobCfg& c, rtm::Build&) { c.flow_stride = 96; }, 3},
      {"confidence stride short", [](rtm::JobCfg& c, rtm::Build&) { c.conf_stride = 0; }, 3},
      {"confidence stride ignored without post",
       [](rtm::JobCfg& c, rtm::Build& b) { c.conf_stride = 0; c.conf_base = 3; b.post_en = false; }, 0},
      {"second base misaligned in three-frame", [](rtm::JobCfg& c, rtm::Build&) { c.tri = true; c.prev2_base += 2; }, 3},
      {"cap over 512 / stages before mode",
       [](rtm::JobCfg& c, rtm::Build& b) { c.caps[3] = 17; c.tri = true; b.tri_en = false; }, 4},
      {"cap 64 at 8 stages", [](rtm::JobCfg& c, rtm::Build& b) { c.caps[0] = 64; b.stages = 8; }, 0},
      {"three-frame without the option before kernel",
       [](rtm::JobCfg& c, rtm::Build& b) { c.tri = true; b.tri_en = false; c.k0 = 100; }, 5},
      {"pyramid kernel sum", [](rtm::JobCfg& c, rtm::Build&) { c.k0 = 100; c.alpha2 = 0; }, 6},
      {"prefilter sum", [](rtm::JobCfg& c, rtm::Build&) { c.p0 += 1; }, 6},
      {"alpha2 zero", [](rtm::JobCfg& c, rtm::Build&) { c.alpha2 = 0; }, 7},
  };
  for (const Case& c : cases) {
    rtm::JobCfg cfg = good;
    rtm::Build b = build;
    c.change(cfg, b);
    const int code = rtm::validate_job(b, cfg);
    bool ok = code == c.code;

    // An invalid job runs no pass and clears the record
    if (c.code) {
      rtm::Engine engine(b);
      const rtm::JobResult result = engine.run_job(cfg, fixture.reader(), {});
      ok = ok && result.passes.empty() && result.expect.outcome == 1 && result.expect.err_code == c.code &&
           result.expect.rd_bytes == 0 && result.expect.wr_bytes == 0;
    }
    report(std::string("validation, ") + c.name, ok, "code " + std::to_string(code));
  }
}

// Output planes: median and confidence with the post stage, raw flow without
void test_output_planes() {
  Fixture fixture(48, 40, 2, false, 2.0, -1.0);
  fixture.cfg.caps[0] = 2;
  fixture.cfg.caps[1] = 1;
  rtm::Engine with_post(small_build(4, true));
  rtm::Build raw_build = small_build(4, true);
  raw_build.post_en = false;
  rtm::Engine without_post(raw_build);
  const rtm::JobResult a = with_post.run_job(fixture.cfg, fixture.reader(), {});
  const rtm::JobResult b = without_post.run_job(fixture.cfg, fixture.reader(), {});
  const auto& last_a = a.passes.back();
  const auto& last_b = b.passes.back();
  const int w1 = 24, h1 = 20;
  bool ok = last_a.writes.size() == 2 && last_b.writes.size() == 1 && last_a.kind == 3 && last_b.kind == 3;
  if (ok) {
    rtm::Plane32 raw(size_t(w1) * h1);
    for (size_t i = 0; i < raw.size(); i++) {
      const uint8_t* p = &last_b.writes[0].data[4 * i];
      raw[i] = uint32_t(p[0]) | (uint32_t(p[1]) << 8) | (uint32_t(p[2]) << 16) | (uint32_t(p[3]) << 24);
    }
    const rtm::Plane32 filtered = rtm::median(raw, w1, h1);
    for (size_t i = 0; i < raw.size(); i++) {
      const uint8_t* p = &last_a.writes[0].data[4 * i];
      ok = ok && filtered[i] == (uint32_t(p[0]) | (uint32_t(p[1]) << 8) | (uint32_t(p[2]) << 16) | (uint32_t(p[3]) << 24));
    }
    ok = ok && last_a.writes[0].base == fixture.cfg.flow_base && last_a.writes[0].stride == fixture.cfg.flow_stride;
    ok = ok && last_a.writes[1].base == fixture.cfg.conf_base && last_a.writes[1].row_bytes == uint32_t(w1);
  }
  report("level 1 output with and without the post stage", ok);

  // A ZERO pass at level 1 writes U and confidence zero
  fixture.cfg.caps[0] = 0;
  const rtm::JobResult z = with_post.run_job(fixture.cfg, fixture.reader(), {});
  const auto& zero = z.passes.back();
  bool zero_ok = zero.kind == 5 && zero.writes.size() == 2;
  for (uint8_t c : zero.writes.back().data) zero_ok = zero_ok && c == 0;
  report("ZERO pass at level 1 writes confidence 0", zero_ok);
}

// The change sum against a brute force over jacobi_pixel
void test_change_sum() {
  std::mt19937 gen(41);
  const int w = 13, h = 9;
  std::uniform_int_distribution<int> dist(-3000, 3000);
  rtm::Plane32 du(size_t(w) * h);
  rtm::Plane64 g(size_t(w) * h);
  for (size_t i = 0; i < du.size(); i++) {
    du[i] = pack(dist(gen), dist(gen));
    const int ix = dist(gen), iy = dist(gen), it = dist(gen);
    g[i] = record(ix, iy, it, rtm::recip(1600, ix, iy));
  }
  uint64_t sum = 0;
  const rtm::Plane32 two = rtm::jacobi(du, g, w, h, 2, &sum);
  const rtm::Plane32 one = rtm::jacobi(du, g, w, h, 1, nullptr);
  uint64_t brute = 0;
  bool same = true;
  for (int y = 0; y < h; y++) {
    for (int x = 0; x < w; x++) {
      const uint32_t next = rtm::jacobi_pixel(one, g[size_t(y) * w + x], x, y, w, h);
      const uint32_t centre = one[size_t(y) * w + x];
      brute += uint64_t(std::abs(lo(next) - lo(centre))) + uint64_t(std::abs(hi(next) - hi(centre)));
      same = same && next == two[size_t(y) * w + x];
    }
  }
  report("change sum of the last iteration", same && brute == sum && sum > 0,
         std::to_string(sum) + " against " + std::to_string(brute));
}

// A known translation must come out of a whole job
void test_translation() {
  for (int tri = 0; tri <= 1; tri++) {
    const double shift_x = 2.5, shift_y = -1.5;
    Fixture fixture(160, 128, 3, tri, shift_x, shift_y);
    fixture.cfg.caps[0] = 4;
    fixture.cfg.caps[1] = 4;
    fixture.cfg.caps[2] = 4;
    rtm::Engine engine(small_build(32, true));
    const rtm::JobResult result = engine.run_job(fixture.cfg, fixture.reader(), {});
    const rtm::PlaneWrite& flow = result.passes.back().writes[0];
    std::vector<int> us, vs;
    for (uint32_t y = 8; y + 8 < flow.rows; y++) {
      for (uint32_t x = 8; x + 8 < flow.row_bytes / 4; x++) {
        const uint8_t* p = &flow.data[size_t(y) * flow.row_bytes + 4 * x];
        us.push_back(int16_t(p[0] | (p[1] << 8)));
        vs.push_back(int16_t(p[2] | (p[3] << 8)));
      }
    }
    std::nth_element(us.begin(), us.begin() + us.size() / 2, us.end());
    std::nth_element(vs.begin(), vs.begin() + vs.size() / 2, vs.end());
    const double u = us[us.size() / 2] / 64.0, v = vs[vs.size() / 2] / 64.0;
    char text[96];
    std::snprintf(text, sizeof text, "median (%.3f, %.3f) px, expected (%.3f, %.3f) within 0.1", u, v, shift_x / 2,
                  shift_y / 2);
    report(std::string("translation recovered, ") + (tri ? "three-frame" : "two-frame"),
           std::fabs(u - shift_x / 2) <= 0.1 && std::fabs(v - shift_y / 2) <= 0.1, text);
  }
}

// Column stripes: same output as an unstriped solve, stripe writes in ping-pong
void test_stripes() {
  const int w0 = 100, h0 = 60, w = 50, h = 30;
  Fixture fixture(w0, h0, 2, false, 1.5, -1.0);
  fixture.cfg.caps[0] = 3;
  fixture.cfg.caps[1] = 2;
  rtm::Build whole = small_build(8, true);
  rtm::Build striped = whole;
  striped.chain_w = 40;
  rtm::Engine engine_whole(whole), engine_striped(striped);
  const rtm::JobResult a = engine_whole.run_job(fixture.cfg, fixture.reader(), {});
  const rtm::JobResult b = engine_striped.run_job(fixture.cfg, fixture.reader(), {});
  const bool same = a.passes.back().writes.size() == 2 && b.passes.back().writes.size() == 2 &&
                    a.passes.back().writes[0].data == b.passes.back().writes[0].data &&
                    a.passes.back().writes[1].data == b.passes.back().writes[1].data;
  report("striped level gives the unstriped output", same && b.expect.passes[0] == 3 &&
                                                         kinds_text(b) == "PYR S02 F2 G1 S1 S1 S1 P1 ",
         kinds_text(b));

  // Core columns of 24 pixels, du(1) and the second plane in turn
  const uint32_t du = fixture.cfg.work_base + rtm::work_du_offset(w0, h0, 1);
  const uint32_t du2 = fixture.cfg.work_base + rtm::work_du2_offset(w0, h0, 1);
  bool geometry = true;
  int number = 0;
  uint64_t rd = 0, wr = 0;
  auto beats = [](uint64_t bytes) { return (bytes + 31) / 32 * 32; };
  for (const auto& pass : b.passes) {
    if (pass.level == 2 || pass.kind == 0) {
      rd += pass.rd_bytes;
      wr += pass.wr_bytes;
      continue;
    }
    if (pass.kind == 6) {
      rd += 2 * h * beats(2 * w) + 15 * beats(4 * 25);
      wr += uint64_t(h) * 8 * w;
      geometry = geometry && pass.writes.size() == 1 && pass.writes[0].row_bytes == 8u * w;
    }
    if (pass.kind == 4) {
      rd += h * (beats(4 * w) + beats(8 * w)) + 15 * beats(4 * 25);
      wr += uint64_t(h) * 5 * w;
    }
    if (pass.kind != 2) continue;
    number++;
    const uint32_t plane = number % 2 ? du : du2;
    const int cores[3][2] = {{0, 24}, {24, 48}, {48, 50}};
    geometry = geometry && pass.writes.size() == 3;
    for (int s = 0; s < 3 && geometry; s++) {
      const int read_lo = std::max(0, cores[s][0] - 8), read_hi = std::min(w, cores[s][1] + 8);
      if (number > 1) rd += h * beats(4 * (read_hi - read_lo));
      rd += h * beats(8 * (read_hi - read_lo));
      wr += uint64_t(h) * 4 * (cores[s][1] - cores[s][0]);
      const auto& write = pass.writes[s];
      geometry = geometry && !write.spad && write.base == plane + 4u * cores[s][0] &&
                 write.row_bytes == 4u * (cores[s][1] - cores[s][0]) && write.rows == uint32_t(h);
    }
  }
  char text[96];
  std::snprintf(text, sizeof text, "rd %u/%llu wr %u/%llu", b.expect.rd_bytes, (unsigned long long)rd,
                b.expect.wr_bytes, (unsigned long long)wr);
  report("stripe planes and byte counts", geometry && number == 3 && rd == b.expect.rd_bytes && wr == b.expect.wr_bytes,
         text);

  // The two launches with no pass counted share one stop point
  rtm::Engine first(striped), second(striped);
  const rtm::JobResult at_grad = first.run_job(fixture.cfg, fixture.reader(), {true, 1, 0}, 1);
  const rtm::JobResult after_grad = second.run_job(fixture.cfg, fixture.reader(), {true, 1, 0}, 2);
  rtm::Engine third(striped);
  const rtm::JobResult mid = third.run_job(fixture.cfg, fixture.reader(), {true, 1, 2});
  report("deadline at a striped level",
         kinds_text(at_grad) == "PYR S02 F2 Z1 " && kinds_text(after_grad) == "PYR S02 F2 G1 Z1 " &&
             kinds_text(mid) == "PYR S02 F2 G1 S1 S1 P1 " && mid.expect.passes[0] == 2,
         kinds_text(at_grad) + "/ " + kinds_text(after_grad) + "/ " + kinds_text(mid));

  // Early stop is tested after the last SOLVE of a striped level too
  Fixture flat(w0, h0, 2, false, 0, 0, true);
  flat.cfg.caps[0] = 1;
  flat.cfg.caps[1] = 2;
  flat.cfg.thresh = 1;
  rtm::Engine fourth(striped);
  const rtm::JobResult stopped = fourth.run_job(flat.cfg, flat.reader(), {});
  report("early stop at a striped level", kinds_text(stopped) == "PYR S02 P2 G1 S1 P1 " && stopped.expect.early_mask == 3,
         kinds_text(stopped));
  // Halo of STAGES columns: a window solve gives exact core columns
  {
    std::mt19937 gen(53);
    std::uniform_int_distribution<int> dist(-3000, 3000);
    const int ww = 70, hh = 12, stages = 8, core = 24;
    rtm::Plane32 field(size_t(ww) * hh);
    rtm::Plane64 g(size_t(ww) * hh);
    for (size_t i = 0; i < field.size(); i++) {
      field[i] = pack(dist(gen), dist(gen));
      const int ix = dist(gen), iy = dist(gen), it = dist(gen);
      g[i] = record(ix, iy, it, rtm::recip(400, ix, iy));
    }
    const rtm::Plane32 full = rtm::jacobi(field, g, ww, hh, stages, nullptr);
    int bad = 0;
    for (int lo = 0; lo < ww; lo += core) {
      const int hi = std::min(lo + core, ww);
      const int read_lo = std::max(0, lo - stages), read_hi = std::min(ww, hi + stages), ws = read_hi - read_lo;
      rtm::Plane32 part(size_t(ws) * hh);
      rtm::Plane64 gpart(size_t(ws) * hh);
      for (int y = 0; y < hh; y++)
        for (int x = 0; x < ws; x++) {
          part[size_t(y) * ws + x] = field[size_t(y) * ww + read_lo + x];
          gpart[size_t(y) * ws + x] = g[size_t(y) * ww + read_lo + x];
        }
      const rtm::Plane32 out = rtm::jacobi(part, gpart, ws, hh, stages, nullptr);
      for (int y = 0; y < hh; y++)
        for (int x = lo; x < hi; x++) bad += out[size_t(y) * ws + x - read_lo] != full[size_t(y) * ww + x];
    }
    report("stripe windows with a halo of STAGES columns give exact cores", bad == 0, std::to_string(bad) + " wrong");
  }
}

// Scratchpad placement only when the four planes fit
void test_spad_fit() {
  bool ok = true;
  for (int h0 : {1080, 1500, 1600, 1700, 2160, 4095}) {
    uint64_t bytes = 0;
    for (int l = 3; l <= 4; l++) {
      const uint64_t w = uint64_t(std::ceil(1920 / std::pow(2.0, l))), h = uint64_t(std::ceil(h0 / std::pow(2.0, l)));
      bytes += h * ((8 * w + 31) / 32 * 32 + (4 * w + 31) / 32 * 32);
    }
    ok = ok && rtm::spad_fits(1920, h0) == (bytes <= 524288);
  }
  ok = ok && rtm::spad_fits(1920, 1080) && !rtm::spad_fits(1920, 2160);
  report("scratchpad used only when levels 3 and 4 fit", ok);

  // A 32 KiB scratchpad: 480 x 270 fits with 31,552 bytes, 480 x 400 needs 46,400
  bool small_ok = rtm::spad_fits(480, 270, 32768) && !rtm::spad_fits(480, 400, 32768) &&
                  rtm::spad_fits(480, 400, 65536) && rtm::spad_fits(128, 96, 32768);
  for (int h0 = 200; h0 <= 420; h0 += 20) {
    uint64_t bytes = 0;
    for (int l = 3; l <= 4; l++) {
      const uint64_t w = uint64_t(rtm::level_width(480, l)), h = uint64_t(rtm::level_height(h0, l));
      bytes += h * ((8 * w + 31) / 32 * 32 + (4 * w + 31) / 32 * 32);
    }
    small_ok = small_ok && rtm::spad_fits(480, h0, 32768) == (bytes <= 32768);
  }
  report("32 KiB scratchpad used only when levels 3 and 4 fit", small_ok);

  // The model places the planes by the size of its build
  Fixture fixture(480, 400, 4, false, 0, 0, true);
  for (int l = 0; l < 4; l++) fixture.cfg.caps[l] = 1;
  rtm::Build big = small_build(8, true), small = big;
  big.line_w = big.chain_w = 240;
  small = big;
  small.spad_kib = 32;
  rtm::Engine in_spad(big), in_work(small);
  auto spad_planes = [](const rtm::JobResult& result) {
    int count = 0;
    for (const rtm::PassResult& pass : result.passes)
      for (const rtm::PlaneWrite& plane : pass.writes) count += plane.spad;
    return count;
  };
  const rtm::JobResult placed = in_spad.run_job(fixture.cfg, fixture.reader(), {});
  const rtm::JobResult fallen = in_work.run_job(fixture.cfg, fixture.reader(), {});
  report("480 x 400 placed in 512 KiB and in the work buffer with 32 KiB",
         spad_planes(placed) > 0 && spad_planes(fallen) == 0 &&
             placed.expect.wr_bytes < fallen.expect.wr_bytes,
         std::to_string(spad_planes(placed)) + " and " + std::to_string(spad_planes(fallen)) + " scratchpad planes");
}

// A stop at deadline check k equals the stop point of its record
void test_check_stops() {
  bool ok = true;
  std::string text;
  for (int striped_build = 0; striped_build <= 1; striped_build++) {
    rtm::Build build = small_build(8, true);
    if (striped_build) build.chain_w = 40;
    Fixture fixture(striped_build ? 194 : 60, 40, striped_build ? 2 : 3, false, 0, 0, true);
    fixture.cfg.caps[0] = 3;
    fixture.cfg.caps[1] = striped_build ? 2 : 1;
    fixture.cfg.caps[2] = 0;
    rtm::Engine whole(build);
    const rtm::JobResult full = whole.run_job(fixture.cfg, fixture.reader(), {});
    ok = ok && full.write_out < 0 && full.checks == int(full.passes.size()) - 1;
    for (int k = 1; k <= full.checks; k++) {
      rtm::Engine by_check(build), by_point(build), by_second(build);
      rtm::StopPoint at;
      at.check = k;
      const rtm::JobResult cut = by_check.run_job(fixture.cfg, fixture.reader(), at);
      const rtm::StopPoint point{true, cut.expect.dl_level, cut.expect.dl_pass};
      const rtm::JobResult first = by_point.run_job(fixture.cfg, fixture.reader(), point, 1);
      const rtm::JobResult second = by_second.run_job(fixture.cfg, fixture.reader(), point, 2);
      const bool same = kinds_text(cut) == kinds_text(first) || kinds_text(cut) == kinds_text(second);
      ok = ok && cut.expect.deadline && cut.write_out == k && cut.checks == k && same;
      if (!same) text += kinds_text(cut) + "/ ";
    }
  }
  report("deadline stop by check index equals the stop point of its record", ok, text);
}

// Pack a descriptor from the field positions of the shared definitions
void put_field(uint32_t* words, int lsb, int bits, uint32_t value) {
  for (int b = 0; b < bits; b++) {
    const int bit = lsb + b;
    if ((value >> b) & 1) {
      words[bit / 32] |= 1u << (bit % 32);
    } else {
      words[bit / 32] &= ~(1u << (bit % 32));
    }
  }
}

void pack_desc(const rtm::JobCfg& c, uint32_t* words) {
  for (int i = 0; i < 19; i++) words[i] = 0;
  put_field(words, 0, 32, c.tag);
  put_field(words, 32, 2, c.flags);
  put_field(words, 34, 32, c.in_base);
  put_field(words, 66, 32, c.in_stride);
  put_field(words, 98, 32, c.pyr_base);
  put_field(words, 130, 32, c.prev_base);
  put_field(words, 162, 32, c.prev2_base);
  put_field(words, 194, 32, c.work_base);
  put_field(words, 226, 32, c.flow_base);
  put_field(words, 258, 32, c.flow_stride);
  put_field(words, 290, 32, c.conf_base);
  put_field(words, 322, 32, c.conf_stride);
  put_field(words, 354, 12, uint32_t(c.width));
  put_field(words, 366, 12, uint32_t(c.height));
  put_field(words, 378, 3, uint32_t(c.levels));
  put_field(words, 381, 1, c.tri);
  for (int l = 0; l < 4; l++) put_field(words, 382 + 8 * l, 8, uint32_t(c.caps[l]));
  put_field(words, 414, 16, c.thresh);
  put_field(words, 430, 32, c.budget);
  put_field(words, 462, 16, c.alpha2);
  put_field(words, 478, 9, uint32_t(c.k0));
  put_field(words, 487, 8, uint32_t(c.k1));
  put_field(words, 495, 8, uint32_t(c.k2));
  put_field(words, 503, 16, uint32_t(c.p0));
  put_field(words, 519, 16, uint32_t(c.p1));
  put_field(words, 535, 16, uint32_t(c.d1));
  put_field(words, 551, 16, c.gain);
  put_field(words, 567, 16, c.attr);
}

void test_descriptor_fields() {
  rtm::JobCfg c;
  c.tag = 0xA5A5F00D;
  c.flags = 3;
  c.in_base = 0x80000020;
  c.in_stride = 0xFFFFFFE0;
  c.pyr_base = 0x12345678;
  c.prev_base = 0x9ABCDEF0;
  c.prev2_base = 0x0F0F0F0F;
  c.work_base = 0xF0F0F0F0;
  c.flow_base = 0x11111111;
  c.flow_stride = 0x22222222;
  c.conf_base = 0x33333333;
  c.conf_stride = 0x44444444;
  c.width = 4095;
  c.height = 2049;
  c.levels = 7;
  c.tri = true;
  c.caps[0] = 255;
  c.caps[1] = 1;
  c.caps[2] = 128;
  c.caps[3] = 77;
  c.thresh = 0xFFFF;
  c.budget = 0xDEADBEEF;
  c.alpha2 = 0x8001;
  c.k0 = 511;
  c.k1 = 255;
  c.k2 = 129;
  c.p0 = 0xFFFF;
  c.p1 = 0x8000;
  c.d1 = 0x7FFF;
  c.gain = 0xFFFE;
  c.attr = 0xBEEF;
  uint32_t words[19];
  pack_desc(c, words);
  const rtm::JobCfg u = rtm::unpack_desc(words);
  bool ok = u.tag == c.tag && u.flags == c.flags && u.in_base == c.in_base && u.in_stride == c.in_stride &&
            u.pyr_base == c.pyr_base && u.prev_base == c.prev_base && u.prev2_base == c.prev2_base &&
            u.work_base == c.work_base && u.flow_base == c.flow_base && u.flow_stride == c.flow_stride &&
            u.conf_base == c.conf_base && u.conf_stride == c.conf_stride && u.width == c.width &&
            u.height == c.height && u.levels == c.levels && u.tri == c.tri && u.thresh == c.thresh &&
            u.budget == c.budget && u.alpha2 == c.alpha2 && u.k0 == c.k0 && u.k1 == c.k1 && u.k2 == c.k2 &&
            u.p0 == c.p0 && u.p1 == c.p1 && u.d1 == c.d1 && u.gain == c.gain && u.attr == c.attr;
  for (int l = 0; l < 4; l++) ok = ok && u.caps[l] == c.caps[l];
  ok = ok && (words[18] >> 23) == 0;

  // Completion status bits placed by hand
  uint32_t record[7] = {0x1234, (2u << 0) | (1u << 2) | (1u << 4) | (3u << 5) | (0x5u << 8) | (9u << 16) | (0x11u << 24),
                        0x04030201, 99, 1000, 2000, 3000};
  const rtm::Completion k = rtm::unpack_cmpl(record);
  ok = ok && k.tag == 0x1234 && k.outcome == 2 && k.seq_start && !k.no_flow && k.deadline && k.dl_level == 3 &&
       k.early_mask == 5 && k.dl_pass == 9 && k.err_code == 0x11 && k.passes[0] == 1 && k.passes[3] == 4 &&
       k.cycles == 99 && k.rd_bytes == 1000 && k.wr_bytes == 2000 && k.clamped == 3000;
  uint32_t again[7];
  rtm::pack_cmpl(k, again);
  for (int i = 0; i < 7; i++) ok = ok && again[i] == record[i];
  report("descriptor and completion fields", ok);
}

void write_raw(const std::string& path, const std::vector<uint16_t>& pixels) {
  std::FILE* file = std::fopen(path.c_str(), "wb");
  for (uint16_t p : pixels) {
    const uint8_t bytes[2] = {uint8_t(p), uint8_t(p >> 8)};
    std::fwrite(bytes, 1, 2, file);
  }
  std::fclose(file);
}

// Read the DPI memory a byte at a time, as the job check sees it
rtm::MemRead dpi_reader() {
  return [](uint32_t addr, uint32_t size, uint8_t* out) {
    for (uint32_t i = 0; i < size; i++) {
      unsigned int beat[8];
      rtm_dpi_mem_read_beat((addr + i) & ~31u, beat);
      const uint32_t b = (addr + i) & 31u;
      out[i] = uint8_t(beat[b / 4] >> (8 * (b % 4)));
    }
  };
}

// Replay the model's writes as AXI beats, rows of the planes of a pass interleaved
void replay(const rtm::JobResult& result, int skip_pass, uint32_t corrupt_addr) {
  for (size_t p = 0; p < result.passes.size(); p++) {
    const auto& pass = result.passes[p];
    if (int(p) == skip_pass) continue;
    uint32_t rows = 0;
    for (const auto& plane : pass.writes) rows = std::max(rows, plane.rows);
    for (uint32_t y = 0; y < rows; y++) {
      for (const auto& plane : pass.writes) {
        if (plane.spad || y >= plane.rows) continue;
        for (uint32_t column = 0; column < plane.row_bytes; column += 32) {
          unsigned int data[8] = {};
          const uint32_t bytes = std::min(32u, plane.row_bytes - column);
          for (uint32_t b = 0; b < bytes; b++)
            data[b / 4] |= uint32_t(plane.data[size_t(y) * plane.row_bytes + column + b]) << (8 * (b % 4));
          const uint32_t addr = plane.base + y * plane.stride + column;
          if (addr == corrupt_addr) data[3] ^= 0x100;
          rtm_dpi_mem_write_beat(addr, data, bytes == 32 ? 0xFFFFFFFFu : (1u << bytes) - 1);
        }
      }
    }
  }
}

// The job check against replayed model writes, clean and with faults
void test_dpi_check(const std::string& dir) {
  const int w = 52, h = 44;
  rtm_dpi_build(2, 960, 960, 1, 512, 1, 1);
  rtm_dpi_mem_clear();
  Fixture fixture(w, h, 3, false, 1.25, -0.75);
  rtm::JobCfg cfg = fixture.cfg;
  cfg.caps[0] = 2;
  cfg.caps[1] = 1;
  cfg.caps[2] = 3;

  // Load the frames through files and build the previous pyramid
  std::vector<uint16_t> cur(size_t(w) * h), prev(size_t(w) * h);
  for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++) {
      const uint32_t a = cfg.in_base + uint32_t(y) * cfg.in_stride + 2u * uint32_t(x);
      cur[size_t(y) * w + x] = uint16_t(fixture.memory[a] | (fixture.memory[a + 1] << 8));
    }
  const uint32_t prev_frame = cfg.in_base + cfg.in_stride * uint32_t(h) + 0x1000;
  for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++) prev[size_t(y) * w + x] = uint16_t(400 + ((x * 7 + y * 3) % 50));
  write_raw(dir + "/dpi_cur.raw", cur);
  write_raw(dir + "/dpi_prev.raw", prev);
  bool ok = rtm_dpi_case_frame((dir + "/dpi_cur.raw").c_str(), cfg.in_base, cfg.in_stride, w, h) == 0;
  ok = ok && rtm_dpi_case_frame((dir + "/dpi_prev.raw").c_str(), prev_frame, cfg.in_stride, w, h) == 0;
  ok = ok && rtm_dpi_case_pyramid(prev_frame, cfg.in_stride, w, h, 3, cfg.prev_base) == 0;
  ok = ok && rtm_dpi_case_frame((dir + "/missing.raw").c_str(), 0, 128, w, h) != 0;
  report("DPI frame and pyramid loads", ok);

  // Expected writes from a separate engine reading the DPI memory
  const rtm::MemRead reader = dpi_reader();
  rtm::Build build = small_build(2, true);
  uint32_t desc[19];
  uint32_t cmpl[7];
  struct Fault {
    const char* name;
    int skip_pass;
    bool corrupt;
    bool stray;
    bool wrong_count;
    rtm::StopPoint stop;
    bool expect_clean;
  };
  const Fault faults[] = {
      {"clean job", -1, false, false, false, {}, true},
      {"clean job with a deadline stop", -1, false, false, false, {true, 2, 1}, true},
      {"one corrupted pixel", -1, true, false, false, {}, false},
      {"a missing pass", 4, false, false, false, {}, false},
      {"a stray write", -1, false, true, false, {}, false},
      {"a wrong byte counter", -1, false, false, true, {}, false},
  };
  for (const Fault& fault : faults) {
    rtm::Engine engine(build);
    const rtm::JobResult result = engine.run_job(cfg, reader, fault.stop);
    uint32_t corrupt = ~0u;
    if (fault.corrupt) corrupt = result.passes.back().writes[0].base + 3 * result.passes.back().writes[0].stride;
    replay(result, fault.skip_pass, corrupt);
    if (fault.stray) {
      const unsigned int data[8] = {1, 2, 3, 4, 5, 6, 7, 8};
      rtm_dpi_mem_write_beat(cfg.flow_base - 32, data, 0xF);
    }
    rtm::Completion done = result.expect;
    if (fault.wrong_count) done.wr_bytes += 32;
    pack_desc(cfg, desc);
    rtm::pack_cmpl(done, cmpl);
    const int mismatches = rtm_dpi_job_check(desc, cmpl, 1);
    report(std::string("DPI job check, ") + fault.name, fault.expect_clean ? mismatches == 0 : mismatches > 0,
           std::to_string(mismatches) + " mismatches");
  }

  // Aborted job: writes inside the buffers pass, one outside fails
  {
    rtm::Engine engine(build);
    const rtm::JobResult result = engine.run_job(cfg, reader, {});
    rtm::JobResult partial;
    partial.passes.assign(result.passes.begin(), result.passes.begin() + 3);
    replay(partial, -1, ~0u);
    rtm::Completion aborted;
    aborted.tag = cfg.tag;
    aborted.outcome = 2;
    pack_desc(cfg, desc);
    rtm::pack_cmpl(aborted, cmpl);
    const int inside = rtm_dpi_job_check(desc, cmpl, 1);
    replay(partial, -1, ~0u);
    const unsigned int data[8] = {};
    rtm_dpi_mem_write_beat(cfg.conf_base + cfg.conf_stride * 30, data, 0x1);
    const int outside = rtm_dpi_job_check(desc, cmpl, 1);
    report("DPI job check, aborted job buffers", inside == 0 && outside > 0,
           std::to_string(inside) + " and " + std::to_string(outside) + " mismatches");
  }

  // Descriptor errors must carry the model's code and write nothing
  {
    rtm::JobCfg bad = cfg;
    bad.alpha2 = 0;
    rtm::Completion error;
    error.tag = bad.tag;
    error.outcome = 1;
    error.err_code = 7;
    pack_desc(bad, desc);
    rtm::pack_cmpl(error, cmpl);
    const int right = rtm_dpi_job_check(desc, cmpl, 1);
    error.err_code = 6;
    rtm::pack_cmpl(error, cmpl);
    const int wrong = rtm_dpi_job_check(desc, cmpl, 1);
    report("DPI job check, descriptor error code", right == 0 && wrong > 0,
           std::to_string(right) + " and " + std::to_string(wrong) + " mismatches");
  }

  // SPILL beats before a preemption mark or a RESTORE mark, against the live image
  {
    rtm::Engine engine(build);
    const rtm::JobResult result = engine.run_job(cfg, reader, {});
    enum Mark { None, Preemption, Restore };
    struct Spill {
      const char* name;
      size_t boundary;
      int flip;           // beat whose first byte is flipped, -1 for none
      Mark mark;
      bool counted;       // image bytes added to the record
      bool expect_clean;
    };
    const Spill spills[] = {
        {"clean SPILL of A(3) after SOLVE0", 1, -1, Preemption, true, true},
        {"clean SPILL of B(3) after FINAL", 3, -1, Preemption, true, true},
        {"clean preemption after PYR with no image", 0, -1, Preemption, true, true},
        {"a SPILL byte wrong", 1, 5, Preemption, true, false},
        {"SPILL bytes left out of the counters", 1, -1, Preemption, false, false},
        {"SPILL beats with no preemption after them", 1, -1, None, true, false},
        {"SPILL of A(3) read back at once", 1, -1, Restore, true, true},
        {"SPILL read back at once, a byte wrong", 1, 5, Restore, true, false},
        {"SPILL read back at once, left out of the counters", 1, -1, Restore, false, false},
        {"RESTORE mark with no image after PYR", 0, -1, Restore, true, false},
    };
    for (const Spill& spill : spills) {
      // Scratchpad after the boundary, from the model's scratchpad writes
      std::vector<uint8_t> spad(512 * 1024, 0);
      for (size_t p = 0; p <= spill.boundary; p++) {
        for (const auto& plane : result.passes[p].writes) {
          if (!plane.spad) continue;
          for (uint32_t y = 0; y < plane.rows; y++)
            for (uint32_t x = 0; x < plane.row_bytes; x++)
              spad[plane.base + y * plane.stride + x] = plane.data[size_t(y) * plane.row_bytes + x];
        }
      }

      // Live image: A(3) inside level 3, B(3) after it, nothing after PYR
      const int w3 = rtm::level_width(cfg.width, 3), h3 = rtm::level_height(cfg.height, 3);
      uint32_t from = 0, to = 0, bytes = 0;
      if (spill.boundary == 1) {
        from = rtm::spad_grad_offset(cfg.width, cfg.height, 3);
        to = cfg.work_base + rtm::work_grad_offset(cfg.width, cfg.height, 3);
        bytes = uint32_t(h3) * (rtm::grad_stride(w3) + rtm::flow_stride(w3));
      } else if (spill.boundary == 3) {
        from = rtm::spad_du_offset(cfg.width, cfg.height, 3);
        to = cfg.work_base + rtm::work_du_offset(cfg.width, cfg.height, 3);
        bytes = uint32_t(h3) * rtm::flow_stride(w3);
      }

      rtm::JobResult before, after;
      before.passes.assign(result.passes.begin(), result.passes.begin() + long(spill.boundary) + 1);
      after.passes.assign(result.passes.begin() + long(spill.boundary) + 1, result.passes.end());
      replay(before, -1, ~0u);
      for (uint32_t offset = 0; offset < bytes; offset += 32) {
        unsigned int data[8] = {};
        for (uint32_t b = 0; b < 32; b++) data[b / 4] |= uint32_t(spad[from + offset + b]) << (8 * (b % 4));
        if (int(offset / 32) == spill.flip) data[0] ^= 1;
        rtm_dpi_mem_write_beat(to + offset, data, 0xFFFFFFFFu);
      }
      if (spill.mark == Preemption) rtm_dpi_log_mark(0);
      if (spill.mark == Restore) rtm_dpi_log_restore(0);
      replay(after, -1, ~0u);

      rtm::Completion done = result.expect;
      if (spill.counted) {
        done.rd_bytes += bytes;
        done.wr_bytes += bytes;
      }
      pack_desc(cfg, desc);
      rtm::pack_cmpl(done, cmpl);
      const int mismatches = rtm_dpi_job_check(desc, cmpl, 1);
      int boundary = -2, kind = 0, level = 0, next_level = 0, segments = 0, spilled = 0;
      if (rtm_dpi_spill_count() > 0) rtm_dpi_spill_info(0, &boundary, &kind, &level, &next_level, &segments, &spilled);
      const bool kept = rtm_dpi_spill_count() > 0 && rtm_dpi_spill_kept(0) == 1;
      const bool matched = !spill.expect_clean ||
                           (boundary >= 0 && uint32_t(spilled) == bytes && kept == (spill.mark == Restore));
      report(std::string("DPI job check, ") + spill.name,
             (spill.expect_clean ? mismatches == 0 : mismatches > 0) && matched,
             std::to_string(mismatches) + " mismatches, matched after pass " + std::to_string(boundary) + " with " +
                 std::to_string(spilled) + " image bytes");
    }
  }

  // Two SPILLs of one job under the saved flags of its planes
  {
    enum Mark { Preemption, Restore };
    struct Plane {
      uint32_t spad, work, bytes;
    };
    struct Stop {
      size_t boundary;
      std::vector<Plane> planes;  // copied by the SPILL, in order
      Mark mark;
    };
    struct Scenario {
      const char* name;
      int level2_cap;
      std::vector<Stop> stops;
      uint32_t restored, spilled;  // image bytes added to the record
      bool expect_clean;
    };
    const int w3 = rtm::level_width(cfg.width, 3), h3 = rtm::level_height(cfg.height, 3);
    const Plane grad3 = {rtm::spad_grad_offset(cfg.width, cfg.height, 3),
                         cfg.work_base + rtm::work_grad_offset(cfg.width, cfg.height, 3),
                         uint32_t(h3) * rtm::grad_stride(w3)};
    const Plane du3 = {rtm::spad_du_offset(cfg.width, cfg.height, 3),
                       cfg.work_base + rtm::work_du_offset(cfg.width, cfg.height, 3),
                       uint32_t(h3) * rtm::flow_stride(w3)};
    const Plane block3 = {grad3.spad, grad3.work, grad3.bytes + du3.bytes};

    // Level 2 with a cap of 1 runs SOLVE0 and PROP, with a cap of 3 SOLVE0, SOLVE and FINAL
    const Scenario scenarios[] = {
        {"A(3), then du(3) alone after SOLVE at level 3", 1,
         {{1, {block3}, Preemption}, {2, {du3}, Preemption}}, 2 * block3.bytes, block3.bytes + du3.bytes, true},
        {"A(3) read back at once, then du(3) alone", 1,
         {{1, {block3}, Restore}, {2, {du3}, Preemption}}, 2 * block3.bytes, block3.bytes + du3.bytes, true},
        {"A(3), then A(3) whole again after SOLVE", 1,
         {{1, {block3}, Preemption}, {2, {block3}, Preemption}}, 2 * block3.bytes, 2 * block3.bytes, false},
        {"A(3), then du(3) alone, counted as two whole images", 1,
         {{1, {block3}, Preemption}, {2, {du3}, Preemption}}, 2 * block3.bytes, 2 * block3.bytes, false},
        {"A(3), then G(3) alone after SOLVE", 1,
         {{1, {block3}, Preemption}, {2, {grad3}, Preemption}}, 2 * block3.bytes, block3.bytes + grad3.bytes, false},
        {"A(3), then B(3) after FINAL, which wrote du(3)", 1,
         {{1, {block3}, Preemption}, {3, {du3}, Preemption}}, block3.bytes + du3.bytes, block3.bytes + du3.bytes,
         true},
        {"B(3) after FINAL, then no SPILL after SOLVE0 at level 2, which leaves it saved", 1,
         {{3, {du3}, Preemption}, {4, {}, Preemption}}, 2 * du3.bytes, du3.bytes, true},
        {"B(3) after FINAL, then B(3) again after SOLVE0 at level 2", 1,
         {{3, {du3}, Preemption}, {4, {du3}, Preemption}}, 2 * du3.bytes, 2 * du3.bytes, false},
        {"B(3) after SOLVE0 at level 2, then no SPILL after SOLVE", 3,
         {{4, {du3}, Preemption}, {5, {}, Preemption}}, 2 * du3.bytes, du3.bytes, true},
        {"B(3) after SOLVE0 at level 2, then B(3) again after SOLVE", 3,
         {{4, {du3}, Preemption}, {5, {du3}, Preemption}}, 2 * du3.bytes, 2 * du3.bytes, false},
        {"B(3) after SOLVE0 at level 2, no SPILL after SOLVE, RESTORE left out", 3,
         {{4, {du3}, Preemption}, {5, {}, Preemption}}, du3.bytes, du3.bytes, false},
    };
    for (const Scenario& scenario : scenarios) {
      rtm::JobCfg job = cfg;
      job.caps[1] = scenario.level2_cap;
      rtm::Engine engine(build);
      const rtm::JobResult result = engine.run_job(job, reader, {});

      // Replay the passes up to each stop, then its SPILL from the model's
      // scratchpad at that boundary, then its mark
      std::vector<uint8_t> spad(512 * 1024, 0);
      size_t next = 0;
      for (const Stop& stop : scenario.stops) {
        rtm::JobResult part;
        part.passes.assign(result.passes.begin() + long(next), result.passes.begin() + long(stop.boundary) + 1);
        replay(part, -1, ~0u);
        for (const auto& pass : part.passes) {
          for (const auto& plane : pass.writes) {
            if (!plane.spad) continue;
            for (uint32_t y = 0; y < plane.rows; y++)
              for (uint32_t x = 0; x < plane.row_bytes; x++)
                spad[plane.base + y * plane.stride + x] = plane.data[size_t(y) * plane.row_bytes + x];
          }
        }
        for (const Plane& plane : stop.planes) {
          for (uint32_t offset = 0; offset < plane.bytes; offset += 32) {
            unsigned int data[8] = {};
            for (uint32_t b = 0; b < 32; b++) data[b / 4] |= uint32_t(spad[plane.spad + offset + b]) << (8 * (b % 4));
            rtm_dpi_mem_write_beat(plane.work + offset, data, 0xFFFFFFFFu);
          }
        }
        if (stop.mark == Preemption) rtm_dpi_log_mark(0);
        if (stop.mark == Restore) rtm_dpi_log_restore(0);
        next = stop.boundary + 1;
      }
      rtm::JobResult rest;
      rest.passes.assign(result.passes.begin() + long(next), result.passes.end());
      replay(rest, -1, ~0u);

      rtm::Completion done = result.expect;
      done.rd_bytes += scenario.restored;
      done.wr_bytes += scenario.spilled;
      pack_desc(job, desc);
      rtm::pack_cmpl(done, cmpl);
      const int mismatches = rtm_dpi_job_check(desc, cmpl, 1);

      // A clean run matches every stop at its boundary with the bytes of its planes
      bool matched = rtm_dpi_spill_count() == int(scenario.stops.size());
      std::string seen;
      for (int k = 0; k < rtm_dpi_spill_count(); k++) {
        int boundary = -2, kind = 0, level = 0, next_level = 0, segments = 0, bytes = 0;
        rtm_dpi_spill_info(k, &boundary, &kind, &level, &next_level, &segments, &bytes);
        const int written = rtm_dpi_spill_written(k);
        seen += (k ? ", " : "") + std::to_string(written) + " of " + std::to_string(bytes) + " bytes after pass " +
                std::to_string(boundary);
        if (size_t(k) < scenario.stops.size()) {
          uint32_t planes = 0;
          for (const Plane& plane : scenario.stops[size_t(k)].planes) planes += plane.bytes;
          matched = matched && boundary == int(scenario.stops[size_t(k)].boundary) && uint32_t(written) == planes;
        }
      }
      report(std::string("DPI job check, saved planes, ") + scenario.name,
             scenario.expect_clean ? mismatches == 0 && matched : mismatches > 0,
             std::to_string(mismatches) + " mismatches, SPILLs " + seen);
    }
  }

  // A preemption after the last pass only of a job that its first deadline
  // check cut after PYR
  {
    rtm::StopPoint first;
    first.check = 1;
    rtm::Engine cut_engine(build), full_engine(build);
    const rtm::JobResult cut = cut_engine.run_job(cfg, reader, first);
    const rtm::JobResult full = full_engine.run_job(cfg, reader, {});
    struct Case {
      const char* name;
      const rtm::JobResult* result;
      bool expect_clean;
    };
    const Case cases[] = {
        {"preemption after PYR of a job cut there", &cut, true},
        {"preemption after the last pass of a job with flow", &full, false},
    };
    for (const Case& item : cases) {
      replay(*item.result, -1, ~0u);
      rtm_dpi_log_mark(0);
      pack_desc(cfg, desc);
      rtm::pack_cmpl(item.result->expect, cmpl);
      const int mismatches = rtm_dpi_job_check(desc, cmpl, 1);
      const bool shape = item.result != &cut || (cut.passes.size() == 1 && cut.expect.no_flow && cut.expect.deadline);
      report(std::string("DPI job check, ") + item.name,
             shape && (item.expect_clean ? mismatches == 0 : mismatches > 0),
             std::to_string(mismatches) + " mismatches, " + std::to_string(item.result->passes.size()) + " passes");
    }
  }
}

// The job check accepts either reading of a stop point at a striped level
void test_dpi_stripes(const std::string& dir) {
  const int w = 100, h = 60;
  rtm_dpi_build(8, 960, 40, 1, 512, 1, 1);
  rtm_dpi_mem_clear();
  Fixture fixture(w, h, 2, false, 1.5, -1.0);
  rtm::JobCfg cfg = fixture.cfg;
  cfg.caps[0] = 3;
  cfg.caps[1] = 2;
  std::vector<uint16_t> cur(size_t(w) * h), prev(size_t(w) * h);
  for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++) {
      const uint32_t a = cfg.in_base + uint32_t(y) * cfg.in_stride + 2u * uint32_t(x);
      const uint32_t b = fixture.prev_frame + uint32_t(y) * cfg.in_stride + 2u * uint32_t(x);
      cur[size_t(y) * w + x] = uint16_t(fixture.memory[a] | (fixture.memory[a + 1] << 8));
      prev[size_t(y) * w + x] = uint16_t(fixture.memory[b] | (fixture.memory[b + 1] << 8));
    }
  write_raw(dir + "/stripe_cur.raw", cur);
  write_raw(dir + "/stripe_prev.raw", prev);
  bool ok = rtm_dpi_case_frame((dir + "/stripe_cur.raw").c_str(), cfg.in_base, cfg.in_stride, w, h) == 0;
  ok = ok && rtm_dpi_case_frame((dir + "/stripe_prev.raw").c_str(), fixture.prev_frame, cfg.in_stride, w, h) == 0;
  ok = ok && rtm_dpi_case_pyramid(fixture.prev_frame, cfg.in_stride, w, h, 2, cfg.prev_base) == 0;

  rtm::Build build = small_build(8, true);
  build.chain_w = 40;
  uint32_t desc[19], cmpl[7];
  pack_desc(cfg, desc);
  int results[3];
  const rtm::MemRead reader = fixture.reader();
  for (int occurrence = 1; occurrence <= 3; occurrence++) {
    rtm::Engine engine(build);
    const rtm::JobResult result = engine.run_job(cfg, reader, {true, 1, 0}, occurrence == 3 ? 1 : occurrence);
    replay(result, -1, ~0u);
    rtm::Completion done = result.expect;
    if (occurrence == 3) done.clamped += 1;
    rtm::pack_cmpl(done, cmpl);
    results[occurrence - 1] = rtm_dpi_job_check(desc, cmpl, 1);
  }
  report("DPI job check, both readings of a striped stop point", ok && results[0] == 0 && results[1] == 0 && results[2] > 0,
         std::to_string(results[0]) + ", " + std::to_string(results[1]) + " and " + std::to_string(results[2]) +
             " mismatches");

  // A preemption after GRAD at a striped coarsest level, of a job that the
  // check before its first SOLVE ended there, and of the same job run on
  rtm::JobCfg single = cfg;
  single.levels = 1;
  single.caps[0] = 2;
  pack_desc(single, desc);
  rtm::Engine cut_engine(build), full_engine(build);
  const rtm::JobResult cut = cut_engine.run_job(single, reader, {true, 1, 0}, 2);
  const rtm::JobResult full = full_engine.run_job(single, reader, {});
  const bool shape = cut.passes.size() == 2 && cut.passes[1].kind == 6 && cut.passes[1].level == 1 &&
                     cut.expect.deadline && cut.expect.no_flow;
  int after_grad[2];
  const rtm::JobResult* runs[2] = {&cut, &full};
  for (int k = 0; k < 2; k++) {
    replay(*runs[k], -1, ~0u);
    rtm_dpi_log_mark(0);
    rtm::pack_cmpl(runs[k]->expect, cmpl);
    after_grad[k] = rtm_dpi_job_check(desc, cmpl, 1);
  }
  report("DPI job check, preemption after GRAD at a striped coarsest level of a job cut there",
         ok && shape && after_grad[0] == 0 && after_grad[1] > 0,
         kinds_text(cut) + "cut with " + std::to_string(after_grad[0]) + " mismatches, " + kinds_text(full) +
             "run on with " + std::to_string(after_grad[1]));
}

// SPILL of the live image at the boundary after GRAD at a striped coarsest
// level held in the scratchpad, of a job that the check before its first
// SOLVE then ended without flow
void test_dpi_spill_after_grad(const std::string& dir) {
  const int w = 344, h = 32;
  rtm_dpi_build(8, 960, 40, 1, 512, 1, 1);
  rtm_dpi_mem_clear();
  Fixture fixture(w, h, 3, false, 1.5, -1.0);
  rtm::JobCfg cfg = fixture.cfg;
  cfg.caps[0] = 2;
  cfg.caps[1] = 2;
  cfg.caps[2] = 2;

  // Load the frames and the previous pyramid into the DPI memory
  std::vector<uint16_t> cur(size_t(w) * h), prev(size_t(w) * h);
  for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++) {
      const uint32_t a = cfg.in_base + uint32_t(y) * cfg.in_stride + 2u * uint32_t(x);
      const uint32_t b = fixture.prev_frame + uint32_t(y) * cfg.in_stride + 2u * uint32_t(x);
      cur[size_t(y) * w + x] = uint16_t(fixture.memory[a] | (fixture.memory[a + 1] << 8));
      prev[size_t(y) * w + x] = uint16_t(fixture.memory[b] | (fixture.memory[b + 1] << 8));
    }
  write_raw(dir + "/grad_spill_cur.raw", cur);
  write_raw(dir + "/grad_spill_prev.raw", prev);
  bool ok = rtm_dpi_case_frame((dir + "/grad_spill_cur.raw").c_str(), cfg.in_base, cfg.in_stride, w, h) == 0;
  ok = ok && rtm_dpi_case_frame((dir + "/grad_spill_prev.raw").c_str(), fixture.prev_frame, cfg.in_stride, w, h) == 0;
  ok = ok && rtm_dpi_case_pyramid(fixture.prev_frame, cfg.in_stride, w, h, 3, cfg.prev_base) == 0;

  // Cut before the first SOLVE at level 3, after GRAD, and before GRAD, after PYR
  rtm::Build build = small_build(8, true);
  build.chain_w = 40;
  const rtm::MemRead reader = fixture.reader();
  rtm::StopPoint first;
  first.check = 1;
  rtm::Engine grad_engine(build), pyr_engine(build);
  const rtm::JobResult after_grad = grad_engine.run_job(cfg, reader, {true, 3, 0}, 2);
  const rtm::JobResult after_pyr = pyr_engine.run_job(cfg, reader, first);
  const int w3 = rtm::level_width(w, 3), h3 = rtm::level_height(h, 3);
  const uint32_t block_spad = rtm::spad_grad_offset(w, h, 3);
  const uint32_t block_work = cfg.work_base + rtm::work_grad_offset(w, h, 3);
  const uint32_t block_bytes = uint32_t(h3) * (rtm::grad_stride(w3) + rtm::flow_stride(w3));
  const bool shape = ok && w3 > 40 && after_grad.passes.size() == 2 && after_grad.passes[1].kind == 6 &&
                     after_grad.passes[1].level == 3 && after_grad.expect.deadline && after_grad.expect.no_flow &&
                     after_grad.expect.dl_level == 3 && after_pyr.passes.size() == 1 &&
                     after_pyr.expect.deadline && after_pyr.expect.no_flow;
  report("DPI job check, a job cut after GRAD at a striped level 3 in the scratchpad, and one cut after PYR", shape,
         kinds_text(after_grad) + "and " + kinds_text(after_pyr) + "level 3 " + std::to_string(w3) + " x " +
             std::to_string(h3));

  enum Mark { None, Preemption, Restore };
  struct Case {
    const char* name;
    const rtm::JobResult* result;
    uint32_t spill;  // bytes of A(3) from its start written before the mark
    int flip;        // beat whose first byte is flipped, -1 for none
    Mark mark;
    bool counted;    // image bytes added to the record
    bool expect_clean;
  };
  const uint32_t grad_bytes = uint32_t(h3) * rtm::grad_stride(w3);
  const Case cases[] = {
      {"SPILL of A(3) after GRAD, then refused", &after_grad, block_bytes, -1, Preemption, true, true},
      {"SPILL of A(3) after GRAD read back at once, then refused", &after_grad, block_bytes, -1, Restore, true, true},
      {"SPILL of G(3) alone after GRAD", &after_grad, grad_bytes, -1, Preemption, true, false},
      {"SPILL of A(3) after GRAD with a G byte wrong", &after_grad, block_bytes, 0, Preemption, true, false},
      {"SPILL of A(3) after GRAD left out of the counters", &after_grad, block_bytes, -1, Preemption, false, false},
      {"SPILL of A(3) after PYR of a job cut there, with no image", &after_pyr, block_bytes, -1, Preemption, true,
       false},
  };
  uint32_t desc[19], cmpl[7];
  pack_desc(cfg, desc);
  for (const Case& item : cases) {
    // Scratchpad after the last pass, from the model's scratchpad writes
    std::vector<uint8_t> spad(512 * 1024, 0);
    for (const auto& pass : item.result->passes) {
      for (const auto& plane : pass.writes) {
        if (!plane.spad) continue;
        for (uint32_t y = 0; y < plane.rows; y++)
          for (uint32_t x = 0; x < plane.row_bytes; x++)
            spad[plane.base + y * plane.stride + x] = plane.data[size_t(y) * plane.row_bytes + x];
      }
    }

    // Replay the passes, then the SPILL beats and the mark
    replay(*item.result, -1, ~0u);
    for (uint32_t offset = 0; offset < item.spill; offset += 32) {
      unsigned int data[8] = {};
      for (uint32_t b = 0; b < 32; b++) data[b / 4] |= uint32_t(spad[block_spad + offset + b]) << (8 * (b % 4));
      if (int(offset / 32) == item.flip) data[0] ^= 1;
      rtm_dpi_mem_write_beat(block_work + offset, data, 0xFFFFFFFFu);
    }
    if (item.mark == Preemption) rtm_dpi_log_mark(0);
    if (item.mark == Restore) rtm_dpi_log_restore(0);

    rtm::Completion done = item.result->expect;
    if (item.counted) {
      done.rd_bytes += block_bytes;
      done.wr_bytes += item.spill;
    }
    rtm::pack_cmpl(done, cmpl);
    const int mismatches = rtm_dpi_job_check(desc, cmpl, 1);

    // A clean run matches the SPILL to the boundary after GRAD, before level 3
    int boundary = -2, kind = 0, level = 0, next_level = 0, segments = 0, bytes = 0;
    if (rtm_dpi_spill_count() > 0) rtm_dpi_spill_info(0, &boundary, &kind, &level, &next_level, &segments, &bytes);
    const int written = rtm_dpi_spill_count() > 0 ? rtm_dpi_spill_written(0) : 0;
    const bool kept = rtm_dpi_spill_count() > 0 && rtm_dpi_spill_kept(0) == 1;
    const bool matched = rtm_dpi_spill_count() == 1 && boundary == 1 && kind == 6 && level == 3 &&
                         next_level == 3 && segments == 1 && uint32_t(bytes) == block_bytes &&
                         uint32_t(written) == block_bytes && kept == (item.mark == Restore);
    report(std::string("DPI job check, ") + item.name,
           shape && (item.expect_clean ? mismatches == 0 && matched : mismatches > 0),
           std::to_string(mismatches) + " mismatches, matched after pass " + std::to_string(boundary) +
               " before level " + std::to_string(next_level) + " with " + std::to_string(written) + " of " +
               std::to_string(bytes) + " image bytes, A(3) has " + std::to_string(block_bytes));
  }
}

// Two chains: the pair's width decides stripes and the size check, and the
// output equals one chain over the whole line
void test_two_chains() {
  rtm::Build pair = small_build(8, true);
  pair.chains = 2;
  pair.chain_w = 60;
  rtm::Build limit = pair;
  limit.chain_w = 20;
  report("pair widths", pair.pair_w() == 96 && pair.stripe_w() == 96 && pair.can_stripe() &&
                            limit.pair_w() == 16 && !limit.can_stripe(),
         std::to_string(pair.pair_w()) + " and " + std::to_string(limit.pair_w()));

  // A level of 17 columns is past a pair of 16 that cannot stripe
  Fixture narrow(32, 40, 2, false, 1.0, 0.5);
  rtm::JobCfg cfg = narrow.cfg;
  const int at_limit = rtm::validate_job(limit, cfg);
  cfg.width = 33;
  cfg.in_stride = 96;
  const int past = rtm::validate_job(limit, cfg);
  rtm::Build one = limit;
  one.chains = 1;
  report("size check at the pair's limit", at_limit == 0 && past == 0x01 && rtm::validate_job(one, cfg) == 0,
         std::to_string(at_limit) + " at 16 columns, " + std::to_string(past) + " at 17");

  // Levels of 200 and 100 columns in stripes of 80 core columns
  Fixture wide(400, 40, 2, false, 1.5, -1.0);
  wide.cfg.caps[0] = 3;
  wide.cfg.caps[1] = 2;
  rtm::Build whole = small_build(8, true);
  whole.chain_w = 960;
  whole.line_w = 960;
  pair.line_w = 960;
  rtm::Engine engine_whole(whole), engine_pair(pair);
  const rtm::JobResult a = engine_whole.run_job(wide.cfg, wide.reader(), {});
  const rtm::JobResult b = engine_pair.run_job(wide.cfg, wide.reader(), {});
  bool same = !a.passes.empty() && !b.passes.empty() && a.passes.back().writes.size() == 2 &&
              b.passes.back().writes.size() == 2;
  for (size_t i = 0; same && i < 2; i++) same = a.passes.back().writes[i].data == b.passes.back().writes[i].data;
  report("two-chain stripes give the one-chain output", same && kinds_text(b) == "PYR G2 S2 S2 P2 G1 S1 S1 S1 P1 ",
         kinds_text(b));
}

// The job check keeps the pyramid record across jobs and drops it on errors
void test_dpi_sequence(const std::string& dir) {
  rtm_dpi_build(4, 960, 960, 0, 512, 1, 0);
  rtm_dpi_mem_clear();
  Fixture fixture(48, 40, 2, false, 1.0, 0.5);
  rtm::JobCfg cfg = fixture.cfg;
  cfg.flags = 0;
  cfg.caps[0] = 2;
  cfg.caps[1] = 1;

  // Load the level-0 frame as a raw file at its base
  std::vector<uint8_t> frame(fixture.memory.begin() + cfg.in_base,
                             fixture.memory.begin() + cfg.in_base + cfg.in_stride * uint32_t(cfg.height));
  std::FILE* file = std::fopen((dir + "/sequence_frame.raw").c_str(), "wb");
  std::fwrite(frame.data(), 1, frame.size(), file);
  std::fclose(file);
  bool ok = rtm_dpi_mem_load_file((dir + "/sequence_frame.raw").c_str(), cfg.in_base) == 0;
  unsigned int beat[8];
  rtm_dpi_mem_read_beat(cfg.in_base + 64, beat);
  ok = ok && beat[0] == (uint32_t(frame[64]) | (uint32_t(frame[65]) << 8) | (uint32_t(frame[66]) << 16) |
                         (uint32_t(frame[67]) << 24));
  ok = ok && rtm_dpi_mem_load_file((dir + "/missing.raw").c_str(), 0) != 0;
  report("DPI raw file load", ok);

  // Run each job on a private engine that follows the same record
  rtm::Build build = small_build(4, false);
  build.tri_en = false;
  rtm::Engine shadow(build);
  uint32_t desc[19], cmpl[7];
  auto run = [&](const rtm::JobCfg& job, int outcome) {
    pack_desc(job, desc);
    if (outcome) {
      rtm::Completion failed;
      failed.tag = job.tag;
      failed.outcome = outcome;
      failed.err_code = outcome == 1 ? 0x10 : 0;
      shadow.reset();
      rtm::pack_cmpl(failed, cmpl);
      return std::make_pair(rtm_dpi_job_check(desc, cmpl, 1), std::string("error"));
    }
    const rtm::JobResult result = shadow.run_job(job, dpi_reader(), {});
    replay(result, -1, ~0u);
    rtm::pack_cmpl(result.expect, cmpl);
    return std::make_pair(rtm_dpi_job_check(desc, cmpl, 1), kinds_text(result));
  };
  rtm::JobCfg second = cfg;
  second.prev_base = cfg.pyr_base;
  second.pyr_base = cfg.prev_base;
  const auto a = run(cfg, 0);
  const auto b = run(second, 0);
  const auto c = run(second, 1);
  const auto d = run(second, 0);
  report("DPI job check across a sequence start, a flow job and an error",
         a.first == 0 && a.second == "PYR " && b.first == 0 && b.second == "PYR S02 P2 S01 F1 " && c.first == 0 &&
             d.first == 0 && d.second == "PYR ",
         a.second + "/ " + b.second + "/ " + d.second);

  // A record that claims flow on a sequence start is caught
  rtm::JobCfg fresh = cfg;
  fresh.tag = 99;
  fresh.prev_base = cfg.work_base;
  pack_desc(fresh, desc);
  rtm::Completion claimed;
  claimed.tag = 99;
  rtm::pack_cmpl(claimed, cmpl);
  report("DPI job check catches a missed sequence start", rtm_dpi_job_check(desc, cmpl, 1) > 0);
}

std::vector<uint8_t> read_all(const std::string& path) {
  std::vector<uint8_t> bytes;
  std::FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) return bytes;
  int c;
  while ((c = std::fgetc(file)) != EOF) bytes.push_back(uint8_t(c));
  std::fclose(file);
  return bytes;
}

// The command line program must give the engine's output planes unpadded
void test_command_line(const std::string& dir, const std::string& program) {
  for (int tri = 0; tri <= 1; tri++) {
    const std::string name = std::string("command line run, ") + (tri ? "three-frame" : "two-frame");
    if (program.empty()) {
      report(name, false, "program path not given");
      continue;
    }
    const int w = 90, h = 70;
    Fixture fixture(w, h, 2, tri, 1.5, -1.0);
    fixture.cfg.caps[0] = 2;
    fixture.cfg.caps[1] = 3;
    rtm::Engine engine(rtm::Build{});
    const rtm::JobResult result = engine.run_job(fixture.cfg, fixture.reader(), {});

    // Write the frames unpadded
    auto dump = [&](uint32_t base, const std::string& path) {
      std::vector<uint16_t> pixels(size_t(w) * h);
      for (int y = 0; y < h; y++)
        for (int x = 0; x < w; x++) {
          const uint32_t addr = base + uint32_t(y) * fixture.cfg.in_stride + 2u * uint32_t(x);
          pixels[size_t(y) * w + x] = uint16_t(fixture.memory[addr] | (fixture.memory[addr + 1] << 8));
        }
      write_raw(path, pixels);
    };
    dump(fixture.cfg.in_base, dir + "/cli_cur.raw");
    dump(fixture.prev_frame, dir + "/cli_prev.raw");
    dump(fixture.prev2_frame, dir + "/cli_prev2.raw");
    std::remove((dir + "/cli_flow.raw").c_str());
    std::remove((dir + "/cli_conf.raw").c_str());
    std::string command = program + " --width 90 --height 70 --levels 2 --caps 2,3,0,0 --prev " + dir +
                          "/cli_prev.raw --cur " + dir + "/cli_cur.raw --flow " + dir + "/cli_flow.raw --conf " +
                          dir + "/cli_conf.raw";
    if (tri) command += " --tri --prev2 " + dir + "/cli_prev2.raw";
    const int status = std::system(command.c_str());

    // Strip the strides of the engine's output planes
    const auto& last = result.passes.back();
    std::vector<uint8_t> flow, conf;
    for (uint32_t y = 0; y < last.writes[0].rows; y++) {
      const auto* row = &last.writes[0].data[size_t(y) * last.writes[0].row_bytes];
      flow.insert(flow.end(), row, row + last.writes[0].row_bytes);
      const auto* crow = &last.writes[1].data[size_t(y) * last.writes[1].row_bytes];
      conf.insert(conf.end(), crow, crow + last.writes[1].row_bytes);
    }
    const bool ok = status == 0 && read_all(dir + "/cli_flow.raw") == flow && read_all(dir + "/cli_conf.raw") == conf &&
                    flow.size() == size_t(4) * 45 * 35;
    report(name, ok, "exit status " + std::to_string(status));
  }
}

}  // namespace

int main(int argc, char** argv) {
  const std::string dir = argc > 1 ? argv[1] : ".";
  const std::string program = argc > 2 ? argv[2] : "";
  std::printf("Rotuma-OFA model test\n");
  test_recip_of_x();
  test_recip_alpha();
  test_recip_random();
  test_level_sizes();
  test_layout();
  test_median();
  test_jacobi_uniform();
  test_pyramid_constant();
  test_jacobi_double();
  test_jacobi_pixel();
  test_change_sum();
  test_warp_double();
  test_upsample_double();
  test_pyramid_double();
  test_grad_double();
  test_confidence_double();
  test_pass_sequences();
  test_byte_counts();
  test_sequence_start();
  test_validation();
  test_output_planes();
  test_translation();
  test_stripes();
  test_two_chains();
  test_spad_fit();
  test_check_stops();
  test_descriptor_fields();
  test_dpi_check(dir);
  test_dpi_stripes(dir);
  test_dpi_spill_after_grad(dir);
  test_dpi_sequence(dir);
  test_command_line(dir, program);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
