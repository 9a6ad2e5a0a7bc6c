// Steps shared by the two-context tests

// A stretch of the work buffer that a copy moves on the channels of one
// segment (A(l) is 2 * l, B(l) is 2 * l + 1)
typedef struct {
  int        segment;
  bit [31:0] addr;
  longint    bytes;
} rtm_copy_range_t;

// What one SPILL writes and its RESTORE reads back
class rtm_copy_set;
  rtm_copy_range_t spill[$];
  rtm_copy_range_t restore[$];

  static function longint total(rtm_copy_range_t ranges[$]);
    longint bytes = 0;
    foreach (ranges[i]) bytes += ranges[i].bytes;
    return bytes;
  endfunction

  static function string text(rtm_copy_range_t ranges[$]);
    string result = "";
    foreach (ranges[i])
      result = {result, result == "" ? "" : ", ",
                $sformatf("%s(%0d) %0d bytes at 0x%08h", ranges[i].segment % 2 == 0 ? "A" : "B",
                          ranges[i].segment / 2, ranges[i].bytes, ranges[i].addr)};
    return result == "" ? "nothing" : result;
  endfunction
endclass

// One handover of the engine from a low job to the other context and back
class rtm_ctx_batch;
  longint first_take = -1;
  longint last_record = -1;
  longint leave = -1;
  longint back = -1;
  int     jobs = 0;
  int     queued = 0;
  int     late_pushes = 0;

  // Image segments of the low job, in beats, keyed by rtm_test_ctx_base::segment,
  // and the bursts of the copies
  int     spill[int];
  int     restore[int];
  rtm_copy_range_t spill_bursts[$];
  rtm_copy_range_t restore_bursts[$];

  // Low requests outside the image after the batch, and the time from the
  // last RESTORE data to the next SPILL write or take of the other context
  int     pass_requests = 0;
  longint restore_end = -1;
  longint next_copy = -1;

  function string describe();
    return $sformatf("batch of %0d jobs, takes at %0d to last record at %0d, left at %0d, back at %0d",
                     jobs, first_take, last_record, leave, back);
  endfunction
endclass

class rtm_test_ctx_base extends rtm_test_directed;
  typedef enum int {
    CtxRead,
    CtxWrite,
    CtxResponse,
    CtxTake,
    CtxRecord
  } ctx_event_e;

  typedef struct {
    longint     cycle;
    ctx_event_e kind;
    int         ctx;
    int         channel;
    bit [31:0]  addr;
    int         beats;
    int         segment;
    bit [31:0]  tag;
  } ctx_event_t;

  // Segment numbers: A(l) is 2 * l, B(l) is 2 * l + 1, and a request into an
  // image area on a channel of neither copy is Stranger
  localparam int Stranger = 99;

  // Cycles a switch of the engine may take beyond the bus events that bound it
  localparam int SwitchSlack = 4;

  ctx_event_t events[$];
  bit         ctx_watching = 0;

  // Job whose image area the monitor classifies, per context
  rtm_job     image_job[2];

  // Pushes and takes per context, and the cycles of the pushes
  int         pushes[2];
  int         takes[2];
  longint     push_cycles[2][$];

  // Jobs taken and not yet recorded, per context
  int         open_jobs[2];

  // Background flood and record collection
  bit         flooding[2];
  int         flood_threads[2];
  int         flood_count[2];
  bit         collecting[2];
  int         collected[2];
  bit [RTM_CMPL_W-1:0] popped[2][$];

  function new(rtm_env test_env);
    super.new(test_env);
    job_timeout = 600_000;
  endfunction

  function longint cycle();
    return longint'(env.sys.cycle);
  endfunction

  function bit [11:0] page(int ctx, bit [11:0] offset);
    return offset + 12'(ctx) * RTM_PAGE_STRIDE;
  endfunction

  // Register access of one context
  task write_on(int ctx, bit [11:0] offset, bit [31:0] data, bit expect_err = 0);
    env.apb.write(page(ctx, offset), data, 4'hF, expect_err);
  endtask

  task read_on(int ctx, bit [11:0] offset, output bit [31:0] data);
    env.apb.read(page(ctx, offset), data);
  endtask

  task status_on(int ctx, output bit [31:0] status);
    read_on(ctx, RTM_REG_STATUS, status);
  endtask

  task gstatus(output bit [31:0] status);
    env.apb.read(RTM_REG_GSTATUS, status);
  endtask

  task set_mode(bit [1:0] mode);
    env.write_sched(mode);
  endtask

  // Program, push and collect jobs of one context through the environment
  task program_on(int ctx, rtm_job job);
    job.write_registers(env.apb, ctx);
  endtask

  task push_on(int ctx, rtm_job job);
    env.push(job, 0, ctx);
    pushes[ctx]++;
    push_cycles[ctx].push_back(cycle());
  endtask

  task submit_on(int ctx, rtm_job job);
    program_on(ctx, job);
    push_on(ctx, job);
  endtask

  // Push a job whose registers differ from the page only in the tag
  task repush_on(int ctx, rtm_job job);
    write_on(ctx, RTM_REG_DESC_TAG, job.tag);
    push_on(ctx, job);
  endtask

  task expect_on(int ctx, rtm_job job, int outcome, int err_code, int unsigned timeout);
    env.expect_record(job, outcome, err_code, timeout, ctx);
  endtask

  task pop_on(int ctx, output bit [RTM_CMPL_W-1:0] record);
    env.pop_record(record, ctx);
  endtask

  function bit [RTM_CMPL_W-1:0] last_record_on(int ctx);
    return env.sbs[ctx].last_record;
  endfunction

  // Record fields
  static function longint field(bit [RTM_CMPL_W-1:0] record, int lsb);
    return longint'(record[lsb+:32]);
  endfunction

  // A copy of a job under a new tag
  function rtm_job retag(rtm_job job, string label);
    rtm_job other = job.copy();
    other.tag = env.new_tag();
    other.name = label;
    return other;
  endfunction

  // Image areas of the low job: the G and du planes of the scratchpad levels
  function bit has_image(rtm_job job);
    return env.spad_en && job.levels >= 3 && rtm_spad_fits(job.width, job.height, env.spad_kib);
  endfunction

  function int segment(int ctx, bit write, int channel, bit [31:0] addr);
    rtm_job job = image_job[ctx];
    if (job == null || !has_image(job)) return -1;
    for (int l = 3; l <= job.levels && l <= 4; l++) begin
      if (addr >= work_grad(job, l) && addr < work_du2(job, l)) begin
        if (channel == int'(write ? RTM_COPY_BLOCK_WR : RTM_COPY_BLOCK_RD)) return 2 * l;
        if (channel == int'(write ? RTM_COPY_FLOW_WR : RTM_COPY_FLOW_RD) &&
            addr >= work_du(job, l))
          return 2 * l + 1;
        return Stranger;
      end
    end
    return -1;
  endfunction

  function int segment_beats(rtm_job job, int seg);
    int level = seg / 2;
    if (seg % 2 == 0) return int'(rtm_image_block_bytes(job.width, job.height, level) / 32);
    return int'(rtm_image_flow_bytes(job.width, job.height, level) / 32);
  endfunction

  static function string segment_name(int seg);
    if (seg == Stranger) return "outside both copies";
    return $sformatf("%s(%0d)", seg % 2 == 0 ? "A" : "B", seg / 2);
  endfunction

  static function string image_text(int beats[int]);
    string text = "";
    foreach (beats[seg]) text = {text, text == "" ? "" : " ", $sformatf("%s %0d beats", segment_name(seg), beats[seg])};
    return text == "" ? "empty" : text;
  endfunction

  // Whether a copy moved a whole image of the specification: at most one A
  // and one B segment, B of the level below A's, each segment complete
  function string image_problem(rtm_job job, int beats[int]);
    int block = 0;
    int flow = 0;
    foreach (beats[seg]) begin
      if (seg == Stranger) return "a request in the image area on a channel of neither copy";
      if (beats[seg] != segment_beats(job, seg))
        return $sformatf("%s moved %0d beats, the segment has %0d", segment_name(seg), beats[seg],
                         segment_beats(job, seg));
      if (seg % 2 == 0) begin
        if (block != 0) return "two A segments";
        block = seg / 2;
      end else begin
        if (flow != 0) return "two B segments";
        flow = seg / 2;
      end
    end
    if (block != 0 && flow != 0 && flow != block + 1)
      return $sformatf("A(%0d) with B(%0d)", block, flow);
    return "";
  endfunction

  static function bit same_image(int first[int], int second[int]);
    if (first.size() != second.size()) return 0;
    foreach (first[seg]) if (!second.exists(seg) || second[seg] != first[seg]) return 0;
    return 1;
  endfunction

  // Level of the low job's next pass after a RESTORE of this image, 0 if unknown
  static function int resume_level(int beats[int]);
    int level = 0;
    foreach (beats[seg]) begin
      if (seg == Stranger) continue;
      if (seg % 2 == 0) return seg / 2;
      level = seg / 2 - 1;
    end
    return level;
  endfunction

  // Log takes, records, requests and last responses of both contexts
  task watch_contexts();
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) begin
        open_jobs = '{0, 0};
        continue;
      end
      for (int c = 0; c < 2; c++) begin
        if (env.sys.desc_fire[c] === 1'b1) begin
          takes[c]++;
          open_jobs[c]++;
          events.push_back('{cycle(), CtxTake, c, 0, 0, 0, -1,
                             env.sys.desc_data[c*RTM_DESC_W+RTM_DESC_TAG_LSB+:32]});
        end
        if (env.sys.cmpl_fire[c] === 1'b1) begin
          open_jobs[c]--;
          events.push_back('{cycle(), CtxRecord, c, 0, 0, 0, -1,
                             env.sys.cmpl_data[c*RTM_CMPL_W+RTM_CMPL_TAG_LSB+:32]});
        end
      end
      if (env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1) begin
        int c = int'(env.axi_vif.arid[RTM_AXI_ID_CTX_BIT]);
        int ch = int'(env.axi_vif.arid[3:0]);
        events.push_back('{cycle(), CtxRead, c, ch, env.axi_vif.araddr, int'(env.axi_vif.arlen) + 1,
                           segment(c, 0, ch, env.axi_vif.araddr), 0});
      end
      if (env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready === 1'b1) begin
        int c = int'(env.axi_vif.awid[RTM_AXI_ID_CTX_BIT]);
        int ch = int'(env.axi_vif.awid[3:0]);
        events.push_back('{cycle(), CtxWrite, c, ch, env.axi_vif.awaddr, int'(env.axi_vif.awlen) + 1,
                           segment(c, 1, ch, env.axi_vif.awaddr), 0});
      end
      if (env.axi_vif.bvalid === 1'b1 && env.axi_vif.bready === 1'b1)
        events.push_back('{cycle(), CtxResponse, int'(env.axi_vif.bid[RTM_AXI_ID_CTX_BIT]), 0, 0,
                           0, -1, 0});
      if (env.axi_vif.rvalid === 1'b1 && env.axi_vif.rready === 1'b1 && env.axi_vif.rlast === 1'b1)
        events.push_back('{cycle(), CtxResponse, int'(env.axi_vif.rid[RTM_AXI_ID_CTX_BIT]), 0, 0,
                           0, -1, 0});
    end
  endtask

  function void start_watching();
    if (ctx_watching) return;
    ctx_watching = 1;
    fork
      watch_contexts();
    join_none
  endfunction

  // Cycle of a take or record of a tag, -1 if not seen
  function longint event_cycle(ctx_event_e kind, int ctx, bit [31:0] tag);
    foreach (events[i])
      if (events[i].kind == kind && events[i].ctx == ctx && events[i].tag == tag) return events[i].cycle;
    return -1;
  endfunction

  // Last response of a context up to a cycle
  function longint last_response(int ctx, longint limit);
    longint last = -1;
    foreach (events[i])
      if (events[i].cycle <= limit && events[i].ctx == ctx && events[i].kind == CtxResponse)
        last = events[i].cycle;
    return last;
  endfunction

  // Requests of a context from a cycle on, optionally only those outside the image
  function int requests_after(int ctx, longint from, longint limit = -1, bit outside_image = 0);
    int count = 0;
    foreach (events[i]) begin
      if (events[i].cycle < from || (limit >= 0 && events[i].cycle > limit)) continue;
      if (events[i].ctx != ctx || !(events[i].kind inside {CtxRead, CtxWrite})) continue;
      if (outside_image && events[i].segment >= 0) continue;
      count++;
    end
    return count;
  endfunction

  // First request of a context into its image area from a cycle on, -1 if none
  function longint first_copy(int ctx, bit write, longint from);
    foreach (events[i])
      if (events[i].cycle >= from && events[i].ctx == ctx && events[i].segment >= 0 &&
          events[i].kind == (write ? CtxWrite : CtxRead))
        return events[i].cycle;
    return -1;
  endfunction

  // Pushes of a context before a cycle, and within a window before it
  function int pushes_before(int ctx, longint at, longint window = -1);
    int count = 0;
    foreach (push_cycles[ctx][i])
      if (push_cycles[ctx][i] < at && (window < 0 || push_cycles[ctx][i] >= at - window)) count++;
    return count;
  endfunction

  function int takes_before(int ctx, longint at);
    int count = 0;
    foreach (events[i]) if (events[i].kind == CtxTake && events[i].ctx == ctx && events[i].cycle < at) count++;
    return count;
  endfunction

  // Split the time between a low job's take and its record into the batches
  // of the other context, with the image copies around each batch. A SPILL
  // that is read back without a batch between counts in `orphans`: the other
  // context was no longer ready when it ended, so the job kept the engine.
  function void find_batches(int low, longint start, longint finish, ref rtm_ctx_batch batches[$],
                             output int orphans);
    int high = 1 - low;
    rtm_ctx_batch current = null;
    rtm_ctx_batch previous = null;
    int spill[int];
    rtm_copy_range_t spill_bursts[$];
    longint last_low = start;
    batches.delete();
    orphans = 0;
    foreach (events[i]) begin
      ctx_event_t e = events[i];
      if (e.cycle <= start || e.cycle > finish) continue;

      // Jobs of the other context open a batch or join it
      if (e.ctx == high) begin
        if (e.kind == CtxTake) begin
          if (current == null) begin
            current = new();
            current.first_take = e.cycle;
            current.leave = last_low;
            current.queued = pushes_before(high, e.cycle) - takes_before(high, e.cycle);
            current.late_pushes = pushes_before(high, e.cycle + 3, 19);
            current.spill = spill;
            current.spill_bursts = spill_bursts;
            spill.delete();
            spill_bursts.delete();
            if (previous != null && previous.next_copy < 0) previous.next_copy = e.cycle;
          end
          current.jobs++;
        end
        if (e.kind == CtxRecord && current != null) current.last_record = e.cycle;
        continue;
      end
      if (e.kind inside {CtxTake, CtxRecord}) continue;

      // The first request of the low context closes a batch
      if (current != null && e.kind inside {CtxRead, CtxWrite}) begin
        current.back = e.cycle;
        batches.push_back(current);
        previous = current;
        current = null;
      end
      last_low = e.cycle;

      // The last read data of a RESTORE ends it on the bus
      if (e.kind == CtxResponse && previous != null && previous.restore.size() != 0 &&
          previous.pass_requests == 0 && previous.next_copy < 0)
        previous.restore_end = e.cycle;

      // Sort the low requests into SPILL, RESTORE and pass requests
      if (e.kind == CtxWrite && e.segment >= 0) begin
        spill[e.segment] = (spill.exists(e.segment) ? spill[e.segment] : 0) + e.beats;
        spill_bursts.push_back('{e.segment, e.addr, 32 * longint'(e.beats)});
        if (previous != null && previous.next_copy < 0) previous.next_copy = e.cycle;
      end else if (e.kind == CtxRead && e.segment >= 0) begin
        if (previous != null && previous.pass_requests == 0 && previous.next_copy < 0 &&
            spill.size() == 0) begin
          previous.restore[e.segment] =
              (previous.restore.exists(e.segment) ? previous.restore[e.segment] : 0) + e.beats;
          previous.restore_bursts.push_back('{e.segment, e.addr, 32 * longint'(e.beats)});
          previous.restore_end = e.cycle;
        end else if (spill.size() != 0) begin
          orphans++;
          spill.delete();
          spill_bursts.delete();
        end
      end else if (e.kind inside {CtxRead, CtxWrite} && previous != null) begin
        previous.pass_requests++;
      end
    end
    if (current != null) begin
      current.back = finish;
      batches.push_back(current);
    end
  endfunction

  // Planes of the image that pass i of a plan writes in the scratchpad
  // (interface specification, Saved planes). At a striped level the even
  // SOLVE passes write the second du plane, which is no part of the image.
  function void plane_writes(rtm_job job, rtm_plan plan, int i, output bit grad, output bit du);
    int kind = plan.passes[i].kind;
    int level = plan.passes[i].level;
    int solves = 0;
    grad = 0;
    du = 0;
    if (!has_image(job) || level < 3) return;
    for (int j = 1; j <= i; j++)
      if (plan.passes[j].level == level && plan.passes[j].kind == RTM_PASS_SOLVE) solves++;
    grad = kind inside {RTM_PASS_SOLVE0, RTM_PASS_GRAD};
    du = kind inside {RTM_PASS_SOLVE0, RTM_PASS_FINAL, RTM_PASS_PROP, RTM_PASS_ZERO} ||
        (kind == RTM_PASS_SOLVE && !(plan.striped(level) && solves % 2 == 0));
  endfunction

  // Level of the pass that the plan puts after pass i, 0 when the job ends
  // there. After the last pass of a job that its deadline check ended with
  // nothing to write, it is the refused pass at DL_LEVEL, because the
  // boundary comes before that check.
  static function int planned_level(rtm_plan plan, int i);
    if (i + 1 < plan.passes.size()) return plan.passes[i+1].level;
    if (plan.deadline && plan.write_out >= plan.passes.size()) return plan.dl_level;
    return 0;
  endfunction

  // Copies of the preemptions of a job at the given boundaries, each the
  // index of the last pass before it, in order and read-backs included. A
  // RESTORE reads the whole live image back, and a SPILL writes the planes
  // of it whose saved flag is clear, A(l) from its du plane when G(l) is
  // saved. A boundary of -1 gives no copies.
  function void rule_copies(rtm_job job, rtm_plan plan, int boundaries[$], ref rtm_copy_set copies[$]);
    bit saved_grad[5] = '{default: 0};
    bit saved_du[5] = '{default: 0};
    int at = 0;
    copies.delete();
    foreach (boundaries[k]) begin
      rtm_copy_set set = new();
      int b = boundaries[k];
      int next;
      bit started = 0;
      copies.push_back(set);
      if (b < 0 || b >= plan.passes.size() || planned_level(plan, b) == 0) continue;

      // Flags through the passes since the last boundary, every flag clear
      // at the end of a level
      for (int i = at + 1; i <= b; i++) begin
        bit grad, du;
        plane_writes(job, plan, i, grad, du);
        if (grad) saved_grad[plan.passes[i].level] = 0;
        if (du) saved_du[plan.passes[i].level] = 0;
        if (planned_level(plan, i) != plan.passes[i].level) begin
          saved_grad = '{default: 0};
          saved_du = '{default: 0};
        end
      end
      if (b > at) at = b;

      // Live image at the boundary and its unsaved planes
      next = planned_level(plan, b);
      for (int i = 1; i <= b; i++) if (plan.passes[i].level == next) started = 1;
      if (has_image(job) && started && next >= 3) begin
        longint grad_bytes = longint'(rtm_level_height(job.height, next)) *
            rtm_grad_stride(rtm_level_width(job.width, next));
        longint block_bytes = rtm_image_block_bytes(job.width, job.height, next);
        set.restore.push_back('{2 * next, work_grad(job, next), block_bytes});
        if (!saved_grad[next] && !saved_du[next])
          set.spill.push_back('{2 * next, work_grad(job, next), block_bytes});
        else if (!saved_du[next])
          set.spill.push_back('{2 * next, work_du(job, next), block_bytes - grad_bytes});
        else if (!saved_grad[next])
          set.spill.push_back('{2 * next, work_grad(job, next), grad_bytes});
        saved_grad[next] = 1;
        saved_du[next] = 1;
      end
      if (has_image(job) && next + 1 >= 3 && next + 1 <= job.levels) begin
        rtm_copy_range_t flow = '{2 * (next + 1) + 1, work_du(job, next + 1),
                                  rtm_image_flow_bytes(job.width, job.height, next + 1)};
        set.restore.push_back(flow);
        if (!saved_du[next+1]) set.spill.push_back(flow);
        saved_du[next+1] = 1;
      end
    end
  endfunction

  // Whether the bursts of a copy cover exactly the expected ranges, each
  // byte once and each on the channels of its segment
  static function string tiling_problem(rtm_copy_range_t expected[$], rtm_copy_range_t bursts[$]);
    int used = 0;
    foreach (expected[r]) begin
      rtm_copy_range_t covering[$];
      longint next;
      longint last = longint'(expected[r].addr) + expected[r].bytes;
      foreach (bursts[i])
        if (bursts[i].segment == expected[r].segment && longint'(bursts[i].addr) < last &&
            longint'(bursts[i].addr) + bursts[i].bytes > longint'(expected[r].addr))
          covering.push_back(bursts[i]);
      covering.sort() with (item.addr);
      next = expected[r].addr;
      foreach (covering[i]) begin
        if (longint'(covering[i].addr) != next)
          return $sformatf("%s(%0d): burst at 0x%08h where 0x%08h was next",
                           expected[r].segment % 2 == 0 ? "A" : "B", expected[r].segment / 2,
                           covering[i].addr, next);
        next += covering[i].bytes;
      end
      if (next != last)
        return $sformatf("%s(%0d): copied up to 0x%08h of [0x%08h, 0x%08h)",
                         expected[r].segment % 2 == 0 ? "A" : "B", expected[r].segment / 2, next,
                         expected[r].addr, last);
      used += covering.size();
    end
    if (used != bursts.size())
      return $sformatf("%0d of %0d bursts lie outside the expected ranges", bursts.size() - used,
                       bursts.size());
    return "";
  endfunction

  // SPILLs of a low job as the model matched them, after its record
  function bit matched_spills(int low, rtm_job job, output rtm_plan plan,
                              ref rtm_scoreboard::spill_t spills[$]);
    rtm_scoreboard sb = env.sbs[low];
    plan = sb.last_plan;
    spills = sb.last_spills;
    return sb.last_record[RTM_CMPL_TAG_LSB+:32] == job.tag && plan != null && plan.job.tag == job.tag;
  endfunction

  // Every SPILL and RESTORE around a preemption against the rule, at the
  // boundaries where the model matched them. The bursts must cover exactly
  // the planes that the rule gives, and the rule's bytes must equal the
  // model's, which implements it on its own.
  function void check_copies(int low, rtm_job job, ref rtm_ctx_batch batches[$], input longint finish);
    rtm_scoreboard::spill_t spills[$];
    rtm_copy_set copies[$];
    rtm_plan plan;
    int boundaries[$];
    int k = 0;
    string what = job.describe();
    if (!matched_spills(low, job, plan, spills)) begin
      rtm_report::fail($sformatf("%s: no pass list and SPILL match of this job at its record", what));
      return;
    end
    foreach (spills[i]) boundaries.push_back(spills[i].boundary);
    rule_copies(job, plan, boundaries, copies);
    foreach (spills[i]) begin
      rtm_copy_set set = copies[i];
      string where = $sformatf("%s: %s after pass %0d", what,
                               spills[i].kept ? "SPILL read back at once" : $sformatf("preemption %0d", k + 1),
                               spills[i].boundary);
      if (spills[i].boundary < 0) begin
        rtm_report::fail($sformatf("%s: the model matched no boundary, so no copy can be predicted", where));
        if (!spills[i].kept) k++;
        continue;
      end
      rtm_report::check(rtm_copy_set::total(set.spill) == spills[i].written &&
                        rtm_copy_set::total(set.restore) == spills[i].bytes,
                        $sformatf("%s: the rule gives a SPILL of %0d and a RESTORE of %0d bytes, the model %0d and %0d",
                                  where, rtm_copy_set::total(set.spill),
                                  rtm_copy_set::total(set.restore), spills[i].written,
                                  spills[i].bytes));
      if (spills[i].kept) continue;
      if (k < batches.size()) begin
        rtm_ctx_batch b = batches[k];
        string problem = tiling_problem(set.spill, b.spill_bursts);
        rtm_report::check(problem == "",
                          $sformatf("%s: SPILL writes %s (%0d bursts) as the saved flags give: %s",
                                    where, rtm_copy_set::text(set.spill), b.spill_bursts.size(),
                                    problem == "" ? "yes" : problem));
        if (k < batches.size() - 1 || b.back < finish) begin
          problem = tiling_problem(set.restore, b.restore_bursts);
          rtm_report::check(problem == "",
                            $sformatf("%s: RESTORE reads the whole live image, %s (%0d bursts): %s",
                                      where, rtm_copy_set::text(set.restore), b.restore_bursts.size(),
                                      problem == "" ? "yes" : problem));
        end
      end
      k++;
    end
    rtm_report::check(k == batches.size(),
                      $sformatf("%s: the model matched %0d preemptions, the port shows %0d batches", what,
                                k, batches.size()));
  endfunction

  // Pass list and record bytes of a job run alone, from the model
  function bit model_alone(rtm_job job, output rtm_plan plan, output longint read,
                           output longint written);
    int unsigned rd_bytes, wr_bytes;
    plan = new(env.stages, job, env.chain_w);
    read = 0;
    written = 0;
    if (!plan.from_model(0)) begin
      rtm_report::fail($sformatf("%s: model pass list", job.describe()));
      return 0;
    end
    rtm_dpi_plan_bytes(rd_bytes, wr_bytes);
    read = rd_bytes;
    written = wr_bytes;
    return 1;
  endfunction

  // Index of the n-th pass of a kind at a level, -1 if there is none
  static function int pass_index(rtm_plan plan, int kind, int level, int nth = 1);
    int count = 0;
    foreach (plan.passes[i])
      if (plan.passes[i].kind == kind && plan.passes[i].level == level) begin
        count++;
        if (count == nth) return i;
      end
    return -1;
  endfunction

  static function string boundary_text(int boundaries[$]);
    string text = "";
    foreach (boundaries[i]) text = {text, i == 0 ? "" : ", ", $sformatf("%0d", boundaries[i])};
    return text == "" ? "none" : text;
  endfunction

  // The copies that the rule gives at the boundaries a test aimed at. The
  // model must have matched the job's SPILLs there, and CQ_RD_BYTES and
  // CQ_WR_BYTES must be exactly those of the job alone plus the copies.
  function void check_planned_copies(int low, rtm_job job, bit [RTM_CMPL_W-1:0] record,
                                     int boundaries[$], ref rtm_copy_set copies[$]);
    rtm_scoreboard::spill_t spills[$];
    rtm_plan plan, alone;
    int matched[$];
    longint read, written;
    longint restored = 0;
    longint spilled = 0;
    string what = job.describe();
    if (!matched_spills(low, job, plan, spills)) begin
      rtm_report::fail($sformatf("%s: no pass list and SPILL match of this job at its record", what));
      return;
    end
    foreach (spills[i]) matched.push_back(spills[i].kept ? -2 : spills[i].boundary);
    rtm_report::check(boundary_text(matched) == boundary_text(boundaries),
                      $sformatf("%s: preempted after passes %s of %s, aimed at %s (-2 is a SPILL read back at once)",
                                what, boundary_text(matched), plan.describe(), boundary_text(boundaries)));
    rule_copies(job, plan, boundaries, copies);
    foreach (copies[k]) begin
      spilled += rtm_copy_set::total(copies[k].spill);
      restored += rtm_copy_set::total(copies[k].restore);
      rtm_report::note($sformatf("%s: preemption %0d after pass %0d: SPILL %s, RESTORE %s", what, k + 1,
                                 boundaries[k], rtm_copy_set::text(copies[k].spill),
                                 rtm_copy_set::text(copies[k].restore)));
    end
    if (!model_alone(job, alone, read, written)) return;
    rtm_report::check(field(record, RTM_CMPL_RD_BYTES_LSB) == read + restored,
                      $sformatf("%s: CQ_RD_BYTES %0d is the job alone (%0d) plus its RESTOREs (%0d)",
                                what, field(record, RTM_CMPL_RD_BYTES_LSB), read, restored));
    rtm_report::check(field(record, RTM_CMPL_WR_BYTES_LSB) == written + spilled,
                      $sformatf("%s: CQ_WR_BYTES %0d is the job alone (%0d) plus its SPILLs (%0d)",
                                what, field(record, RTM_CMPL_WR_BYTES_LSB), written, spilled));
  endfunction

  // Check the preemption fields of a low job's record against its batches,
  // every SPILL and RESTORE against the image rule, and the progress the
  // low job makes between batches (design review R19 and R22)
  function void check_low_job(int low, rtm_job job, bit [RTM_CMPL_W-1:0] record,
                              ref rtm_ctx_batch batches[$]);
    longint start = event_cycle(CtxTake, low, job.tag);
    longint finish = event_cycle(CtxRecord, low, job.tag);
    longint preempt_low = 0;
    longint preempt_high = 0;
    longint cycles = field(record, RTM_CMPL_CYCLES_LSB);
    longint preempted = field(record, RTM_CMPL_PREEMPT_CYCLES_LSB);
    longint count = field(record, RTM_CMPL_PREEMPTS_LSB);
    string what = job.describe();
    int orphans;
    int empty = env.sbs[low].empty_by_tag.exists(job.tag) ? env.sbs[low].empty_by_tag[job.tag] : 0;
    longint empty_cycles = env.sbs[low].empty_cycles_by_tag.exists(job.tag) ?
        env.sbs[low].empty_cycles_by_tag[job.tag] : 0;
    if (start < 0 || finish < 0) begin
      rtm_report::fail($sformatf("%s: take at %0d and record at %0d not both seen", what, start,
                                 finish));
      return;
    end
    find_batches(low, start, finish, batches, orphans);
    foreach (batches[k]) begin
      rtm_ctx_batch b = batches[k];
      preempt_low += b.last_record >= 0 ? b.last_record - b.first_take : 0;
      preempt_high += b.back - b.leave;
      rtm_report::note($sformatf("%s: preemption %0d: %s, SPILL %s, RESTORE %s, %0d low requests after",
                                 what, k + 1, b.describe(), image_text(b.spill),
                                 image_text(b.restore), b.pass_requests));
    end
    if (orphans > 0)
      rtm_report::note($sformatf("%s: %0d SPILL read back with no job of context %0d between", what,
                                 orphans, 1 - low));
    // The scoreboard checks both fields exactly against the taps. Here every
    // batch at the port must be one of those preemptions, and the rest must
    // be preemptions in which the other context ran nothing.
    rtm_report::check(count == batches.size() + empty,
                      $sformatf("%s: CQ_PREEMPTS %0d, batches of context %0d seen %0d, preemptions on the taps in which it ran nothing %0d, SPILLs read back without one %0d",
                                what, count, 1 - low, batches.size(), empty, orphans));
    rtm_report::check(preempted + SwitchSlack * batches.size() >= preempt_low &&
                      preempted <= preempt_high + empty_cycles + SwitchSlack * batches.size(),
                      $sformatf("%s: CQ_PREEMPT_CYCLES %0d within [%0d, %0d] seen on the bus, %0d cycles without a batch on the taps",
                                what, preempted, preempt_low, preempt_high, empty_cycles));
    rtm_report::check(cycles + preempted <= finish - start + SwitchSlack &&
                      cycles + preempted + SwitchSlack >= last_response(low, finish) - start,
                      $sformatf("%s: CQ_CYCLES %0d plus CQ_PREEMPT_CYCLES %0d within [%0d, %0d] from the take to the last response and to the record",
                                what, cycles, preempted, last_response(low, finish) - start,
                                finish - start));

    foreach (batches[k]) begin
      rtm_ctx_batch b = batches[k];
      string problem;
      rtm_report::check(b.jobs >= 1 && b.jobs <= b.queued + b.late_pushes,
                        $sformatf("%s: preemption %0d runs %0d jobs, %0d were queued at its first take (%0d pushed just before)",
                                  what, k + 1, b.jobs, b.queued, b.late_pushes));
      if (!has_image(job))
        rtm_report::check(b.spill.size() == 0 && b.restore.size() == 0,
                          $sformatf("%s: no copy without a scratchpad image (SPILL %s, RESTORE %s)",
                                    what, image_text(b.spill), image_text(b.restore)));
      if (k < batches.size() - 1 || b.back < finish) begin
        problem = image_problem(job, b.restore);
        rtm_report::check(problem == "",
                          $sformatf("%s: RESTORE after preemption %0d is a whole image (%s): %s",
                                    what, k + 1, image_text(b.restore),
                                    problem == "" ? "yes" : problem));
      end
    end
    check_copies(low, job, batches, finish);

    // Between two batches the low job runs a pass other than RESTORE. A pass
    // in the scratchpad makes no request, so it is shown by requests, by a
    // change of the live image that the RESTOREs read, or by a gap that holds
    // one pixel a clock of its level.
    for (int k = 0; k + 1 < batches.size(); k++) begin
      rtm_ctx_batch b = batches[k];
      int level = resume_level(b.restore);
      longint least = level > 0 ?
          longint'(rtm_level_width(job.width, level)) * rtm_level_height(job.height, level) : -1;
      longint gap = b.restore_end >= 0 && b.next_copy >= 0 ? b.next_copy - b.restore_end : -1;
      bit seen_next = k + 2 < batches.size() || batches[k+1].back < finish;
      bit changed = seen_next && !same_image(b.restore, batches[k+1].restore);
      string evidence = b.pass_requests > 0 ? $sformatf("%0d requests", b.pass_requests) :
          changed ? $sformatf("image %s became %s", image_text(b.restore), image_text(batches[k+1].restore)) :
          (least > 0 && gap >= least) ? $sformatf("%0d cycles after the RESTORE, one pass at level %0d takes %0d at least", gap, level, least) :
          "";
      rtm_report::check(evidence != "",
                        $sformatf("%s: a low pass other than RESTORE between preemptions %0d and %0d (%s)",
                                  what, k + 1, k + 2,
                                  evidence != "" ? evidence :
                                  $sformatf("no request, same image, %0d cycles from the RESTORE to the next copy, least pass %0d",
                                            gap, least)));
    end
  endfunction

  // Wait for a request of a context into an address range
  task wait_request(int ctx, bit write, bit [31:0] low, bit [31:0] high, int unsigned timeout,
                    string what);
    longint deadline = cycle() + timeout;
    bit seen = 0;
    while (!seen && cycle() < deadline) begin
      @(posedge env.sys.clk);
      if (write)
        seen = env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready === 1'b1 &&
            int'(env.axi_vif.awid[RTM_AXI_ID_CTX_BIT]) == ctx &&
            env.axi_vif.awaddr >= low && env.axi_vif.awaddr < high;
      else
        seen = env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1 &&
            int'(env.axi_vif.arid[RTM_AXI_ID_CTX_BIT]) == ctx &&
            env.axi_vif.araddr >= low && env.axi_vif.araddr < high;
    end
    rtm_report::check(seen, $sformatf("%s: %s of context %0d in [0x%08h, 0x%08h) within %0d cycles",
                                      what, write ? "AW" : "AR", ctx, low, high, timeout));
  endtask

  // Pyramid level l of the new frame, which SOLVE0 and GRAD at level l read
  function bit [31:0] pyramid_low(rtm_job job, int level);
    return job.pyr_base + rtm_pyramid_level_offset(job.width, job.height, level);
  endfunction

  function bit [31:0] pyramid_high(rtm_job job, int level);
    return job.pyr_base + rtm_pyramid_level_offset(job.width, job.height, level + 1);
  endfunction

  // Wait limit the low job launches SOLVE0 at a level: its first read of that pyramid level
  task wait_solve0(int ctx, rtm_job job, int level, int unsigned timeout);
    wait_request(ctx, 0, pyramid_low(job, level), pyramid_high(job, level), timeout,
                 $sformatf("%s: SOLVE0 at level %0d", job.describe(), level));
  endtask

  // Wait limit a context has a request in an image area at or after a cycle
  task wait_copy(int ctx, bit write, longint from, int unsigned timeout, string what);
    longint deadline = cycle() + timeout;
    while (first_copy(ctx, write, from) < 0 && cycle() < deadline) env.wait_cycles(1);
    rtm_report::check(first_copy(ctx, write, from) >= 0,
                      $sformatf("%s: %s of context %0d within %0d cycles", what,
                                write ? "SPILL write" : "RESTORE read", ctx, timeout));
  endtask

  // Keep `depth` jobs queued on a context limit flooding stops
  task flood(int ctx, rtm_job model, int depth);
    flood_threads[ctx]++;
    program_on(ctx, model);
    while (flooding[ctx]) begin
      if (pushes[ctx] - takes[ctx] < depth) begin
        flood_count[ctx]++;
        repush_on(ctx, retag(model, $sformatf("%s %0d", model.name, flood_count[ctx])));
      end else begin
        env.wait_cycles(2);
      end
    end
    flood_threads[ctx]--;
  endtask

  // Pop the records of a context as they arrive limit collecting stops
  task collect(int ctx);
    bit [31:0] status;
    bit [RTM_CMPL_W-1:0] record;
    while (collecting[ctx]) begin
      status_on(ctx, status);
      if (status[RTM_STATUS_CQ_COUNT_LSB+:4] != 0) begin
        pop_on(ctx, record);
        popped[ctx].push_back(record);
        collected[ctx]++;
      end else begin
        env.wait_cycles(16);
      end
    end
  endtask

  function void start_background(int ctx, rtm_job model, int depth);
    collecting[ctx] = 1;
    fork
      collect(ctx);
    join_none
    if (model != null) resume_flood(ctx, model, depth);
  endfunction

  function void resume_flood(int ctx, rtm_job model, int depth);
    flooding[ctx] = 1;
    fork
      flood(ctx, model, depth);
    join_none
  endfunction

  // Stop pushing and let the last push finish
  task pause_flood(int ctx);
    flooding[ctx] = 0;
    while (flood_threads[ctx] != 0) env.wait_cycles(1);
  endtask

  // Stop pushing, let the queued jobs finish and pop every record
  task stop_background(int ctx, int unsigned timeout);
    bit [31:0] status;
    longint deadline;
    pause_flood(ctx);
    deadline = cycle() + timeout;
    do begin
      env.wait_cycles(64);
      status_on(ctx, status);
    end while ((status[RTM_STATUS_BUSY] || status[RTM_STATUS_DQ_COUNT_LSB+:4] != 0 ||
                takes[ctx] < pushes[ctx]) && cycle() < deadline);
    rtm_report::check(!status[RTM_STATUS_BUSY] && status[RTM_STATUS_DQ_COUNT_LSB+:4] == 0,
                      $sformatf("%s: context %0d idle after its flood (STATUS 0x%08h)", name, ctx,
                                status));
    do begin
      env.wait_cycles(32);
      status_on(ctx, status);
    end while (status[RTM_STATUS_CQ_COUNT_LSB+:4] != 0 && cycle() < deadline);
    collecting[ctx] = 0;
    env.wait_cycles(64);
    rtm_report::note($sformatf("%s: context %0d: %0d records collected", name, ctx, collected[ctx]));
  endtask

  // A small job that builds a 32x32 pyramid only
  function rtm_job quick_job(string label);
    return pyramid_job(label, 32, 32, 1);
  endfunction

  // Nominal length of a copy of an image of `beats` beats
  static function longint copy_length(longint beats);
    return beats == 0 ? 0 : beats + beats / 2 + RTM_COPY_OVERHEAD;
  endfunction

  // Nominal copy of the image live at the boundary before pass i of a pass
  // list, by the rule of the interface specification (section Scratchpad image)
  function longint copy_before(rtm_job job, rtm_plan plan, int i);
    longint beats = 0;
    int n;
    bit started = 0;
    if (!has_image(job) || i <= 0 || i >= plan.passes.size()) return 0;
    n = plan.passes[i].level;
    for (int j = 1; j < i; j++) if (plan.passes[j].level == n) started = 1;
    if (n >= 3 && started) beats += rtm_image_block_bytes(job.width, job.height, n) / 32;
    if (n + 1 >= 3 && n + 1 <= job.levels) beats += rtm_image_flow_bytes(job.width, job.height, n + 1) / 32;
    return copy_length(beats);
  endfunction

  // Start latency bound W_h of a high job beside this low job, without B_sw
  function longint start_latency(rtm_job job);
    rtm_plan plan = new(env.stages, job, env.chain_w);
    longint worst = 0;
    if (!plan.from_model(0)) begin
      rtm_report::fail($sformatf("%s: model pass list", job.describe()));
      return 0;
    end
    foreach (plan.passes[i]) begin
      longint term = copy_before(job, plan, i) + plan.passes[i].nominal + copy_before(job, plan, i + 1);
      if (term > worst) worst = term;
    end
    return worst;
  endfunction

  // Four levels of 128x96, so that levels 3 and 4 hold a scratchpad image
  function rtm_job low_job(string label);
    rtm_job job = tex_job(label, 128, 96, 4, 2);
    job.caps = '{8'd1, 8'd2, 8'd2, 8'd2};
    return job;
  endfunction

  // A high job that runs three level-1 passes of 32x24
  function rtm_job high_job(string label);
    return preloaded_job(label, 64, 48, 1, 3);
  endfunction

  function bit [1:0] mode_with_low(int low);
    return low == 0 ? RTM_SCHED_CTX1_HIGH : RTM_SCHED_CTX0_HIGH;
  endfunction

  // Start a low job and push a high job once the low job launched SOLVE0 at a level
  task preempt_at(int low, rtm_job job, int level, rtm_job high);
    image_job[low] = job;
    program_on(1 - low, high);
    submit_on(low, job);
    wait_solve0(low, job, level, 80000);
    push_on(1 - low, high);
  endtask

  task wait_gstatus(bit [31:0] mask, bit [31:0] value, int unsigned timeout, string what,
                    output bit [31:0] gstatus_word);
    longint deadline = cycle() + timeout;
    do gstatus(gstatus_word); while ((gstatus_word & mask) != value && cycle() < deadline);
    rtm_report::check((gstatus_word & mask) == value,
                      $sformatf("%s: GSTATUS 0x%08h, expected 0x%08h under 0x%08h", what, gstatus_word,
                                value, mask));
  endtask

  task wait_quiet(int ctx, int unsigned timeout, string what);
    bit [31:0] status;
    longint deadline = cycle() + timeout;
    do status_on(ctx, status);
    while (!(status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY] && !status[RTM_STATUS_ABORTING]) &&
           cycle() < deadline);
    rtm_report::check(status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY] &&
                      !status[RTM_STATUS_ABORTING] && status[RTM_STATUS_DQ_COUNT_LSB+:4] == 0,
                      $sformatf("%s: context %0d drained, idle and its queue empty (STATUS 0x%08h)",
                                what, ctx, status));
  endtask

  // Image segments a context moved between two cycles, reads or writes
  function void copies(int ctx, bit write, longint from, longint limit, ref int beats[int]);
    beats.delete();
    foreach (events[i])
      if (events[i].cycle >= from && events[i].cycle <= limit && events[i].ctx == ctx &&
          events[i].segment >= 0 && events[i].kind == (write ? CtxWrite : CtxRead))
        beats[events[i].segment] = (beats.exists(events[i].segment) ? beats[events[i].segment] : 0) +
            events[i].beats;
  endfunction

  // GSTATUS read back to back while polling is set, with the cycle each read ended
  typedef struct {
    longint    cycle;
    bit [31:0] value;
  } gstatus_sample_t;

  gstatus_sample_t gstatus_samples[$];
  bit              polling = 0;

  task poll_gstatus();
    bit [31:0] value;
    while (polling) begin
      gstatus(value);
      gstatus_samples.push_back('{cycle(), value});
      env.wait_cycles(2);
    end
  endtask

  function void start_polling();
    gstatus_samples.delete();
    polling = 1;
    fork
      poll_gstatus();
    join_none
  endfunction

  // Memory that sustains the pass rates, as the deadline tests use
  function void steady_memory();
    env.mem.lat_min = 20;
    env.mem.lat_max = 20;
    env.mem.stall_pct = 0;
  endfunction
endclass
