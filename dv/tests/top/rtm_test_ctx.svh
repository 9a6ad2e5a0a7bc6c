// Steps shared by the tests of two camera contexts

class rtm_test_ctx extends rtm_test;
  function new(rtm_env test_env);
    super.new(test_env);
  endfunction

  static function bit [1:0] high_mode(int high);
    return high == 0 ? RTM_SCHED_CTX0_HIGH : RTM_SCHED_CTX1_HIGH;
  endfunction

  // Fixed latency and no stalls, so that a job repeats its pass times
  function void steady_memory();
    env.mem.lat_min = 20;
    env.mem.lat_max = 20;
    env.mem.stall_pct = 0;
    env.mem.interleave_pct = 0;
  endfunction

  // A job on the translated texture frames with its previous pyramids
  // preloaded. A two-frame job reads frames 0 and 1, a three-frame job
  // frames 0 to 2.
  function rtm_job tex_job(string label, int width, int height, int levels, bit three_frame,
                           bit [7:0] caps[4]);
    bit [31:0] base[3], stride[3], pyramid[2];
    int frames = three_frame ? 3 : 2;
    rtm_job job;
    for (int f = 0; f < frames; f++) env.place_frame(width, height, f, base[f], stride[f]);
    for (int f = 0; f < frames - 1; f++) begin
      pyramid[f] = env.alloc(rtm_pyramid_bytes(width, height, levels));
      env.preload_pyramid(base[f], stride[f], width, height, levels, pyramid[f]);
    end
    job = env.new_job(label, width, height, levels, base[frames-1], stride[frames-1],
                      pyramid[frames-2]);
    if (three_frame) begin
      job.three_frame = 1;
      job.prev2_base = pyramid[0];
    end
    job.flags = 2'b1 << RTM_FLAG_PREV_VALID;
    job.caps = caps;
    return job;
  endfunction

  // The same job with a new tag and the same buffers, so that it repeats its traffic
  function rtm_job again(rtm_job job);
    rtm_job copy = job.copy();
    copy.tag = env.new_tag();
    return copy;
  endfunction

  // Wait until the engine takes the next descriptor of a context
  task wait_taken(int ctx, int unsigned timeout, string what);
    longint deadline = env.sb.now + timeout;
    while (!env.sbs[ctx].in_progress() && env.sb.now < deadline) env.wait_cycles(1);
    rtm_report::check(env.sbs[ctx].in_progress(),
                      $sformatf("%s: taken by context %0d within %0d cycles", what, ctx, timeout));
  endtask

  // IRQ_STATUS of a page against irq[ctx], read twice around the pin
  task check_irq_pin(int ctx, string what);
    bit [31:0] first_read, second_read;
    bit [1:0] pins;
    env.apb.read(env.page(ctx, RTM_REG_IRQ_STATUS), first_read);
    env.wait_cycles(2);
    pins = env.sys.irq;
    env.apb.read(env.page(ctx, RTM_REG_IRQ_STATUS), second_read);
    if (first_read == second_read)
      rtm_report::check(pins[ctx] === (first_read != 0),
                        $sformatf("%s: irq[%0d] %b with IRQ_STATUS 0x%02h of context %0d", what,
                                  ctx, pins[ctx], first_read, ctx));
  endtask
endclass
