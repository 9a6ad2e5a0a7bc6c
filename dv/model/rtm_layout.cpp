// Rotuma-OFA memory layout helpers

#include "rtm_model.h"

namespace rtm {

namespace {

uint32_t roundup32(uint32_t bytes) { return (bytes + 31u) & ~31u; }

uint32_t block_bytes(int width0, int height0, int level) {
  const uint32_t w = uint32_t(level_width(width0, level));
  const uint32_t h = uint32_t(level_height(height0, level));
  return h * (grad_stride(int(w)) + 2 * flow_stride(int(w)));
}

// Read a field of up to 32 bits from little-endian 32-bit words
uint32_t field(const uint32_t* words, int lsb, int bits) {
  uint64_t pair = words[lsb / 32];
  if ((lsb % 32) + bits > 32) pair |= uint64_t(words[lsb / 32 + 1]) << 32;
  const uint64_t mask = bits >= 32 ? 0xFFFFFFFFull : ((uint64_t(1) << bits) - 1);
  return uint32_t((pair >> (lsb % 32)) & mask);
}

}  // namespace

int level_width(int width0, int level) {
  int w = width0;
  for (int l = 0; l < level; l++) w = (w + 1) >> 1;
  return w;
}

int level_height(int height0, int level) { return level_width(height0, level); }

uint32_t luma_stride(int width) { return roundup32(2u * uint32_t(width)); }
uint32_t flow_stride(int width) { return roundup32(4u * uint32_t(width)); }
uint32_t grad_stride(int width) { return roundup32(8u * uint32_t(width)); }

uint32_t pyramid_level_offset(int width0, int height0, int level) {
  uint32_t offset = 0;
  for (int l = 1; l < level; l++) {
    offset += luma_stride(level_width(width0, l)) * uint32_t(level_height(height0, l));
  }
  return offset;
}

uint32_t pyramid_bytes(int width0, int height0, int levels) {
  return pyramid_level_offset(width0, height0, levels + 1);
}

uint32_t work_grad_offset(int width0, int height0, int level) {
  uint32_t offset = 0;
  for (int l = 1; l < level; l++) offset += block_bytes(width0, height0, l);
  return offset;
}

uint32_t work_du_offset(int width0, int height0, int level) {
  return work_grad_offset(width0, height0, level) +
         uint32_t(level_height(height0, level)) * grad_stride(level_width(width0, level));
}

uint32_t work_du2_offset(int width0, int height0, int level) {
  return work_du_offset(width0, height0, level) +
         uint32_t(level_height(height0, level)) * flow_stride(level_width(width0, level));
}

uint32_t work_bytes(int width0, int height0, int levels) {
  return work_grad_offset(width0, height0, levels + 1);
}

uint32_t spad_grad_offset(int width0, int height0, int level) {
  uint32_t offset = 0;
  for (int l = 4; l > level; l--) {
    const int w = level_width(width0, l);
    const uint32_t h = uint32_t(level_height(height0, l));
    offset += h * (grad_stride(w) + flow_stride(w));
  }
  return offset;
}

uint32_t spad_du_offset(int width0, int height0, int level) {
  return spad_grad_offset(width0, height0, level) +
         uint32_t(level_height(height0, level)) * grad_stride(level_width(width0, level));
}

bool spad_fits(int width0, int height0, uint32_t spad_bytes) {
  const uint64_t end = uint64_t(spad_du_offset(width0, height0, 3)) +
                       uint64_t(level_height(height0, 3)) * flow_stride(level_width(width0, 3));
  return end <= spad_bytes;
}

JobCfg unpack_desc(const uint32_t* words) {
  JobCfg cfg;
  cfg.tag = field(words, 0, 32);
  cfg.flags = field(words, 32, 2);
  cfg.in_base = field(words, 34, 32);
  cfg.in_stride = field(words, 66, 32);
  cfg.pyr_base = field(words, 98, 32);
  cfg.prev_base = field(words, 130, 32);
  cfg.prev2_base = field(words, 162, 32);
  cfg.work_base = field(words, 194, 32);
  cfg.flow_base = field(words, 226, 32);
  cfg.flow_stride = field(words, 258, 32);
  cfg.conf_base = field(words, 290, 32);
  cfg.conf_stride = field(words, 322, 32);
  cfg.width = int(field(words, 354, 12));
  cfg.height = int(field(words, 366, 12));
  cfg.levels = int(field(words, 378, 3));
  cfg.tri = field(words, 381, 1) != 0;
  for (int l = 0; l < 4; l++) cfg.caps[l] = int(field(words, 382 + 8 * l, 8));
  cfg.thresh = field(words, 414, 16);
  cfg.budget = field(words, 430, 32);
  cfg.alpha2 = field(words, 462, 16);
  cfg.k0 = int(field(words, 478, 9));
  cfg.k1 = int(field(words, 487, 8));
  cfg.k2 = int(field(words, 495, 8));
  cfg.p0 = int(field(words, 503, 16));
  cfg.p1 = int(field(words, 519, 16));
  cfg.d1 = int(field(words, 535, 16));
  cfg.gain = field(words, 551, 16);
  cfg.attr = field(words, 567, 16);
  return cfg;
}

Completion unpack_cmpl(const uint32_t* words) {
  Completion c;
  c.tag = field(words, 0, 32);
  const uint32_t status = field(words, 32, 32);
  c.outcome = int(status & 3);
  c.seq_start = (status >> 2) & 1;
  c.no_flow = (status >> 3) & 1;
  c.deadline = (status >> 4) & 1;
  c.dl_level = int((status >> 5) & 7);
  c.early_mask = int((status >> 8) & 0xFF);
  c.dl_pass = int((status >> 16) & 0xFF);
  c.err_code = int((status >> 24) & 0xFF);
  const uint32_t passes = field(words, 64, 32);
  for (int l = 0; l < 4; l++) c.passes[l] = int((passes >> (8 * l)) & 0xFF);
  c.cycles = field(words, 96, 32);
  c.rd_bytes = field(words, 128, 32);
  c.wr_bytes = field(words, 160, 32);
  c.clamped = field(words, 192, 32);
  return c;
}

void pack_cmpl(const Completion& cmpl, uint32_t* words) {
  uint32_t status = uint32_t(cmpl.outcome & 3);
  status |= uint32_t(cmpl.seq_start) << 2;
  status |= uint32_t(cmpl.no_flow) << 3;
  status |= uint32_t(cmpl.deadline) << 4;
  status |= uint32_t(cmpl.dl_level & 7) << 5;
  status |= uint32_t(cmpl.early_mask & 0xFF) << 8;
  status |= uint32_t(cmpl.dl_pass & 0xFF) << 16;
  status |= uint32_t(cmpl.err_code & 0xFF) << 24;
  uint32_t passes = 0;
  for (int l = 0; l < 4; l++) passes |= uint32_t(cmpl.passes[l] & 0xFF) << (8 * l);
  words[0] = cmpl.tag;
  words[1] = status;
  words[2] = passes;
  words[3] = cmpl.cycles;
  words[4] = cmpl.rd_bytes;
  words[5] = cmpl.wr_bytes;
  words[6] = cmpl.clamped;
}

}  // namespace rtm
