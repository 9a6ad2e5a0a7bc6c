// Scratchpad placement by the size of the build

class rtm_test_spad_fit extends rtm_test_spad_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "spad_fit";
  endfunction

  // Bytes of G(4), du(4), G(3) and du(3) from scratchpad offset 0, as the
  // interface specification lays them out (section Scratchpad)
  function longint spad_bytes(int width, int height);
    longint total = 0;
    for (int l = 3; l <= 4; l++) begin
      int level_w = rtm_level_width(width, l);
      total += longint'(rtm_level_height(height, l)) *
          (rtm_grad_stride(level_w) + rtm_flow_stride(level_w));
    end
    return total;
  endfunction

  function bit fits(int width, int height);
    return env.spad_en && spad_bytes(width, height) <= longint'(env.spad_kib) * 1024;
  endfunction

  // Levels 3 and 4 use the work buffer over AXI exactly when they do not fit
  function void check_fit(rtm_job job);
    bit in_spad = fits(job.width, job.height);
    string place = "work buffer";
    if (in_spad) place = "scratchpad";
    rtm_report::note($sformatf("%s: levels 3 and 4 take %0d bytes of %0d KiB, %s", job.describe(),
                               spad_bytes(job.width, job.height), env.spad_kib, place));
    for (int l = 1; l <= job.levels; l++) begin
      int reads, writes;
      count_level(job, l, reads, writes);
      if (l >= 3 && in_spad)
        rtm_report::check(reads == 0 && writes == 0,
                          $sformatf("%s: level %0d G and du in the scratchpad, no AXI request (%0d AR, %0d AW)",
                                    job.describe(), l, reads, writes));
      else if (int'(job.caps[l-1]) > 0)
        rtm_report::check(reads > 0 && writes > 0,
                          $sformatf("%s: level %0d G and du in the work buffer (%0d AR, %0d AW)",
                                    job.describe(), l, reads, writes));
    end
  endfunction

  task run_fit(string label, int width, int height, int levels, bit three_frame, bit expect_fit);
    rtm_job job;
    string mode = "two frames";
    string fit = "does not fit";
    if (three_frame) mode = "three frames";
    if (expect_fit) fit = "fits";
    phase($sformatf("%s: %0dx%0d, %0d levels, %s", label, width, height, levels, mode));
    rtm_report::check(fits(width, height) == expect_fit,
                      $sformatf("%0dx%0d %s in %0d KiB (%0d bytes)", width, height, fit,
                                env.spad_kib, spad_bytes(width, height)));
    job = case_job(label, "dtex", width, height, levels, 1, three_frame);
    job.caps = '{8'd1, 8'd2, 8'd2, 8'd3};
    run_logged(job);
    check_fit(job);
    check_counters(job);
  endtask

  virtual task run();
    busy_memory();
    rtm_report::check(env.spad_en && env.spad_kib == 32 && 2 * env.line_w >= 480,
                      $sformatf("build with a 32 KiB scratchpad and inputs 480 pixels wide (SPAD_KIB %0d, LINE_W %0d)",
                                env.spad_kib, env.line_w));

    // 480 x 280 needs 32,672 bytes and 480 x 281 needs 33,408
    run_fit("largest height that fits", 480, 280, 4, 0, 1);
    run_fit("one row more falls back", 480, 281, 4, 0, 0);
    run_fit("falls back in three-frame mode", 480, 281, 3, 1, 0);
    run_fit("small picture fits", 200, 150, 4, 1, 1);
    run_fit("three levels keep room for level 4", 200, 150, 3, 0, 1);
  endtask
endclass
