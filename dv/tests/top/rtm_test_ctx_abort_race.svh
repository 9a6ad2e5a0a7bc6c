// Abort of the high context at a boundary of the low job

class rtm_test_ctx_abort_race extends rtm_test_ctx_base;
  // Cycles from the end of a low pass to the start of the abort write, swept
  localparam int LatestAbort = 16;

  // Cycles a try waits after the abort before it is sorted
  localparam int SettleCycles = 400;

  // Tries by what the abort met: no preemption, a preemption in which the
  // high context ran nothing, or a high job taken and aborted
  int tries_before = 0;
  int tries_empty = 0;
  int tries_taken = 0;
  int tries_missed = 0;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "ctx_abort_race";
  endfunction

  // Two levels of 128x96 with three passes a level, so that every boundary
  // is a preemption without a scratchpad image
  function rtm_job race_low_job(string label);
    return tex_job(label, 128, 96, 2, 3);
  endfunction

  // Wait for the launch of a datapath pass of a context, or for its job to end
  task wait_launch(int ctx, output bit launched);
    launched = 0;
    while (env.sbs[ctx].in_progress()) begin
      @(posedge env.sys.clk);
      if (env.sys.pass_start === 1'b1 && env.sys.run_ctx === 1'(ctx)) begin
        launched = 1;
        return;
      end
    end
  endtask

  // Wait until the pass in flight ends, the last cycle in which a channel is
  // busy. The channels start a few cycles after pass_start, and a launch
  // seen on the way means that the pass ended before the wait began.
  task wait_pass_end(output longint ended, output bit same_pass);
    bit busy = 0;
    same_pass = 1;
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.pass_start === 1'b1) same_pass = 0;
      if (env.sys.ch_busy !== '0) busy = 1;
      else if (busy) begin
        ended = cycle() - 1;
        return;
      end
    end
  endtask

  // One try: a high job pushed during a low pass and aborted `delay` cycles
  // after the pass ends
  task try_abort(int low, rtm_job high_model, int delay);
    int high = 1 - low;
    rtm_job high_job_pushed;
    longint ended, abort_at, taken_at;
    int turns = env.ctx_mon.turns;
    int empty = env.ctx_mon.empty_turns;
    bit in_pass;

    high_job_pushed = retag(high_model, $sformatf("high, aborted %0d cycles after a low pass", delay));
    repush_on(high, high_job_pushed);
    wait_pass_end(ended, in_pass);
    repeat (delay) @(posedge env.sys.clk);
    abort_at = cycle();
    env.abort(high);
    env.wait_cycles(SettleCycles);

    // Sort the try by what the taps showed
    taken_at = event_cycle(CtxTake, high, high_job_pushed.tag);
    if (taken_at >= 0) begin
      tries_taken++;
      expect_on(high, high_job_pushed, RTM_OUT_ABORTED, RTM_ERR_NONE, 40000);
    end else if (env.ctx_mon.empty_turns > empty) begin
      tries_empty++;
    end else if (env.ctx_mon.turns == turns && in_pass) begin
      tries_before++;
    end else begin
      tries_missed++;
    end
    rtm_report::note($sformatf("%s: low pass ended at %0d, abort written from %0d, high job %s, %0d preemptions and %0d empty ones since the push%s",
                               name, ended, abort_at,
                               taken_at >= 0 ? $sformatf("taken at %0d", taken_at) : "not taken",
                               env.ctx_mon.turns - turns, env.ctx_mon.empty_turns - empty,
                               in_pass ? "" : ", push after the end of the pass"));
    wait_quiet(high, 20000, "after the try");
    write_on(high, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
  endtask

  virtual task run();
    int low = 0;
    int high = 1;
    int delay = 0;
    int jobs = 0;
    rtm_job low_model, high_model, job;
    bit launched;

    steady_memory();
    start_watching();
    set_mode(mode_with_low(low));
    low_model = race_low_job("low, boundaries under aborts");
    high_model = quick_job("high");
    program_on(high, high_model);
    image_job[low] = low_model;

    // Sweep the abort over the cycles after a low pass, one boundary a try
    phase($sformatf("abort of context %0d 0 to %0d cycles after the end of each pass of a context %0d job",
                    high, LatestAbort, low));
    while (delay <= LatestAbort) begin
      if (env.sbs[low].records.size() > 0)
        expect_on(low, job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
      if (!env.sbs[low].in_progress()) begin
        job = retag(low_model, $sformatf("low %0d, boundaries under aborts", jobs + 1));
        jobs++;
        program_on(low, job);
        push_on(low, job);
        while (!env.sbs[low].in_progress()) env.wait_cycles(1);
      end
      wait_launch(low, launched);
      if (!launched) continue;
      try_abort(low, high_model, delay);
      delay++;
    end
    if (env.sbs[low].in_progress() || env.sbs[low].records.size() > 0)
      expect_on(low, job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    wait_quiet(low, 20000, "at the end");

    phase($sformatf("%0d tries: %0d aborts before the decision, %0d preemptions in which context %0d ran nothing, %0d high jobs taken and aborted, %0d not sorted",
                    LatestAbort + 1, tries_before, tries_empty, high, tries_taken, tries_missed));
    rtm_report::check(tries_missed == 0,
                      $sformatf("every push landed inside a low pass and every try sorted (%0d not)",
                                tries_missed));
    rtm_report::check(tries_empty > 0,
                      $sformatf("an abort landed between the decision and the take at least once (%0d of %0d tries)",
                                tries_empty, LatestAbort + 1));
  endtask
endclass
