// Flow that carries warp samples past the borders and the line cache

class rtm_test_flow_off_image extends rtm_test_directed;
  // Rows of the line cache window on either side of the current row
  localparam int WindowRows = 32;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "flow_off_image";
  endfunction

  function int flow_u(bit [31:0] addr);
    bit [31:0] word = mem_word(addr);
    return int'($signed(word[15:0]));
  endfunction

  function int flow_v(bit [31:0] addr);
    bit [31:0] word = mem_word(addr);
    return int'($signed(word[31:16]));
  endfunction

  // Level-2 flow points out of the image on all four sides, so level-1 samples leave every border
  function void check_outward(rtm_job job);
    int width = rtm_level_width(job.width, 2);
    int height = rtm_level_height(job.height, 2);
    bit [31:0] base = work_du(job, 2);
    bit [31:0] stride = rtm_flow_stride(width);
    bit left = 0, right = 0, top = 0, bottom = 0;
    for (int y = 0; y < height; y++) begin
      left |= flow_u(base + y * stride) < 0;
      right |= flow_u(base + y * stride + 4 * (width - 1)) > 0;
    end
    for (int x = 0; x < width; x++) begin
      top |= flow_v(base + 4 * x) < 0;
      bottom |= flow_v(base + (height - 1) * stride + 4 * x) > 0;
    end
    rtm_report::check(left && right && top && bottom,
                      $sformatf("%s: level-2 flow leaves the left %0b, right %0b, top %0b, bottom %0b border",
                                job.describe(), left, right, top, bottom));
  endfunction

  virtual task run();
    rtm_job job;
    int max_u, max_v;

    busy_memory();

    phase("zoom by 6 %: flow points out of every border");
    job = case_job("zoom", "zoom", 128, 96, 4, 2);
    run_job(job);
    check_outward(job);

    phase("zoom in three-frame mode: the second warped frame leaves the other way");
    job = case_job("zoom, three frames", "zoom", 128, 96, 4, 2, 1);
    run_job(job);
    check_outward(job);

    phase("unrelated noise frames with alpha squared 1: flow beyond the cache window");
    job = case_job("noise, alpha2 1", "noise", 128, 192, 4, 3);
    job.alpha2 = 16'd1;
    run_job(job);

    // Level 1 is warped by twice the level-2 flow, so a level-2 |v| above 16 pixels leaves the window
    flow_extent(work_du(job, 2), rtm_flow_stride(32), 32, 48, max_u, max_v);
    rtm_report::note($sformatf("level-2 flow extent |u| %0d/64, |v| %0d/64 pixel, %0d clamped",
                               max_u, max_v, last_clamped()));
    rtm_report::check(2 * max_v > 64 * WindowRows,
                      $sformatf("%s: level-1 warp reaches beyond %0d rows (2 * %0d/64)",
                                job.describe(), WindowRows, max_v));
    rtm_report::check(last_clamped() > 0,
                      $sformatf("%s: samples clamped (%0d)", job.describe(), last_clamped()));

    phase("the same noise in three-frame mode with three levels");
    job = case_job("noise, alpha2 1, three frames", "noise", 128, 192, 3, 4, 1);
    job.alpha2 = 16'd1;
    run_job(job);
    rtm_report::check(last_clamped() > 0,
                      $sformatf("%s: samples clamped (%0d)", job.describe(), last_clamped()));
  endtask
endclass
