// Rotuma-OFA job model

#include <algorithm>
#include <stdexcept>
#include <string>

#include "rtm_model.h"

namespace rtm {

namespace {

constexpr int kPassPyr = 0;
constexpr int kPassSolve0 = 1;
constexpr int kPassSolve = 2;
constexpr int kPassFinal = 3;
constexpr int kPassProp = 4;
constexpr int kPassZero = 5;
constexpr int kPassGrad = 6;

constexpr int kErrSize = 0x01;
constexpr int kErrLevels = 0x02;
constexpr int kErrAlign = 0x03;
constexpr int kErrCap = 0x04;
constexpr int kErrMode = 0x05;
constexpr int kErrKernel = 0x06;
constexpr int kErrAlpha = 0x07;

constexpr uint32_t kFlagSeqStart = 1u << 0;
constexpr uint32_t kFlagPrevValid = 1u << 1;

// Where a plane lives
struct Place {
  bool spad = false;
  uint32_t base = 0;
  uint32_t stride = 0;
};

uint32_t beats_bytes(uint32_t row_bytes) { return (row_bytes + 31u) / 32u * 32u; }

template <typename T>
std::vector<uint8_t> to_bytes(const std::vector<T>& plane) {
  std::vector<uint8_t> bytes(plane.size() * sizeof(T));
  for (size_t i = 0; i < plane.size(); i++) {
    for (size_t b = 0; b < sizeof(T); b++) bytes[i * sizeof(T) + b] = uint8_t(uint64_t(plane[i]) >> (8 * b));
  }
  return bytes;
}

Plane16 read_luma(const MemRead& mem, uint32_t base, uint32_t stride, int w, int h) {
  Plane16 plane(size_t(w) * h);
  std::vector<uint8_t> row(size_t(2) * w);
  for (int y = 0; y < h; y++) {
    mem(base + uint32_t(y) * stride, uint32_t(row.size()), row.data());
    for (int x = 0; x < w; x++) plane[size_t(y) * w + x] = uint16_t(row[2 * x] | (row[2 * x + 1] << 8));
  }
  return plane;
}

// One job in flight: sizes, buffer places and level state
class Job {
 public:
  Job(const Build& build, const JobCfg& cfg, JobResult* result)
      : build_(build),
        cfg_(cfg),
        result_(result),
        spad_(build.spad_en && spad_fits(cfg.width, cfg.height, uint32_t(build.spad_kib) * 1024u)) {
    for (int l = 0; l <= 5; l++) {
      width_[l] = level_width(cfg.width, l);
      height_[l] = level_height(cfg.height, l);
      second_du_[l] = false;
    }
  }

  int width(int l) const { return width_[l]; }
  int height(int l) const { return height_[l]; }

  bool in_spad(int l) const { return spad_ && l >= 3; }

  // The second du plane of a striped level never moves to the scratchpad
  Place du2_place(int l) const {
    return {false, cfg_.work_base + work_du2_offset(cfg_.width, cfg_.height, l), flow_stride(width_[l])};
  }

  Place current_du_place(int l) const { return second_du_[l] ? du2_place(l) : du_place(l); }

  Place grad_place(int l) const {
    if (in_spad(l)) return {true, spad_grad_offset(cfg_.width, cfg_.height, l), grad_stride(width_[l])};
    return {false, cfg_.work_base + work_grad_offset(cfg_.width, cfg_.height, l), grad_stride(width_[l])};
  }

  Place du_place(int l) const {
    if (in_spad(l)) return {true, spad_du_offset(cfg_.width, cfg_.height, l), flow_stride(width_[l])};
    return {false, cfg_.work_base + work_du_offset(cfg_.width, cfg_.height, l), flow_stride(width_[l])};
  }

  Place pyramid_place(uint32_t base, int l) const {
    return {false, base + pyramid_level_offset(cfg_.width, cfg_.height, l), luma_stride(width_[l])};
  }

  PassResult& begin(int kind, int level) {
    PassResult pass;
    pass.kind = kind;
    pass.level = level;
    result_->passes.push_back(pass);
    return result_->passes.back();
  }

  static void read(PassResult& pass, bool spad, uint32_t row_bytes, int rows) {
    if (!spad) pass.rd_bytes += beats_bytes(row_bytes) * uint32_t(rows);
  }

  static void write(PassResult& pass, const Place& place, uint32_t row_bytes, int rows,
                    std::vector<uint8_t> packed) {
    PlaneWrite plane;
    plane.spad = place.spad;
    plane.base = place.base;
    plane.stride = place.stride;
    plane.row_bytes = row_bytes;
    plane.rows = uint32_t(rows);
    plane.data = std::move(packed);
    if (!place.spad) pass.wr_bytes += row_bytes * uint32_t(rows);
    pass.writes.push_back(std::move(plane));
  }

  // PYR: levels 1 to NL of the new frame from level 0 in memory
  void pyr(const MemRead& mem) {
    PassResult& pass = begin(kPassPyr, 0);
    Plane16 level = read_luma(mem, cfg_.in_base, cfg_.in_stride, width_[0], height_[0]);
    read(pass, false, 2u * uint32_t(width_[0]), height_[0]);
    for (int l = 1; l <= cfg_.levels; l++) {
      level = pyr_level(level, width_[l - 1], height_[l - 1], cfg_.k0, cfg_.k1, cfg_.k2, l == 1);
      write(pass, pyramid_place(cfg_.pyr_base, l), 2u * uint32_t(width_[l]), height_[l], to_bytes(level));
      current_[l] = level;
    }
  }

  void load_previous(const MemRead& mem) {
    for (int l = 1; l <= cfg_.levels; l++) {
      const Place place = pyramid_place(cfg_.prev_base, l);
      previous_[l] = read_luma(mem, place.base, place.stride, width_[l], height_[l]);
      if (cfg_.tri) {
        const Place place2 = pyramid_place(cfg_.prev2_base, l);
        previous2_[l] = read_luma(mem, place2.base, place2.stride, width_[l], height_[l]);
      }
    }
  }

  // U at level l from F(l+1), zero at the coarsest level
  Plane32 upsampled(PassResult& pass, int l) {
    const size_t n = size_t(width_[l]) * height_[l];
    if (l == cfg_.levels) return Plane32(n, 0);
    read(pass, in_spad(l + 1), 4u * uint32_t(width_[l + 1]), height_[l + 1]);
    return upsample(flow_[l + 1], width_[l + 1], height_[l + 1], width_[l], height_[l]);
  }

  PassResult& solve0(int l) { return warp_and_grad(kPassSolve0, l); }

  void grad_only(int l) { warp_and_grad(kPassGrad, l); }

  PassResult& warp_and_grad(int kind, int l) {
    PassResult& pass = begin(kind, l);
    const int w = width_[l], h = height_[l];
    const uint32_t luma_bytes = 2u * uint32_t(w);

    // Warp the frames with U
    read(pass, false, luma_bytes, h);
    read(pass, false, luma_bytes, h);
    if (cfg_.tri) read(pass, false, luma_bytes, h);
    const Plane32 up = upsampled(pass, l);
    uint32_t clamped_plus = 0, clamped_minus = 0;
    Plane64 g;
    if (cfg_.tri) {
      const Plane16 ip = warp(current_[l], up, w, h, false, &clamped_plus);
      const Plane16 im = warp(previous2_[l], up, w, h, true, &clamped_minus);
      g = grad(previous_[l], ip, &im, w, h, cfg_);
    } else {
      const Plane16 ip = warp(current_[l], up, w, h, false, &clamped_plus);
      g = grad(previous_[l], ip, nullptr, w, h, cfg_);
    }
    pass.clamped = clamped_plus + clamped_minus;

    // Iterate from zero, except in GRAD
    grad_[l] = g;
    write(pass, grad_place(l), 8u * uint32_t(w), h, to_bytes(grad_[l]));
    if (kind == kPassGrad) return pass;
    du_[l] = jacobi(Plane32(size_t(w) * h, 0), g, w, h, build_.stages, &pass.change_sum);
    write(pass, du_place(l), 4u * uint32_t(w), h, to_bytes(du_[l]));
    return pass;
  }

  // Striped SOLVE: full-width result, written as core columns of each stripe
  PassResult& solve_striped(int l, int number) {
    PassResult& pass = begin(kPassSolve, l);
    const int w = width_[l], h = height_[l];
    const int core = build_.stripe_w() - 2 * build_.stages;
    const Place source = current_du_place(l);
    const bool to_second = number % 2 == 0;
    const Place target = to_second ? du2_place(l) : du_place(l);
    const Place grad_at = grad_place(l);
    const std::vector<uint8_t> bytes = [&]() {
      du_[l] = jacobi(number == 1 ? Plane32(size_t(w) * h, 0) : du_[l], grad_[l], w, h, build_.stages,
                      &pass.change_sum);
      return to_bytes(du_[l]);
    }();
    for (int lo = 0; lo < w; lo += core) {
      const int hi = std::min(lo + core, w);
      const int read_lo = std::max(0, lo - build_.stages);
      const int read_hi = std::min(w, hi + build_.stages);
      if (number > 1) read(pass, source.spad, 4u * uint32_t(read_hi - read_lo), h);
      read(pass, grad_at.spad, 8u * uint32_t(read_hi - read_lo), h);
      std::vector<uint8_t> columns(size_t(4) * (hi - lo) * h);
      for (int y = 0; y < h; y++) {
        std::copy_n(&bytes[(size_t(y) * w + lo) * 4], size_t(4) * (hi - lo), &columns[size_t(y) * 4 * (hi - lo)]);
      }
      const Place stripe{target.spad, target.base + 4u * uint32_t(lo), target.stride};
      write(pass, stripe, 4u * uint32_t(hi - lo), h, std::move(columns));
    }
    second_du_[l] = to_second;
    return pass;
  }

  PassResult& solve(int l) {
    PassResult& pass = begin(kPassSolve, l);
    const int w = width_[l], h = height_[l];
    read(pass, in_spad(l), 4u * uint32_t(w), h);
    read(pass, in_spad(l), 8u * uint32_t(w), h);
    du_[l] = jacobi(du_[l], grad_[l], w, h, build_.stages, &pass.change_sum);
    write(pass, du_place(l), 4u * uint32_t(w), h, to_bytes(du_[l]));
    return pass;
  }

  PassResult& final_pass(int l) {
    PassResult& pass = begin(kPassFinal, l);
    const int w = width_[l], h = height_[l];
    read(pass, in_spad(l), 4u * uint32_t(w), h);
    read(pass, in_spad(l), 8u * uint32_t(w), h);
    du_[l] = jacobi(du_[l], grad_[l], w, h, build_.stages, &pass.change_sum);
    const Plane32 up = upsampled(pass, l);
    finish(pass, l, up, false);
    return pass;
  }

  void prop(int l) {
    PassResult& pass = begin(kPassProp, l);
    const int w = width_[l], h = height_[l];
    read(pass, current_du_place(l).spad, 4u * uint32_t(w), h);
    if (l == 1) read(pass, in_spad(l), 8u * uint32_t(w), h);
    const Plane32 up = upsampled(pass, l);
    finish(pass, l, up, false);
  }

  void zero(int l) {
    PassResult& pass = begin(kPassZero, l);
    const Plane32 up = upsampled(pass, l);
    du_[l].assign(up.size(), 0);
    finish(pass, l, up, true);
  }

  // F = U + du, written over du(l) or as the output planes at level 1
  void finish(PassResult& pass, int l, const Plane32& up, bool zero_pass) {
    const int w = width_[l], h = height_[l];
    Plane32 flow(up.size());
    for (size_t i = 0; i < flow.size(); i++) flow[i] = prop_pixel(up[i], du_[l][i]);
    flow_[l] = flow;
    if (l > 1) {
      write(pass, du_place(l), 4u * uint32_t(w), h, to_bytes(flow));
      return;
    }

    const Place flow_out{false, cfg_.flow_base, cfg_.flow_stride};
    write(pass, flow_out, 4u * uint32_t(w), h, to_bytes(build_.post_en ? median(flow, w, h) : flow));
    if (!build_.post_en) return;
    std::vector<uint8_t> conf(flow.size(), 0);
    if (!zero_pass) {
      for (size_t i = 0; i < conf.size(); i++) conf[i] = confidence(du_[l][i], grad_[l][i], cfg_.gain);
    }
    const Place conf_out{false, cfg_.conf_base, cfg_.conf_stride};
    write(pass, conf_out, uint32_t(w), h, std::move(conf));
  }

 private:
  const Build& build_;
  const JobCfg& cfg_;
  JobResult* result_;
  bool spad_;
  bool second_du_[6];
  int width_[6];
  int height_[6];
  Plane16 current_[5], previous_[5], previous2_[5];
  Plane64 grad_[5];
  Plane32 du_[5], flow_[5];
};

}  // namespace

int validate_job(const Build& build, const JobCfg& cfg) {
  if (cfg.width <= 0 || cfg.height <= 0 || cfg.width > 2 * build.line_w) return kErrSize;
  if (build.chains == 2 && !build.can_stripe() && level_width(cfg.width, 1) > build.pair_w()) return kErrSize;
  if (cfg.levels < 1 || cfg.levels > 4) return kErrLevels;
  for (int l = 1; l <= cfg.levels; l++) {
    if (level_width(cfg.width, l) < 4 || level_height(cfg.height, l) < 4) return kErrSize;
  }

  // Bases and strides
  const uint32_t w1 = uint32_t(level_width(cfg.width, 1));
  uint32_t aligned = cfg.in_base | cfg.pyr_base | cfg.prev_base | cfg.work_base | cfg.flow_base;
  aligned |= cfg.in_stride | cfg.flow_stride;
  if (cfg.tri) aligned |= cfg.prev2_base;
  if (build.post_en) aligned |= cfg.conf_base | cfg.conf_stride;
  if (aligned & 31u) return kErrAlign;
  if (cfg.in_stride < 2u * uint32_t(cfg.width)) return kErrAlign;
  if (cfg.flow_stride < 4u * w1) return kErrAlign;
  if (build.post_en && cfg.conf_stride < w1) return kErrAlign;

  for (int l = 0; l < 4; l++) {
    if (cfg.caps[l] < 0 || cfg.caps[l] > 512 / build.stages) return kErrCap;
  }
  if (cfg.tri && !build.tri_en) return kErrMode;
  if (cfg.k0 + 2 * cfg.k1 + 2 * cfg.k2 != 256 || cfg.p0 + 2 * cfg.p1 != 16384) return kErrKernel;
  if (cfg.alpha2 == 0) return kErrAlpha;
  return 0;
}

Engine::Engine(const Build& build) : build_(build) {}

void Engine::reset() {
  last_[0] = Record();
  last_[1] = Record();
}

JobResult Engine::run_job(const JobCfg& cfg, const MemRead& mem, const StopPoint& stop) {
  return run_job(cfg, mem, stop, 1);
}

JobResult Engine::run_job(const JobCfg& cfg, const MemRead& mem, const StopPoint& stop, int occurrence) {
  JobResult result;
  Completion& done = result.expect;
  done.tag = cfg.tag;

  // Reject an invalid descriptor
  const int err = validate_job(build_, cfg);
  if (err) {
    done.outcome = 1;
    done.err_code = err;
    reset();
    return result;
  }

  // Decide on a sequence start from the pyramid record
  auto matches = [&](const Record& entry, uint32_t base) {
    return entry.valid && entry.base == base && entry.width == cfg.width && entry.height == cfg.height &&
           entry.levels >= cfg.levels;
  };
  bool seq_start = (cfg.flags & kFlagSeqStart) != 0;
  if (!seq_start && !(cfg.flags & kFlagPrevValid)) {
    seq_start = !matches(last_[0], cfg.prev_base) || (cfg.tri && !matches(last_[1], cfg.prev2_base));
  }

  Job job(build_, cfg, &result);
  if (!seq_start) {
    for (int l = 1; l <= cfg.levels; l++) {
      if (job.width(l) > build_.stripe_w() && !build_.can_stripe()) {
        throw std::runtime_error("level " + std::to_string(l) + " needs stripes, which a chain line of " +
                                 std::to_string(build_.stripe_w()) + " and " + std::to_string(build_.stages) +
                                 " stages cannot form");
      }
    }
    job.load_previous(mem);
  }

  // Build the new pyramid and record it
  job.pyr(mem);
  Record entry;
  entry.valid = true;
  entry.base = cfg.pyr_base;
  entry.width = cfg.width;
  entry.height = cfg.height;
  entry.levels = cfg.levels;
  // A two-frame PYR leaves only itself in the record
  last_[1] = cfg.tri ? last_[0] : Record();
  last_[0] = entry;

  if (seq_start) {
    done.seq_start = true;
    done.no_flow = true;
  } else {
    bool refused = false;
    for (int l = cfg.levels; l >= 1 && !refused; l--) {
      const int cap = cfg.caps[l - 1];
      const bool striped = job.width(l) > build_.stripe_w();
      int count = 0;
      int launches = 0;
      auto refuse_here = [&]() {
        result.checks++;
        if (stop.check > 0) {
          if (result.checks != stop.check) return false;
        } else {
          if (!stop.hit || stop.level != l || stop.pass != count) return false;
          if (++launches != occurrence) return false;
        }

        // Write out the flow reached so far
        refused = true;
        result.write_out = int(result.passes.size());
        done.deadline = true;
        done.dl_level = l;
        done.dl_pass = count;
        if (count == 0 && l == cfg.levels) {
          done.no_flow = true;
          return true;
        }
        if (count > 0) {
          job.prop(l);
        } else {
          job.zero(l);
        }
        for (int finer = l - 1; finer >= 1; finer--) job.zero(finer);
        return true;
      };

      if (cap == 0) {
        if (!refuse_here()) job.zero(l);
        continue;
      }

      if (striped) {
        if (refuse_here()) break;
        job.grad_only(l);
        if (refuse_here()) break;
        for (;;) {
          const PassResult& pass = job.solve_striped(l, count + 1);
          count++;
          const bool early = pass.change_sum * 32u <
                             uint64_t(cfg.thresh) * uint64_t(job.width(l)) * uint64_t(job.height(l));
          if (early) done.early_mask |= 1 << (l - 1);
          if (early || count == cap) {
            if (!refuse_here()) job.prop(l);
            break;
          }
          if (refuse_here()) break;
        }
        done.passes[l - 1] = count;
        continue;
      }

      if (refuse_here()) break;
      const PassResult* last = &job.solve0(l);
      count = 1;
      const uint64_t pixels = uint64_t(job.width(l)) * uint64_t(job.height(l));
      while (last->kind != kPassFinal) {
        const bool early = last->change_sum * 32u < uint64_t(cfg.thresh) * pixels;
        if (early) done.early_mask |= 1 << (l - 1);
        if (early || count == cap) {
          if (!refuse_here()) job.prop(l);
          break;
        }
        if (refuse_here()) break;
        last = count + 1 == cap ? &job.final_pass(l) : &job.solve(l);
        count++;
      }
      done.passes[l - 1] = count;
    }
  }

  // Sum the counters over the passes
  for (const PassResult& pass : result.passes) {
    done.rd_bytes += pass.rd_bytes;
    done.wr_bytes += pass.wr_bytes;
    done.clamped += pass.clamped;
  }
  return result;
}

}  // namespace rtm
