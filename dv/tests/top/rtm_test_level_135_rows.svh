// A 960 x 540 input, whose level 2 is 240 x 135

class rtm_test_level_135_rows extends rtm_test_directed;
  localparam int Width = 960;
  localparam int Height = 540;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "level_135_rows";
    job_timeout = 2_000_000;
  endfunction

  task run_caps(string label, bit [7:0] caps[4], bit [15:0] thresh, int expect_level2);
    rtm_job job = case_job(label, "dtex", Width, Height, 3, 1);
    job.caps = caps;
    job.thresh = thresh;
    phase($sformatf("%s: caps %0d/%0d/%0d, THRESH 0x%04h", label, caps[0], caps[1], caps[2],
                    thresh));
    run_job(job);
    rtm_report::check(passes_at(2) == expect_level2,
                      $sformatf("%s: %0d passes at level 2 (%0d expected)", job.describe(),
                                passes_at(2), expect_level2));
  endtask

  virtual task run();
    rtm_report::check(rtm_level_height(Height, 2) == 135 && rtm_level_width(Width, 2) == 240,
                      "level 2 of 960 x 540 is 240 x 135");
    busy_memory();
    run_caps("SOLVE0, SOLVE and FINAL at level 2", '{8'd0, 8'd3, 8'd2, 8'd0}, 16'd0, 3);
    run_caps("early stop and PROP at level 2", '{8'd0, 8'd2, 8'd0, 8'd0}, 16'hFFFF, 1);
    rtm_report::check(early_mask() == 4'b0010,
                      $sformatf("early stop flagged at level 2 alone (EARLY 0x%0h)", early_mask()));
    run_caps("ZERO at level 2", '{8'd0, 8'd0, 8'd1, 8'd0}, 16'd0, 0);
  endtask
endclass
