// Pass list of a job and the deadline rule

typedef struct {
  int     kind;
  int     level;
  longint nominal;
  longint least;
  bit     checked;
  // AXI beats of the pass from the model, and beats it writes to the scratchpad
  longint rd_beats;
  longint wr_beats;
  longint spad_beats;
  // Seen at the port, cycles from job start, -1 where nothing was seen
  longint first_request;
  longint last_read;
  longint last_response;
  // Bounds on the launch and on the last write response
  longint start_low;
  longint start_high;
  longint end_low;
  longint end_high;
} rtm_pass_t;

// Outcome of the deadline rule at one check
typedef enum int {
  RTM_RULE_LAUNCH,
  RTM_RULE_REFUSE,
  RTM_RULE_EITHER
} rtm_rule_e;

class rtm_plan;
  int        stages;
  int        chain_w;
  rtm_job    job;

  // Passes the job ran, in order, from the model
  rtm_pass_t passes[$];

  // Deadline point of the record
  bit        deadline;
  int        dl_level;
  int        dl_pass;
  rtm_pass_t refused;

  // Index of the first write-out pass after a refusal, and the deadline checks made
  int        write_out = -1;
  int        checks = 0;

  // Problems found while reading the record
  string     faults[$];

  // Build options that decide the scratchpad image; none unless set
  bit        spad_en = 0;
  int        spad_kib = 512;

  // A chain of 0 pixels never stripes
  function new(int build_stages, rtm_job the_job, int build_chain_w = 0);
    stages = build_stages;
    job = the_job;
    chain_w = build_chain_w;
  endfunction

  static function string kind_name(int kind);
    case (kind)
      RTM_PASS_PYR:    return "PYR";
      RTM_PASS_SOLVE0: return "SOLVE0";
      RTM_PASS_SOLVE:  return "SOLVE";
      RTM_PASS_FINAL:  return "FINAL";
      RTM_PASS_PROP:   return "PROP";
      RTM_PASS_ZERO:   return "ZERO";
      RTM_PASS_GRAD:   return "GRAD";
      RTM_PASS_COPY:   return "COPY";
      default:         return "?";
    endcase
  endfunction

  function bit striped(int level);
    return chain_w > 0 && level >= 1 && rtm_build::striped(rtm_level_width(job.width, level));
  endfunction

  // Read widths of the stripes of a level
  function void stripe_widths(int level, ref int widths[$]);
    rtm_stripe_t stripes[$];
    rtm_level_stripes(rtm_level_width(job.width, level), stripes);
    widths.delete();
    foreach (stripes[i]) widths.push_back(stripes[i].width);
  endfunction

  // Wider of the two column ranges of a stripe, its read width when it is not split
  static function int wider_range(rtm_stripe_t stripe);
    rtm_split_t part = rtm_split_range(stripe.width, stripe.core_lo, stripe.core_hi);
    if (!part.split) return stripe.width;
    return part.feed0_end > stripe.width - part.feed1_start ? part.feed0_end :
        stripe.width - part.feed1_start;
  endfunction

  // Pure SOLVE of a two-chain build, each stripe on its own: the larger of
  // the wider range's pixels with the per-row term and the du and G read
  // beats at 0.7 beats a clock, plus the chain fill and the fixed fill
  function longint pair_solve_nominal(int level);
    rtm_stripe_t stripes[$];
    longint height = rtm_level_height(job.height, level);
    longint total = 0;
    rtm_level_stripes(rtm_level_width(job.width, level), stripes);
    foreach (stripes[i]) begin
      longint wide = wider_range(stripes[i]);
      longint beats = (stripes[i].width + 7) / 8 + (stripes[i].width + 3) / 4;
      longint rows = wide * height + row_cost(height);
      longint reads = (10 * beats * height + 6) / 7;
      total += (rows > reads ? rows : reads) + longint'(stages) * (wide + 21) + 1024;
    end
    return total;
  endfunction

  // One pixel a clock through one chain, with its fill
  function longint iterate_nominal(longint width, longint height);
    return width * height + row_cost(height) + longint'(stages) * (width + 21) + 1024;
  endfunction

  // Nominal length from the table of the interface specification (section Deadline)
  function longint nominal(int kind, int level);
    longint width = rtm_level_width(job.width, level);
    longint height = rtm_level_height(job.height, level);
    case (kind)
      RTM_PASS_PYR: return pyr_nominal(job.width, job.height);
      RTM_PASS_SOLVE0: return iterate_nominal(width, height) + solve0_fill(width, height);
      RTM_PASS_SOLVE: begin
        int widths[$];
        longint total = 0;
        if (rtm_build::chains == 2) return pair_solve_nominal(level);
        if (!striped(level)) return iterate_nominal(width, height);
        stripe_widths(level, widths);
        foreach (widths[i]) total += iterate_nominal(widths[i], height);
        return total;
      end
      RTM_PASS_FINAL: return iterate_nominal(width, height);
      RTM_PASS_GRAD: return width * height + row_cost(height) + warp_fill(width, height) + 1024;
      default: return width * height + row_cost(height) + 1024;
    endcase
  endfunction

  // Rows down to 33 below the first output row, loaded at two pixels a clock
  static function longint warp_fill(longint width, longint height);
    return (height < 34 ? height : 34) * ((width + 1) / 2);
  endfunction

  // Warp cache wait of SOLVE0 and two rows of the gradient unit's row delay,
  // and the later start of chain 1 when the level is divided
  static function longint solve0_fill(longint width, longint height);
    rtm_split_t part = rtm_split_range(int'(width), 0, int'(width) - 1);
    longint fill = warp_fill(width, height) + 2 * ((width + 1) / 2);
    if (part.split) fill += 21 * longint'(rtm_build::stages);
    return fill;
  endfunction

  // Per-row term of every pass, 64 cycles a row
  static function longint row_cost(longint height);
    return 64 * height;
  endfunction

  // Cycles from the take to the first read of PYR, the layout walking all
  // four levels and the stripes of each
  static function longint pyr_start(int width0);
    longint start = 848;
    int core = rtm_build::stripe_w() - 2 * rtm_build::stages;
    if (core < 1) core = 1;
    for (int l = 1; l <= 4; l++) begin
      longint width = (longint'(width0) + (1 << l) - 1) >> l;
      bit wide = width > rtm_build::stripe_w() && (rtm_build::chains == 1 || rtm_build::can_stripe());
      longint count = (width + core - 1) / core;
      if (rtm_build::chains == 1) start += wide ? count + 69 : 0;
      else start += wide ? 143 * count + 1 : 143;
    end
    return start;
  endfunction

  static function longint pyr_nominal(int width0, int height0);
    return (longint'(width0) * height0 + 3) / 4 + row_cost(height0) + pyr_start(width0) + 1200;
  endfunction

  // A pass moves at most one pixel a clock through a chain, PYR at most four
  function longint least(int kind, int level);
    longint height = rtm_level_height(job.height, level);
    if (kind == RTM_PASS_PYR) return (longint'(job.width) * job.height + 3) / 4;

    // Each chain takes at most one pixel of its range a clock
    if (kind == RTM_PASS_SOLVE && rtm_build::chains == 2) begin
      rtm_stripe_t stripes[$];
      longint total = 0;
      rtm_level_stripes(rtm_level_width(job.width, level), stripes);
      foreach (stripes[i]) total += longint'(wider_range(stripes[i])) * height;
      return total;
    end
    if (kind == RTM_PASS_SOLVE && striped(level)) begin
      int widths[$];
      longint total = 0;
      stripe_widths(level, widths);
      foreach (widths[i]) total += longint'(widths[i]) * height;
      return total;
    end
    return longint'(rtm_level_width(job.width, level)) * height;
  endfunction

  // Longest nominal pass of the kinds that level 1 runs
  function longint longest_level1_pass();
    int kinds[$];
    longint longest = 0;
    if (striped(1)) kinds = '{RTM_PASS_GRAD, RTM_PASS_SOLVE, RTM_PASS_PROP, RTM_PASS_ZERO};
    else kinds = '{RTM_PASS_SOLVE0, RTM_PASS_SOLVE, RTM_PASS_FINAL, RTM_PASS_PROP, RTM_PASS_ZERO};
    foreach (kinds[i]) if (nominal(kinds[i], 1) > longest) longest = nominal(kinds[i], 1);
    return longest;
  endfunction

  // Cycles past the budget that the deadline bound allows, the longer of PYR
  // (nominal, start term J included) and the longest level-1 pass
  function longint overrun_limit();
    longint pyr = nominal(RTM_PASS_PYR, 0);
    longint level1 = longest_level1_pass();
    return pyr > level1 ? pyr : level1;
  endfunction

  // Nominal write-out from the state that a pass leaves
  function longint writeout_after(int kind, int level);
    longint total = 0;
    int finest = level - 1;
    if (kind == RTM_PASS_SOLVE0 || kind == RTM_PASS_SOLVE) total += nominal(RTM_PASS_PROP, level);
    if (kind == RTM_PASS_GRAD) begin
      // Level l has no du, and below the coarsest level F(l+1) exists
      if (level == job.levels) return 0;
      finest = level;
    end
    for (int l = finest; l >= 1; l--) total += nominal(RTM_PASS_ZERO, l);
    return total;
  endfunction

  function void set_spad(bit build_spad, int build_spad_kib);
    spad_en = build_spad;
    spad_kib = build_spad_kib;
  endfunction

  // Levels 3 and 4 of a job that fits the scratchpad hold a live image
  function bit spad_level(int level);
    return spad_en && (level == 3 || level == 4) && level <= job.levels &&
        rtm_spad_fits(job.width, job.height, spad_kib);
  endfunction

  // Beats of the image that a pass leaves live: G and du of its level while
  // the level goes on, and the flow of the level above until its own ends
  function longint image_beats_after(int kind, int level);
    longint bytes = 0;
    if (kind == RTM_PASS_PYR) return 0;
    if (kind inside {RTM_PASS_FINAL, RTM_PASS_PROP, RTM_PASS_ZERO}) begin
      if (spad_level(level)) bytes += rtm_image_flow_bytes(job.width, job.height, level);
    end else begin
      if (spad_level(level)) bytes += rtm_image_block_bytes(job.width, job.height, level);
      if (spad_level(level + 1)) bytes += rtm_image_flow_bytes(job.width, job.height, level + 1);
    end
    return bytes / RTM_BEAT_BYTES;
  endfunction

  static function longint copy_nominal(longint beats);
    return beats == 0 ? 0 : beats + beats / 2 + RTM_COPY_OVERHEAD;
  endfunction

  // SPILL and RESTORE reserved by the deadline check before a pass: of the
  // image it leaves, and of the image each pass of its write-out leaves
  function longint image_reserve(int kind, int level);
    longint total = 2 * copy_nominal(image_beats_after(kind, level));
    int finest = level - 1;
    if (kind == RTM_PASS_SOLVE0 || kind == RTM_PASS_SOLVE)
      total += 2 * copy_nominal(image_beats_after(RTM_PASS_PROP, level));
    if (kind == RTM_PASS_GRAD) begin
      if (level == job.levels) return total;
      finest = level;
    end
    for (int l = finest; l >= 1; l--) total += 2 * copy_nominal(image_beats_after(RTM_PASS_ZERO, l));
    return total;
  endfunction

  function rtm_pass_t make(int kind, int level, bit checked);
    rtm_pass_t pass;
    pass.kind = kind;
    pass.level = level;
    pass.nominal = nominal(kind, level);
    pass.least = least(kind, level);
    pass.checked = checked;
    pass.rd_beats = 0;
    pass.wr_beats = 0;
    pass.spad_beats = 0;
    pass.first_request = -1;
    pass.last_read = -1;
    pass.last_response = -1;
    pass.start_low = 0;
    pass.start_high = 0;
    pass.end_low = 0;
    pass.end_high = 0;
    return pass;
  endfunction

  // Nominal length of the whole job with every cap used, early stop ignored
  function longint job_nominal();
    longint total = nominal(RTM_PASS_PYR, 0);
    for (int l = job.levels; l >= 1; l--) begin
      int cap = int'(job.caps[l-1]);
      if (cap == 0) total += nominal(RTM_PASS_ZERO, l);
      else if (striped(l))
        total += nominal(RTM_PASS_GRAD, l) + longint'(cap) * nominal(RTM_PASS_SOLVE, l) +
            nominal(RTM_PASS_PROP, l);
      else if (cap == 1) total += nominal(RTM_PASS_SOLVE0, l) + nominal(RTM_PASS_PROP, l);
      else
        total += nominal(RTM_PASS_SOLVE0, l) + longint'(cap - 2) * nominal(RTM_PASS_SOLVE, l) +
            nominal(RTM_PASS_FINAL, l);
    end
    return total;
  endfunction

  // Passes of the model for this job, refused at deadline check `refuse` (0 for none)
  function bit from_model(int refuse);
    int count = rtm_dpi_job_plan(job.desc(), refuse);
    int model_deadline;
    passes.delete();
    faults.delete();
    if (count < 0) return 0;
    rtm_dpi_plan_info(checks, write_out, model_deadline, dl_level, dl_pass);
    deadline = model_deadline != 0;
    for (int i = 0; i < count; i++) begin
      int kind, level, rd_beats, wr_beats, spad_beats;
      rtm_pass_t pass;
      rtm_dpi_plan_pass(i, kind, level, rd_beats, wr_beats, spad_beats);
      pass = make(kind, level, i > 0 && (write_out < 0 || i < write_out));
      pass.rd_beats = rd_beats;
      pass.wr_beats = wr_beats;
      pass.spad_beats = spad_beats;
      passes.push_back(pass);
    end
    return 1;
  endfunction

  // Launch and end bounds of every pass from its port times. A launch lies
  // after the end of the pass before it and no later than its first request,
  // and every pass lasts at least its least length. The end of a pass is its
  // last write response when all of its writes go over AXI. job_end bounds
  // the last pass.
  function void bound_times(longint job_end);
    longint next_start = job_end;
    for (int i = passes.size() - 1; i >= 0; i--) begin
      longint high = next_start - passes[i].least;
      if (passes[i].first_request >= 0 && passes[i].first_request < high)
        high = passes[i].first_request;
      passes[i].start_high = high;
      passes[i].end_high = next_start;
      next_start = high;
    end
    foreach (passes[i]) begin
      longint low = i == 0 ? 0 : passes[i-1].end_low;
      longint done = low + passes[i].least;
      passes[i].start_low = low;
      if (passes[i].last_read > done) done = passes[i].last_read;
      if (passes[i].last_response > done) done = passes[i].last_response;
      passes[i].end_low = done;
      if (passes[i].wr_beats > 0 && passes[i].spad_beats == 0 && passes[i].last_response >= 0)
        passes[i].end_high = passes[i].last_response;
    end
  endfunction

  // Bounds of the length from launch to the last write response
  function longint length_low(int index);
    return passes[index].end_low - passes[index].start_high;
  endfunction

  function longint length_high(int index);
    return passes[index].end_high - passes[index].start_low;
  endfunction

  function string describe();
    string text = "";
    foreach (passes[i]) begin
      if (i != 0) text = {text, " "};
      if (i == write_out) text = {text, "| "};
      text = {text, $sformatf("%s%0d", kind_name(passes[i].kind), passes[i].level)};
    end
    if (deadline)
      text = {text, $sformatf(", refused %s%0d", kind_name(refused.kind), refused.level)};
    return text;
  endfunction
endclass

// Descriptor check in the order of the interface table
function automatic int rtm_expected_error(rtm_job job, int stages, int line_w, bit tri_en,
                                          bit post_en);
  int unsigned width1 = rtm_level_width(job.width, 1);
  bit [31:0] aligned;
  if (job.width == 0 || job.height == 0 || job.width > 2 * line_w) return RTM_ERR_SIZE;
  if (rtm_build::chains == 2 && !rtm_build::can_stripe() && rtm_build::striped(width1))
    return RTM_ERR_SIZE;
  if (job.levels >= 1 && job.levels <= 4)
    for (int l = 1; l <= job.levels; l++)
      if (rtm_level_width(job.width, l) < 4 || rtm_level_height(job.height, l) < 4)
        return RTM_ERR_SIZE;
  if (job.levels < 1 || job.levels > 4) return RTM_ERR_LEVELS;
  aligned = job.in_base | job.pyr_base | job.prev_base | job.work_base | job.flow_base |
            job.in_stride | job.flow_stride;
  if (job.three_frame) aligned |= job.prev2_base;
  if (post_en) aligned |= job.conf_base | job.conf_stride;
  if (aligned[4:0] != 0 || job.in_stride < 2 * job.width || job.flow_stride < 4 * width1 ||
      (post_en && job.conf_stride < width1))
    return RTM_ERR_ALIGN;
  foreach (job.caps[l]) if (int'(job.caps[l]) > 512 / stages) return RTM_ERR_CAP;
  if (job.three_frame && !tri_en) return RTM_ERR_MODE;
  if (int'(job.k0) + 2 * int'(job.k1) + 2 * int'(job.k2) != 256 ||
      int'(job.p0) + 2 * int'(job.p1) != 16384)
    return RTM_ERR_KERNEL;
  if (job.alpha2 == 0) return RTM_ERR_ALPHA;
  return RTM_ERR_NONE;
endfunction
