// Context checks on every AXI request and write beat, and the preemptions
// of every job from the taps inside the top level

class rtm_ctx_monitor extends rtm_axi_observer;
  rtm_scoreboard sbs[2];
  virtual rtm_sys_if sys;
  bit            post_en = 1;
  int            stages = 32;
  int            line_w = 960;
  bit            tri_en = 1;

  // B_sw of the start latency bound (Microarchitecture, section Scheduler)
  localparam int BoundaryCycles = 64;

  // Checks made and the first few failures printed in full
  int unsigned   requests_checked = 0;
  int unsigned   beats_checked = 0;
  int unsigned   beats_outside = 0;

  // Pass in flight on the taps: its launch, context, start pulses and busy bits
  bit            in_pass = 0;
  bit            pass_busy = 0;
  int            pass_ctx = 0;
  int            pass_starts = 0;
  longint        pass_launch = 0;

  // Passes of each context, and datapath passes of its job since the take or
  // the last resume
  int unsigned   copy_passes[2] = '{0, 0};
  int unsigned   datapath_passes[2] = '{0, 0};
  int            datapath_since[2] = '{0, 0};

  // Preemption of each context's job in progress: the engine does not work
  // for it. flagged is set once STATUS.PREEMPTED was seen in it, and work
  // counts the takes, launches and requests of the other context in it.
  longint        job_start[2] = '{-1, -1};
  bit            away[2] = '{0, 0};
  longint        away_from[2] = '{0, 0};
  bit            flagged[2] = '{0, 0};
  int            work[2] = '{0, 0};

  // Last abort of each context written through APB
  longint        abort_at[2] = '{-1, -1};

  // Preemptions seen on the taps, those in which the other context ran
  // nothing, and the problems found
  int unsigned   turns = 0;
  int unsigned   empty_turns = 0;
  int unsigned   problems = 0;

  function new(rtm_scoreboard context0, rtm_scoreboard context1);
    sbs[0] = context0;
    sbs[1] = context1;
  endfunction

  function void problem(string what);
    problems++;
    rtm_report::fail(what);
  endfunction

  // A job of the context is in progress, from the cycle after its take
  function bit job_open(int ctx, longint now);
    return sbs[ctx].in_progress() && now > sbs[ctx].running[0].start;
  endfunction

  function string job_name(int ctx);
    return sbs[ctx].in_progress() ? sbs[ctx].running[0].job.describe() : "no job";
  endfunction

  function void note_abort(int ctx, longint now);
    abort_at[ctx] = now;
  endfunction

  function void on_reset();
    in_pass = 0;
    pass_busy = 0;
    job_start = '{-1, -1};
    away = '{0, 0};
    datapath_since = '{0, 0};
  endfunction

  // One clock edge, after the scoreboards have taken the queue handshakes
  function void sample_taps(longint now, int mode);
    if (sys.rst_n !== 1'b1) begin
      on_reset();
      return;
    end
    follow_passes(now);
    for (int c = 0; c < 2; c++) follow_job(c, now, mode);
  endfunction

  // Launch and end of every pass. A pass is launched in the first cycle of
  // its first channel command or of its pass_start pulse, whichever comes
  // first, and it ends when no channel is busy (Microarchitecture, sections
  // Pass configuration and DMA programming). A pass without pass_start is a
  // copy (section Copy path). Its context is run_ctx at the launch.
  function void follow_passes(longint now);
    if (!in_pass && (sys.ch_cmd_valid === 1'b1 || sys.pass_start === 1'b1)) begin
      in_pass = 1;
      pass_busy = 0;
      pass_starts = 0;
      pass_launch = now;
      pass_ctx = int'(sys.run_ctx);
      launched(pass_ctx, now);
    end
    if (!in_pass) return;
    if (sys.pass_start === 1'b1) pass_starts++;
    if (sys.ch_busy !== '0) begin
      pass_busy = 1;
      return;
    end
    if (!pass_busy) return;
    in_pass = 0;
    if (pass_starts == 0) begin
      copy_passes[pass_ctx]++;
    end else begin
      datapath_passes[pass_ctx]++;
      datapath_since[pass_ctx]++;
    end
  endfunction

  // A launch is work of its context, never of a preempted job
  function void launched(int ctx, longint now);
    int other = 1 - ctx;
    if (job_open(ctx, now) && away[ctx] && sys.preempted[ctx] === 1'b1)
      problem($sformatf("context %0d launches a pass at cycle %0d while its %s is preempted",
                        ctx, now, job_name(ctx)));
    if (job_open(other, now) && away[other]) work[other]++;
  endfunction

  // Follow the preemptions of the job of one context. The engine works for
  // the job in a cycle in which run_ctx is its context and the job is not
  // preempted (Microarchitecture, section Per-context counters), and every
  // other cycle after the take counts as preempted.
  function void follow_job(int ctx, longint now, int mode);
    int  other = 1 - ctx;
    bit  off;
    if (!job_open(ctx, now)) begin
      away[ctx] = 0;
      return;
    end

    // Start the count of a new job
    if (sbs[ctx].running[0].start != job_start[ctx]) begin
      job_start[ctx] = sbs[ctx].running[0].start;
      away[ctx] = 0;
      datapath_since[ctx] = 0;
    end

    off = sys.run_ctx !== 1'(ctx) || sys.preempted[ctx] === 1'b1;

    // A take of the other context needs the engine, from the first cycle of
    // the preemption on
    if (sys.desc_fire[other] === 1'b1) begin
      if (away[ctx] || off) work[ctx]++;
      else
        problem($sformatf("context %0d takes a descriptor at cycle %0d while %s of context %0d holds the engine",
                          other, now, job_name(ctx), ctx));
    end

    // Open a preemption
    if (off && !away[ctx]) begin
      away[ctx] = 1;
      away_from[ctx] = now;
      flagged[ctx] = 0;
      work[ctx] = sys.desc_fire[other] === 1'b1 ? 1 : 0;
      turns++;
      if (datapath_since[ctx] == 0)
        problem($sformatf("context %0d: %s preempted at cycle %0d without a pass other than RESTORE since its take or resume",
                          ctx, job_name(ctx), now));
      if (in_pass)
        problem($sformatf("context %0d: %s preempted at cycle %0d inside the pass launched at %0d",
                          ctx, job_name(ctx), now, pass_launch));
      sbs[ctx].on_preempt(mode);
    end
    if (away[ctx] && sys.preempted[ctx] === 1'b1) flagged[ctx] = 1;
    if (off || !away[ctx]) return;

    // Close it at the resume
    away[ctx] = 0;
    datapath_since[ctx] = 0;
    if (!flagged[ctx])
      problem($sformatf("context %0d: the engine turned to context %0d from cycle %0d to %0d while %s was not preempted",
                        ctx, other, away_from[ctx], now, job_name(ctx)));
    if (work[ctx] == 0) begin
      // The other context runs nothing only when its abort makes it not ready
      // after the decision (Interface, section Scheduling)
      empty_turns++;
      sbs[ctx].on_empty_preemption(now - away_from[ctx]);
      if (abort_at[other] >= 0 && abort_at[other] + BoundaryCycles >= away_from[ctx] &&
          abort_at[other] <= now)
        rtm_report::note($sformatf("context %0d: %s preempted from cycle %0d to %0d while context %0d ran nothing, after its abort at cycle %0d",
                                   ctx, job_name(ctx), away_from[ctx], now, other,
                                   abort_at[other]));
      else
        problem($sformatf("context %0d: %s preempted from cycle %0d to %0d while context %0d ran nothing and had no abort",
                          ctx, job_name(ctx), away_from[ctx], now, other));
    end
    sbs[ctx].on_resume();
  endfunction

  // Passes and preemptions over the run. A done job runs PYR at least, so
  // taps that show no pass fail the run.
  function void final_checks();
    int unsigned done = sbs[0].done_jobs + sbs[1].done_jobs;
    int unsigned passes = datapath_passes[0] + datapath_passes[1];
    rtm_report::note($sformatf("context monitor: %0d datapath and %0d copy passes on the taps, %0d preemptions, %0d of them with nothing of the other context, %0d problems",
                               passes, copy_passes[0] + copy_passes[1], turns, empty_turns,
                               problems));
    if (done > 0)
      rtm_report::check(passes > 0, $sformatf("the taps show the passes of %0d done jobs", done));
  endfunction

  // The context bit of an ID names a context with a job in progress. A
  // request of a preempted job, or of the other context while the job
  // holds the engine, is a switch that the taps did not show.
  virtual function void on_request(bit write, bit [4:0] id, bit [31:0] addr, int beats);
    int ctx = int'(id[RTM_AXI_ID_CTX_BIT]);
    int other = 1 - ctx;
    longint now = sbs[ctx].now + 1;
    requests_checked++;
    if (!sbs[ctx].in_progress())
      rtm_report::fail($sformatf("%s id %0d addr 0x%08h: context %0d has no job in progress",
                                 write ? "AW" : "AR", id, addr, ctx));
    else if (job_open(ctx, now) && away[ctx])
      problem($sformatf("%s id %0d addr 0x%08h at cycle %0d: %s of context %0d is preempted since cycle %0d",
                        write ? "AW" : "AR", id, addr, now, job_name(ctx), ctx, away_from[ctx]));
    if (job_open(other, now)) begin
      if (away[other]) work[other]++;
      else
        problem($sformatf("%s id %0d addr 0x%08h at cycle %0d: %s of context %0d holds the engine",
                          write ? "AW" : "AR", id, addr, now, job_name(other), other));
    end
  endfunction

  // Every written byte lies in a buffer of the job in progress of the
  // burst's context. Strobes are a run from lane 0, which the memory checks,
  // so the first and last byte decide.
  virtual function void on_write_beat(bit [4:0] id, bit [31:0] addr, bit [31:0] strb);
    int ctx = int'(id[RTM_AXI_ID_CTX_BIT]);
    int bytes = $countones(strb);
    rtm_job job;
    beats_checked++;
    if (!sbs[ctx].in_progress() || bytes == 0) return;
    job = sbs[ctx].running[0].job;
    if (!inside_job(job, addr, addr + bytes - 1)) begin
      beats_outside++;
      rtm_report::fail($sformatf("W beat of id %0d at 0x%08h strobe 0x%08h lies outside the buffers of context %0d's %s",
                                 id, addr, strb, ctx, job.describe()));
    end
  endfunction

  // Pyramid and work buffer whole, flow and confidence planes row by row
  rtm_job last_job;
  bit     last_valid;

  function bit inside_job(rtm_job job, bit [31:0] first, bit [31:0] last);
    int width1 = rtm_level_width(job.width, 1);
    int height1 = rtm_level_height(job.height, 1);
    if (job != last_job) begin
      last_job = job;
      last_valid = rtm_expected_error(job, stages, line_w, tri_en, post_en) == RTM_ERR_NONE;
    end
    if (!last_valid) return 0;
    if (in_linear(first, last, job.pyr_base, rtm_pyramid_bytes(job.width, job.height, job.levels)))
      return 1;
    if (in_linear(first, last, job.work_base, rtm_work_bytes(job.width, job.height, job.levels)))
      return 1;
    if (in_rows(first, last, job.flow_base, job.flow_stride, 4 * width1, height1)) return 1;
    if (post_en && in_rows(first, last, job.conf_base, job.conf_stride, width1, height1)) return 1;
    return 0;
  endfunction

  static function bit in_linear(bit [31:0] first, bit [31:0] last, bit [31:0] base, longint bytes);
    return first >= base && longint'(last) < longint'(base) + bytes;
  endfunction

  static function bit in_rows(bit [31:0] first, bit [31:0] last, bit [31:0] base,
                              bit [31:0] stride, int row_bytes, int rows);
    longint offset = longint'(first) - longint'(base);
    longint end_offset = longint'(last) - longint'(base);
    if (first < base || end_offset >= longint'(stride) * rows) return 0;
    if (offset / stride != end_offset / stride && stride != row_bytes) return 0;
    return (offset % longint'(stride)) < row_bytes && (end_offset % longint'(stride)) < row_bytes;
  endfunction
endclass
