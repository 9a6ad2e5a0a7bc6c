// Scratchpad placement of the level 3 and 4 planes

class rtm_test_spad_base extends rtm_test_directed;
  function new(rtm_env test_env);
    super.new(test_env);
  endfunction

  // Requests that touch the G and du planes of one level in the work buffer
  function void count_level(rtm_job job, int level, output int reads, output int writes);
    reads = requests_in(work_grad(job, level), work_du2(job, level), 0);
    writes = requests_in(work_grad(job, level), work_du2(job, level), 1);
  endfunction

  // The scratchpad levels of a job are untouched with the scratchpad and used without it
  function void check_placement(rtm_job job);
    for (int l = 1; l <= job.levels; l++) begin
      int reads, writes;
      count_level(job, l, reads, writes);
      rtm_report::note($sformatf("%s: level %0d G and du planes: %0d AR, %0d AW", job.describe(),
                                 l, reads, writes));
      if (l >= 3 && env.spad_en)
        rtm_report::check(reads == 0 && writes == 0,
                          $sformatf("%s: no AXI request touches level %0d G or du (%0d AR, %0d AW)",
                                    job.describe(), l, reads, writes));
      else if (int'(job.caps[l-1]) > 0)
        rtm_report::check(reads > 0 && writes > 0,
                          $sformatf("%s: level %0d G and du go over AXI (%0d AR, %0d AW)",
                                    job.describe(), l, reads, writes));
    end
  endfunction

  // Byte counters of the record against the bus
  function void check_counters(rtm_job job);
    longint read_beats = 0;
    longint record_rd = longint'(env.sb.last_record[RTM_CMPL_RD_BYTES_LSB+:32]);
    longint record_wr = longint'(env.sb.last_record[RTM_CMPL_WR_BYTES_LSB+:32]);
    foreach (requests[i]) if (!requests[i].write) read_beats += requests[i].beats;
    rtm_report::note($sformatf("%s: CQ_RD_BYTES %0d, CQ_WR_BYTES %0d, memory %0d and %0d",
                               job.describe(), record_rd, record_wr, env.sb.last_rd_bytes,
                               env.sb.last_wr_bytes));
    rtm_report::check(record_rd == 32 * read_beats && record_rd == env.sb.last_rd_bytes,
                      $sformatf("%s: CQ_RD_BYTES %0d equals 32 bytes for each of %0d AR beats",
                                job.describe(), record_rd, read_beats));
    rtm_report::check(record_wr == env.sb.last_wr_bytes,
                      $sformatf("%s: CQ_WR_BYTES %0d equals the strobed bytes at the memory (%0d)",
                                job.describe(), record_wr, env.sb.last_wr_bytes));
  endfunction

  task run_logged(rtm_job job);
    start_logging();
    run_job(job);
    logging = 0;
  endtask
endclass

class rtm_test_spad_regions extends rtm_test_spad_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "spad_regions";
  endfunction

  virtual task run();
    rtm_job job;

    busy_memory();
    rtm_report::note($sformatf("build with%s the scratchpad", env.spad_en ? "" : "out"));

    phase("four levels, caps 2, 2, 3, 2");
    job = tex_job("four levels", 128, 96, 4, 2);
    job.caps = '{8'd2, 8'd2, 8'd3, 8'd2};
    run_logged(job);
    check_placement(job);
    check_counters(job);

    phase("three levels, level 3 with a cap of 1 (PROP reads its du)");
    job = tex_job("three levels", 128, 96, 3, 1);
    job.caps = '{8'd1, 8'd2, 8'd1, 8'd0};
    run_logged(job);
    check_placement(job);
    check_counters(job);

    phase("four levels in three-frame mode with early stop");
    job = tex_job("three frames, early stop", 128, 96, 4, 3, 1);
    job.thresh = 16'hFFFF;
    run_logged(job);
    check_placement(job);
    check_counters(job);
  endtask
endclass

// A striped level 3 keeps its second du plane in the work buffer (design review R15)
class rtm_test_stripe_spad extends rtm_test_spad_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "stripe_spad";
  endfunction

  task check_second_plane(rtm_job job, int level);
    int reads = requests_in(work_du2(job, level), work_end(job, level), 0);
    int writes = requests_in(work_du2(job, level), work_end(job, level), 1);
    rtm_report::check(reads > 0 && writes > 0,
                      $sformatf("%s: second du plane of level %0d in the work buffer (%0d AR, %0d AW)",
                                job.describe(), level, reads, writes));
  endtask

  virtual task run();
    rtm_job job;

    busy_memory();
    rtm_report::check(env.spad_en && rtm_level_width(344, 3) > env.stripe_w,
                      $sformatf("build with the scratchpad and a striped level 3 (%0d > %0d)",
                                rtm_level_width(344, 3), env.stripe_w));

    phase("four levels, level 3 striped with a cap of 4");
    job = case_job("striped level 3", "dtex", 344, 56, 4, 1);
    job.caps = '{8'd1, 8'd2, 8'd4, 8'd2};
    run_logged(job);
    check_placement(job);
    check_second_plane(job, 3);
    check_counters(job);

    phase("three levels, level 3 striped with a cap of 3 in three-frame mode");
    job = case_job("striped level 3, three frames", "dtex", 344, 56, 3, 1, 1);
    job.caps = '{8'd1, 8'd1, 8'd3, 8'd0};
    run_logged(job);
    check_placement(job);
    check_second_plane(job, 3);
    check_counters(job);
  endtask
endclass
