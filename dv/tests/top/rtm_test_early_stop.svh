// Early stop on the first pass of a level

class rtm_test_early_stop extends rtm_test_record_base;
  localparam int Width = 64;
  localparam int Height = 48;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "early_stop_first_pass";
  endfunction

  function int early_mask();
    return int'(env.sb.last_record[RTM_CMPL_STATUS_LSB+RTM_CQS_EARLY_LSB+:4]);
  endfunction

  task run_thresh(string label, bit [15:0] thresh, int cap, bit stops);
    rtm_job job = preloaded_job(label, Width, Height, 2, cap);
    job.thresh = thresh;
    run_job(job);
    for (int l = 1; l <= 2; l++) begin
      if (stops) begin
        rtm_report::check(early_mask()[l-1] && passes_at(l) == 1,
                          $sformatf("%s: level %0d stops after SOLVE0 (EARLY 0x%0h, %0d passes)",
                                    job.describe(), l, early_mask(), passes_at(l)));
      end else begin
        rtm_report::check(!early_mask()[l-1] && passes_at(l) == cap,
                          $sformatf("%s: level %0d ran its cap (EARLY 0x%0h, %0d passes)",
                                    job.describe(), l, early_mask(), passes_at(l)));
      end
    end
  endtask

  virtual task run();
    busy_memory();

    phase("THRESH 0 never stops");
    run_thresh("THRESH 0", 16'd0, 3, 0);

    phase("largest THRESH stops both levels after SOLVE0");
    run_thresh("THRESH 0xFFFF", 16'hFFFF, 3, 1);

    phase("largest THRESH with a cap of 1 is still tested and flagged");
    run_thresh("THRESH 0xFFFF cap 1", 16'hFFFF, 1, 1);

    phase("largest THRESH with a cap of 2: no FINAL after the stop");
    run_thresh("THRESH 0xFFFF cap 2", 16'hFFFF, 2, 1);
  endtask
endclass
