// One flow level end to end, from a sequence start and preloaded

class rtm_test_one_level extends rtm_test;
  int cap;

  function new(rtm_env test_env, int passes);
    super.new(test_env);
    cap = passes;
    if (cap == 1) name = "one_level_one_pass";
    else name = "one_level_three_passes";
  endfunction

  task run_size(int width, int height);
    rtm_job start;
    rtm_job follow;
    rtm_job forced;
    rtm_job preloaded;
    bit [31:0] in_base, in_stride;

    phase($sformatf("%0dx%0d, first job after reset is a sequence start", width, height));
    env.reset_block(4);
    env.place_frame(width, height, 0, in_base, in_stride);
    start = env.new_job($sformatf("sequence start %0dx%0d", width, height), width, height, 1,
                        in_base, in_stride, env.alloc(rtm_pyramid_bytes(width, height, 1)));
    start.caps[0] = 8'(cap);
    run_job(start);
    expect_start_flags(start, 1);

    phase($sformatf("%0dx%0d, cap %0d on the pyramid just built", width, height, cap));
    env.place_frame(width, height, 1, in_base, in_stride);
    follow = env.new_job($sformatf("follower %0dx%0d", width, height), width, height, 1, in_base,
                         in_stride, start.pyr_base);
    follow.caps[0] = 8'(cap);
    run_job(follow);
    expect_start_flags(follow, 0);

    phase($sformatf("%0dx%0d, SEQ_START flag although the record matches", width, height));
    env.place_frame(width, height, 2, in_base, in_stride);
    forced = env.new_job($sformatf("forced start %0dx%0d", width, height), width, height, 1,
                         in_base, in_stride, follow.pyr_base);
    forced.flags = 2'b1 << RTM_FLAG_SEQ_START;
    forced.caps[0] = 8'(cap);
    run_job(forced);
    expect_start_flags(forced, 1);

    phase($sformatf("%0dx%0d, previous pyramid preloaded, cap %0d", width, height, cap));
    preloaded = preloaded_job($sformatf("preloaded %0dx%0d", width, height), width, height, 1, cap);
    run_job(preloaded);
    expect_start_flags(preloaded, 0);
  endtask

  virtual task run();
    busy_memory();
    run_size(64, 48);
    run_size(66, 34);
  endtask
endclass
