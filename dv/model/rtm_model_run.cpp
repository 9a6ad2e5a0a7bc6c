// Rotuma-OFA model command line

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "rtm_model.h"

namespace {

void usage() {
  std::fprintf(stderr,
               "usage: rtm_model_run --width W --height H --levels L --caps c1,c2,c3,c4 [--stages S] [--tri]\n"
               "                     [--alpha2 A] [--thresh T] --prev F0.raw --cur F1.raw [--prev2 FM.raw]\n"
               "                     --flow OUT.raw [--conf OUT.raw] [--stats]\n");
}

uint32_t align32(uint64_t bytes) { return uint32_t((bytes + 31) / 32 * 32); }

bool read_frame(const std::string& path, int w, int h, std::vector<uint8_t>& memory, uint32_t base) {
  std::FILE* file = std::fopen(path.c_str(), "rb");
  if (!file) {
    std::fprintf(stderr, "rtm_model_run: cannot open %s\n", path.c_str());
    return false;
  }
  const size_t bytes = size_t(2) * w * h;
  const size_t got = std::fread(&memory[base], 1, bytes, file);
  std::fclose(file);
  if (got != bytes) {
    std::fprintf(stderr, "rtm_model_run: %s holds %zu bytes, %zu expected\n", path.c_str(), got, bytes);
    return false;
  }
  return true;
}

// Store the pyramid of a level-0 frame, as a preload of an earlier job
void store_pyramid(std::vector<uint8_t>& memory, uint32_t frame, uint32_t stride, int w0, int h0, int levels,
                   uint32_t base) {
  rtm::Plane16 level(size_t(w0) * h0);
  for (int y = 0; y < h0; y++) {
    for (int x = 0; x < w0; x++) {
      const uint32_t addr = frame + uint32_t(y) * stride + 2u * uint32_t(x);
      level[size_t(y) * w0 + x] = uint16_t(memory[addr] | (memory[addr + 1] << 8));
    }
  }
  const rtm::JobCfg defaults;
  for (int l = 1; l <= levels; l++) {
    level = rtm::pyr_level(level, rtm::level_width(w0, l - 1), rtm::level_height(h0, l - 1), defaults.k0,
                           defaults.k1, defaults.k2, l == 1);
    const int w = rtm::level_width(w0, l), h = rtm::level_height(h0, l);
    const uint32_t offset = base + rtm::pyramid_level_offset(w0, h0, l);
    for (int y = 0; y < h; y++) {
      for (int x = 0; x < w; x++) {
        const uint32_t addr = offset + uint32_t(y) * rtm::luma_stride(w) + 2u * uint32_t(x);
        memory[addr] = uint8_t(level[size_t(y) * w + x]);
        memory[addr + 1] = uint8_t(level[size_t(y) * w + x] >> 8);
      }
    }
  }
}

bool write_file(const std::string& path, const std::vector<uint8_t>& bytes) {
  std::FILE* file = std::fopen(path.c_str(), "wb");
  if (!file || std::fwrite(bytes.data(), 1, bytes.size(), file) != bytes.size()) {
    std::fprintf(stderr, "rtm_model_run: cannot write %s\n", path.c_str());
    if (file) std::fclose(file);
    return false;
  }
  std::fclose(file);
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  rtm::JobCfg cfg;
  rtm::Build build;
  std::string prev_path, cur_path, prev2_path, flow_path, conf_path;
  bool stats = false, have_size = false, have_caps = false;
  cfg.width = 0;
  cfg.height = 0;

  // Parse the options
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        std::fprintf(stderr, "rtm_model_run: %s needs a value\n", arg.c_str());
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--width") {
      cfg.width = std::atoi(value().c_str());
      have_size = true;
    } else if (arg == "--height") {
      cfg.height = std::atoi(value().c_str());
    } else if (arg == "--levels") {
      cfg.levels = std::atoi(value().c_str());
    } else if (arg == "--caps") {
      const std::string list = value();
      if (std::sscanf(list.c_str(), "%d,%d,%d,%d", &cfg.caps[0], &cfg.caps[1], &cfg.caps[2], &cfg.caps[3]) != 4) {
        std::fprintf(stderr, "rtm_model_run: --caps takes four numbers, level 1 first\n");
        return 2;
      }
      have_caps = true;
    } else if (arg == "--stages") {
      build.stages = std::atoi(value().c_str());
    } else if (arg == "--tri") {
      cfg.tri = true;
    } else if (arg == "--alpha2") {
      cfg.alpha2 = uint32_t(std::strtoul(value().c_str(), nullptr, 0));
    } else if (arg == "--thresh") {
      cfg.thresh = uint32_t(std::strtoul(value().c_str(), nullptr, 0));
    } else if (arg == "--prev") {
      prev_path = value();
    } else if (arg == "--cur") {
      cur_path = value();
    } else if (arg == "--prev2") {
      prev2_path = value();
    } else if (arg == "--flow") {
      flow_path = value();
    } else if (arg == "--conf") {
      conf_path = value();
    } else if (arg == "--stats") {
      stats = true;
    } else {
      std::fprintf(stderr, "rtm_model_run: unknown option %s\n", arg.c_str());
      usage();
      return 2;
    }
  }
  if (!have_size || !have_caps || prev_path.empty() || cur_path.empty() || flow_path.empty() ||
      (cfg.tri && prev2_path.empty()) || build.stages < 1) {
    usage();
    return 2;
  }

  // Size the lines to the frame so that no level is striped
  const int w0 = cfg.width, h0 = cfg.height;
  const int w1 = rtm::level_width(w0, 1), h1 = rtm::level_height(h0, 1);
  build.line_w = w1 > 960 ? w1 : 960;
  build.chain_w = build.line_w;

  // Lay out the buffers back to back
  const int levels = cfg.levels >= 1 && cfg.levels <= 4 ? cfg.levels : 1;
  cfg.in_stride = align32(2ull * w0);
  const uint32_t frame_bytes = cfg.in_stride * uint32_t(h0);
  const uint32_t pyr_bytes = align32(rtm::pyramid_bytes(w0, h0, levels));
  cfg.flow_stride = rtm::flow_stride(w1);
  cfg.conf_stride = align32(uint64_t(w1));
  uint32_t top = 0;
  auto take = [&](uint32_t bytes) {
    const uint32_t base = top;
    top += align32(bytes);
    return base;
  };
  cfg.in_base = take(frame_bytes);
  const uint32_t prev_frame = take(frame_bytes);
  const uint32_t prev2_frame = take(frame_bytes);
  cfg.pyr_base = take(pyr_bytes);
  cfg.prev_base = take(pyr_bytes);
  cfg.prev2_base = take(pyr_bytes);
  cfg.work_base = take(rtm::work_bytes(w0, h0, levels));
  cfg.flow_base = take(cfg.flow_stride * uint32_t(h1));
  cfg.conf_base = take(cfg.conf_stride * uint32_t(h1));
  cfg.flags = 2;  // previous pyramids valid
  std::vector<uint8_t> memory(top, 0);

  // Load the frames and preload the previous pyramids
  if (!read_frame(cur_path, w0, h0, memory, cfg.in_base)) return 1;
  if (!read_frame(prev_path, w0, h0, memory, prev_frame)) return 1;
  if (cfg.tri && !read_frame(prev2_path, w0, h0, memory, prev2_frame)) return 1;
  auto restride = [&](uint32_t base) {
    std::vector<uint8_t> packed(memory.begin() + base, memory.begin() + base + size_t(2) * w0 * h0);
    for (int y = 0; y < h0; y++) {
      std::memcpy(&memory[base + uint32_t(y) * cfg.in_stride], &packed[size_t(2) * w0 * y], size_t(2) * w0);
    }
  };
  restride(cfg.in_base);
  restride(prev_frame);
  if (cfg.tri) restride(prev2_frame);
  const int error = rtm::validate_job(build, cfg);
  if (error) {
    std::fprintf(stderr, "rtm_model_run: job rejected with error code 0x%02x\n", error);
    return 1;
  }
  store_pyramid(memory, prev_frame, cfg.in_stride, w0, h0, levels, cfg.prev_base);
  if (cfg.tri) store_pyramid(memory, prev2_frame, cfg.in_stride, w0, h0, levels, cfg.prev2_base);

  // Run the job and apply its writes
  rtm::Engine engine(build);
  const rtm::MemRead reader = [&](uint32_t addr, uint32_t size, uint8_t* out) {
    std::memcpy(out, &memory[addr], size);
  };
  rtm::JobResult result;
  try {
    result = engine.run_job(cfg, reader, rtm::StopPoint());
  } catch (const std::exception& failure) {
    std::fprintf(stderr, "rtm_model_run: %s\n", failure.what());
    return 1;
  }
  for (const rtm::PassResult& pass : result.passes) {
    for (const rtm::PlaneWrite& plane : pass.writes) {
      if (plane.spad) continue;
      for (uint32_t y = 0; y < plane.rows; y++) {
        std::memcpy(&memory[plane.base + y * plane.stride], &plane.data[size_t(y) * plane.row_bytes],
                    plane.row_bytes);
      }
    }
  }

  // Write the output planes without padding
  std::vector<uint8_t> flow(size_t(4) * w1 * h1), conf(size_t(w1) * h1);
  for (int y = 0; y < h1; y++) {
    std::memcpy(&flow[size_t(4) * w1 * y], &memory[cfg.flow_base + uint32_t(y) * cfg.flow_stride], size_t(4) * w1);
    std::memcpy(&conf[size_t(w1) * y], &memory[cfg.conf_base + uint32_t(y) * cfg.conf_stride], size_t(w1));
  }
  if (!write_file(flow_path, flow)) return 1;
  if (!conf_path.empty() && !write_file(conf_path, conf)) return 1;

  if (stats) {
    const rtm::Completion& done = result.expect;
    std::printf("passes %d %d %d %d (level 1 first)\n", done.passes[0], done.passes[1], done.passes[2],
                done.passes[3]);
    std::printf("early_mask 0x%x\n", done.early_mask);
    std::printf("passes_run %zu\n", result.passes.size());
    std::printf("rd_bytes %u\n", done.rd_bytes);
    std::printf("wr_bytes %u\n", done.wr_bytes);
    std::printf("clamped %u\n", done.clamped);
  }
  return 0;
}
