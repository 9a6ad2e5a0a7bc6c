// Three-frame mode end to end

class rtm_test_three_frame extends rtm_test_record_base;
  localparam int Width = 64;
  localparam int Height = 48;
  localparam int Levels = 2;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "three_frame";
  endfunction

  function rtm_job tri_job(string label, int frame, bit [31:0] prev_base, bit [31:0] prev2_base);
    rtm_job job = frame_job(label, Width, Height, Levels, frame, prev_base);
    job.three_frame = 1;
    job.prev2_base = prev2_base;
    return job;
  endfunction

  virtual task run();
    rtm_job first, second, third, fourth, preloaded, two_frame, after;
    bit [31:0] older, middle;

    busy_memory();

    phase("first three-frame job after reset: sequence start");
    first = tri_job("first", 0, env.alloc(rtm_pyramid_bytes(Width, Height, Levels)),
                    env.alloc(rtm_pyramid_bytes(Width, Height, Levels)));
    run_expect(first, 1);

    phase("second: the record holds one pyramid, still a sequence start");
    second = tri_job("second", 1, first.pyr_base,
                     env.alloc(rtm_pyramid_bytes(Width, Height, Levels)));
    run_expect(second, 1);

    phase("third: flow from the middle and the older frame");
    third = tri_job("third", 2, second.pyr_base, first.pyr_base);
    run_expect(third, 0);

    phase("fourth: flow on the two most recent pyramids");
    fourth = tri_job("fourth", 0, third.pyr_base, second.pyr_base);
    run_expect(fourth, 0);

    phase("older frame no longer in the record: sequence start");
    after = tri_job("older frame evicted", 1, fourth.pyr_base, first.pyr_base);
    run_expect(after, 1);

    phase("PREV_VALID with two preloaded pyramids after a reset");
    env.reset_block(4);
    older = preloaded_pyramid(Width, Height, Levels, 0);
    middle = preloaded_pyramid(Width, Height, Levels, 1);
    preloaded = tri_job("preloaded", 2, middle, older);
    preloaded.flags = 2'b1 << RTM_FLAG_PREV_VALID;
    run_expect(preloaded, 0);

    phase("a two-frame job leaves only its own pyramid in the record");
    two_frame = frame_job("two-frame between", Width, Height, Levels, 0, preloaded.pyr_base);
    run_expect(two_frame, 0);
    after = tri_job("three-frame after a two-frame job", 1, two_frame.pyr_base,
                    preloaded.pyr_base);
    run_expect(after, 1);
  endtask
endclass
