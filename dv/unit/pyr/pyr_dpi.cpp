// Model access for the pyramid testbench

#include <cstdint>
#include <vector>

#include "rtm_model.h"

namespace {
rtm::Plane16 level0;
std::vector<rtm::Plane16> levels;
}  // namespace

extern "C" {

// Fill level 0 a pixel at a time, then build the levels in cascade
void pyr_model_size(int width, int height) {
  level0.assign(size_t(width) * size_t(height), 0);
  levels.clear();
}

void pyr_model_put(int index, int value) { level0.at(size_t(index)) = uint16_t(value); }

void pyr_model_run(int width, int height, int nlevels, int k0, int k1, int k2) {
  levels.clear();
  int w = width;
  int h = height;
  for (int level = 1; level <= nlevels; level++) {
    const rtm::Plane16& source = (level == 1) ? level0 : levels.back();
    levels.push_back(rtm::pyr_level(source, w, h, k0, k1, k2, level == 1));
    w = (w + 1) >> 1;
    h = (h + 1) >> 1;
  }
}

int pyr_model_get(int level, int index) {
  return levels.at(size_t(level - 1)).at(size_t(index));
}
}
