// Rotuma-OFA model DPI-C layer

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <memory>
#include <stdexcept>
#include <string>
#include <unordered_map>

#include "rtm_model.h"

namespace {

const char* const kPassNames[] = {"PYR", "SOLVE0", "SOLVE", "FINAL", "PROP", "ZERO", "GRAD", "?"};

// Byte memory in 64 KiB pages, zero where never written
class SparseMemory {
 public:
  void clear() {
    pages_.clear();
    cached_index_ = ~0u;
    cached_ = nullptr;
  }

  void read(uint32_t addr, uint32_t size, uint8_t* out) {
    while (size) {
      const uint32_t offset = addr & kPageMask;
      const uint32_t chunk = std::min(size, kPageSize - offset);
      const uint8_t* page = find(addr >> kPageBits, false);
      if (page) {
        std::memcpy(out, page + offset, chunk);
      } else {
        std::memset(out, 0, chunk);
      }
      addr += chunk;
      out += chunk;
      size -= chunk;
    }
  }

  void write(uint32_t addr, const uint8_t* data, uint32_t size) {
    while (size) {
      const uint32_t offset = addr & kPageMask;
      const uint32_t chunk = std::min(size, kPageSize - offset);
      std::memcpy(find(addr >> kPageBits, true) + offset, data, chunk);
      addr += chunk;
      data += chunk;
      size -= chunk;
    }
  }

  void write_byte(uint32_t addr, uint8_t value) { find(addr >> kPageBits, true)[addr & kPageMask] = value; }

 private:
  static constexpr uint32_t kPageBits = 16;
  static constexpr uint32_t kPageSize = 1u << kPageBits;
  static constexpr uint32_t kPageMask = kPageSize - 1;

  uint8_t* find(uint32_t index, bool create) {
    if (index == cached_index_) return cached_;
    auto it = pages_.find(index);
    if (it == pages_.end()) {
      if (!create) return nullptr;
      std::unique_ptr<uint8_t[]> page(new uint8_t[kPageSize]());
      it = pages_.emplace(index, std::move(page)).first;
    }
    cached_index_ = index;
    cached_ = it->second.get();
    return cached_;
  }

  std::unordered_map<uint32_t, std::unique_ptr<uint8_t[]>> pages_;
  uint32_t cached_index_ = ~0u;
  uint8_t* cached_ = nullptr;
};

// A write beat, or a mark where the context lost the engine or read a
// SPILL back at once
struct LoggedWrite {
  uint32_t addr = 0;
  uint32_t strb = 0;
  uint8_t data[32] = {};
  bool mark = false;
  bool kept = false;
};

// One SPILL of a done job: the boundary it was matched to, the live image
// that its RESTORE reads back, and the part of it that the SPILL wrote
struct SpillInfo {
  int boundary = -1;  // index of the last pass before it
  int kind = 0;
  int level = 0;
  int next_level = 0;
  int segments = 0;  // bit 0 A(3), 1 A(4), 2 B(3), 3 B(4)
  uint32_t bytes = 0;
  uint32_t written = 0;
  bool kept = false;  // read back at once, with no preemption
};

// Image bytes that the SPILLs of a job wrote and its RESTOREs read
struct CopyBytes {
  uint32_t written = 0;
  uint32_t read = 0;
};

// Each context has its own previous-pyramid record and write log, and the
// job calls work on the context selected last
struct DpiState {
  rtm::Build build;
  std::unique_ptr<rtm::Engine> engines[2] = {std::unique_ptr<rtm::Engine>(new rtm::Engine(rtm::Build())),
                                             std::unique_ptr<rtm::Engine>(new rtm::Engine(rtm::Build()))};
  SparseMemory memory;
  std::vector<LoggedWrite> logs[2];
  std::vector<SpillInfo> spills[2];
  int ctx = 0;
  rtm::JobResult plan;

  rtm::Engine& engine() { return *engines[ctx]; }
  std::vector<LoggedWrite>& log() { return logs[ctx]; }
};

DpiState& state() {
  static DpiState instance;
  return instance;
}

rtm::MemRead memory_reader() {
  return [](uint32_t addr, uint32_t size, uint8_t* out) { state().memory.read(addr, size, out); };
}

// Row-exact plane for the buffer check
struct Region {
  uint32_t base, stride, row_bytes, rows;
  bool contains(uint32_t addr) const {
    const uint64_t offset = uint64_t(addr) - base;
    if (addr < base || offset >= uint64_t(stride) * rows) return false;
    return offset % stride < row_bytes;
  }
};

std::vector<Region> job_regions(const rtm::Build& build, const rtm::JobCfg& cfg) {
  std::vector<Region> regions;
  regions.push_back({cfg.pyr_base, 1, 1, rtm::pyramid_bytes(cfg.width, cfg.height, cfg.levels)});
  regions.push_back({cfg.work_base, 1, 1, rtm::work_bytes(cfg.width, cfg.height, cfg.levels)});
  const uint32_t w1 = uint32_t(rtm::level_width(cfg.width, 1));
  const uint32_t h1 = uint32_t(rtm::level_height(cfg.height, 1));
  regions.push_back({cfg.flow_base, cfg.flow_stride, 4 * w1, h1});
  if (build.post_en) regions.push_back({cfg.conf_base, cfg.conf_stride, w1, h1});
  return regions;
}

// One expected beat: which pass, plane and row it comes from
struct ExpectedBeat {
  uint32_t addr;
  uint32_t order;
  uint32_t pass;
  uint32_t plane;
  uint32_t row;
  uint32_t column;  // byte offset of the beat in its row
};

class Checker {
 public:
  Checker(const rtm::JobCfg& cfg, const rtm::JobResult* result) : cfg_(cfg), result_(result) {}

  int mismatches() const { return count_; }

  // Keep the first ten messages until the check is chosen
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    count_++;
    if (count_ > 10) return;
    char text[256];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    messages_.push_back(text);
  }

  const std::vector<std::string>& messages() const { return messages_; }

  void print() const {
    for (const std::string& text : messages_) std::printf("rtm_dpi_job_check: tag %u: %s\n", cfg_.tag, text.c_str());
  }

  void field(const char* name, long long expect, long long seen) {
    if (expect != seen) fail("completion %s expected %lld seen %lld", name, expect, seen);
  }

  // Pixel size of a written plane from the routing of its pass
  static uint32_t pixel_bytes(const rtm::PassResult& pass, uint32_t plane_index) {
    if (pass.kind == 0) return 2;
    if ((pass.kind == 1 || pass.kind == 6) && plane_index == 0) return 8;
    if (pass.level == 1 && pass.kind >= 3 && pass.kind <= 5 && plane_index == 1) return 1;
    return 4;
  }

  void describe(const ExpectedBeat& beat, uint32_t byte, char* text, size_t size) const {
    const rtm::PassResult& pass = result_->passes[beat.pass];
    const rtm::PlaneWrite& plane = pass.writes[beat.plane];
    const uint32_t bpp = pixel_bytes(pass, beat.plane);
    std::snprintf(text, size, "pass %u (%s level %d) plane %u at 0x%08x pixel (%u, %u)", beat.pass,
                  kPassNames[std::min(pass.kind, 7)], pass.level, beat.plane, plane.base,
                  (beat.column + byte) / bpp, beat.row);
  }

  void compare_writes(const std::vector<LoggedWrite>& log) {
    // List every expected AXI beat in write order
    std::vector<ExpectedBeat> expected;
    uint32_t order = 0;
    for (uint32_t p = 0; p < result_->passes.size(); p++) {
      const rtm::PassResult& pass = result_->passes[p];
      for (uint32_t k = 0; k < pass.writes.size(); k++) {
        const rtm::PlaneWrite& plane = pass.writes[k];
        if (plane.spad) continue;
        for (uint32_t y = 0; y < plane.rows; y++) {
          for (uint32_t column = 0; column < plane.row_bytes; column += 32) {
            expected.push_back({plane.base + y * plane.stride + column, order++, p, k, y, column});
          }
        }
      }
    }
    std::stable_sort(expected.begin(), expected.end(),
                     [](const ExpectedBeat& a, const ExpectedBeat& b) { return a.addr < b.addr; });

    // Order the log by beat address, keeping arrival order per address
    std::vector<uint32_t> seen(log.size());
    for (uint32_t i = 0; i < seen.size(); i++) seen[i] = i;
    std::stable_sort(seen.begin(), seen.end(), [&](uint32_t a, uint32_t b) { return log[a].addr < log[b].addr; });

    // Walk both lists one address at a time
    size_t e = 0, s = 0;
    while (e < expected.size() || s < seen.size()) {
      const uint32_t addr_e = e < expected.size() ? expected[e].addr : ~0u;
      const uint32_t addr_s = s < seen.size() ? log[seen[s]].addr : ~0u;
      const bool take_e = e < expected.size() && (s >= seen.size() || addr_e <= addr_s);
      const bool take_s = s < seen.size() && (e >= expected.size() || addr_s <= addr_e);
      const uint32_t addr = take_e ? addr_e : addr_s;
      size_t e_end = e, s_end = s;
      while (take_e && e_end < expected.size() && expected[e_end].addr == addr) e_end++;
      while (take_s && s_end < seen.size() && log[seen[s_end]].addr == addr) s_end++;
      for (size_t k = 0; k < std::max(e_end - e, s_end - s); k++) {
        char where[128];
        if (e + k >= e_end) {
          const LoggedWrite& w = log[seen[s + k]];
          fail("address 0x%08x: unexpected write %zu, strobe 0x%08x", addr, k + 1, w.strb);
          continue;
        }
        const ExpectedBeat& beat = expected[e + k];
        if (s + k >= s_end) {
          describe(beat, 0, where, sizeof where);
          fail("address 0x%08x: %s: write %zu missing", addr, where, k + 1);
          continue;
        }
        compare_beat(beat, log[seen[s + k]]);
      }
      e = e_end;
      s = s_end;
    }
  }

  void compare_beat(const ExpectedBeat& beat, const LoggedWrite& w) {
    const rtm::PassResult& pass = result_->passes[beat.pass];
    const rtm::PlaneWrite& plane = pass.writes[beat.plane];
    const uint32_t bytes = std::min(32u, plane.row_bytes - beat.column);
    const uint32_t strb = bytes == 32 ? 0xFFFFFFFFu : ((1u << bytes) - 1);
    const uint8_t* data = &plane.data[size_t(beat.row) * plane.row_bytes + beat.column];
    char where[128];
    if (w.strb != strb) {
      describe(beat, 0, where, sizeof where);
      fail("address 0x%08x: %s: strobe expected 0x%08x seen 0x%08x", beat.addr, where, strb, w.strb);
      return;
    }
    for (uint32_t b = 0; b < bytes; b++) {
      if (data[b] == w.data[b]) continue;
      const uint32_t bpp = pixel_bytes(pass, beat.plane);
      const uint32_t first = b - (beat.column + b) % bpp;
      uint64_t expect = 0, got = 0;
      for (uint32_t i = 0; i < bpp && first + i < bytes; i++) {
        expect |= uint64_t(data[first + i]) << (8 * i);
        got |= uint64_t(w.data[first + i]) << (8 * i);
      }
      describe(beat, b, where, sizeof where);
      fail("address 0x%08x: %s: expected 0x%0*llx seen 0x%0*llx", beat.addr, where, int(2 * bpp),
           (unsigned long long)expect, int(2 * bpp), (unsigned long long)got);
      return;
    }
  }

 private:
  const rtm::JobCfg& cfg_;
  const rtm::JobResult* result_;
  int count_ = 0;
  std::vector<std::string> messages_;
};

void compare_job(Checker& check, const rtm::JobResult& result, const rtm::Completion& seen,
                 const std::vector<LoggedWrite>& log) {
  const rtm::Completion& expect = result.expect;
  check.field("tag", expect.tag, seen.tag);
  check.field("outcome", expect.outcome, seen.outcome);
  check.field("err_code", expect.err_code, seen.err_code);
  check.field("seq_start", expect.seq_start, seen.seq_start);
  check.field("no_flow", expect.no_flow, seen.no_flow);
  check.field("deadline", expect.deadline, seen.deadline);
  check.field("dl_level", expect.dl_level, seen.dl_level);
  check.field("dl_pass", expect.dl_pass, seen.dl_pass);
  check.field("early_mask", expect.early_mask, seen.early_mask);
  const char* names[4] = {"passes level 1", "passes level 2", "passes level 3", "passes level 4"};
  for (int l = 0; l < 4; l++) check.field(names[l], expect.passes[l], seen.passes[l]);
  check.field("rd_bytes", expect.rd_bytes, seen.rd_bytes);
  check.field("wr_bytes", expect.wr_bytes, seen.wr_bytes);
  check.field("clamped", expect.clamped, seen.clamped);
  check.compare_writes(log);
}

int check_done_job(const rtm::JobCfg& cfg, const rtm::Completion& seen, const rtm::StopPoint& stop, int occurrences,
                   int verbose);

CopyBytes check_spills(Checker& check, const rtm::Build& build, const rtm::JobCfg& cfg, const rtm::JobResult& result,
                       const std::vector<LoggedWrite>& log, std::vector<LoggedWrite>& passes_log,
                       std::vector<SpillInfo>& spills);

}  // namespace

extern "C" {

void rtm_dpi_build(int stages, int line_w, int chain_w, int spad_en, int spad_kib, int post_en, int tri_en) {
  rtm::Build build;
  build.stages = stages;
  build.line_w = line_w;
  build.chain_w = chain_w;
  build.spad_en = spad_en != 0;
  build.spad_kib = spad_kib;
  build.post_en = post_en != 0;
  build.tri_en = tri_en != 0;
  state().build = build;
  for (auto& engine : state().engines) engine.reset(new rtm::Engine(build));
  state().ctx = 0;
}

// Two chains change the stripe width and the size check, never the results
void rtm_dpi_build_chains(int chains) {
  state().build.chains = chains;
  for (auto& engine : state().engines) engine.reset(new rtm::Engine(state().build));
}

void rtm_dpi_context(int ctx) { state().ctx = ctx & 1; }

void rtm_dpi_engine_reset() {
  state().engine().reset();
  state().log().clear();
}

void rtm_dpi_mem_clear() {
  state().memory.clear();
  for (auto& log : state().logs) log.clear();
}

void rtm_dpi_mem_read_beat(unsigned int addr, unsigned int* data) {
  uint8_t bytes[32];
  state().memory.read(addr & ~31u, 32, bytes);
  for (int i = 0; i < 8; i++) {
    data[i] = uint32_t(bytes[4 * i]) | (uint32_t(bytes[4 * i + 1]) << 8) | (uint32_t(bytes[4 * i + 2]) << 16) |
              (uint32_t(bytes[4 * i + 3]) << 24);
  }
}

void rtm_dpi_mem_write_beat(unsigned int addr, const unsigned int* data, unsigned int strb) {
  rtm_dpi_mem_write_beat_ctx(addr, data, strb, 0);
}

void rtm_dpi_log_mark(int ctx) {
  LoggedWrite entry;
  entry.mark = true;
  state().logs[ctx & 1].push_back(entry);
}

void rtm_dpi_log_restore(int ctx) {
  LoggedWrite entry;
  entry.mark = true;
  entry.kept = true;
  state().logs[ctx & 1].push_back(entry);
}

int rtm_dpi_spill_kept(int index) {
  const std::vector<SpillInfo>& spills = state().spills[state().ctx];
  return index >= 0 && size_t(index) < spills.size() && spills[size_t(index)].kept ? 1 : 0;
}

int rtm_dpi_spill_count() { return int(state().spills[state().ctx].size()); }

void rtm_dpi_spill_info(int index, int* boundary, int* kind, int* level, int* next_level, int* segments,
                        int* bytes) {
  const std::vector<SpillInfo>& spills = state().spills[state().ctx];
  SpillInfo info;
  if (index >= 0 && size_t(index) < spills.size()) info = spills[size_t(index)];
  *boundary = info.boundary;
  *kind = info.kind;
  *level = info.level;
  *next_level = info.next_level;
  *segments = info.segments;
  *bytes = int(info.bytes);
}

int rtm_dpi_spill_written(int index) {
  const std::vector<SpillInfo>& spills = state().spills[state().ctx];
  return index >= 0 && size_t(index) < spills.size() ? int(spills[size_t(index)].written) : 0;
}

void rtm_dpi_mem_write_beat_ctx(unsigned int addr, const unsigned int* data, unsigned int strb, int ctx) {
  LoggedWrite entry;
  entry.addr = addr & ~31u;
  entry.strb = strb;
  for (int i = 0; i < 32; i++) {
    entry.data[i] = uint8_t(data[i / 4] >> (8 * (i % 4)));
    if ((strb >> i) & 1) state().memory.write_byte(entry.addr + uint32_t(i), entry.data[i]);
  }
  state().logs[ctx & 1].push_back(entry);
}

int rtm_dpi_mem_load_file(const char* path, unsigned int base) {
  std::FILE* file = std::fopen(path, "rb");
  if (!file) {
    std::printf("rtm_dpi_mem_load_file: cannot open %s\n", path);
    return -1;
  }
  std::vector<uint8_t> buffer(1 << 16);
  uint32_t addr = base;
  size_t got;
  while ((got = std::fread(buffer.data(), 1, buffer.size(), file)) > 0) {
    state().memory.write(addr, buffer.data(), uint32_t(got));
    addr += uint32_t(got);
  }
  std::fclose(file);
  return 0;
}

int rtm_dpi_case_frame(const char* path, unsigned int base, unsigned int stride, int width, int height) {
  std::FILE* file = std::fopen(path, "rb");
  if (!file) {
    std::printf("rtm_dpi_case_frame: cannot open %s\n", path);
    return -1;
  }
  std::vector<uint8_t> row(size_t(2) * width);
  for (int y = 0; y < height; y++) {
    if (std::fread(row.data(), 1, row.size(), file) != row.size()) {
      std::printf("rtm_dpi_case_frame: %s is shorter than %dx%d\n", path, width, height);
      std::fclose(file);
      return -1;
    }
    state().memory.write(base + uint32_t(y) * stride, row.data(), uint32_t(row.size()));
  }
  std::fclose(file);
  return 0;
}

int rtm_dpi_case_pyramid(unsigned int level0_base, unsigned int level0_stride, int width, int height, int levels,
                         unsigned int pyr_base) {
  if (width < 1 || height < 1 || levels < 1 || levels > 4) return -1;
  rtm::Plane16 level(size_t(width) * height);
  std::vector<uint8_t> row(size_t(2) * width);
  for (int y = 0; y < height; y++) {
    state().memory.read(level0_base + uint32_t(y) * level0_stride, uint32_t(row.size()), row.data());
    for (int x = 0; x < width; x++) level[size_t(y) * width + x] = uint16_t(row[2 * x] | (row[2 * x + 1] << 8));
  }

  // Build with the reset kernel and store each level at its offset
  const rtm::JobCfg defaults;
  for (int l = 1; l <= levels; l++) {
    const int w = rtm::level_width(width, l - 1), h = rtm::level_height(height, l - 1);
    level = rtm::pyr_level(level, w, h, defaults.k0, defaults.k1, defaults.k2, l == 1);
    const int wl = rtm::level_width(width, l), hl = rtm::level_height(height, l);
    const uint32_t base = pyr_base + rtm::pyramid_level_offset(width, height, l);
    std::vector<uint8_t> bytes(size_t(2) * wl);
    for (int y = 0; y < hl; y++) {
      for (int x = 0; x < wl; x++) {
        bytes[2 * x] = uint8_t(level[size_t(y) * wl + x]);
        bytes[2 * x + 1] = uint8_t(level[size_t(y) * wl + x] >> 8);
      }
      state().memory.write(base + uint32_t(y) * rtm::luma_stride(wl), bytes.data(), uint32_t(bytes.size()));
    }
  }
  return 0;
}

int rtm_dpi_job_check(const unsigned int* desc, const unsigned int* cmpl, int verbose) {
  DpiState& st = state();
  const rtm::JobCfg cfg = rtm::unpack_desc(desc);
  const rtm::Completion seen = rtm::unpack_cmpl(cmpl);
  const int invalid = rtm::validate_job(st.build, cfg);

  // Error and abort: every write must land in the job's buffers
  if (seen.outcome != 0) {
    Checker check(cfg, nullptr);
    check.field("tag", cfg.tag, seen.tag);
    if (seen.outcome == 3) check.fail("outcome 3 is not defined");
    if (seen.outcome == 2) check.field("err_code", 0, seen.err_code);
    if (seen.outcome == 1 && invalid) check.field("err_code", invalid, seen.err_code);
    if (seen.outcome == 1 && !invalid && seen.err_code != 0x10 && seen.err_code != 0x11) {
      check.fail("error code 0x%02x on a valid descriptor, AXI_READ or AXI_WRITE expected", seen.err_code);
    }
    const std::vector<Region> regions = invalid ? std::vector<Region>() : job_regions(st.build, cfg);
    for (const LoggedWrite& w : st.log()) {
      for (int b = 0; b < 32; b++) {
        if (!((w.strb >> b) & 1)) continue;
        const uint32_t addr = w.addr + uint32_t(b);
        bool inside = false;
        for (const Region& region : regions) inside = inside || region.contains(addr);
        if (!inside) {
          check.fail("address 0x%08x: write outside the job's buffers", addr);
          break;
        }
      }
    }
    check.print();
    if (verbose || check.mismatches()) {
      std::printf("rtm_dpi_job_check: tag %u outcome %d, %zu writes checked against buffers, %d mismatches\n",
                  cfg.tag, seen.outcome, st.log().size(), check.mismatches());
    }
    st.engine().reset();
    st.log().clear();
    st.spills[st.ctx].clear();
    return check.mismatches();
  }

  // Run the model to the same stop point
  rtm::StopPoint stop;
  stop.hit = seen.deadline;
  stop.level = seen.dl_level;
  stop.pass = seen.dl_pass;
  const bool ambiguous = stop.hit && stop.pass == 0 && stop.level >= 1 && stop.level <= 4 &&
                         rtm::level_width(cfg.width, stop.level) > st.build.stripe_w();
  return check_done_job(cfg, seen, stop, ambiguous ? 2 : 1, verbose);
}

int rtm_dpi_job_check_at(const unsigned int* desc, const unsigned int* cmpl, int refuse, int verbose) {
  const rtm::JobCfg cfg = rtm::unpack_desc(desc);
  const rtm::Completion seen = rtm::unpack_cmpl(cmpl);
  if (seen.outcome != 0) return rtm_dpi_job_check(desc, cmpl, verbose);
  rtm::StopPoint stop;
  stop.check = refuse;
  return check_done_job(cfg, seen, stop, 1, verbose);
}

int rtm_dpi_job_plan(const unsigned int* desc, int refuse) {
  DpiState& st = state();
  const rtm::JobCfg cfg = rtm::unpack_desc(desc);
  rtm::Engine engine = st.engine();
  rtm::StopPoint stop;
  stop.check = refuse;
  st.plan = rtm::JobResult();
  try {
    st.plan = engine.run_job(cfg, memory_reader(), stop);
  } catch (const std::exception& error) {
    std::printf("rtm_dpi_job_plan: tag %u: model error: %s\n", cfg.tag, error.what());
    return -1;
  }
  return int(st.plan.passes.size());
}

void rtm_dpi_plan_info(int* checks, int* write_out, int* deadline, int* dl_level, int* dl_pass) {
  const rtm::JobResult& plan = state().plan;
  *checks = plan.checks;
  *write_out = plan.write_out;
  *deadline = plan.expect.deadline;
  *dl_level = plan.expect.dl_level;
  *dl_pass = plan.expect.dl_pass;
}

void rtm_dpi_plan_bytes(unsigned int* rd_bytes, unsigned int* wr_bytes) {
  *rd_bytes = state().plan.expect.rd_bytes;
  *wr_bytes = state().plan.expect.wr_bytes;
}

void rtm_dpi_plan_pass(int index, int* kind, int* level, int* rd_beats, int* wr_beats, int* spad_beats) {
  const rtm::JobResult& plan = state().plan;
  *kind = -1;
  *level = 0;
  *rd_beats = 0;
  *wr_beats = 0;
  *spad_beats = 0;
  if (index < 0 || size_t(index) >= plan.passes.size()) return;
  const rtm::PassResult& pass = plan.passes[size_t(index)];
  *kind = pass.kind;
  *level = pass.level;
  *rd_beats = int(pass.rd_bytes / 32u);
  for (const rtm::PlaneWrite& plane : pass.writes) {
    const int beats = int(plane.rows * ((plane.row_bytes + 31u) / 32u));
    if (plane.spad) {
      *spad_beats += beats;
    } else {
      *wr_beats += beats;
    }
  }
}

}  // extern "C"

namespace {

// Run the model of a done job to a stop point and compare it with the engine.
// With two occurrences the stop point is tried at both launches and the
// closer result is kept.
int check_done_job(const rtm::JobCfg& cfg, const rtm::Completion& seen, const rtm::StopPoint& stop, int occurrences,
                   int verbose) {
  DpiState& st = state();
  const rtm::Engine before = st.engine();
  int best = -1;
  size_t best_passes = 0;
  std::vector<std::string> best_messages;
  for (int occurrence = 1; occurrence <= occurrences && best != 0; occurrence++) {
    rtm::Engine engine = before;
    rtm::JobResult result;
    try {
      result = engine.run_job(cfg, memory_reader(), stop, occurrence);
    } catch (const std::exception& error) {
      std::printf("rtm_dpi_job_check: tag %u: model error: %s\n", cfg.tag, error.what());
      st.engine() = engine;
      st.log().clear();
      return 1;
    }
    Checker check(cfg, &result);
    std::vector<LoggedWrite> passes_log;
    std::vector<SpillInfo> spills;
    const CopyBytes copied = check_spills(check, st.build, cfg, result, st.log(), passes_log, spills);
    result.expect.rd_bytes += copied.read;
    result.expect.wr_bytes += copied.written;
    compare_job(check, result, seen, passes_log);
    if (best < 0 || check.mismatches() < best) {
      best = check.mismatches();
      best_passes = result.passes.size();
      best_messages = check.messages();
      st.engine() = engine;
      st.spills[st.ctx] = spills;
    }
  }

  for (const std::string& text : best_messages) std::printf("rtm_dpi_job_check: tag %u: %s\n", cfg.tag, text.c_str());
  if (verbose || best) {
    std::printf("rtm_dpi_job_check: tag %u: %zu passes, %zu writes logged, %d mismatches\n", cfg.tag, best_passes,
                st.log().size(), best);
  }
  st.log().clear();
  return best;
}

}  // namespace

namespace {

// A segment of the scratchpad image, or the part of one that a SPILL
// copies, and its place in the work buffer
struct ImageSegment {
  int bit;
  uint32_t work;
  uint32_t spad;
  uint32_t bytes;
};

bool spad_level(const rtm::Build& build, const rtm::JobCfg& cfg, int level) {
  return build.spad_en && (level == 3 || level == 4) && level <= cfg.levels &&
         rtm::spad_fits(cfg.width, cfg.height, uint32_t(build.spad_kib) * 1024u);
}

uint32_t grad_plane_bytes(const rtm::JobCfg& cfg, int level) {
  return uint32_t(rtm::level_height(cfg.height, level)) * rtm::grad_stride(rtm::level_width(cfg.width, level));
}

uint32_t du_plane_bytes(const rtm::JobCfg& cfg, int level) {
  return uint32_t(rtm::level_height(cfg.height, level)) * rtm::flow_stride(rtm::level_width(cfg.width, level));
}

ImageSegment block_segment(const rtm::JobCfg& cfg, int level) {
  return {level - 3, cfg.work_base + rtm::work_grad_offset(cfg.width, cfg.height, level),
          rtm::spad_grad_offset(cfg.width, cfg.height, level), grad_plane_bytes(cfg, level) + du_plane_bytes(cfg, level)};
}

ImageSegment flow_segment(const rtm::JobCfg& cfg, int level) {
  return {level - 1, cfg.work_base + rtm::work_du_offset(cfg.width, cfg.height, level),
          rtm::spad_du_offset(cfg.width, cfg.height, level), du_plane_bytes(cfg, level)};
}

// Level of the pass that the plan of the job puts after pass `boundary`, 0
// when the job ends there. A job that its deadline check ended without flow
// had planned the refused pass at DL_LEVEL after its last pass, because the
// boundary comes before that check.
int planned_level(const rtm::JobResult& result, size_t boundary, bool cut_without_flow) {
  if (boundary + 1 < result.passes.size()) return result.passes[boundary + 1].level;
  return cut_without_flow ? result.expect.dl_level : 0;
}

// Live image at the boundary after pass `boundary`, before a pass at level
// `next` (interface specification, Scratchpad image). Nothing is live when
// the job ends there.
std::vector<ImageSegment> live_image(const rtm::Build& build, const rtm::JobCfg& cfg, const rtm::JobResult& result,
                                     size_t boundary, int next) {
  std::vector<ImageSegment> image;
  if (next == 0) return image;
  bool started = false;
  for (size_t p = 1; p <= boundary; p++) started = started || result.passes[p].level == next;
  if (started && spad_level(build, cfg, next)) image.push_back(block_segment(cfg, next));
  if (next + 1 <= cfg.levels && spad_level(build, cfg, next + 1)) image.push_back(flow_segment(cfg, next + 1));
  return image;
}

// Saved flags of the G and du planes of levels 3 and 4 (interface
// specification, Saved planes), indexed by level
struct SavedPlanes {
  bool grad[5] = {};
  bool du[5] = {};

  void clear() { *this = SavedPlanes(); }

  // A pass clears the flags of the planes it writes in the scratchpad, and
  // the last pass of a level clears every flag when it ends. `next` is the
  // level of the planned pass after it.
  void after_pass(const rtm::JobCfg& cfg, const rtm::JobResult& result, size_t p, int next) {
    for (const rtm::PlaneWrite& plane : result.passes[p].writes) {
      if (!plane.spad || plane.rows == 0) continue;
      const uint64_t first = plane.base;
      const uint64_t last = uint64_t(plane.base) + uint64_t(plane.stride) * (plane.rows - 1) + plane.row_bytes;
      for (int level = 3; level <= 4; level++) {
        const uint64_t grad_at = rtm::spad_grad_offset(cfg.width, cfg.height, level);
        const uint64_t du_at = rtm::spad_du_offset(cfg.width, cfg.height, level);
        if (first < grad_at + grad_plane_bytes(cfg, level) && last > grad_at) grad[level] = false;
        if (first < du_at + du_plane_bytes(cfg, level) && last > du_at) du[level] = false;
      }
    }
    if (next != result.passes[p].level) clear();
  }

  // The part of a live segment whose planes are not saved: segment A(l)
  // whole, its G or du plane alone, or nothing. Segment B(l) is du(l).
  std::vector<ImageSegment> unsaved(const rtm::JobCfg& cfg, const ImageSegment& segment) const {
    const bool block = segment.bit < 2;
    const int level = block ? segment.bit + 3 : segment.bit + 1;
    const bool grad_saved = block && grad[level];
    const bool du_saved = du[level];
    const uint32_t grad_bytes = block ? grad_plane_bytes(cfg, level) : 0;
    std::vector<ImageSegment> parts;
    if (du_saved && (grad_saved || !block)) return parts;
    if (!grad_saved && !du_saved) {
      parts.push_back(segment);
    } else if (grad_saved) {
      parts.push_back({segment.bit, segment.work + grad_bytes, segment.spad + grad_bytes, segment.bytes - grad_bytes});
    } else {
      parts.push_back({segment.bit, segment.work, segment.spad, grad_bytes});
    }
    return parts;
  }

  void save(const std::vector<ImageSegment>& image) {
    for (const ImageSegment& segment : image) {
      const bool block = segment.bit < 2;
      const int level = block ? segment.bit + 3 : segment.bit + 1;
      if (block) grad[level] = true;
      du[level] = true;
    }
  }
};

bool in_image_area(const rtm::Build& build, const rtm::JobCfg& cfg, uint32_t addr) {
  for (int level = 3; level <= 4; level++) {
    if (!spad_level(build, cfg, level)) continue;
    const ImageSegment area = block_segment(cfg, level);
    if (addr >= area.work && uint64_t(addr) < uint64_t(area.work) + area.bytes) return true;
  }
  return false;
}

uint32_t axi_write_beats(const rtm::PassResult& pass) {
  uint32_t beats = 0;
  for (const rtm::PlaneWrite& plane : pass.writes) {
    if (!plane.spad) beats += plane.rows * ((plane.row_bytes + 31u) / 32u);
  }
  return beats;
}

// Compare the SPILL beats of one preemption with the segments it must copy:
// every beat of every segment exactly once with all strobes, and every byte
// that the job wrote to the scratchpad before the boundary equal. Returns a
// reason, or an empty string.
std::string match_image(const std::vector<ImageSegment>& image, const std::vector<const LoggedWrite*>& beats,
                        const std::vector<uint8_t>& spad, const std::vector<uint8_t>& known) {
  size_t expected = 0;
  for (const ImageSegment& segment : image) expected += segment.bytes / 32u;
  if (beats.size() != expected) {
    return std::to_string(beats.size()) + " beats written, the unsaved planes have " + std::to_string(expected);
  }
  std::unordered_map<uint32_t, int> seen;
  for (const LoggedWrite* w : beats) {
    const ImageSegment* home = nullptr;
    for (const ImageSegment& segment : image) {
      if (w->addr >= segment.work && uint64_t(w->addr) < uint64_t(segment.work) + segment.bytes) home = &segment;
    }
    char text[160];
    if (!home) {
      std::snprintf(text, sizeof text, "beat at 0x%08x lies outside the unsaved planes", w->addr);
      return text;
    }
    if (++seen[w->addr] > 1) {
      std::snprintf(text, sizeof text, "beat at 0x%08x written twice", w->addr);
      return text;
    }
    if (w->strb != 0xFFFFFFFFu) {
      std::snprintf(text, sizeof text, "beat at 0x%08x has strobe 0x%08x", w->addr, w->strb);
      return text;
    }
    const uint32_t from = home->spad + (w->addr - home->work);
    for (uint32_t b = 0; b < 32; b++) {
      if (from + b < known.size() && known[from + b] && spad[from + b] != w->data[b]) {
        std::snprintf(text, sizeof text, "beat at 0x%08x byte %u: scratchpad byte 0x%05x is 0x%02x, written 0x%02x",
                      w->addr, b, from + b, spad[from + b], w->data[b]);
        return text;
      }
    }
  }
  return "";
}

// Split the write log of a done job at its marks: a preemption, or a RESTORE
// that follows its SPILL at once because the other context was no longer
// ready when the SPILL ended. Beats in the image area are SPILL beats: they
// must close their stretch of the log and equal the unsaved planes of the
// live image at a boundary that the AXI writes before them allow. The other
// beats go to passes_log for the pass comparison. Returns the bytes that the
// SPILLs wrote and the RESTOREs read back, which is the whole live image.
CopyBytes check_spills(Checker& check, const rtm::Build& build, const rtm::JobCfg& cfg, const rtm::JobResult& result,
                       const std::vector<LoggedWrite>& log, std::vector<LoggedWrite>& passes_log,
                       std::vector<SpillInfo>& spills) {
  // AXI write beats of the passes up to each boundary
  std::vector<uint64_t> written(result.passes.size(), 0);
  uint64_t sum = 0;
  for (size_t p = 0; p < result.passes.size(); p++) {
    sum += axi_write_beats(result.passes[p]);
    written[p] = sum;
  }

  // A job whose deadline check ended it without flow can be preempted at the
  // boundary after its last pass, before that check. The last pass is PYR,
  // or GRAD at a striped coarsest level, which leaves A(l) live when that
  // level is in the scratchpad.
  const int grad_kind = 6;
  const size_t pass_count = result.passes.size();
  const bool cut_without_flow =
      result.expect.deadline && result.expect.no_flow &&
      (pass_count == 1 || (pass_count == 2 && result.passes[1].kind == grad_kind &&
                           result.passes[1].level == int(cfg.levels)));

  // Saved flags as the last matched SPILL left them at its boundary
  SavedPlanes saved;
  size_t saved_at = 0;

  CopyBytes total;
  uint64_t pass_beats = 0;
  int last_boundary = -1;
  std::vector<const LoggedWrite*> image_beats;
  bool image_seen = false;
  for (size_t i = 0; i <= log.size(); i++) {
    const bool end = i == log.size();
    if (!end && !log[i].mark) {
      if (in_image_area(build, cfg, log[i].addr)) {
        image_beats.push_back(&log[i]);
      } else {
        if (!image_beats.empty() && !image_seen) {
          check.fail("address 0x%08x: pass write after SPILL beats with no preemption or RESTORE between",
                     log[i].addr);
          image_seen = true;
        }
        passes_log.push_back(log[i]);
        pass_beats++;
      }
      continue;
    }
    if (end) {
      if (!image_beats.empty()) {
        check.fail("%zu beats in the image area with no preemption after them, first at 0x%08x", image_beats.size(),
                   image_beats[0]->addr);
      }
      break;
    }

    // Try every boundary that the writes so far allow, earliest first. A
    // SPILL starts only where a preemption is allowed, kept or not, and
    // only a preemption sets the boundary that the next one must pass.
    std::string reason;
    bool matched = false;
    bool repeat = false;
    const bool kept = log[i].kept;
    for (size_t b = saved_at; b < result.passes.size() && !matched; b++) {
      if (b + 1 == pass_count && !cut_without_flow) continue;
      if (written[b] != pass_beats) continue;
      if (int(b) <= last_boundary) {
        repeat = true;
        continue;
      }
      std::vector<uint8_t> spad(size_t(build.spad_kib) * 1024u, 0), known(spad.size(), 0);
      for (size_t p = 0; p <= b; p++) {
        for (const rtm::PlaneWrite& plane : result.passes[p].writes) {
          if (!plane.spad) continue;
          for (uint32_t y = 0; y < plane.rows; y++) {
            for (uint32_t x = 0; x < plane.row_bytes; x++) {
              const size_t at = size_t(plane.base) + size_t(y) * plane.stride + x;
              if (at >= spad.size()) continue;
              spad[at] = plane.data[size_t(y) * plane.row_bytes + x];
              known[at] = 1;
            }
          }
        }
      }

      // The SPILL copies the planes of the live image that are not saved
      SavedPlanes flags = saved;
      for (size_t p = saved_at + 1; p <= b; p++)
        flags.after_pass(cfg, result, p, planned_level(result, p, cut_without_flow));
      const int next_level = planned_level(result, b, cut_without_flow);
      const std::vector<ImageSegment> image = live_image(build, cfg, result, b, next_level);
      std::vector<ImageSegment> copied;
      for (const ImageSegment& segment : image) {
        for (const ImageSegment& part : flags.unsaved(cfg, segment)) copied.push_back(part);
      }
      const std::string why = match_image(copied, image_beats, spad, known);
      if (!why.empty()) {
        reason += (reason.empty() ? "after pass " : "; after pass ") + std::to_string(b) + ": " + why;
        continue;
      }
      if (kept && image.empty()) {
        reason += (reason.empty() ? "after pass " : "; after pass ") + std::to_string(b) +
                  ": RESTORE of an empty image";
        continue;
      }
      SpillInfo info;
      info.kept = kept;
      info.boundary = int(b);
      info.kind = result.passes[b].kind;
      info.level = result.passes[b].level;
      info.next_level = next_level;
      for (const ImageSegment& segment : image) {
        info.segments |= 1 << segment.bit;
        info.bytes += segment.bytes;
      }
      for (const ImageSegment& part : copied) info.written += part.bytes;
      spills.push_back(info);
      total.written += info.written;
      total.read += info.bytes;
      flags.save(image);
      saved = flags;
      saved_at = b;
      if (!kept) last_boundary = int(b);
      matched = true;
    }
    if (!matched) {
      if (reason.empty()) {
        reason = repeat ? "preempted again with no pass since the last preemption"
                        : "no pass boundary after " + std::to_string(pass_beats) + " AXI write beats of the passes";
      }
      check.fail("%s %zu: SPILL of %zu beats matches no live image under the saved flags (%s)",
                 kept ? "SPILL read back at once" : "preemption", spills.size() + 1, image_beats.size(),
                 reason.c_str());
      SpillInfo unknown;
      unknown.kept = kept;
      spills.push_back(unknown);
    }
    image_beats.clear();
    image_seen = false;
  }
  return total;
}

}  // namespace
