// Rotuma-OFA fixed-point reference model
#ifndef RTM_MODEL_H
#define RTM_MODEL_H

#include <algorithm>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace rtm {

// Build parameters of the design under test
struct Build {
  int stages = 32;
  int line_w = 960;
  int chain_w = 960;
  bool spad_en = true;
  int spad_kib = 512;
  bool post_en = true;
  bool tri_en = true;
  int chains = 1;

  // Widest level of the two chains together, and the read width above which
  // a level is solved in column stripes
  int pair_w() const { return 2 * (std::max(0, chain_w - stages) / 8 * 8); }
  int stripe_w() const { return chains == 2 ? pair_w() : chain_w; }
  bool can_stripe() const { return stripe_w() > 2 * stages; }
};

// One descriptor queue entry: descriptor registers and job configuration
struct JobCfg {
  uint32_t tag = 0;
  uint32_t flags = 0;
  uint32_t in_base = 0, in_stride = 0;
  uint32_t pyr_base = 0, prev_base = 0, prev2_base = 0;
  uint32_t work_base = 0;
  uint32_t flow_base = 0, flow_stride = 0;
  uint32_t conf_base = 0, conf_stride = 0;
  int width = 1920, height = 1080;
  int levels = 4;
  bool tri = false;
  int caps[4] = {4, 8, 16, 16};  // passes, level 1 first
  uint32_t thresh = 0;
  uint32_t budget = 0;
  uint32_t alpha2 = 1600;
  int k0 = 102, k1 = 63, k2 = 14;
  int p0 = 9014, p1 = 3685, d1 = 7395;
  uint32_t gain = 2048;
  uint32_t attr = 0x0303;
};

// Unpack a descriptor queue entry laid out as in rtm_defs.vh (583 bits,
// little-endian 32-bit words)
JobCfg unpack_desc(const uint32_t* words);

// Completion record fields
struct Completion {
  uint32_t tag = 0;
  int outcome = 0;  // 0 done, 1 error, 2 aborted
  bool seq_start = false;
  bool no_flow = false;
  bool deadline = false;
  int dl_level = 0;  // level of the pass that was refused
  int dl_pass = 0;   // passes already run at that level
  int early_mask = 0;  // bit l-1 set when level l stopped early
  int err_code = 0;
  int passes[4] = {0, 0, 0, 0};
  uint32_t cycles = 0;
  uint32_t rd_bytes = 0;
  uint32_t wr_bytes = 0;
  uint32_t clamped = 0;
};
Completion unpack_cmpl(const uint32_t* words);  // 224 bits

// A plane image written by one pass: rows of row_bytes at base + y * stride
struct PlaneWrite {
  bool spad = false;  // scratchpad address space instead of AXI
  uint32_t base = 0;
  uint32_t stride = 0;
  uint32_t row_bytes = 0;
  uint32_t rows = 0;
  std::vector<uint8_t> data;  // rows * row_bytes
};

struct PassResult {
  int kind = 0;   // RTM_PASS_* encoding of rtm_defs.vh
  int level = 0;  // 0 for PYR
  std::vector<PlaneWrite> writes;
  uint64_t change_sum = 0;  // accumulator after an iterating pass
  uint32_t clamped = 0;
  uint32_t rd_bytes = 0;
  uint32_t wr_bytes = 0;
};

struct JobResult {
  std::vector<PassResult> passes;  // in execution order
  Completion expect;               // every field but cycles
  int checks = 0;                  // deadline checks made, one before each launch after PYR
  int write_out = -1;              // index of the first pass of a deadline write-out, -1 without
};

// Reads size bytes of AXI memory at addr
using MemRead = std::function<void(uint32_t addr, uint32_t size, uint8_t* out)>;

// Where a deadline cut the job, taken from the completion record. A nonzero
// check refuses the launch at that deadline check instead (1 is the first
// launch after PYR), whatever level and pass say.
struct StopPoint {
  bool hit = false;
  int level = 0;
  int pass = 0;
  int check = 0;
};

// Engine state across jobs: the previous-pyramid record of the sequencer
class Engine {
 public:
  explicit Engine(const Build& build);
  void reset();  // reset, abort or error: clears the record
  JobResult run_job(const JobCfg& cfg, const MemRead& mem, const StopPoint& stop);
  // A striped level offers two launches with no pass counted (GRAD and the
  // first SOLVE), so a stop point there is ambiguous. occurrence 2 refuses
  // the second of them.
  JobResult run_job(const JobCfg& cfg, const MemRead& mem, const StopPoint& stop, int occurrence);
  const Build& build() const { return build_; }

 private:
  Build build_;
  struct Record {
    bool valid = false;
    uint32_t base = 0;
    int width = 0, height = 0, levels = 0;
  };
  Record last_[2];  // most recent first
};

// Memory layout helpers, as the specification defines them
int level_width(int width0, int level);
int level_height(int height0, int level);
uint32_t luma_stride(int width);   // bytes, 32-byte multiple
uint32_t flow_stride(int width);
uint32_t grad_stride(int width);
uint32_t pyramid_level_offset(int width0, int height0, int level);
uint32_t pyramid_bytes(int width0, int height0, int levels);
uint32_t work_grad_offset(int width0, int height0, int level);
uint32_t work_du_offset(int width0, int height0, int level);
uint32_t work_du2_offset(int width0, int height0, int level);
uint32_t work_bytes(int width0, int height0, int levels);

// Scratchpad planes of levels 3 and 4: G(4), du(4), G(3), du(3) from offset 0
uint32_t spad_grad_offset(int width0, int height0, int level);
uint32_t spad_du_offset(int width0, int height0, int level);
constexpr uint32_t kSpadBytes = 524288;
// Else levels 3 and 4 stay in the work buffer
bool spad_fits(int width0, int height0, uint32_t spad_bytes = kSpadBytes);

// Descriptor check in the specified order, RTM_ERR_* code or 0
int validate_job(const Build& build, const JobCfg& cfg);

// Pack a completion record into 7 words, the inverse of unpack_cmpl
void pack_cmpl(const Completion& cmpl, uint32_t* words);

// Datapath functions, one per unit, on whole planes in raster order
using Plane16 = std::vector<uint16_t>;
using Plane32 = std::vector<uint32_t>;
using Plane64 = std::vector<uint64_t>;

Plane16 pyr_level(const Plane16& src, int w, int h, int k0, int k1, int k2, bool from_level0);
Plane32 upsample(const Plane32& coarse, int wc, int hc, int w, int h);
// warp sets *clamped to the count of this call alone
Plane16 warp(const Plane16& frame, const Plane32& up, int w, int h, bool negate, uint32_t* clamped);
uint16_t recip(uint32_t alpha2, int ix, int iy);
uint16_t recip_of_x(uint32_t x);  // the mantissa step alone, for exhaustive checks
Plane64 grad(const Plane16& i0, const Plane16& ip, const Plane16* im, int w, int h, const JobCfg& cfg);
uint32_t jacobi_pixel(const Plane32& du, uint64_t g, int x, int y, int w, int h);
// jacobi sets *change_sum to the sum of the last iteration (0 for none)
Plane32 jacobi(const Plane32& du, const Plane64& g, int w, int h, int iterations, uint64_t* change_sum);
uint32_t prop_pixel(uint32_t up, uint32_t du);
Plane32 median(const Plane32& flow, int w, int h);
uint8_t confidence(uint32_t du, uint64_t g, uint32_t gain);

}  // namespace rtm

// DPI-C entry points for the testbench. Packed vectors arrive as svBitVecVal
// arrays (32-bit words, least significant first).
// The loaders return 0, or -1 when a file is missing or short. The job check
// returns its mismatch count. An engine reset also drops the write log, and it
// must follow every block reset and every abort while idle.
extern "C" {
void rtm_dpi_build(int stages, int line_w, int chain_w, int spad_en, int spad_kib, int post_en, int tri_en);
void rtm_dpi_build_chains(int chains);
void rtm_dpi_engine_reset();
// Select the context whose previous-pyramid record and write log the job
// calls below use. The memory is shared.
void rtm_dpi_context(int ctx);
void rtm_dpi_mem_clear();
void rtm_dpi_mem_read_beat(unsigned int addr, unsigned int* data);
void rtm_dpi_mem_write_beat(unsigned int addr, const unsigned int* data, unsigned int strb);
// A write of a burst of context ctx, logged for that context's job check
void rtm_dpi_mem_write_beat_ctx(unsigned int addr, const unsigned int* data, unsigned int strb, int ctx);
// Mark where the context gave up the engine to the other one. A done job's
// check takes the beats in its image area before each mark as the SPILL of
// that preemption, and compares them with the planes of the image live at a
// boundary whose saved flags are clear there.
void rtm_dpi_log_mark(int ctx);
// Mark where the context read back its SPILL at once with no preemption,
// because the other context was no longer ready when the SPILL ended. The
// check takes the beats before it as a SPILL of the image live at a boundary.
void rtm_dpi_log_restore(int ctx);
// The SPILLs matched by the last done-job check of the selected context: the
// index, kind and level of the pass before each (index -1 where none
// matched), the level of the pass after it, the segments of the live image
// (bit 0 A(3), 1 A(4), 2 B(3), 3 B(4)) and their bytes, which the RESTORE
// reads back
int rtm_dpi_spill_count();
void rtm_dpi_spill_info(int index, int* boundary, int* kind, int* level, int* next_level, int* segments,
                        int* bytes);
// Bytes that SPILL wrote: the planes of the live image whose saved flag was
// clear at its boundary
int rtm_dpi_spill_written(int index);
// 1 when that SPILL was read back at once, 0 when a preemption followed it
int rtm_dpi_spill_kept(int index);
int rtm_dpi_mem_load_file(const char* path, unsigned int base);
int rtm_dpi_case_frame(const char* path, unsigned int base, unsigned int stride, int width,
                       int height);
int rtm_dpi_case_pyramid(unsigned int level0_base, unsigned int level0_stride, int width,
                         int height, int levels, unsigned int pyr_base);
int rtm_dpi_job_check(const unsigned int* desc, const unsigned int* cmpl, int verbose);
// The same with the model refusing the launch at deadline check `refuse` (0
// for none) instead of the stop point of the record
int rtm_dpi_job_check_at(const unsigned int* desc, const unsigned int* cmpl, int refuse, int verbose);
// Pass list of a job on a copy of the model, refusing at check `refuse`; the
// count of passes, or -1 when the model fails. The engine state is kept.
int rtm_dpi_job_plan(const unsigned int* desc, int refuse);
void rtm_dpi_plan_info(int* checks, int* write_out, int* deadline, int* dl_level, int* dl_pass);
// AXI bytes that the record of the plan's job run alone gives
void rtm_dpi_plan_bytes(unsigned int* rd_bytes, unsigned int* wr_bytes);
// AXI beats of a pass of the plan, read and written, and beats written to the
// scratchpad; kind -1 past the end
void rtm_dpi_plan_pass(int index, int* kind, int* level, int* rd_beats, int* wr_beats, int* spad_beats);
}

#endif
