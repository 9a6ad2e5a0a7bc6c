// Rotuma-OFA datapath functions

#include <algorithm>
#include <cstdlib>

#include "rtm_model.h"

namespace rtm {

namespace {

int64_t rnd(int64_t x, int s) { return s > 0 ? (x + (int64_t(1) << (s - 1))) >> s : x; }

int64_t sat(int64_t x, int n) {
  const int64_t hi = (int64_t(1) << (n - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (n - 1));
  return x < lo ? lo : (x > hi ? hi : x);
}

int64_t satu(int64_t x, int n) {
  const int64_t hi = (int64_t(1) << n) - 1;
  return x < 0 ? 0 : (x > hi ? hi : x);
}

int clampi(int i, int lo, int hi) { return i < lo ? lo : (i > hi ? hi : i); }

int16_t lo16(uint32_t word) { return int16_t(uint16_t(word & 0xFFFF)); }
int16_t hi16(uint32_t word) { return int16_t(uint16_t(word >> 16)); }

uint32_t pack16(int64_t u, int64_t v) {
  return uint32_t(uint16_t(u)) | (uint32_t(uint16_t(v)) << 16);
}

int16_t field16(uint64_t g, int lsb) { return int16_t(uint16_t(g >> lsb)); }

// Seed table: round(2^16 / (1 + (i + 0.5) / 128)), half up
struct SeedTable {
  uint32_t value[128];
  SeedTable() {
    for (int i = 0; i < 128; i++) {
      const uint64_t num = uint64_t(1) << 24;
      const uint64_t den = uint64_t(2 * i + 257);
      value[i] = uint32_t((2 * num + den) / (2 * den));
    }
  }
};

const SeedTable& seed_table() {
  static const SeedTable table;
  return table;
}

// Gradient record split into planes for the solver loop
struct GradFields {
  int32_t ix, iy, it;
  int32_t mant, exponent;
};

GradFields split_grad(uint64_t g) {
  GradFields f;
  f.ix = field16(g, 0);
  f.iy = field16(g, 16);
  f.it = field16(g, 32);
  const uint32_t r = uint32_t(g >> 48) & 0xFFFF;
  f.mant = int32_t(r & 0x7FF);
  f.exponent = int32_t(r >> 11);
  return f;
}

// One update from the window average and the gradient record
inline void update(int64_t avg_u, int64_t avg_v, const GradFields& f, int32_t* du, int32_t* dv) {
  const int64_t s = rnd(int64_t(f.ix) * avg_u + int64_t(f.iy) * avg_v + (int64_t(f.it) << 11), 11);
  const int64_t pm = s * int64_t(2048 + f.mant);
  int64_t t;
  if (f.exponent <= 4) {
    t = sat(pm * (int64_t(1) << (4 - f.exponent)), 24);
  } else {
    t = sat(rnd(pm, f.exponent - 4), 24);
  }
  *du = int32_t(sat(avg_u - rnd(int64_t(f.ix) * t, 14), 16));
  *dv = int32_t(sat(avg_v - rnd(int64_t(f.iy) * t, 14), 16));
}

inline int64_t window_avg(int64_t sum8) { return sat(rnd(sum8 * 43691, 19), 16); }

}  // namespace

Plane16 pyr_level(const Plane16& src, int w, int h, int k0, int k1, int k2, bool from_level0) {
  const int wo = (w + 1) >> 1;
  const int ho = (h + 1) >> 1;

  // Convert the source samples
  std::vector<int64_t> p(size_t(w) * h);
  for (size_t i = 0; i < p.size(); i++) {
    p[i] = from_level0 ? int64_t(src[i] & 0x3FF) << 6 : int64_t(src[i]);
  }

  // Filter rows at even columns
  std::vector<int64_t> hrow(size_t(wo) * h);
  for (int y = 0; y < h; y++) {
    const int64_t* row = &p[size_t(y) * w];
    for (int i = 0; i < wo; i++) {
      const int x = 2 * i;
      const int64_t acc = k0 * row[x] + k1 * (row[clampi(x - 1, 0, w - 1)] + row[clampi(x + 1, 0, w - 1)]) +
                          k2 * (row[clampi(x - 2, 0, w - 1)] + row[clampi(x + 2, 0, w - 1)]);
      hrow[size_t(y) * wo + i] = rnd(acc, 8);
    }
  }

  // Filter columns at even rows
  Plane16 out(size_t(wo) * ho);
  for (int j = 0; j < ho; j++) {
    const int y = 2 * j;
    const int64_t* c0 = &hrow[size_t(y) * wo];
    const int64_t* cm1 = &hrow[size_t(clampi(y - 1, 0, h - 1)) * wo];
    const int64_t* cp1 = &hrow[size_t(clampi(y + 1, 0, h - 1)) * wo];
    const int64_t* cm2 = &hrow[size_t(clampi(y - 2, 0, h - 1)) * wo];
    const int64_t* cp2 = &hrow[size_t(clampi(y + 2, 0, h - 1)) * wo];
    for (int i = 0; i < wo; i++) {
      const int64_t acc = k0 * c0[i] + k1 * (cm1[i] + cp1[i]) + k2 * (cm2[i] + cp2[i]);
      out[size_t(j) * wo + i] = uint16_t(rnd(acc, 8));
    }
  }
  return out;
}

Plane32 upsample(const Plane32& coarse, int wc, int hc, int w, int h) {
  Plane32 out(size_t(w) * h);
  for (int y = 0; y < h; y++) {
    const int yc = std::min(y >> 1, hc - 1);
    const int yn = std::min(yc + 1, hc - 1);
    for (int x = 0; x < w; x++) {
      const int xc = std::min(x >> 1, wc - 1);
      const int xn = std::min(xc + 1, wc - 1);
      const uint32_t a = coarse[size_t(yc) * wc + xc];
      const uint32_t b = coarse[size_t(yc) * wc + xn];
      const uint32_t c = coarse[size_t(yn) * wc + xc];
      const uint32_t d = coarse[size_t(yn) * wc + xn];
      int64_t comp[2];
      for (int k = 0; k < 2; k++) {
        const int64_t va = k ? hi16(a) : lo16(a);
        const int64_t vb = k ? hi16(b) : lo16(b);
        const int64_t vc = k ? hi16(c) : lo16(c);
        const int64_t vd = k ? hi16(d) : lo16(d);
        int64_t value;
        if (!(x & 1) && !(y & 1)) {
          value = 2 * va;
        } else if ((x & 1) && !(y & 1)) {
          value = va + vb;
        } else if (!(x & 1) && (y & 1)) {
          value = va + vc;
        } else {
          value = rnd(va + vb + vc + vd, 1);
        }
        comp[k] = sat(value, 16);
      }
      out[size_t(y) * w + x] = pack16(comp[0], comp[1]);
    }
  }
  return out;
}

Plane16 warp(const Plane16& frame, const Plane32& up, int w, int h, bool negate, uint32_t* clamped) {
  Plane16 out(size_t(w) * h);
  uint32_t count = 0;
  for (int y = 0; y < h; y++) {
    const int top = std::max(0, y - 32);
    const int bot = std::min(h - 1, y + 33);
    for (int x = 0; x < w; x++) {
      const uint32_t word = up[size_t(y) * w + x];
      int64_t u = lo16(word);
      int64_t v = hi16(word);
      if (negate) {
        u = -u;
        v = -v;
      }
      const int64_t xq = std::min<int64_t>(std::max<int64_t>(64 * int64_t(x) + u, 0), 64 * int64_t(w - 1));
      const int64_t y0q = std::min<int64_t>(std::max<int64_t>(64 * int64_t(y) + v, 0), 64 * int64_t(h - 1));
      const int64_t yq = std::min<int64_t>(std::max<int64_t>(y0q, 64 * int64_t(top)), 64 * int64_t(bot));
      if (yq != y0q) count++;
      const int xi = int(xq >> 6);
      const int64_t fx = xq & 63;
      const int x1 = std::min(xi + 1, w - 1);
      const int yi = int(yq >> 6);
      const int64_t fy = yq & 63;
      const int y1 = std::min(yi + 1, bot);
      const int64_t a = frame[size_t(yi) * w + xi];
      const int64_t b = frame[size_t(yi) * w + x1];
      const int64_t c = frame[size_t(y1) * w + xi];
      const int64_t d = frame[size_t(y1) * w + x1];
      const int64_t acc =
          (64 - fx) * (64 - fy) * a + fx * (64 - fy) * b + (64 - fx) * fy * c + fx * fy * d;
      out[size_t(y) * w + x] = uint16_t(rnd(acc, 12));
    }
  }
  if (clamped) *clamped = count;
  return out;
}

uint16_t recip_of_x(uint32_t x) {
  const int64_t xs = int64_t(x);
  const int64_t y0 = seed_table().value[(x >> 8) & 0x7F];
  const int64_t e = rnd((int64_t(1) << 32) - xs * y0, 15);
  const int64_t y1 = rnd(y0 * e, 16);
  const int64_t m0 = y1 >> 4;
  const int64_t one = int64_t(1) << 28;
  if (xs * (2 * m0 + 1) < one) return uint16_t(m0 + 1);
  if (xs * (2 * m0 - 1) > one) return uint16_t(m0 - 1);
  return uint16_t(m0);
}

uint16_t recip(uint32_t alpha2, int ix, int iy) {
  const uint32_t d = (uint32_t(alpha2 & 0xFFFF) << 10) + uint32_t(int64_t(ix) * ix) + uint32_t(int64_t(iy) * iy);

  // Saturate an empty denominator, which only an invalid alpha2 of zero gives
  if (d == 0) return 0xFFFF;

  int k = 31;
  while (!(d >> k)) k--;
  const uint32_t x = k >= 15 ? d >> (k - 15) : d << (15 - k);
  const uint32_t m12 = recip_of_x(x);
  if (m12 == 4096) return uint16_t(((k - 10) & 0x1F) << 11);
  return uint16_t((((k - 9) & 0x1F) << 11) | ((m12 - 2048) & 0x7FF));
}

Plane64 grad(const Plane16& i0, const Plane16& ip, const Plane16* im, int w, int h, const JobCfg& cfg) {
  const size_t n = size_t(w) * h;
  const int64_t p0 = cfg.p0, p1 = cfg.p1, d1 = cfg.d1;

  // Combine the frames over time
  std::vector<int64_t> a(n), t(n);
  for (size_t i = 0; i < n; i++) {
    if (im) {
      a[i] = satu(rnd(p1 * (int64_t((*im)[i]) + ip[i]) + p0 * i0[i], 14), 16);
      t[i] = sat(rnd(d1 * (int64_t(ip[i]) - int64_t((*im)[i])), 14), 17);
    } else {
      a[i] = (int64_t(i0[i]) + ip[i] + 1) >> 1;
      t[i] = int64_t(ip[i]) - int64_t(i0[i]);
    }
  }

  // Filter vertically
  std::vector<int64_t> pa(n), da(n), pt(n);
  for (int y = 0; y < h; y++) {
    const size_t up = size_t(clampi(y - 1, 0, h - 1)) * w;
    const size_t mid = size_t(y) * w;
    const size_t down = size_t(clampi(y + 1, 0, h - 1)) * w;
    for (int x = 0; x < w; x++) {
      pa[mid + x] = satu(rnd(p1 * (a[up + x] + a[down + x]) + p0 * a[mid + x], 14), 16);
      da[mid + x] = sat(rnd(d1 * (a[down + x] - a[up + x]), 14), 17);
      pt[mid + x] = sat(rnd(p1 * (t[up + x] + t[down + x]) + p0 * t[mid + x], 14), 17);
    }
  }

  // Filter horizontally and append the reciprocal
  Plane64 out(n);
  for (int y = 0; y < h; y++) {
    const size_t row = size_t(y) * w;
    for (int x = 0; x < w; x++) {
      const size_t l = row + clampi(x - 1, 0, w - 1);
      const size_t c = row + x;
      const size_t r = row + clampi(x + 1, 0, w - 1);
      const int64_t ix = sat(rnd(d1 * (pa[r] - pa[l]), 15), 16);
      const int64_t iy = sat(rnd(p1 * (da[l] + da[r]) + p0 * da[c], 15), 16);
      const int64_t it = sat(rnd(p1 * (pt[l] + pt[r]) + p0 * pt[c], 15), 16);
      const uint64_t rv = recip(cfg.alpha2, int(ix), int(iy));
      out[c] = uint64_t(uint16_t(ix)) | (uint64_t(uint16_t(iy)) << 16) | (uint64_t(uint16_t(it)) << 32) |
               (rv << 48);
    }
  }
  return out;
}

uint32_t jacobi_pixel(const Plane32& du, uint64_t g, int x, int y, int w, int h) {
  const int xm = clampi(x - 1, 0, w - 1), xp = clampi(x + 1, 0, w - 1);
  const int ym = clampi(y - 1, 0, h - 1), yp = clampi(y + 1, 0, h - 1);
  auto at = [&](int xx, int yy) { return du[size_t(yy) * w + xx]; };
  int64_t avg[2];
  for (int k = 0; k < 2; k++) {
    auto comp = [&](uint32_t word) { return int64_t(k ? hi16(word) : lo16(word)); };
    const int64_t sum8 = 2 * (comp(at(x, ym)) + comp(at(x, yp)) + comp(at(xp, y)) + comp(at(xm, y))) +
                         (comp(at(xp, ym)) + comp(at(xm, ym)) + comp(at(xp, yp)) + comp(at(xm, yp)));
    avg[k] = window_avg(sum8);
  }
  int32_t nu, nv;
  update(avg[0], avg[1], split_grad(g), &nu, &nv);
  return pack16(nu, nv);
}

Plane32 jacobi(const Plane32& du, const Plane64& g, int w, int h, int iterations, uint64_t* change_sum) {
  const int pw = w + 2;
  const size_t padded = size_t(pw) * (h + 2);
  std::vector<int32_t> cu(padded), cv(padded), nu(size_t(w) * h), nv(size_t(w) * h);
  std::vector<GradFields> fields(size_t(w) * h);
  for (size_t i = 0; i < fields.size(); i++) fields[i] = split_grad(g[i]);
  for (int y = 0; y < h; y++) {
    for (int x = 0; x < w; x++) {
      nu[size_t(y) * w + x] = lo16(du[size_t(y) * w + x]);
      nv[size_t(y) * w + x] = hi16(du[size_t(y) * w + x]);
    }
  }

  uint64_t sum = 0;
  for (int iteration = 0; iteration < iterations; iteration++) {
    // Copy the field with replicated borders
    for (int y = -1; y <= h; y++) {
      const int sy = clampi(y, 0, h - 1);
      int32_t* ru = &cu[size_t(y + 1) * pw];
      int32_t* rv = &cv[size_t(y + 1) * pw];
      const int32_t* su = &nu[size_t(sy) * w];
      const int32_t* sv = &nv[size_t(sy) * w];
      for (int x = 0; x < w; x++) {
        ru[x + 1] = su[x];
        rv[x + 1] = sv[x];
      }
      ru[0] = su[0];
      rv[0] = sv[0];
      ru[w + 1] = su[w - 1];
      rv[w + 1] = sv[w - 1];
    }

    // Update every pixel
    const bool last = iteration == iterations - 1;
    sum = 0;
    for (int y = 0; y < h; y++) {
      const int32_t* uu = &cu[size_t(y) * pw + 1];
      const int32_t* um = &cu[size_t(y + 1) * pw + 1];
      const int32_t* ud = &cu[size_t(y + 2) * pw + 1];
      const int32_t* vu = &cv[size_t(y) * pw + 1];
      const int32_t* vm = &cv[size_t(y + 1) * pw + 1];
      const int32_t* vd = &cv[size_t(y + 2) * pw + 1];
      for (int x = 0; x < w; x++) {
        const int64_t su8 = 2 * int64_t(uu[x] + ud[x] + um[x - 1] + um[x + 1]) +
                            int64_t(uu[x - 1] + uu[x + 1] + ud[x - 1] + ud[x + 1]);
        const int64_t sv8 = 2 * int64_t(vu[x] + vd[x] + vm[x - 1] + vm[x + 1]) +
                            int64_t(vu[x - 1] + vu[x + 1] + vd[x - 1] + vd[x + 1]);
        int32_t ou, ov;
        update(window_avg(su8), window_avg(sv8), fields[size_t(y) * w + x], &ou, &ov);
        if (last) sum += uint64_t(std::abs(ou - um[x])) + uint64_t(std::abs(ov - vm[x]));
        nu[size_t(y) * w + x] = ou;
        nv[size_t(y) * w + x] = ov;
      }
    }
  }
  if (change_sum) *change_sum = sum;

  Plane32 out(size_t(w) * h);
  for (size_t i = 0; i < out.size(); i++) out[i] = pack16(nu[i], nv[i]);
  return out;
}

uint32_t prop_pixel(uint32_t up, uint32_t du) {
  const int64_t fu = sat(int64_t(lo16(up)) + rnd(lo16(du), 5), 16);
  const int64_t fv = sat(int64_t(hi16(up)) + rnd(hi16(du), 5), 16);
  return pack16(fu, fv);
}

Plane32 median(const Plane32& flow, int w, int h) {
  Plane32 out(size_t(w) * h);
  for (int y = 0; y < h; y++) {
    for (int x = 0; x < w; x++) {
      int16_t cu[9], cv[9];
      int n = 0;
      for (int dy = -1; dy <= 1; dy++) {
        for (int dx = -1; dx <= 1; dx++) {
          const uint32_t word = flow[size_t(clampi(y + dy, 0, h - 1)) * w + clampi(x + dx, 0, w - 1)];
          cu[n] = lo16(word);
          cv[n] = hi16(word);
          n++;
        }
      }
      std::nth_element(cu, cu + 4, cu + 9);
      std::nth_element(cv, cv + 4, cv + 9);
      out[size_t(y) * w + x] = pack16(cu[4], cv[4]);
    }
  }
  return out;
}

uint8_t confidence(uint32_t du, uint64_t g, uint32_t gain) {
  const GradFields f = split_grad(g);
  const int64_t r = rnd(int64_t(f.ix) * lo16(du) + int64_t(f.iy) * hi16(du) + (int64_t(f.it) << 11), 11);
  const int64_t scaled = rnd(std::llabs(r) * int64_t(gain & 0xFFFF), 13);
  return uint8_t(255 - std::min<int64_t>(255, scaled));
}

}  // namespace rtm
