// Flat patches, where the denominator is alpha squared alone

class rtm_test_zero_gradient extends rtm_test_directed;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "zero_gradient";
  endfunction

  // Every flow word of a plane is zero
  function int nonzero_flow(bit [31:0] base, bit [31:0] stride, int width, int height);
    int count = 0;
    for (int y = 0; y < height; y++)
      for (int x = 0; x < width; x++)
        if (mem_word(base + y * stride + 4 * x) != 0) count++;
    return count;
  endfunction

  virtual task run();
    rtm_job job;
    bit [15:0] alphas[3] = '{16'd1600, 16'd1, 16'hFFFF};

    busy_memory();

    foreach (alphas[i]) begin
      phase($sformatf("flat patches in both frames, four levels, alpha squared %0d", alphas[i]));
      job = case_job($sformatf("flat patches, alpha2 %0d", alphas[i]), "flat", 128, 96, 4, 2);
      job.alpha2 = alphas[i];
      run_job(job);
    end

    phase("flat patches in three-frame mode");
    job = case_job("flat patches, three frames", "flat", 128, 96, 3, 2, 1);
    run_job(job);

    phase("constant frames: no gradient anywhere, so the flow stays zero");
    job = case_job("constant frames", "const", 64, 48, 2, 3);
    run_job(job);
    rtm_report::check(nonzero_flow(job.flow_base, job.flow_stride, 32, 24) == 0,
                      $sformatf("%s: output flow is zero everywhere", job.describe()));
    rtm_report::check(nonzero_flow(work_du(job, 2), rtm_flow_stride(16), 16, 12) == 0,
                      $sformatf("%s: level-2 flow is zero everywhere", job.describe()));
    rtm_report::check(last_clamped() == 0,
                      $sformatf("%s: no sample clamped (%0d)", job.describe(), last_clamped()));
  endtask
endclass
