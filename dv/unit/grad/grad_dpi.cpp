// Model access for the gradient testbench

#include <cstdint>
#include <vector>

#include "rtm_model.h"

namespace {
rtm::Plane16 frame_i0;
rtm::Plane16 frame_ip;
rtm::Plane16 frame_im;
rtm::Plane64 records;
}  // namespace

extern "C" {

// Fill the three frames a pixel at a time, then filter them
void grad_model_size(int width, int height) {
  const size_t pixels = size_t(width) * size_t(height);
  frame_i0.assign(pixels, 0);
  frame_ip.assign(pixels, 0);
  frame_im.assign(pixels, 0);
  records.clear();
}

void grad_model_put(int index, int i0, int ip, int im) {
  frame_i0.at(size_t(index)) = uint16_t(i0);
  frame_ip.at(size_t(index)) = uint16_t(ip);
  frame_im.at(size_t(index)) = uint16_t(im);
}

void grad_model_run(int width, int height, int tri, int p0, int p1, int d1, int alpha2) {
  rtm::JobCfg cfg;
  cfg.tri = tri != 0;
  cfg.p0 = p0;
  cfg.p1 = p1;
  cfg.d1 = d1;
  cfg.alpha2 = uint32_t(alpha2);
  records = rtm::grad(frame_i0, frame_ip, tri ? &frame_im : nullptr, width, height, cfg);
}

unsigned long long grad_model_get(int index) { return records.at(size_t(index)); }

unsigned short grad_model_recip(int alpha2, int ix, int iy) {
  return rtm::recip(uint32_t(alpha2), ix, iy);
}
}
