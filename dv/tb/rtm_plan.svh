// Pass list of a job and the deadline rule

typedef struct {
  int     kind;
  int     level;
  longint nominal;
  longint least;
  bit     checked;
} rtm_pass_t;

class rtm_plan;
  int        stages;
  rtm_job    job;
  rtm_pass_t passes[$];

  // Deadline point read from the record
  bit        deadline;
  int        dl_level;
  int        dl_pass;
  rtm_pass_t refused;

  // Problems found while reading the record
  string     faults[$];

  function new(int build_stages, rtm_job the_job);
    stages = build_stages;
    job = the_job;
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
      default:         return "?";
    endcase
  endfunction

  // Nominal length from the interface table, unstriped levels
  function longint nominal(int kind, int level);
    longint width = rtm_level_width(job.width, level);
    longint height = rtm_level_height(job.height, level);
    case (kind)
      RTM_PASS_PYR: return (longint'(job.width) * job.height + 3) / 4 + 1024;
      RTM_PASS_SOLVE0, RTM_PASS_SOLVE, RTM_PASS_FINAL:
        return width * height + longint'(stages) * (width + 17) + 1024;
      default: return width * height + 1024;
    endcase
  endfunction

  // A pass moves at most one pixel a clock, PYR at most four
  function longint least(int kind, int level);
    if (kind == RTM_PASS_PYR) return (longint'(job.width) * job.height + 3) / 4;
    return longint'(rtm_level_width(job.width, level)) * rtm_level_height(job.height, level);
  endfunction

  // Nominal write-out from the state that a pass leaves
  function longint writeout_after(int kind, int level);
    longint total = 0;
    if (kind == RTM_PASS_SOLVE0 || kind == RTM_PASS_SOLVE) total += nominal(RTM_PASS_PROP, level);
    for (int l = level - 1; l >= 1; l--) total += nominal(RTM_PASS_ZERO, l);
    return total;
  endfunction

  // Kind of the n-th counted pass of a level
  function int counted_kind(int index, int cap);
    if (index == 1) return RTM_PASS_SOLVE0;
    if (index == cap) return RTM_PASS_FINAL;
    return RTM_PASS_SOLVE;
  endfunction

  function rtm_pass_t make(int kind, int level, bit checked);
    rtm_pass_t pass;
    pass.kind = kind;
    pass.level = level;
    pass.nominal = nominal(kind, level);
    pass.least = least(kind, level);
    pass.checked = checked;
    return pass;
  endfunction

  // Nominal length of the whole job with every cap used, early stop ignored
  function longint job_nominal();
    longint total = nominal(RTM_PASS_PYR, 0);
    for (int l = job.levels; l >= 1; l--) begin
      int cap = int'(job.caps[l-1]);
      if (cap == 0) total += nominal(RTM_PASS_ZERO, l);
      else if (cap == 1) total += nominal(RTM_PASS_SOLVE0, l) + nominal(RTM_PASS_PROP, l);
      else total += longint'(cap) * nominal(RTM_PASS_SOLVE, l);
    end
    return total;
  endfunction

  // Rebuild the passes of a job with a done record
  function void from_record(bit [RTM_CMPL_W-1:0] record);
    bit [31:0] status = record[RTM_CMPL_STATUS_LSB+:32];
    bit [31:0] counts = record[RTM_CMPL_PASSES_LSB+:32];
    passes.delete();
    faults.delete();
    deadline = status[RTM_CQS_DEADLINE];
    dl_level = int'(status[RTM_CQS_DL_LEVEL_LSB+:3]);
    dl_pass = int'(status[RTM_CQS_DL_PASS_LSB+:8]);
    passes.push_back(make(RTM_PASS_PYR, 0, 0));
    if (status[RTM_CQS_SEQ_START]) return;

    if (deadline && (dl_level < 1 || dl_level > job.levels)) begin
      faults.push_back($sformatf("DL_LEVEL %0d outside 1 to %0d", dl_level, job.levels));
      return;
    end

    for (int l = job.levels; l >= 1; l--) begin
      int cap = int'(job.caps[l-1]);
      int count = int'(counts[8*(l-1)+:8]);
      bit early = status[RTM_CQS_EARLY_LSB+l-1];

      if (deadline && l == dl_level) begin
        if (count != dl_pass)
          faults.push_back($sformatf("level %0d ran %0d passes, DL_PASS says %0d", l, count, dl_pass));
        if (dl_pass > cap)
          faults.push_back($sformatf("DL_PASS %0d above the cap %0d of level %0d", dl_pass, cap, l));
        if (cap >= 2 && dl_pass == cap)
          faults.push_back($sformatf("deadline at level %0d after its FINAL pass", l));
        for (int i = 1; i <= dl_pass && i <= cap; i++)
          passes.push_back(make(counted_kind(i, cap), l, 1));

        // Identify the refused pass
        if (cap == 0) refused = make(RTM_PASS_ZERO, l, 1);
        else if (dl_pass == 0) refused = make(RTM_PASS_SOLVE0, l, 1);
        else if (early || dl_pass == cap) refused = make(RTM_PASS_PROP, l, 1);
        else refused = make(counted_kind(dl_pass + 1, cap), l, 1);

        // Write-out launched without checks
        if (dl_pass > 0) passes.push_back(make(RTM_PASS_PROP, l, 0));
        else if (l < job.levels) passes.push_back(make(RTM_PASS_ZERO, l, 0));
        if (dl_pass > 0 || l < job.levels)
          for (int finer = l - 1; finer >= 1; finer--) passes.push_back(make(RTM_PASS_ZERO, finer, 0));
        for (int finer = l - 1; finer >= 1; finer--)
          if (counts[8*(finer-1)+:8] != 0)
            faults.push_back($sformatf("level %0d below DL_LEVEL ran %0d passes", finer,
                                       counts[8*(finer-1)+:8]));
        return;
      end

      if (cap == 0) begin
        passes.push_back(make(RTM_PASS_ZERO, l, 1));
        continue;
      end
      for (int i = 1; i <= count && i <= cap; i++) passes.push_back(make(counted_kind(i, cap), l, 1));
      if (!(count == cap && cap >= 2)) passes.push_back(make(RTM_PASS_PROP, l, 1));
    end
    if (deadline) faults.push_back($sformatf("DL_LEVEL %0d not reached by the pass list", dl_level));
  endfunction

  function string describe();
    string text = "";
    foreach (passes[i]) begin
      if (i != 0) text = {text, " "};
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
