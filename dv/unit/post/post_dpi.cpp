// Model access for the output stage testbench

#include <cstdint>
#include <vector>

#include "rtm_model.h"

namespace {
rtm::Plane32 median_in;
rtm::Plane32 median_out;
}  // namespace

extern "C" {

unsigned int post_model_prop(unsigned int up, unsigned int du) { return rtm::prop_pixel(up, du); }

unsigned char post_model_conf(unsigned int du, unsigned long long g, unsigned int gain) {
  return rtm::confidence(du, g, gain);
}

// Fill a plane a word at a time, then filter it
void post_model_median_size(int width, int height) {
  median_in.assign(size_t(width) * size_t(height), 0);
  median_out.clear();
}

void post_model_median_put(int index, unsigned int word) { median_in.at(size_t(index)) = word; }

void post_model_median_run(int width, int height) {
  median_out = rtm::median(median_in, width, height);
}

unsigned int post_model_median_get(int index) { return median_out.at(size_t(index)); }
}
