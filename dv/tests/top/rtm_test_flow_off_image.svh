// Flow that carries warp samples past the borders and the line cache

class rtm_test_flow_off_image extends rtm_test_directed;
  // Rows of the line cache window on either side of the current row
  localparam int WindowRows = 32;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "flow_off_image";
  endfunction

  virtual task run();
    rtm_job job;
    int max_u, max_v;

    busy_memory();

    phase("zoom by 6 %: flow points out of every border");
    job = case_job("zoom", "zoom", 128, 96, 4, 2);
    run_job(job);
    rtm_report::check(last_clamped() > 0,
                      $sformatf("%s: samples clamped (%0d)", job.describe(), last_clamped()));

    phase("zoom in three-frame mode: both warped frames clamp");
    job = case_job("zoom, three frames", "zoom", 128, 96, 4, 2, 1);
    run_job(job);
    rtm_report::check(last_clamped() > 0,
                      $sformatf("%s: samples clamped (%0d)", job.describe(), last_clamped()));

    phase("unrelated noise frames with alpha squared 1: flow beyond the cache window");
    job = case_job("noise, alpha2 1", "noise", 128, 96, 4, 3);
    job.alpha2 = 16'd1;
    run_job(job);

    // Level 1 is warped by twice the level-2 flow, so a level-2 |v| above 16 pixels leaves the window
    flow_extent(work_du(job, 2), rtm_flow_stride(32), 32, 24, max_u, max_v);
    rtm_report::note($sformatf("level-2 flow extent |u| %0d/64, |v| %0d/64 pixel, %0d clamped",
                               max_u, max_v, last_clamped()));
    rtm_report::check(2 * max_v > 64 * WindowRows,
                      $sformatf("%s: level-1 warp reaches beyond %0d rows (2 * %0d/64)",
                                job.describe(), WindowRows, max_v));
    rtm_report::check(last_clamped() > 0,
                      $sformatf("%s: samples clamped (%0d)", job.describe(), last_clamped()));

    phase("the same noise in three-frame mode with three levels");
    job = case_job("noise, alpha2 1, three frames", "noise", 128, 96, 3, 4, 1);
    job.alpha2 = 16'd1;
    run_job(job);
    rtm_report::check(last_clamped() > 0,
                      $sformatf("%s: samples clamped (%0d)", job.describe(), last_clamped()));
  endtask
endclass
