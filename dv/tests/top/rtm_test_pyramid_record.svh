// Record match on size and levels

class rtm_test_pyramid_record extends rtm_test_record_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "pyramid_record";
  endfunction

  // A job on the top rows or left columns of a larger case frame
  function rtm_job cropped_job(string label, int width, int height, int levels, int frame,
                               bit [31:0] prev_base);
    bit [31:0] in_base, in_stride;
    rtm_job job;
    env.place_frame(128, 96, frame, in_base, in_stride);
    job = env.new_job(label, width, height, levels, in_base, in_stride, prev_base);
    job.flags = 0;
    for (int l = 0; l < 4; l++) job.caps[l] = 8'd2;
    return job;
  endfunction

  virtual task run();
    rtm_job two_levels, four_levels, fewer, equal, shorter, same_crop, narrower;

    busy_memory();

    phase("two-level pyramid at 128x96 from a sequence start");
    two_levels = frame_job("two levels", 128, 96, 2, 0,
                           env.alloc(rtm_pyramid_bytes(128, 96, 2)));
    run_expect(two_levels, 1);

    phase("four levels on the two-level pyramid: sequence start");
    four_levels = frame_job("four levels on two", 128, 96, 4, 1, two_levels.pyr_base);
    run_expect(four_levels, 1);

    phase("fewer levels on the four-level pyramid: flow");
    fewer = frame_job("two levels on four", 128, 96, 2, 2, four_levels.pyr_base);
    run_expect(fewer, 0);

    phase("equal levels on the two-level pyramid: flow");
    equal = frame_job("two levels on two", 128, 96, 2, 1, fewer.pyr_base);
    run_expect(equal, 0);

    phase("another height at the same base: sequence start");
    shorter = cropped_job("128x48 on 128x96", 128, 48, 2, 2, equal.pyr_base);
    run_expect(shorter, 1);

    phase("same size again: flow");
    same_crop = cropped_job("128x48 on 128x48", 128, 48, 2, 0, shorter.pyr_base);
    run_expect(same_crop, 0);

    phase("another width at the same base: sequence start");
    narrower = cropped_job("64x48 on 128x48", 64, 48, 2, 1, same_crop.pyr_base);
    run_expect(narrower, 1);
  endtask
endclass
