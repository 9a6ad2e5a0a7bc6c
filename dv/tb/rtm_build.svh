// Build parameters seen by every class

class rtm_build;
  static int chains = 1;
  static int stages = 32;
  static int chain_w = 960;

  static function void set(int build_chains, int build_stages, int build_chain_w);
    chains = build_chains;
    stages = build_stages;
    chain_w = build_chain_w;
  endfunction

  static function int floor8(int value);
    return value < 0 ? 0 : value & ~7;
  endfunction

  static function int ceil8(int value);
    return (value + 7) & ~7;
  endfunction

  // Widest level the two chains take together
  static function int pair_w();
    return 2 * floor8(chain_w - stages);
  endfunction

  // Read width above which a level is solved in column stripes
  static function int stripe_w();
    return chains == 2 ? pair_w() : chain_w;
  endfunction

  // A stripe needs core columns left between its two halos
  static function bit can_stripe();
    return stripe_w() > 2 * stages;
  endfunction

  static function bit striped(int width);
    return width > stripe_w();
  endfunction
endclass

// Division of one read range of W columns between the two chains, with the
// core columns counted from the first read column
typedef struct {
  bit split;
  int width;
  int cut;
  int feed0_end;
  int feed1_start;
  int core_lo;
  int core_hi;
  int core0_lo;
  int core0_hi;
  int core1_lo;
  int core1_hi;
} rtm_split_t;

function automatic rtm_split_t rtm_split_range(int width, int core_lo, int core_hi);
  rtm_split_t part;
  int stages = rtm_build::stages;
  part.width = width;
  part.core_lo = core_lo;
  part.core_hi = core_hi;
  part.cut = rtm_build::ceil8((width + 1) / 2);
  part.feed0_end = part.cut + stages < width ? part.cut + stages : width;
  part.feed1_start = part.cut - stages > 0 ? part.cut - stages : 0;
  part.core0_lo = core_lo;
  part.core0_hi = core_hi < part.cut - 1 ? core_hi : part.cut - 1;
  part.core1_lo = core_lo > part.cut ? core_lo : part.cut;
  part.core1_hi = core_hi;
  part.split = rtm_build::chains == 2 && width > 8 && part.core0_lo <= part.core0_hi &&
      part.core1_lo <= part.core1_hi;
  if (!part.split) begin
    part.feed0_end = width;
    part.feed1_start = width;
    part.core0_hi = core_hi;
    part.core1_lo = core_hi + 1;
  end
  return part;
endfunction

// Stripes of a level of width W: first read column, read width and core
// columns counted from the first read column. A level that is not striped
// is one stripe over all of it.
typedef struct {
  int sx0;
  int width;
  int core_lo;
  int core_hi;
} rtm_stripe_t;

function automatic void rtm_level_stripes(int width, ref rtm_stripe_t stripes[$]);
  int stages = rtm_build::stages;
  int core = rtm_build::stripe_w() - 2 * stages;
  stripes.delete();
  if (!rtm_build::striped(width) || core <= 0) begin
    stripes.push_back('{0, width, 0, width - 1});
    return;
  end
  for (int low = 0; low < width; low += core) begin
    int high = low + core < width ? low + core : width;
    int read_low = low - stages > 0 ? low - stages : 0;
    int read_high = high + stages < width ? high + stages : width;
    stripes.push_back('{read_low, read_high - read_low, low - read_low, high - 1 - read_low});
  end
endfunction

// Columns a chain's output runs behind its input modulo its range: a stage
// takes 21 enables a row position and du lags its gradient record by 13
function automatic int rtm_chain_delta(int range_width);
  return range_width <= 0 ? 0 : (rtm_build::stages * 21 + 12) % range_width;
endfunction
